# SYNTHESIS
# The last shipped build is synthesized, which is the full one once it exists.
# SYNTH_BLACKBOXES names modules to keep as empty instances, for a partial run.
SYNTH_DIR = $(BUILD)/synth
SYNTH_LIST ?= $(lastword $(BUILDS))
SYNTH_PARAMS ?= $(PARAMS_$(basename $(notdir $(SYNTH_LIST))))
SYNTH_BLACKBOXES ?=
SYNTH_SDC = syn/bat_olt.sdc

.PHONY: synth-eq synth-sim

synth: builds
	SYNTH_THREADS=$(JOBS) tools/synth.sh $(SYNTH_DIR) $(TOP) $(SYNTH_LIST) $(SYNTH_SDC) \
	  "$(SYNTH_PARAMS)" "$(SYNTH_BLACKBOXES)"

# Proves the netlist of the last make synth equal to its RTL.
synth-eq: builds
	SYNTH_THREADS=$(JOBS) tools/synth_eq.sh $(SYNTH_DIR) $(TOP) $(SYNTH_LIST) \
	  "$(SYNTH_PARAMS)" "$(SYNTH_BLACKBOXES)"

# Runs tests of the list on the netlist of the last make synth, with the
# kit's cell models and no timing: a top-level test, and the reset check from
# unknown state. The target fails if any of them fails.
SYNTH_SIM_TEST ?= full_ds_bcast full_reset_x
SYNTH_SIM_EXTRA ?=

synth-sim: venv
	tools/synth_sim.sh $(SYNTH_DIR) $(TOP) $(SYNTH_LIST) "$(SYNTH_SIM_TEST)" $(PYTHON) \
	  "$(SYNTH_SIM_EXTRA)"
