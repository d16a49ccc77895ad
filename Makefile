# Cuttyhunk-LBS

include tools/flow.mk
include tools/synth.mk
include model/model.mk
include dv/sched/sched.mk
include dv/mutants/mutants.mk

.PHONY: all lint test elab sim synth help regs regs-check mutants-ci
.DEFAULT_GOAL := help

all: lint test elab

help:
	@echo "make lint           Verilator and slang on every unit, default and minimal build"
	@echo "make test [T=re]    unit and top-level tests, or those whose name matches re"
	@echo "make sim T=name     one test, with its log on failure"
	@echo "make elab           elaboration check for latches, loops and bad drivers"
	@echo "make synth          synthesis and timing of the full-size design at the slow corner"
	@echo "make model          protocol models (outside CI)"
	@echo "make schedules      regenerate the frame schedules of the top-level tests"
	@echo "make regs           regenerate the register package, header and table"

lint: regs-check
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target lint-all

# Register package, C header and register table, from the one table in regs/
REGS_OUTPUTS := rtl/lbs_reg_pkg.sv sw/lbs_regs.h doc/registers.rst

regs:
	$(PYTHON) regs/lbs_regs.py

regs-check:
	@rm -rf $(BUILD)/regs
	@$(PYTHON) regs/lbs_regs.py --out $(BUILD)/regs
	@for f in $(REGS_OUTPUTS); do \
	  if cmp -s $$f $(BUILD)/regs/$$f; then echo "PASS  regs.$$f"; \
	  else echo "FAIL  regs.$$f differs from regs/lbs_regs.py; run make regs"; status=1; fi; \
	done; exit $${status:-0}

test:
	@$(MAKE) --no-print-directory sim-test

sim:
	@$(MAKE) --no-print-directory sim-one

elab:
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target elab-all

synth:
	@$(MAKE) --no-print-directory synth-top

# Every row of the mutant table runs in CI
mutants-ci:
	@$(MAKE) --no-print-directory mutants
