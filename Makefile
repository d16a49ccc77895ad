# Cuttyhunk-LBS

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk
include tools/eq.mk
include tools/gate.mk
include model/model.mk
include dv/sched/sched.mk
include dv/mutants/mutants.mk
include formal/formal.mk
include dv/coverage.mk

.PHONY: all lint test elab sim synth pnr eq gate help regs regs-check mutants-ci ci
.DEFAULT_GOAL := help

all: lint test elab

help:
	@echo "make ci             the CI checks: lint, mutants-ci, test, elab, formal and coverage"
	@echo "make lint           Verilator and slang on every unit, default and minimal build"
	@echo "make test [T=re]    unit and top-level tests, or those whose name matches re"
	@echo "make sim T=name     one test, with its log on failure"
	@echo "make elab           elaboration check for latches, loops and bad drivers"
	@echo "make coverage       line, branch and cover-point coverage in Verilator, CI set of models"
	@echo "make coverage-all   the same over every model of the test lists"
	@echo "make synth          synthesis and timing of the full-size design at the slow corner"
	@echo "make pnr            layout of the layout build (N = 8, 1,024-cell buffer), unit by unit"
	@echo "make eq             equivalence of each routed unit with its RTL"
	@echo "make gate           the power-on and register tests on the synthesized layout build"
	@echo "make formal [P=..]  formal proofs, or those of the named proofs or tasks"
	@echo "make formal-faults  each planted fault of formal/faults.tsv against its proof"
	@echo "make model          protocol models (outside CI)"
	@echo "make schedules      regenerate the frame schedules of the top-level tests"
	@echo "make schedules-check  check the frame and BvN schedule files and the BvN tool"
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

pnr:
	@$(MAKE) --no-print-directory pnr-all

eq:
	@$(MAKE) --no-print-directory -k eq-all

gate:
	@$(MAKE) --no-print-directory gate-top

# Every row of the mutant table runs in CI
mutants-ci:
	@$(MAKE) --no-print-directory mutants

# The CI checks. The mutants run beside the other checks, because their equivalence proofs take
# one processor each for up to ten minutes. On six or more processors the formal proofs run beside
# them too, because their longest tasks would otherwise keep one or two processors busy while the
# rest wait. Their jobs come on top of JOBS, and their logs are printed at the end.
CI_MUTANTS_JOBS ?= 2
CI_FORMAL_JOBS ?= 2
CI_FORMAL_BESIDE ?= $(shell test $(JOBS) -ge 6 2>/dev/null && echo 1)

ci:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory mutants-ci MUTANTS_JOBS=$(CI_MUTANTS_JOBS) \
	  > $(BUILD)/ci-mutants.log 2>&1 & side=$$!; \
	formal=0; \
	$(if $(CI_FORMAL_BESIDE),$(MAKE) --no-print-directory formal FORMAL_JOBS=$(CI_FORMAL_JOBS) \
	  > $(BUILD)/ci-formal.log 2>&1 & proofs=$$!;) \
	$(MAKE) --no-print-directory -k lint schedules-check test elab $(if $(CI_FORMAL_BESIDE),,formal) \
	  coverage; main=$$?; \
	$(if $(CI_FORMAL_BESIDE),wait $$proofs; formal=$$?; echo "== make formal"; cat $(BUILD)/ci-formal.log;) \
	wait $$side; mutants=$$?; \
	echo "== make mutants-ci"; cat $(BUILD)/ci-mutants.log; \
	test $$main -eq 0 && test $$formal -eq 0 && test $$mutants -eq 0
