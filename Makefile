include tools/flow.mk

BUILD = build
PYTHON = $(CURDIR)/$(BUILD)/venv/bin/python3
JOBS ?= $(shell nproc)

# SHIPPED BUILDS
# The full build is linted and elaborated once its file list exists. Each build
# sets the top's parameters from PARAMS_<file list name>.
TOP = bat_olt
BUILDS = rtl/bat_olt_min.f rtl/bat_olt_dba.f rtl/bat_olt.f
PARAMS_bat_olt_min = DBA_EN=0 STATS_EN=0 US1G_EN=0
PARAMS_bat_olt_dba = DBA_EN=1 STATS_EN=0 US1G_EN=1
PARAMS_bat_olt = DBA_EN=1 STATS_EN=1 US1G_EN=1
params = $(addprefix -G,$(PARAMS_$(basename $(notdir $(1)))))

.PHONY: builds lint format elab test test-more test-verilator coverage mutants model formal synth pnr venv

builds:
	@test -f rtl/bat_olt_min.f || { echo "rtl/bat_olt_min.f is missing"; exit 1; }
	@echo "builds: $(strip $(BUILDS)) ($(if $(wildcard rtl/bat_olt.f),full build found,rtl/bat_olt.f not present yet, full build skipped))"

# LINT
define lint_build
	verilator --lint-only -Wall rtl/lint.vlt -f $(1) --top-module $(TOP) $(call params,$(1))
	slang --quiet -Wextra -Werror -f $(1) --top $(TOP) $(call params,$(1))

endef

# Every testbench of the test list is also read by Verilator, as the coverage
# build reads it, so that make coverage keeps building
lint: builds venv
	$(foreach list,$(BUILDS),$(call lint_build,$(list)))
	verible-verilog-format --verify --inplace rtl/*.sv
	$(PYTHON) dv/tests/run.py --lint --build $(BUILD) --jobs $(JOBS)

format:
	verible-verilog-format --inplace rtl/*.sv

# TESTS
test: venv
	$(PYTHON) dv/tests/run.py --build $(BUILD) --jobs $(JOBS)

test-more: venv
	$(PYTHON) dv/tests/run.py --build $(BUILD) --jobs $(JOBS) --more

test-verilator: venv
	$(PYTHON) dv/tests/run.py --build $(BUILD) --jobs $(JOBS) --verilator

coverage: venv
	$(PYTHON) dv/tests/run.py --build $(BUILD) --jobs $(JOBS) --coverage

mutants: venv
	BUILD=$(BUILD) JOBS=$(JOBS) PYTHON=$(PYTHON) dv/mutants/run.sh $(MUTANTS)

model:
	$(MAKE) -C model

# Every task of every proof in formal/ must end in PASS. A failed, undecided,
# timed-out or crashed task fails the target, and so does a proof that lists no
# task or a prover that does not run. The proofs run side by side under a
# make of their own, whose job slots every sby shares, so no more than JOBS
# tasks run at once.
PROOFS = $(basename $(notdir $(wildcard formal/*.sby)))

formal:
	@test -n "$(PROOFS)" || { echo "formal: no proofs in formal/"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@rm -f $(PROOFS:%=$(BUILD)/formal/%.result)
	@$(MAKE) --no-print-directory -j$(JOBS) $(PROOFS:%=formal-%)
	@failed=; for name in $(PROOFS); do \
	  result=$(BUILD)/formal/$$name.result; \
	  test -s $$result || { echo "formal: $$name left no result"; failed="$$failed $$name"; continue; }; \
	  cat $$result; \
	  failed="$$failed $$(awk '$$4 != "PASS" { printf " %s_%s", $$2, $$3 }' $$result)"; \
	done; \
	failed=$$(echo $$failed); \
	test -z "$$failed" || { echo "formal: not proved: $$failed"; exit 1; }

# One line a task: formal, proof, task, then the status that sby wrote
formal-%:
	+@tasks=$$(sby --dumptasks formal/$*.sby 2>/dev/null); \
	code=0; sby -f --prefix $(BUILD)/formal/$* formal/$*.sby > $(BUILD)/formal/$*.log 2>&1 || code=$$?; \
	test -n "$$tasks" || tasks=none; \
	{ for task in $$tasks; do \
	    status=$$(cat $(BUILD)/formal/$*_$$task/status 2>/dev/null); \
	    echo "formal: $* $$task $${status:-no status}"; \
	  done; \
	  test $$code = 0 || echo "formal: $* sby exit $$code"; \
	} > $(BUILD)/formal/$*.result

venv: $(BUILD)/venv/.installed

$(BUILD)/venv/.installed: dv/scripts/requirements.txt
	rm -rf $(BUILD)/venv
	python3 -m venv $(BUILD)/venv
	PIP_CACHE_DIR=$(CURDIR)/$(BUILD)/pip-cache $(BUILD)/venv/bin/pip install --quiet --disable-pip-version-check -r $<
	touch $@
