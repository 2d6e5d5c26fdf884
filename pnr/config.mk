# Layout settings for OpenROAD-flow-scripts on ASAP7

# Take the netlist, constraints and macros from the caller
PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Give the small egress die room for its macro
ifeq ($(DESIGN_NAME),jd_egress)
export CORE_UTILIZATION = 20
endif

# Give the units with wide register buses enough edge for their pins
ifneq ($(filter jd_ingress jd_regs,$(DESIGN_NAME)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifeq ($(DESIGN_NAME),jd_ingress)
export CORE_UTILIZATION = 12
endif

# Register-file and SRAM macros
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
# Leave room in front of the macros' pin edges. The pins of fakeregfile_128x64
# sit 24 nm from the ends of its metal 4 supply straps, and with a 2 um halo
# the router left violations there where two pin edges faced each other.
export MACRO_PLACE_HALO = 6 6
export GDS_ALLOW_EMPTY = fake.*

# Keep vias off the pin column of the 128x64 register file, whose pins end
# 24 nm from its supply straps (see macro_pin_access.tcl)
export PRE_GLOBAL_ROUTE_TCL = $(PNR_DIR)macro_pin_access.tcl

# Slow corner for the steps, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair setup to zero slack, since the constraints' clock uncertainty already
# holds the jitter and the variation margin. Repair hold to 10 ps above it,
# because the repair times the wires of the global route and the detailed
# route can still take a few picoseconds of hold slack from a repaired path.
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN = 10

# Time the reset pins again before the clock tree
export PRE_CTS_TCL = $(PNR_DIR)reset_timing.tcl
