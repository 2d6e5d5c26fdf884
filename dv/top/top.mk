# Top-level tests

TOP_FILES ?= dv/top/top_files.f
TOP_CASE_DIR ?= dv/tests/cases
TOP_CASES_ALL = $(sort $(basename $(notdir $(wildcard $(TOP_CASE_DIR)/top_*.args))))

# Start the longest cases first, so that they do not finish last
TOP_SLOW_CASES ?= top_status_collide top_slip_together top_cut_together top_commit_lose top_blind_cycle
TOP_CASES ?= $(filter $(TOP_SLOW_CASES),$(TOP_CASES_ALL)) $(filter-out $(TOP_SLOW_CASES),$(TOP_CASES_ALL))
TOP_MODEL ?= python3 dv/model/run_model.py
TOP_COMPARE ?= python3 dv/model/compare.py
# Allow the longest case (top_status_collide, 509 to 870 s in the simulator) twice the
# unit limit, since every case has its own cycle watchdog
TOP_TIMEOUT ?= 1800

TOP_RESULTS = build/plant/result $(foreach c,$(TOP_CASES),build/top/$(c)/result) build/top/isolation/result
TOP_VERILATOR_RESULTS = $(foreach c,$(TOP_CASES),build/top-verilator/$(c)/result) build/top-verilator/isolation/result
TOP_RESULTS += build/top/blind_isolation/result
TOP_VERILATOR_RESULTS += build/top-verilator/blind_isolation/result
TOP_RESULTS += build/top/iq_isolation/result
TOP_VERILATOR_RESULTS += build/top-verilator/iq_isolation/result

# Further seeds of the isolation pair, each pair compared like the first
TOP_ISOLATION_SEEDS ?= $(patsubst top_isolation_alone_%,%,$(filter top_isolation_alone_%,$(TOP_CASES)))
TOP_RESULTS += $(foreach s,$(TOP_ISOLATION_SEEDS),build/top/isolation_$(s)/result)
TOP_VERILATOR_RESULTS += $(foreach s,$(TOP_ISOLATION_SEEDS),build/top-verilator/isolation_$(s)/result)

# Plusargs and seed of a case
top_args = $(call read_list,$(TOP_CASE_DIR)/$(1).args)
top_seed = $(or $(patsubst +seed=%,%,$(filter +seed=%,$(call top_args,$(1)))),1)

# Cases whose restarted channels are also run through a new channel model
TOP_FRESH_CASES ?= top_restart_load top_restart_drain top_restart_quiet top_restart_first_pass top_reset_first_pass
TOP_FRESH = python3 dv/top/check_fresh.py

# Run the model and compare bit for bit
top_check = $(TOP_MODEL) build/$(2)/$(1) && $(TOP_COMPARE) build/$(2)/$(1)$(if $(filter $(1),$(TOP_FRESH_CASES)), && $(TOP_FRESH) build/$(2)/$(1))

# The same after a simulation, which keeps its own exit status and fails the test on any error
top_check_after = status=$$?; $(call top_check,$(1),$(2)) && exit $$status; exit 1

.PHONY: test-top test-top-verilator test-plant

test-top: $(TOP_RESULTS)
	@scripts/test_summary.sh "Top-level tests in the simulator" $^

build/top/top_%/result: FORCE
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/simulation.log $(TOP_TIMEOUT) \
	  '$(call SIM_RUN,$(TOP_FILES),tb_top,$(call top_seed,top_$*),u_dut) +out=$(@D) $(call top_args,top_$*) $(RUN_ARGS); $(call top_check_after,top_$*,top)' \
	  '$(call SIM_COMPILE,$(TOP_FILES),tb_top)'

# Compare the isolated channel of the two isolation runs
build/top/isolation/result: build/top/top_isolation_alone/result build/top/top_isolation_shared/result
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/compare.log 60 \
	  'python3 dv/top/compare_channel.py 9 build/top/top_isolation_alone build/top/top_isolation_shared'

build/top-verilator/isolation/result: build/top-verilator/top_isolation_alone/result build/top-verilator/top_isolation_shared/result
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/compare.log 60 \
	  'python3 dv/top/compare_channel.py 9 build/top-verilator/top_isolation_alone build/top-verilator/top_isolation_shared'

build/top/isolation_%/result: build/top/top_isolation_alone_%/result build/top/top_isolation_shared_%/result
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/compare.log 60 \
	  'python3 dv/top/compare_channel.py 9 build/top/top_isolation_alone_$* build/top/top_isolation_shared_$*'

build/top-verilator/isolation_%/result: build/top-verilator/top_isolation_alone_%/result build/top-verilator/top_isolation_shared_%/result
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/compare.log 60 \
	  'python3 dv/top/compare_channel.py 9 build/top-verilator/top_isolation_alone_$* build/top-verilator/top_isolation_shared_$*'

# Compare the blind channel of the two blind isolation runs
build/top/blind_isolation/result: build/top/top_blind_isolation_alone/result build/top/top_blind_isolation_shared/result
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/compare.log 60 \
	  'python3 dv/top/compare_channel.py 9 build/top/top_blind_isolation_alone build/top/top_blind_isolation_shared'

build/top-verilator/blind_isolation/result: build/top-verilator/top_blind_isolation_alone/result build/top-verilator/top_blind_isolation_shared/result
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/compare.log 60 \
	  'python3 dv/top/compare_channel.py 9 build/top-verilator/top_blind_isolation_alone build/top-verilator/top_blind_isolation_shared'

# Compare the adapting channel of the two corrector isolation runs, its registers included
build/top/iq_isolation/result: build/top/top_iq_isolation_alone/result build/top/top_iq_isolation_shared/result
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/compare.log 60 \
	  'python3 dv/top/compare_channel.py --registers 9 build/top/top_iq_isolation_alone build/top/top_iq_isolation_shared'

build/top-verilator/iq_isolation/result: build/top-verilator/top_iq_isolation_alone/result build/top-verilator/top_iq_isolation_shared/result
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/compare.log 60 \
	  'python3 dv/top/compare_channel.py --registers 9 build/top-verilator/top_iq_isolation_alone build/top-verilator/top_iq_isolation_shared'

test-top-verilator: $(TOP_VERILATOR_RESULTS)
	@scripts/test_summary.sh "Top-level tests in Verilator" $^

build/top-verilator/build.log: FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/simulation
	@echo "build    top-verilator"
	@$(call VERILATOR_TOP_BUILD,$(TOP_FILES),tb_top,$(@D)) >$@ 2>&1 || true

build/top-verilator/top_%/result: build/top-verilator/build.log
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/simulation.log $(TOP_TIMEOUT) \
	  '$(call VERILATOR_RUN,build/top-verilator,$(call top_seed,top_$*)) +out=$(@D) $(call top_args,top_$*) $(RUN_ARGS); $(call top_check_after,top_$*,top-verilator)' \
	  'test -x build/top-verilator/simulation'

# Plant self-test, no design needed
test-plant: build/plant/result
	@scripts/test_summary.sh "Plant self-test" $^

build/plant/result: FORCE
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/simulation.log $(TOP_TIMEOUT) \
	  '$(call SIM_RUN,dv/top/plant_files.f,tb_plant,1,) +out=$(@D) +pilot_file=$(TOP_CASE_DIR)/pilot_sequence.hex +cycles=60000 && python3 dv/top/check_plant.py $(@D) $(TOP_CASE_DIR)/pilot_sequence.hex'

# Lock time of turning hierarchical loops over many seeds, outside CI. Each run is the turning
# case on its own seed, polled for 30 frames, and the script gathers the channels' summaries.
HANDOFF_SWEEP_SEEDS ?= $(shell seq 201 216)
HANDOFF_SWEEP_CASE ?= top_handoff_turning
handoff_sweep_args = $(filter-out +seed=% +cycles=%,$(call top_args,$(HANDOFF_SWEEP_CASE))) +seed=$(1) +poll_frames=30 +cycles=1750000

.PHONY: handoff-sweep
handoff-sweep: $(foreach s,$(HANDOFF_SWEEP_SEEDS),build/sweep/handoff_$(s)/result)
	@python3 dv/top/handoff_sweep.py $(foreach s,$(HANDOFF_SWEEP_SEEDS),build/sweep/handoff_$(s))

build/sweep/handoff_%/result: FORCE
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/simulation.log $(TOP_TIMEOUT) \
	  '$(call SIM_RUN,$(TOP_FILES),tb_top,$*,u_dut) +out=$(@D) $(call handoff_sweep_args,$*); $(call top_check_after,handoff_$*,sweep)' \
	  '$(call SIM_COMPILE,$(TOP_FILES),tb_top)'

# Decisions and phase lock of QPSK and 8PSK at high power targets, outside CI. Each run is the
# high-target case on its own seed with every channel at one target of the list, and the script
# gathers the channels' summaries per mode and target.
TARGET_SWEEP_TARGETS ?= 0 64 88 104 127
TARGET_SWEEP_SEEDS ?= 301 302 303
TARGET_SWEEP_CASE ?= top_handoff_high_target
target_sweep_runs = $(foreach t,$(TARGET_SWEEP_TARGETS),$(foreach s,$(TARGET_SWEEP_SEEDS),build/sweep/target_$(t)_$(s)))
target_sweep_args = $(filter-out +seed=% +gain_targets=%,$(call top_args,$(TARGET_SWEEP_CASE))) +seed=$(2) +gain_targets=$(1)
target_sweep_target = $(word 1,$(subst _, ,$(1)))
target_sweep_seed = $(word 2,$(subst _, ,$(1)))

.PHONY: target-sweep
target-sweep: $(addsuffix /result,$(target_sweep_runs))
	@python3 dv/top/target_sweep.py $(target_sweep_runs)

build/sweep/target_%/result: FORCE
	@mkdir -p $(@D)
	@scripts/run_test.sh $@ $(@D)/simulation.log $(TOP_TIMEOUT) \
	  '$(call SIM_RUN,$(TOP_FILES),tb_top,$(call target_sweep_seed,$*),u_dut) +out=$(@D) $(call target_sweep_args,$(call target_sweep_target,$*),$(call target_sweep_seed,$*)); $(call top_check_after,target_$*,sweep)' \
	  '$(call SIM_COMPILE,$(TOP_FILES),tb_top)'
