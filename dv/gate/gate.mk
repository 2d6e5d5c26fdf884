# Gate-level runs of the synthesized netlist

GATE_DIR = build/gate
GATE_NETLIST ?= $(SYNTH_DIR)/$(TOP)/synthesis/$(TOP).v
GATE_CASES ?= top_backpressure top_mix
GATE_TIMEOUT ?= 10800
GATE_RESULTS = $(GATE_DIR)/reset/result $(foreach c,$(GATE_CASES),$(GATE_DIR)/$(c)/result)
CLEAN_DIRS += $(GATE_DIR)

.PHONY: gate
gate: $(GATE_RESULTS)
	@scripts/test_summary.sh "Gate-level runs of the synthesized netlist" $^

# Synthesize only when no netlist is there
$(GATE_NETLIST):
	@$(MAKE) $(SYNTH_DIR)/$(TOP)/synthesis/synth.log

# Leave reset from x with every control output known
$(GATE_DIR)/reset/result: $(GATE_NETLIST) FORCE
	@mkdir -p $(@D)
	@echo "gate: reset check of $(GATE_NETLIST)"
	@scripts/run_test.sh $@ $(@D)/simulation.log 1800 \
	  '$(call GATE_SIM_RUN,dv/gate/gate_reset.f,$(GATE_NETLIST),tb_gate_reset,1)' \
	  '$(call GATE_SIM_COMPILE,dv/gate/gate_reset.f,$(GATE_NETLIST),tb_gate_reset)'

# Run a top-level case on the netlist and compare it with the model bit for bit
$(GATE_DIR)/top_%/result: $(GATE_NETLIST) FORCE
	@mkdir -p $(@D)
	@echo "gate: top_$* on $(GATE_NETLIST)"
	@scripts/run_test.sh $@ $(@D)/simulation.log $(GATE_TIMEOUT) \
	  '$(call GATE_SIM_RUN,dv/gate/gate_top.f,$(GATE_NETLIST),tb_top,$(call top_seed,top_$*)) +out=$(@D) $(call top_args,top_$*); $(call top_check_after,top_$*,gate)' \
	  '$(call GATE_SIM_COMPILE,dv/gate/gate_top.f,$(GATE_NETLIST),tb_top)'
