# Mutation testing: the deliberate faults of dv/mutants/mutants.tsv, each run on its own copy
# of rtl/ against the test named in its row. UNITS limits the run, e.g. UNITS="voq mid".

MUTANTS_TABLE ?= dv/mutants/mutants.tsv
MUTANTS_JOBS ?= $(JOBS)

.PHONY: mutants

mutants:
	$(PYTHON) scripts/mutants.py run --table $(MUTANTS_TABLE) --runner '$(RUN_TESTS)' \
	  -j $(MUTANTS_JOBS) $(if $(UNITS),--units '$(UNITS)') $(if $(IDS),--ids '$(IDS)')
