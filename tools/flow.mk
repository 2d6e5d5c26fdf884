# Tool command lines

SIM ?= poppy
SYNTH ?= gatesyn
VERILATOR ?= verilator
SLANG ?= slang
FORMATTER ?= verible-verilog-format
SYNTAX_CHECKER ?= verible-verilog-syntax
EQY ?= eqy
CI_TOOLS = $(SIM) $(SYNTH) $(VERILATOR) $(SLANG) $(VERILATOR_COVERAGE) $(SBY) $(EQY)

SIM_THREADS ?= 1
VERILATOR_BUILD_JOBS ?= 2

# Simulate one testbench
# $(1) file list, $(2) top, $(3) seed, $(4) instances with a random start, $(5) C files
SIM_RUN = $(SIM) sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) \
  -f $(1) $(5) --top $(2) --seed $(3) \
  $(if $(strip $(4)),--two-state=random:$(3) $(foreach i,$(4),--two-state-scope $(2).$(i)))

# Compile without running
SIM_COMPILE = $(SIM) sim --lint-only -f $(1) $(5) --top $(2)

# Options of every Verilator testbench build
VERILATOR_OPTIONS = --timing --assert -Wno-fatal --x-assign unique --x-initial unique

# Build one testbench with Verilator
# $(1) file list, $(2) top, $(3) output folder, $(4) C files
VERILATOR_BUILD = $(VERILATOR) --binary $(VERILATOR_OPTIONS) --build-jobs $(VERILATOR_BUILD_JOBS) \
  -Mdir $(3) -o simulation --top-module $(2) -f $(1) $(4)

# Run a Verilator build
# $(1) output folder, $(2) seed
VERILATOR_RUN = $(1)/simulation +verilator+seed+$(2) +verilator+rand+reset+2

# Keep a Verilator run going past its first failed assertion
VERILATOR_KEEP_GOING = +verilator+error+limit+1000000

# Lint one build
# $(1) file list, $(2) top, $(3) extra file lists, $(4) macro model folder, $(5) extra waivers
LINT_VERILATOR = $(VERILATOR) --lint-only -Wall lint/verilator.vlt $(5) \
  --top-module $(2) -f $(1) $(foreach f,$(3),-f $(f)) $(if $(4),-y $(4) +libext+.sv)
LINT_SLANG = $(SLANG) --quiet -Werror --top $(2) -f $(1) $(foreach f,$(3),-f $(f)) $(if $(4),-y $(4))

# Elaborate for synthesis
# $(1) file list, $(2) top, $(3) black-box modules, $(4) trusted macro models
SYNTH_ELAB = $(SYNTH) lint --top $(2) --rules chip --no-latches --portable \
  $(foreach m,$(4),--ours $(m)) $(foreach m,$(3),--blackbox $(m)) -f $(1)

# Check the formatting. The formatter passes a file that it cannot parse, so parse it first.
FORMAT_CHECK = sh -c '$(SYNTAX_CHECKER) "$$0" && $(FORMATTER) --verify "$$0"'

# Synthesis at the slow corner of ASAP7
YOSYS ?= yosys
SYNTH_THREADS ?= 4
ASAP7_DIR ?= $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
synth_macro_libs = $(foreach m,$(1),$(ASAP7_LIB_DIR)/$(m).lib)

# Synthesize one top with the macros as black boxes
# $(1) file list, $(2) top, $(3) constraints, $(4) output folder, $(5) macro modules
SYNTH_RUN = $(SYNTH) tools/synth.tcl $(2) $(1) $(3) $(4) $(SYNTH_THREADS) \
  $(SYNTH_CELL_LIBS) $(call synth_macro_libs,$(5))

# Count the multipliers of one top in Yosys stat after width reduction
# $(1) file list, $(2) top, $(3) output folder, $(4) macro modules
MULTIPLIER_STAT = TMPDIR=/tmp $(YOSYS) -q -l $(3)/multipliers.log -p '\
  $(if $(strip $(4)),read_liberty -lib $(call synth_macro_libs,$(4));) \
  read_slang --ignore-assertions -f $(1) --top $(2); hierarchy -top $(2); \
  proc; flatten; opt_expr; opt_clean; wreduce; opt_clean; \
  tee -q -o $(3)/multipliers_stat.txt stat -width; tee -q -o $(3)/multipliers.txt dump t:$$mul'

# Evaluate the context bits per channel
# $(1) package, $(2) probe module file, $(3) output file
CONTEXT_BITS_EVAL = TMPDIR=/tmp $(YOSYS) -q -p '\
  read_slang $(1) $(2) --top jd_context_bits; hierarchy -top jd_context_bits; proc; opt; \
  tee -q -o $(3) eval -show context_bits'

# Check the synthesis reports against the targets
SYNTH_REPORT = python3 tools/synth_report.py

# Synthesize one top with the listed modules kept whole, with their ports
# $(1) to $(5) as above, $(6) modules kept
SYNTH_KEPT_RUN = SYNTH_KEEP_MODULES="$(6)" $(call SYNTH_RUN,$(1),$(2),$(3),$(4),$(5))

# Lay out one netlist with OpenROAD-flow-scripts on laypnr
# $(1) settings, $(2) work folder, $(3) top, $(4) netlist, $(5) constraints, $(6) macro modules
ORFS_HOME ?= $(or $(FLOW_HOME),/opt/orfs/flow)
PNR ?= laypnr
PNR_THREADS ?= 4
PNR_RUN = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(ORFS_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) FLOW_HOME=$(ORFS_HOME) \
  DESIGN_NAME=$(3) PNR_NETLIST=$(abspath $(4)) PNR_SDC=$(abspath $(5)) PNR_MACROS="$(6)" \
  OPENROAD_EXE=$(shell command -v $(PNR)) NUM_CORES=$(PNR_THREADS) \
  POST_FINAL_REPORT_TCL=$(abspath tools/pnr_signoff.tcl) finish

# Prove a routed netlist equal to its RTL
# $(1) top, $(2) file list, $(3) netlist, $(4) synthesis stages, $(5) work folder, $(6) macro modules
EQUIVALENCE_RUN = tools/equivalence.sh $(1) $(2) $(3) $(4) $(5) \
  $(SYNTH_CELL_LIBS) $(call synth_macro_libs,$(6))

# Simulate a netlist with the kit's cell models and no timing
# $(1) file list, $(2) netlist, $(3) top, $(4) seed
GATE_SIM_THREADS ?= 4
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*_RVT_*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_SIM_RUN = $(SIM) sim --threads $(GATE_SIM_THREADS) --build-threads $(GATE_SIM_THREADS) -nospecify \
  -f $(1) $(2) $(ASAP7_CELL_MODELS) --top $(3) --seed $(4)

# Compile a netlist testbench without running it
GATE_SIM_COMPILE = $(SIM) sim --lint-only -nospecify -f $(1) $(2) $(ASAP7_CELL_MODELS) --top $(3)

# Prove a routed netlist equal to a synthesized netlist
# $(1) to $(6) as above, $(7) synthesized netlist
EQUIVALENCE_NETLIST_RUN = EQUIVALENCE_GOLDEN=$(abspath $(7)) $(call EQUIVALENCE_RUN,$(1),$(2),$(3),$(4),$(5),$(6))

# Prove a netlist equal to its RTL with the listed modules as boxes on both sides
# $(1) to $(6) as above, $(7) modules
EQUIVALENCE_BOXED_RUN = EQUIVALENCE_BOXES="$(7)" $(call EQUIVALENCE_RUN,$(1),$(2),$(3),$(4),$(5),$(6))

# Coverage in Verilator
VERILATOR_COVERAGE ?= verilator_coverage

# Build one testbench with line, branch and cover-point counters
# $(1) file list, $(2) top, $(3) output folder, $(4) C files
VERILATOR_COVERAGE_BUILD = $(call VERILATOR_BUILD,$(1),$(2),$(3),$(4)) --coverage-line --coverage-user

# Build the top-level testbench in two steps, compiling the files of the testbench module itself
# without optimization. Its initial block becomes one coroutine of about 300,000 lines, which
# GCC takes over 25 minutes to compile at the default -Os and under 2 minutes at -O0, and that
# code only waits on the clock between host accesses.
# $(1) file list, $(2) top, $(3) output folder, $(4) extra options
VERILATOR_TESTBENCH_OPT ?= -O0
VERILATOR_TOP_BUILD = $(VERILATOR) --cc --exe --main $(VERILATOR_OPTIONS) \
  -Mdir $(3) -o simulation --top-module $(2) -f $(1) $(4) \
  && printf 'V$(2)_$(2)__%%.o: OPT_FAST = $(VERILATOR_TESTBENCH_OPT)\nV$(2)_$(2)__%%.o: VK_PCH_I_FAST =\n' \
  >$(3)/testbench_options.mk \
  && $(MAKE) --no-print-directory -C $(3) -f V$(2).mk -f testbench_options.mk -j $(VERILATOR_BUILD_JOBS)
VERILATOR_COVERAGE_TOP_BUILD = $(call VERILATOR_TOP_BUILD,$(1),$(2),$(3),--coverage-line --coverage-user)

# Run a coverage build
# $(1) output folder, $(2) seed, $(3) coverage file
VERILATOR_COVERAGE_RUN = $(call VERILATOR_RUN,$(1),$(2)) +verilator+coverage+file+$(3)

# Merge coverage files
# $(1) merged file, $(2) input files
COVERAGE_MERGE = $(VERILATOR_COVERAGE) --write $(1) $(2)

# Annotate the sources with their counts
# $(1) annotation folder, $(2) merged file
COVERAGE_ANNOTATE = $(VERILATOR_COVERAGE) --annotate $(1) $(2)

# Formal proofs in SymbiYosys
SBY ?= sby

# Run one task of a proof
# $(1) work folder, $(2) proof file, $(3) task
FORMAL_RUN = TMPDIR=/tmp $(SBY) -f -d $(1) $(2) $(3)

# Tools of the release sign-off
SIGNOFF_TOOLS = $(SYNTH) $(YOSYS) $(PNR) eqcheck $(SIM)
