# SIMULATION
export SIM = $(CURDIR)/tools/sim.sh

# ELABORATION
# The SRAM macros stay black boxes. Their PDK models are read as trusted files
# so that the ports of every instance are checked.
PDK_ROOT ?= /opt/pdk
SRAM_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_MODELS = $(sort $(wildcard $(SRAM_VERILOG)/RM_IHPSG13_*.v))
SRAM_MACROS = $(foreach model,$(SRAM_MODELS),$(if $(findstring _core_behavioral,$(model)),,$(basename $(notdir $(model)))))
ELAB_FLAGS = --rules chip --no-latches $(addprefix --ours ,$(SRAM_MODELS)) $(addprefix --blackbox ,$(SRAM_MACROS))

define elab_build
	@echo "elab: $(1)"
	@gatesyn lint --top $(TOP) $(ELAB_FLAGS) $(call params,$(1)) -f $(1)

endef

elab: builds
	@test -n "$(SRAM_MACROS)" || { echo "elab: no SRAM models in $(SRAM_VERILOG)"; exit 1; }
	$(foreach list,$(BUILDS),$(call elab_build,$(list)))

# SYNTHESIS AND LAYOUT
include tools/synth.mk

pnr:
	@echo "make $@: not provided yet"
	@exit 1
