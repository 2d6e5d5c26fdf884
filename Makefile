# Jayapura-DEMOD checks

include tools/flow.mk

JOBS ?= $(shell nproc)
OUTPUT_SYNC ?= target
MAKEFLAGS += --jobs=$(JOBS) --output-sync=$(OUTPUT_SYNC) --no-print-directory

TOP ?= jd_demod_top
TOP_LIST ?= rtl/$(TOP).f
CHECKER_LIST ?= $(wildcard rtl/jd_checkers.f)
BUILD_LISTS ?= $(filter-out %checkers.f,$(wildcard rtl/*.f))
CLOCK_GATE_MODULES ?= $(basename $(notdir $(wildcard rtl/jd_clock_gate.sv)))
MACRO_DIR ?= dv/macros
MACRO_MODELS = $(wildcard $(MACRO_DIR)/*.sv)
MACRO_MODULES = $(basename $(notdir $(wildcard $(MACRO_DIR)/fake*.sv)))
TEST_TIMEOUT ?= 900
TEST_ROOT ?= dv

# Extra plusargs for one run, as the negative assertion tests give them
RUN_ARGS ?=
CLEAN_DIRS = build/lint build/elab build/test build/verilator build/mutants
FORMAT_FILES ?= $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh' 2>/dev/null))

.PHONY: all lint test test-unit test-verilator elab format-check mutants print-tools clean FORCE
all: lint test elab

# Lint each shipped build
list_top = $(basename $(notdir $(1)))
LINT_STAMPS = $(foreach l,$(BUILD_LISTS),build/lint/$(call list_top,$(l)).verilator build/lint/$(call list_top,$(l)).slang)
LINT_STAMPS += $(if $(CHECKER_LIST),$(if $(filter %/$(TOP).f,$(BUILD_LISTS)),build/lint/$(TOP).checkers))

lint: $(LINT_STAMPS)
	@test -n "$(BUILD_LISTS)" || { echo "lint: no build list in rtl/"; exit 1; }
	@echo "lint: clean on $(BUILD_LISTS)"

build/lint/%.verilator: FORCE
	@mkdir -p $(@D)
	@$(call LINT_VERILATOR,$(filter %/$*.f,$(BUILD_LISTS)),$*,,$(MACRO_DIR)) >$@.log 2>&1 \
	  || { cat $@.log; echo "lint: Verilator finds faults in $*"; exit 1; }
	@echo "lint: Verilator passes $*"

# Lint the top build with its bound checkers
build/lint/%.checkers: FORCE
	@mkdir -p $(@D)
	@$(call LINT_VERILATOR,$(filter %/$*.f,$(BUILD_LISTS)),$*,$(CHECKER_LIST),$(MACRO_DIR),lint/checkers.vlt) >$@.log 2>&1 \
	  || { cat $@.log; echo "lint: Verilator finds faults in $* with its checkers"; exit 1; }
	@echo "lint: Verilator passes $* with its checkers"

build/lint/%.slang: FORCE
	@mkdir -p $(@D)
	@$(call LINT_SLANG,$(filter %/$*.f,$(BUILD_LISTS)),$*,$(if $(filter $*,$(TOP)),$(CHECKER_LIST)),$(MACRO_DIR)) >$@.log 2>&1 \
	  || { cat $@.log; echo "lint: slang finds faults in $*"; exit 1; }
	@echo "lint: slang passes $*"

# Elaborate the shipped design for synthesis
elab:
	@mkdir -p build/elab
	@test -f $(TOP_LIST) || { echo "elab: $(TOP_LIST) is missing"; exit 1; }
	@$(call SYNTH_ELAB,$(TOP_LIST),$(TOP),$(CLOCK_GATE_MODULES) $(MACRO_MODULES),$(MACRO_MODELS)) >build/elab/$(TOP).log 2>&1 \
	  || { cat build/elab/$(TOP).log; echo "elab: synthesis refuses $(TOP)"; exit 1; }
	@echo "elab: synthesis reads $(TOP) with no latch, loop, undriven or multiply driven net"

# Tests, seeds and options of a suite
read_list = $(shell sed -e 's/#.*//' $(1) 2>/dev/null)
suite_tests = $(notdir $(patsubst %/,%,$(wildcard $(TEST_ROOT)/$(1)/*/)))
test_seeds = $(or $(call read_list,$(TEST_ROOT)/$(1)/$(2)/seeds),1)
test_dpi = $(call read_list,$(TEST_ROOT)/$(1)/$(2)/dpi)
test_start = $(filter-out none,$(or $(call read_list,$(TEST_ROOT)/$(1)/$(2)/dut),u_dut))
test_runs = $(foreach t,$(2),$(foreach s,$(call test_seeds,$(1),$(t)),build/$(3)/$(1)/$(t)/$(s)/result))
run_part = $(word $(2),$(subst /, ,$(1)))
seed_build = $(dir $(patsubst %/,%,$(dir $(1))))build.log

UNIT_TESTS ?= $(call suite_tests,unit)
UNIT_RESULTS = $(call test_runs,unit,$(UNIT_TESTS),test)
VERILATOR_RESULTS = $(call test_runs,unit,$(UNIT_TESTS),verilator)

TOP_FRAGMENT ?= dv/top/top.mk
-include $(TOP_FRAGMENT)
include dv/targets/targets.mk

test: test-unit test-model $(if $(wildcard $(TOP_FRAGMENT)),test-top)

# Check the reference models on their own
.PHONY: test-model
test-model: build/model/selftest/result build/model/confusion/result
	@scripts/test_summary.sh "Reference model self-tests" $^

build/model/selftest/result: FORCE
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/selftest.log 600 'python3 dv/model/selftest.py'

# Measure the classifier's confusion matrix on the bit-accurate model
build/model/confusion/result: FORCE
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/confusion.log 600 'cd dv/model && python3 confusion.py'

test-unit: $(UNIT_RESULTS)
	@scripts/test_summary.sh "Unit tests in the simulator" $(UNIT_RESULTS)

test-verilator: $(VERILATOR_RESULTS)
	@scripts/test_summary.sh "Unit tests in Verilator" $(VERILATOR_RESULTS)

# Run one test of a suite in the simulator
run_list = $(TEST_ROOT)/$(call run_part,$(1),1)/$(call run_part,$(1),2)/files.f
run_top = tb_$(call run_part,$(1),2)
run_start = $(call test_start,$(call run_part,$(1),1),$(call run_part,$(1),2))
run_dpi = $(call test_dpi,$(call run_part,$(1),1),$(call run_part,$(1),2))

build/test/%/result: FORCE
	@scripts/run_test.sh $@ $(@D)/simulation.log $(TEST_TIMEOUT) \
	  '$(call SIM_RUN,$(call run_list,$*),$(call run_top,$*),$(call run_part,$*,3),$(call run_start,$*),$(call run_dpi,$*)) $(RUN_ARGS)' \
	  '$(call SIM_COMPILE,$(call run_list,$*),$(call run_top,$*),,,$(call run_dpi,$*))'

# Build one test in Verilator
.SECONDEXPANSION:
.PRECIOUS: build/verilator/%/build.log
build/verilator/%/build.log: FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/simulation
	@echo "build    verilator/$*"
	@$(call VERILATOR_BUILD,$(call run_list,$*),$(call run_top,$*),$(@D),$(call run_dpi,$*)) >$@ 2>&1 || true

# Run one seed of a Verilator build
build/verilator/%/result: $$(call seed_build,$$@)
	@scripts/run_test.sh $@ $(@D)/simulation.log $(TEST_TIMEOUT) \
	  '$(call VERILATOR_RUN,$(<D),$(call run_part,$*,3)) $(RUN_ARGS)' 'test -x $(<D)/simulation || { cat $<; false; }'

# Run every seed of one unit test
unit-%: $$(call test_runs,unit,$$*,test)
	@scripts/test_summary.sh "Unit test $*" $^

# Check the formatting
format-check:
	@test -n "$(FORMAT_FILES)" || { echo "format-check: no SystemVerilog file"; exit 1; }
	@status=0; for file in $(FORMAT_FILES); do $(FORMAT_CHECK) $$file || status=1; done; \
	  test $$status -eq 0 || { echo "format-check: files above do not parse or need formatting"; exit 1; }
	@echo "format-check: $(words $(FORMAT_FILES)) files formatted"

# Show that every listed assertion fires on its planted fault, in both simulators
CLEAN_DIRS += build/assertions

.PHONY: negative
negative:
	@python3 dv/assertions/negative.py

# Run the planted faults of the listed units
mutants:
	@python3 dv/mutants/run.py --units dv/mutants/units.txt

# Synthesize the whole design, or each unit top on its own
SYNTH_DIR = build/syn
SYNTH_SDC ?= syn/jd_demod_top.sdc
SYNTH_UNIT_NAMES ?= agc timing derotator phase_detector frame_sync ingress egress regs snr hold_buffer demapper
SYNTH_UNITS ?= $(basename $(notdir $(wildcard $(patsubst %,rtl/jd_%.sv,$(SYNTH_UNIT_NAMES)))))
synth_list = $(if $(filter $(1),$(TOP)),$(TOP_LIST),$(if $(wildcard $(TOP_LIST)),$(TOP_LIST),$(SYNTH_DIR)/units.f))
synth_outputs = $(foreach t,$(1),$(SYNTH_DIR)/$(t)/synthesis/synth.log $(SYNTH_DIR)/$(t)/multipliers/multipliers.txt)
CLEAN_DIRS += $(SYNTH_DIR)

.PHONY: synth synth-units
synth: $(call synth_outputs,$(TOP)) $(SYNTH_DIR)/context_bits.txt
	@$(SYNTH_REPORT) --whole --per-channel syn/per_channel_flops.tsv $(SYNTH_DIR) $(TOP)

synth-units: $(call synth_outputs,$(SYNTH_UNITS)) $(SYNTH_DIR)/context_bits.txt
	@$(SYNTH_REPORT) $(SYNTH_DIR) $(SYNTH_UNITS)

# List every RTL source but the checkers
$(SYNTH_DIR)/units.f: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(filter-out %_checker.sv,$(wildcard rtl/*.sv)) >$@

$(SYNTH_DIR)/%/synthesis/synth.log: FORCE $(if $(wildcard $(TOP_LIST)),,$(SYNTH_DIR)/units.f)
	@test -f $(call synth_list,$*) || { echo "synth: $(call synth_list,$*) is missing"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "synth: synthesizing $* from $(call synth_list,$*)"
	@$(call SYNTH_RUN,$(call synth_list,$*),$*,$(SYNTH_SDC),$(@D),$(MACRO_MODULES)) >$@ 2>&1 \
	  || { tail -n 20 $@; echo "synth: synthesis of $* fails"; exit 1; }
	@echo "synth: $* synthesized"

$(SYNTH_DIR)/%/multipliers/multipliers.txt: FORCE $(if $(wildcard $(TOP_LIST)),,$(SYNTH_DIR)/units.f)
	@test -f $(call synth_list,$*) || { echo "synth: $(call synth_list,$*) is missing"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@$(call MULTIPLIER_STAT,$(call synth_list,$*),$*,$(@D),$(MACRO_MODULES)) >/dev/null 2>&1 \
	  || { tail -n 20 $(@D)/multipliers.log; echo "synth: Yosys cannot count the multipliers of $*"; exit 1; }
	@echo "synth: multipliers of $* counted"

$(SYNTH_DIR)/context_bits.txt: FORCE
	@mkdir -p $(@D)
	@$(call CONTEXT_BITS_EVAL,rtl/jd_pkg.sv,syn/jd_context_bits.sv,$@) >/dev/null 2>&1 \
	  || { rm -f $@; echo "synth: Yosys cannot evaluate the context bits"; exit 1; }

# Count the flops and macros of every context store instance at 64 channels
CTX_STORAGE_DIR = build/ctx
CLEAN_DIRS += $(CTX_STORAGE_DIR)

.PHONY: ctx-storage
ctx-storage:
	@mkdir -p $(CTX_STORAGE_DIR)
	@python3 scripts/ctx_storage.py --yosys $(YOSYS) --libraries $(ASAP7_LIB_DIR) \
	  --output $(CTX_STORAGE_DIR)/storage.txt

# Lay out the whole design, or each unit top, with the router and prove it, outside CI
PNR_DIR = build/pnr
PNR_UNITS ?= $(TOP)
PNR_JOBS ?= 2
PNR_KEEP_MODULES ?= jd_ingress jd_agc jd_timing jd_derotator jd_frame_sync jd_phase_detector \
  jd_snr jd_hold_buffer jd_demapper jd_egress jd_regs
pnr_keep = $(if $(filter $(1),$(TOP)),$(PNR_KEEP_MODULES))
pnr_synth = $(SYNTH_DIR)/$(1)/layout
pnr_routed = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v
pnr_steps = $(if $(call pnr_keep,$(1)),layout $(call pnr_keep,$(1)) top,whole)
CLEAN_DIRS += $(PNR_DIR)

.PHONY: pnr pnr-results
# Print the layout's progress as it comes, since one layout and its proofs take some 20 minutes
pnr:
	@$(MAKE) JOBS=$(PNR_JOBS) OUTPUT_SYNC=none pnr-results

pnr-results: $(foreach u,$(PNR_UNITS),$(PNR_DIR)/$(u)/result)
	@status=0; scripts/test_summary.sh "Layout and equivalence" $^ || status=1; \
	  python3 pnr/signoff_report.py $(foreach u,$(PNR_UNITS),$(PNR_DIR)/$(u)) || status=1; \
	  exit $$status

# Synthesize a top for layout with its units kept whole, so that each can be proved alone
.PRECIOUS: $(SYNTH_DIR)/%/layout/synth.log
$(SYNTH_DIR)/%/layout/synth.log: FORCE $(if $(wildcard $(TOP_LIST)),,$(SYNTH_DIR)/units.f)
	@test -f $(call synth_list,$*) || { echo "synth: $(call synth_list,$*) is missing"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "synth: synthesizing $* for layout, keeping $(or $(call pnr_keep,$*),no module) whole"
	@$(call SYNTH_KEPT_RUN,$(call synth_list,$*),$*,$(SYNTH_SDC),$(@D),$(MACRO_MODULES),$(call pnr_keep,$*)) >$@ 2>&1 \
	  || { tail -n 20 $@; echo "synth: synthesis of $* fails"; exit 1; }
	@echo "synth: $* synthesized for layout"

# Prove the routed netlist equal to the synthesized one, then each kept module and the rest
# of the top equal to the RTL with the other kept modules as boxes, which together prove the
# routed netlist equal to the RTL
pnr_proofs = mkdir -p $(2)/equivalence && printf "%s\n" $(call pnr_steps,$(1)) >$(2)/equivalence/steps.txt; \
  $(if $(call pnr_keep,$(1)),\
    $(call EQUIVALENCE_NETLIST_RUN,$(1),$(call synth_list,$(1)),$(call pnr_routed,$(1)),$(call pnr_synth,$(1))/stages,$(2)/equivalence/layout,$(MACRO_MODULES),$(call pnr_synth,$(1))/$(1).v); \
    $(foreach m,$(call pnr_keep,$(1)),$(call EQUIVALENCE_BOXED_RUN,$(m),$(call synth_list,$(1)),$(call pnr_synth,$(1))/$(1).v,$(call pnr_synth,$(1))/stages,$(2)/equivalence/$(m),$(MACRO_MODULES),$(filter-out $(m),$(call pnr_keep,$(1))));) \
    $(call EQUIVALENCE_BOXED_RUN,$(1),$(call synth_list,$(1)),$(call pnr_synth,$(1))/$(1).v,$(call pnr_synth,$(1))/stages,$(2)/equivalence/top,$(MACRO_MODULES),$(call pnr_keep,$(1))),\
    $(call EQUIVALENCE_RUN,$(1),$(call synth_list,$(1)),$(call pnr_routed,$(1)),$(call pnr_synth,$(1))/stages,$(2)/equivalence/whole,$(MACRO_MODULES)))

$(PNR_DIR)/%/result: $(SYNTH_DIR)/%/layout/synth.log
	@pnr/run_unit.sh $@ $* $(@D) \
	  '$(call PNR_RUN,pnr/config.mk,$(@D),$*,$(call pnr_synth,$*)/$*.v,$(SYNTH_SDC),$(MACRO_MODULES))' \
	  '$(call pnr_proofs,$*,$(@D))'

# Run the synthesized netlist in the simulator, outside CI
include dv/gate/gate.mk

# Run the release sign-off in one call, outside CI: synthesis, the netlist runs, then layout with
# its proofs and report. The steps run one after another, so that the netlist runs take the
# netlist of this synthesis and the layout keeps its threads, and every step runs even after
# one fails.
SIGNOFF_DIR = build/signoff
SIGNOFF_STEPS ?= synth gate pnr
SIGNOFF_JOBS ?= 2
CLEAN_DIRS += $(SIGNOFF_DIR)

.PHONY: signoff
signoff:
	@rm -rf $(SIGNOFF_DIR) && mkdir -p $(SIGNOFF_DIR)
	@missing=; for tool in $(SIGNOFF_TOOLS); do command -v $$tool >/dev/null || missing="$$missing $$tool"; done; \
	  test -f $(ORFS_HOME)/Makefile || missing="$$missing $(ORFS_HOME)/Makefile"; \
	  test -z "$$missing" || { echo "signoff: missing$$missing"; exit 1; }
	@echo "signoff: removing the netlists, layouts and runs of earlier calls"
	@rm -rf $(SYNTH_DIR) $(PNR_DIR) $(GATE_DIR)
	@start=$$(date +%s); failed=; \
	  for step in $(SIGNOFF_STEPS); do \
	    echo "signoff: make $$step"; \
	    step_start=$$(date +%s); status=0; \
	    $(MAKE) JOBS=$(SIGNOFF_JOBS) $$step || status=$$?; \
	    printf '%s\t%s\t%d\n' "$$step" "$$(test $$status -eq 0 && echo PASS || echo FAIL)" \
	      "$$(($$(date +%s) - step_start))" >>$(SIGNOFF_DIR)/steps.tsv; \
	    test $$status -eq 0 || failed="$$failed $$step"; \
	  done; \
	  printf 'total\t%s\t%d\n' "$$(test -z "$$failed" && echo PASS || echo FAIL)" \
	    "$$(($$(date +%s) - start))" >>$(SIGNOFF_DIR)/steps.tsv; \
	  printf '\nRelease sign-off\n%-8s %-6s %6s\n' Step Result Time; \
	  awk -F'\t' '{ printf "%-8s %-6s %4d s\n", $$1, $$2, $$3 }' $(SIGNOFF_DIR)/steps.tsv; \
	  test -z "$$failed" || { echo "signoff: failed in$$failed"; exit 1; }
	@echo "signoff: synthesis, layout, equivalence and netlist runs pass"

# Measure coverage in Verilator on every unit and top-level test
COVERAGE_DIR = build/coverage
COVERAGE_EXCLUSIONS ?= dv/coverage/exclusions.txt
COVERAGE_KNOWN_MISSED ?= dv/coverage/known_missed_bins.tsv
COVERAGE_IGNORED ?= dv/coverage/ignored_bins.tsv
COVERAGE_TARGET ?= 90
# Allow a coverage run twice the limit of a test run, since top_status_collide took 1,608 s
# with counters on a busy machine, and every case has its own cycle watchdog
COVERAGE_TOP_TIMEOUT ?= 3600
COVERAGE_UNIT_RESULTS = $(call test_runs,unit,$(UNIT_TESTS),coverage)
COVERAGE_TOP_RESULTS = $(if $(wildcard $(TOP_FRAGMENT)),$(foreach c,$(TOP_CASES),$(COVERAGE_DIR)/top/$(c)/result))
COVERAGE_RESULTS = $(COVERAGE_UNIT_RESULTS) $(COVERAGE_TOP_RESULTS)
CLEAN_DIRS += $(COVERAGE_DIR)

.PHONY: coverage
coverage: $(COVERAGE_RESULTS)
	@mkdir -p $(COVERAGE_DIR)
	@scripts/test_summary.sh "Coverage runs in Verilator" $^; echo $$? >$(COVERAGE_DIR)/runs.status
	@echo "coverage: only passing runs are counted"
	@passing=$$(grep -l '^PASS' $^ | sed 's/result$$/coverage.dat/'); \
	  test -n "$$passing" || { echo "coverage: no passing run"; exit 1; }; \
	  $(call COVERAGE_MERGE,$(COVERAGE_DIR)/merged.dat,$$passing) >$(COVERAGE_DIR)/merge.log 2>&1 \
	  || { cat $(COVERAGE_DIR)/merge.log; echo "coverage: the runs cannot be merged"; exit 1; }
	@rm -rf $(COVERAGE_DIR)/annotated
	@$(call COVERAGE_ANNOTATE,$(COVERAGE_DIR)/annotated,$(COVERAGE_DIR)/merged.dat) >$(COVERAGE_DIR)/annotate.log 2>&1 \
	  || { cat $(COVERAGE_DIR)/annotate.log; echo "coverage: the sources cannot be annotated"; exit 1; }
	@python3 scripts/coverage_report.py --list $(TOP_LIST) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --ignored $(COVERAGE_IGNORED) --known-missed $(COVERAGE_KNOWN_MISSED) --testbenches $(TEST_ROOT) \
	  --target $(COVERAGE_TARGET) --report $(COVERAGE_DIR)/report.txt $(COVERAGE_DIR)/merged.dat
	@test "$$(cat $(COVERAGE_DIR)/runs.status)" = 0 \
	  || { echo "coverage: a run fails that is not a known failure"; exit 1; }

.PRECIOUS: $(COVERAGE_DIR)/unit/%/build.log
$(COVERAGE_DIR)/unit/%/build.log: FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/simulation
	@echo "build    coverage/unit/$*"
	@$(call VERILATOR_COVERAGE_BUILD,$(TEST_ROOT)/unit/$*/files.f,tb_$*,$(@D),$(call test_dpi,unit,$*)) >$@ 2>&1 || true

$(COVERAGE_DIR)/unit/%/result: $$(call seed_build,$$@)
	@mkdir -p $(@D) && rm -f $(@D)/coverage.dat
	@scripts/run_test.sh $@ $(@D)/simulation.log $(TEST_TIMEOUT) \
	  '$(call VERILATOR_COVERAGE_RUN,$(<D),$(notdir $*),$(@D)/coverage.dat)' 'test -x $(<D)/simulation || { cat $<; false; }'

# Start the top-level coverage build ahead of the tests and on every core, since it is the longest
# single job of the checks
.PHONY: coverage-build
coverage-build: $(COVERAGE_DIR)/top/build.log
$(COVERAGE_DIR)/top/build.log: VERILATOR_BUILD_JOBS = $(JOBS)

$(COVERAGE_DIR)/top/build.log: FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/simulation
	@echo "build    coverage/top"
	@$(call VERILATOR_COVERAGE_TOP_BUILD,$(TOP_FILES),tb_top,$(@D)) >$@ 2>&1 || true

$(COVERAGE_DIR)/top/top_%/result: $(COVERAGE_DIR)/top/build.log
	@mkdir -p $(@D) && rm -f $(@D)/coverage.dat
	@scripts/run_test.sh $@ $(@D)/simulation.log $(COVERAGE_TOP_TIMEOUT) \
	  '$(call VERILATOR_COVERAGE_RUN,$(COVERAGE_DIR)/top,$(call top_seed,top_$*),$(@D)/coverage.dat) +out=$(@D) $(call top_args,top_$*); $(call top_check_after,top_$*,coverage/top)' \
	  'test -x $(COVERAGE_DIR)/top/simulation || { cat $<; false; }'

# Run every proof under formal
FORMAL_DIR = build/formal
FORMAL_TIMEOUT ?= 1800
formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' $(1))
FORMAL_RUNS ?= $(foreach f,$(sort $(wildcard formal/*/*.sby)),$(foreach t,$(or $(call formal_tasks,$(f)),all),$(basename $(notdir $(f)))/$(t)))
formal_file = $(wildcard formal/*/$(1).sby)
CLEAN_DIRS += $(FORMAL_DIR)

.PHONY: formal
EQUIVALENT_IDS = $(shell awk -F'\t' '!/^\#/ && ++rows > 1 {print $$1}' dv/mutants/equivalent.tsv)
formal: $(foreach r,$(FORMAL_RUNS),$(FORMAL_DIR)/$(r)/result) \
  $(foreach i,$(EQUIVALENT_IDS),$(FORMAL_DIR)/mutants/$(i)/result)
	@test -n "$(FORMAL_RUNS)" || { echo "formal: no proof under formal/"; exit 1; }
	@scripts/test_summary.sh "Formal proofs" $^

# Prove each planted fault that no test can catch equivalent to the design
$(FORMAL_DIR)/mutants/%/result: FORCE
	@scripts/run_test.sh $@ $(@D).log $(FORMAL_TIMEOUT) \
	  'formal/mutants/prove.sh $* $(FORMAL_DIR)/mutants/work && echo TEST PASSED'

$(FORMAL_DIR)/%/result: FORCE
	@scripts/run_test.sh $@ $(@D)/sby.log $(FORMAL_TIMEOUT) \
	  '$(call FORMAL_RUN,$(@D)/work,$(call formal_file,$(patsubst %/,%,$(dir $*))),$(filter-out all,$(notdir $*))) && echo TEST PASSED'

# Name the tools that CI needs
print-tools:
	@echo $(CI_TOOLS)

clean:
	rm -rf $(CLEAN_DIRS)

FORCE:
