# Commands of the simulator, the linters and the elaboration check

PYTHON ?= python3
POPPY ?= poppy
VERILATOR ?= verilator
SLANG ?= slang
GATESYN ?= gatesyn

BUILD ?= build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
TEST_TIMEOUT ?= 1800

# Sources. Each check reads the packages and its own unit, and finds the modules below it by
# file name, so a fault in one unit does not fail the checks of the others.
RTL_SOURCES := $(sort $(wildcard rtl/*.sv rtl/common/*.sv))
RTL_PACKAGES := $(filter rtl/lbs_pkg.sv,$(RTL_SOURCES)) \
  $(filter-out rtl/lbs_pkg.sv,$(filter %_pkg.sv,$(RTL_SOURCES)))
RTL_SEARCH := -y rtl -y rtl/common +libext+.sv
RTL_UNITS := $(basename $(notdir $(filter-out %_pkg.sv,$(RTL_SOURCES))))
CFG_UNITS := $(basename $(notdir $(shell grep -lE 'lbs_cfg_t[[:space:]]+CFG\b' $(RTL_SOURCES) /dev/null)))
unit_file = $(filter %/$(1).sv,$(RTL_SOURCES))

# The macro models stand in for the PDK's RAMs. Elaboration keeps them as black boxes.
MACRO_MODELS := $(sort $(wildcard dv/models/fake*.sv))
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))

# Every unit is checked on its own, in the shipped configurations where it has one
LINT_CONFIGS := DEFAULT MIN
unit_configs = $(if $(filter $(1),$(CFG_UNITS)),$(LINT_CONFIGS),DEFAULT)
unit_checks = $(foreach unit,$(RTL_UNITS),$(foreach cfg,$(call unit_configs,$(unit)),$(1).$(unit).$(cfg)))

LINT_CHECKS := $(call unit_checks,verilator) $(call unit_checks,resets) $(call unit_checks,slang)
ELAB_CHECKS := $(call unit_checks,elab)

split_unit = $(word 1,$(subst ., ,$(1)))
split_cfg = $(word 2,$(subst ., ,$(1)))
cfg_param = lbs_pkg::LBS_CFG_$(call split_cfg,$(1))
has_cfg = $(filter $(call split_unit,$(1)),$(CFG_UNITS))

# Run a check into its log, keep the log quiet on success and print it on failure
define run_check
	@mkdir -p $(BUILD)/$(3)
	@if $(2) > $(BUILD)/$(3)/$(1).log 2>&1; then \
	  echo "PASS  $(1)"; \
	else \
	  echo "FAIL  $(1)  ($(BUILD)/$(3)/$(1).log)"; sed 's/^/      /' $(BUILD)/$(3)/$(1).log | head -40; exit 1; \
	fi
endef

VERILATOR_LINT = $(VERILATOR) --lint-only -Wall --quiet-exit lint/waivers.vlt lint/assertions.vlt \
  $(RTL_PACKAGES) $(RTL_SEARCH)
# Reset use in the design as synthesis reads it, without the assertions and with the RAM macros,
# every other warning being left to the pass above
VERILATOR_RESETS = $(VERILATOR) --lint-only -DSYNTHESIS -Wno-lint -Wno-style -Wwarn-SYNCASYNCNET \
  --quiet-exit $(RTL_PACKAGES) $(RTL_SEARCH) -y dv/models
SLANG_LINT = $(SLANG) --quiet -Werror $(RTL_PACKAGES) $(RTL_SEARCH)
GATESYN_ELAB = $(GATESYN) lint --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) \
  $(addprefix --blackbox ,$(MACRO_NAMES)) $(RTL_PACKAGES) $(RTL_SEARCH)

# Verilator takes no struct on its command line, so a non-default configuration is linted
# through a wrapper that sets CFG and leaves the unit's ports open (hence the waiver).
write_wrapper = printf '%s\n' \
  'module lint_wrapper;' \
  '  /* verilator lint_off PINMISSING */' \
  '  $(call split_unit,$(1)) \#(.CFG($(call cfg_param,$(1)))) unit ();' \
  '  /* verilator lint_on PINMISSING */' \
  'endmodule' > $(2)

.PHONY: lint-all elab-all sim-test sim-one force
force:

lint-all: $(LINT_CHECKS)
	@test -n "$(RTL_UNITS)" || { echo "FAIL  lint: no RTL units found"; exit 1; }

elab-all: $(ELAB_CHECKS)
	@test -n "$(RTL_UNITS)" || { echo "FAIL  elab: no RTL units found"; exit 1; }

verilator.%: force
	@mkdir -p $(BUILD)/lint
	@mkdir -p $(BUILD)/lint/$*
	$(if $(filter DEFAULT,$(call split_cfg,$*)),,@$(call write_wrapper,$*,$(BUILD)/lint/$*/lint_wrapper.sv))
	$(call run_check,verilator.$*,$(VERILATOR_LINT) $(call unit_file,$(call split_unit,$*)) $(if $(filter DEFAULT,$(call split_cfg,$*)),--top-module $(call split_unit,$*),$(BUILD)/lint/$*/lint_wrapper.sv --top-module lint_wrapper),lint)

resets.%: force
	@mkdir -p $(BUILD)/lint/resets.$*
	$(if $(filter DEFAULT,$(call split_cfg,$*)),,@$(call write_wrapper,$*,$(BUILD)/lint/resets.$*/lint_wrapper.sv))
	$(call run_check,resets.$*,$(VERILATOR_RESETS) $(call unit_file,$(call split_unit,$*)) $(if $(filter DEFAULT,$(call split_cfg,$*)),--top-module $(call split_unit,$*),$(BUILD)/lint/resets.$*/lint_wrapper.sv --top-module lint_wrapper),lint)

slang.%: force
	$(call run_check,slang.$*,$(SLANG_LINT) $(call unit_file,$(call split_unit,$*)) --top $(call split_unit,$*) $(if $(call has_cfg,$*),-G 'CFG=$(call cfg_param,$*)'),lint)

elab.%: force
	$(call run_check,elab.$*,$(GATESYN_ELAB) $(call unit_file,$(call split_unit,$*)) --top $(call split_unit,$*) $(if $(call has_cfg,$*),-G 'CFG=$(call cfg_param,$*)'),elab)

# Test runner; T selects tests by a regular expression on their names
RUN_TESTS = $(PYTHON) tools/run_tests.py --simulator $(POPPY) -j $(JOBS) --timeout $(TEST_TIMEOUT)

# NIGHTLY=1 adds the tests of the dv/**/*.nightly lists, which CI leaves out
sim-test:
	$(RUN_TESTS) $(if $(T),-k '$(T)') $(if $(NIGHTLY),--nightly)

# One test by its exact name, with its log printed on failure
sim-one:
	@test -n "$(T)" || { echo "sim: give the test name, e.g. make sim T=fifo_random"; exit 1; }
	$(RUN_TESTS) -v --nightly -k '^$(T)$$'

# Commands that CI checks for before it starts
.PHONY: print-tools
print-tools:
	@echo $(POPPY) $(GATESYN)
