# UNIT
# PNR_UNIT selects the unit, PNR_NETLIST is its synthesized netlist and
# PNR_MACROS lists the SRAM macros that the netlist instantiates.
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(SYN_DIR)/bat_olt.sdc

# CORNERS
export CORNERS = slow fast

# SRAM MACROS
SRAM_REF = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(SRAM_REF)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(PNR_MACROS),$(SRAM_REF)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(PNR_MACROS),$(SRAM_REF)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(PNR_MACROS),$(SRAM_REF)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(PNR_MACROS),$(SRAM_REF)/lib/$(macro)_fast_1p32V_m55C.lib)

# FLOORPLAN
# The platform's macro halo of 40 um leaves wide empty channels between the
# SRAMs, which are up to 700 um long. 10 um gives room enough for their pins
# and their power grid.
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 10 10
export PDN_TCL = $(SYN_DIR)/pdn.tcl

# TIMING REPAIR
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05
