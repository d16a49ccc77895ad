# Formal proofs with SymbiYosys

FORMAL_JOBS ?= $(JOBS)
FORMAL_RTL ?= rtl
FORMAL_BUILD ?= $(BUILD)/formal

.PHONY: formal

# P selects proofs or tasks by name, for example make formal P="lbs_mid lbs_voq.count"
formal:
	$(PYTHON) formal/run_formal.py -j $(FORMAL_JOBS) --rtl $(FORMAL_RTL) --build $(FORMAL_BUILD) $(P)

# Each planted fault of formal/faults.tsv on a copy of the RTL must fail its proof
.PHONY: formal-faults
formal-faults:
	$(PYTHON) formal/run_formal.py --faults -j $(FORMAL_JOBS) --build $(BUILD)/formal-faults $(P)
