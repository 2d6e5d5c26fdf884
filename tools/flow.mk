# Tool command lines

SIM ?= poppy
SYNTH ?= gatesyn
VERILATOR ?= verilator
SLANG ?= slang
FORMATTER ?= verible-verilog-format
CI_TOOLS = $(SIM) $(SYNTH) $(VERILATOR) $(SLANG)

SIM_THREADS ?= 1
VERILATOR_BUILD_JOBS ?= 2

# Simulate one testbench
# $(1) file list, $(2) top, $(3) seed, $(4) instances with a random start, $(5) C files
SIM_RUN = $(SIM) sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) \
  -f $(1) $(5) --top $(2) --seed $(3) \
  $(if $(strip $(4)),--two-state=random:$(3) $(foreach i,$(4),--two-state-scope $(2).$(i)))

# Compile without running
SIM_COMPILE = $(SIM) sim --lint-only -f $(1) $(5) --top $(2)

# Build one testbench with Verilator
# $(1) file list, $(2) top, $(3) output folder, $(4) C files
VERILATOR_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique --build-jobs $(VERILATOR_BUILD_JOBS) \
  -Mdir $(3) -o simulation --top-module $(2) -f $(1) $(4)

# Run a Verilator build
# $(1) output folder, $(2) seed
VERILATOR_RUN = $(1)/simulation +verilator+seed+$(2) +verilator+rand+reset+2

# Lint one build
# $(1) file list, $(2) top, $(3) extra file lists, $(4) macro model folder, $(5) extra waivers
LINT_VERILATOR = $(VERILATOR) --lint-only -Wall lint/verilator.vlt $(5) \
  --top-module $(2) -f $(1) $(foreach f,$(3),-f $(f)) $(if $(4),-y $(4) +libext+.sv)
LINT_SLANG = $(SLANG) --quiet -Werror --top $(2) -f $(1) $(foreach f,$(3),-f $(f)) $(if $(4),-y $(4))

# Elaborate for synthesis
# $(1) file list, $(2) top, $(3) black-box modules, $(4) trusted macro models
SYNTH_ELAB = $(SYNTH) lint --top $(2) --rules chip --no-latches --portable \
  $(foreach m,$(4),--ours $(m)) $(foreach m,$(3),--blackbox $(m)) -f $(1)

# Check the formatting
FORMAT_CHECK = $(FORMATTER) --verify
