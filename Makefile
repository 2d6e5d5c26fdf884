# Jayapura-DEMOD checks

include tools/flow.mk

JOBS ?= $(shell nproc)
MAKEFLAGS += --jobs=$(JOBS) --output-sync=target --no-print-directory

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

test: test-unit $(if $(wildcard $(TOP_FRAGMENT)),test-top)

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
	  '$(call SIM_RUN,$(call run_list,$*),$(call run_top,$*),$(call run_part,$*,3),$(call run_start,$*),$(call run_dpi,$*))' \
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
	  '$(call VERILATOR_RUN,$(<D),$(call run_part,$*,3))' 'test -x $(<D)/simulation || { cat $<; false; }'

# Run every seed of one unit test
unit-%: $$(call test_runs,unit,$$*,test)
	@scripts/test_summary.sh "Unit test $*" $^

# Check the formatting
format-check:
	@test -n "$(FORMAT_FILES)" || { echo "format-check: no SystemVerilog file"; exit 1; }
	@status=0; for file in $(FORMAT_FILES); do $(FORMAT_CHECK) $$file || status=1; done; \
	  test $$status -eq 0 || { echo "format-check: files above need formatting"; exit 1; }
	@echo "format-check: $(words $(FORMAT_FILES)) files formatted"

# Run the planted faults of the listed units
mutants:
	@python3 dv/mutants/run.py --units dv/mutants/units.txt

# Name the tools that CI needs
print-tools:
	@echo $(CI_TOOLS)

clean:
	rm -rf $(CLEAN_DIRS)

FORCE:
