# Cuttyhunk-LBS

include tools/flow.mk

.PHONY: all lint test elab sim help
.DEFAULT_GOAL := help

all: lint test elab

help:
	@echo "make lint           Verilator and slang on every unit, default and minimal build"
	@echo "make test [T=re]    unit and top-level tests, or those whose name matches re"
	@echo "make sim T=name     one test, with its log on failure"
	@echo "make elab           elaboration check for latches, loops and bad drivers"

lint:
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target lint-all

test:
	@$(MAKE) --no-print-directory sim-test

sim:
	@$(MAKE) --no-print-directory sim-one

elab:
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target elab-all
