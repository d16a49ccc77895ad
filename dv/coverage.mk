# Line and branch coverage of rtl/ and the test plan's cover points, in Verilator

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_BUILD_JOBS ?= 2

.PHONY: coverage

coverage:
	@$(PYTHON) scripts/coverage.py -j $(JOBS) --build-jobs $(COVERAGE_BUILD_JOBS) \
	  --timeout $(TEST_TIMEOUT) --verilator $(VERILATOR) \
	  --verilator-coverage $(VERILATOR_COVERAGE) $(if $(T),-k '$(T)')
