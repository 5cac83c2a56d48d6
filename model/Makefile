# Murphi models of the MPCP registration protocol and the bat_disc LLID
# pipeline. Each run must report no error. Each variant changes the constants
# that the design fixes and must report an error, which shows that the
# properties can fail.

BUILD ?= ../build/model
TIMEOUT ?= 300
RUMUR ?= rumur
CC ?= gcc
CFLAGS = -O2 -mcx16

# name, model, constant overrides
RUNS = \
  mpcp_reg:mpcp_reg: \
  mpcp_reg_horizon:mpcp_reg:HORIZON=3,ONU_TIMEOUT=2,QUARANTINE=3,RESET_HOLD=2 \
  mpcp_reg_no_reset:mpcp_reg:OLT_RESET=false,HOST_DEREG=false \
  llid_pipe:llid_pipe:

VARIANTS = \
  short_quarantine_timeout:mpcp_reg:QUARANTINE=2 \
  short_quarantine_horizon:mpcp_reg:HORIZON=3,ONU_TIMEOUT=2,QUARANTINE=2,RESET_HOLD=2 \
  short_reset_hold:mpcp_reg:RESET_HOLD=2 \
  no_gate_filter:mpcp_reg:GATE_FILTER=false \
  early_ack_grant:mpcp_reg:ACK_EARLY=true \
  sweep_read_slot0:llid_pipe:SWEEP_READ_SLOT=0 \
  release_before_build:llid_pipe:BUILD_GUARD=false

.PHONY: all runs variants clean

all: runs variants

# $(1) name, $(2) model, $(3) overrides, $(4) expected outcome (pass or fail)
define check
	@mkdir -p $(BUILD)
	sed -e '' $(foreach kv,$(subst $(comma), ,$(3)),-e 's/^\( *$(word 1,$(subst =, ,$(kv))) *: *\)[^;]*;/\1$(word 2,$(subst =, ,$(kv)));/') \
	  $(2).m > $(BUILD)/$(1).m
	$(RUMUR) --quiet --value-type int16_t --deadlock-detection stuck \
	  --output $(BUILD)/$(1).c $(BUILD)/$(1).m
	$(CC) $(CFLAGS) -o $(BUILD)/$(1) $(BUILD)/$(1).c -lpthread
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $(BUILD)/$(1) > $(BUILD)/$(1).log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(grep -h 'states, ' $(BUILD)/$(1).log | tail -1 | sed 's/^[[:space:]]*//'); \
	if [ $$rc -eq 124 ]; then echo "$(1): timed out after $(TIMEOUT) s"; exit 1; fi; \
	if grep -q 'No error found' $(BUILD)/$(1).log; then found=pass; else found=fail; fi; \
	echo "$(1): $$found in $$secs s, $$states"; \
	if [ $$found = fail ]; then grep -h -A2 'error trace for' $(BUILD)/$(1).log | sed -n 3p; fi; \
	[ $$found = $(4) ] || { echo "$(1): expected $(4)"; exit 1; }

endef

comma = ,
field = $(word $(2),$(subst :, ,$(1)))

runs:
	$(foreach r,$(RUNS),$(call check,$(call field,$(r),1),$(call field,$(r),2),$(call field,$(r),3),pass))

variants:
	$(foreach r,$(VARIANTS),$(call check,$(call field,$(r),1),$(call field,$(r),2),$(call field,$(r),3),fail))

clean:
	rm -rf $(BUILD)
