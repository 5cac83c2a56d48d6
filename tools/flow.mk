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

# LAYOUT
# Each unit of the full build is synthesized and laid out alone from
# syn/config.mk, one after the other. PNR_UNITS picks some of them, and a
# unit's parameters follow its name in PNR_PARAMS as UNIT:NAME=VALUE.
PNR_LIST = rtl/bat_olt.f
PNR_ALL_UNITS = bat_time bat_ds_mac bat_ds_pcs bat_us_sync bat_us_fec bat_us_mac bat_us1g_pcs \
  bat_us1g_fec bat_us1g_mac bat_disc bat_dba bat_grant bat_stats bat_regs
PNR_UNITS ?= $(PNR_ALL_UNITS)
PNR_PARAMS = bat_regs:STATS_EN=1,US1G_EN=1 bat_stats:US1G_EN=1
PNR_CORES ?= 4

pnr: builds
	PNR_CORES=$(PNR_CORES) tools/pnr.sh $(BUILD)/pnr $(PNR_LIST) "$(PNR_UNITS)" "$(PNR_PARAMS)"

.PHONY: pnr-block

# Times the whole block at both corners from the layouts of the last make pnr,
# with the top's glue from synthesis and every unit's parasitics.
pnr-block: builds
	PNR_CORES=$(PNR_CORES) tools/pnr_block.sh $(BUILD)/pnr_block $(BUILD)/pnr $(PNR_LIST) \
	  "$(PNR_ALL_UNITS)" "$(PNR_PARAMS)"
