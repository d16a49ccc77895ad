# Line and branch coverage of rtl/ and the test plan's cover points, in Verilator

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_BUILD_JOBS ?= $(JOBS)

# Clang compiles the generated C++ several times faster than GCC at -O0, so it is taken when
# installed. The models' own code is left unoptimized because most of it runs rarely, and the
# compiler time saved is far more than the slower runs cost.
COVERAGE_CXX ?= $(or $(shell command -v clang++ 2>/dev/null),$(shell command -v clang++-14 2>/dev/null),c++)
COVERAGE_OPT_FAST ?= -O0
COVERAGE_OPT_SLOW ?= -O0

.PHONY: coverage

coverage:
	@$(PYTHON) scripts/coverage.py -j $(JOBS) --build-jobs $(COVERAGE_BUILD_JOBS) \
	  --timeout $(TEST_TIMEOUT) --verilator $(VERILATOR) \
	  --verilator-coverage $(VERILATOR_COVERAGE) --cxx $(COVERAGE_CXX) \
	  --opt-fast=$(COVERAGE_OPT_FAST) --opt-slow=$(COVERAGE_OPT_SLOW) $(if $(T),-k '$(T)')
