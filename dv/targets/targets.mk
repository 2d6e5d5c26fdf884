# Accuracy targets (b) and (c), and those of the I/Q imbalance corrector

TARGETS_DIR ?= build/targets
TARGETS_SCRIPT ?= python3 dv/targets/loop_targets.py
TARGETS_TIMEOUT ?= 600
IQ_TARGETS_SCRIPT ?= python3 dv/targets/iq_targets.py
TARGETS_SEEDS = $(or $(shell sed -e 's/\#.*//' dv/unit/targets/seeds 2>/dev/null),1)
TARGETS_SEED = $(firstword $(TARGETS_SEEDS))
TARGETS_RUN = build/test/unit/targets/$(TARGETS_SEED)
CLEAN_DIRS += $(TARGETS_DIR)

.PHONY: test-targets
test: test-targets

test-targets: $(TARGETS_DIR)/result $(TARGETS_DIR)/damping/result $(TARGETS_DIR)/iq/result
	@scripts/test_summary.sh "Accuracy targets" $^

# Write the received symbols before any run of the loop testbench
$(TARGETS_DIR)/stimulus.txt: dv/targets/loop_targets.py dv/model/float_model.py
	@mkdir -p $(@D)
	@echo "targets: generating the received symbols"
	@$(TARGETS_SCRIPT) generate --folder $(@D) >$(@D)/generate.log 2>&1 \
	  || { rm -f $@; cat $(@D)/generate.log; echo "targets: the stimulus cannot be written"; exit 1; }

# Read the stimulus in every flow that runs the testbench
$(foreach s,$(TARGETS_SEEDS),$(foreach f,test verilator coverage,build/$(f)/unit/targets/$(s)/result)): \
  $(TARGETS_DIR)/stimulus.txt

# Simulate the loop, keeping the rotated symbols in the run folder
$(TARGETS_RUN)/result: $(TARGETS_DIR)/stimulus.txt FORCE
	@scripts/run_test.sh $@ $(@D)/simulation.log $(TEST_TIMEOUT) \
	  '$(call SIM_RUN,dv/unit/targets/files.f,tb_targets,$(TARGETS_SEED),$(call test_start,unit,targets)) +response=$(@D)/response.txt' \
	  '$(call SIM_COMPILE,dv/unit/targets/files.f,tb_targets)'

# Run the floating-point loop beside the simulation
$(TARGETS_DIR)/model.npz: $(TARGETS_DIR)/stimulus.txt
	@echo "targets: running the floating-point loop"
	@$(TARGETS_SCRIPT) model --folder $(@D) >$(@D)/model.log 2>&1 \
	  || { rm -f $@; cat $(@D)/model.log; echo "targets: the floating-point loop fails"; exit 1; }

# Judge the figures once the design has run
$(TARGETS_DIR)/result: $(TARGETS_RUN)/result $(TARGETS_DIR)/model.npz FORCE
	@scripts/run_test.sh $@ $(@D)/check.log $(TARGETS_TIMEOUT) \
	  'grep -q "^PASS" $(TARGETS_RUN)/result || { echo "targets: the loop testbench did not pass"; exit 1; }; \
	  $(TARGETS_SCRIPT) check --folder $(@D) --response $(TARGETS_RUN)/response.txt'
	@grep -q '^PASS' $@ && cat $(@D)/check.log || true

# Judge target (c) once more with the gains of the standard damping
$(TARGETS_DIR)/damping/result: $(TARGETS_RUN)/result $(TARGETS_DIR)/model.npz FORCE
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/check.log $(TARGETS_TIMEOUT) \
	  'grep -q "^PASS" $(TARGETS_RUN)/result || { echo "targets: the loop testbench did not pass"; exit 1; }; \
	  $(TARGETS_SCRIPT) check --part damping --folder $(TARGETS_DIR) --response $(TARGETS_RUN)/response.txt'
	@grep -q '^PASS' $@ && cat $(@D)/check.log || true

# Judge the corrector on the floating-point model alone
$(TARGETS_DIR)/iq/result: FORCE
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/check.log $(TARGETS_TIMEOUT) '$(IQ_TARGETS_SCRIPT) check'
	@grep -q '^PASS' $@ && cat $(@D)/check.log || true
