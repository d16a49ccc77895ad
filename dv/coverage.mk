# Line and branch coverage of rtl/ and the test plan's cover points, in Verilator

VERILATOR_COVERAGE ?= verilator_coverage
# Models built at once; half of JOBS when left empty
COVERAGE_BUILDS ?=

# Clang compiles the generated C++ several times faster than GCC, so it is taken when installed.
# The models' own code is compiled at -O0, because -O1 took Clang ten times as long on the largest
# files and the tests run in seconds either way.
COVERAGE_CXX ?= $(or $(shell command -v clang++ 2>/dev/null),$(lastword $(sort $(foreach d,$(subst :, ,$(PATH)),$(wildcard $(d)/clang++-[0-9]*)))),c++)
COVERAGE_OPT ?= -O0

# Clang takes minutes on the testbenches' large coroutines, so GCC compiles the files that hold them
COVERAGE_CORO_CXX ?= g++

.PHONY: coverage coverage-all

COVERAGE = $(PYTHON) scripts/coverage.py -j $(JOBS) --builds $(or $(COVERAGE_BUILDS),0) \
  --timeout $(TEST_TIMEOUT) --verilator $(VERILATOR) \
  --verilator-coverage $(VERILATOR_COVERAGE) --cxx $(COVERAGE_CXX) \
  --coro-cxx $(COVERAGE_CORO_CXX) --opt=$(COVERAGE_OPT) $(if $(T),-k '$(T)')

# The models of dv/coverage_models.txt
coverage:
	@$(COVERAGE)

# Every model of the test lists, four-node fabrics included
coverage-all:
	@$(COVERAGE) --all
