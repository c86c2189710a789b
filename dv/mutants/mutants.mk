# One-line RTL faults, each planted in its own copy of the tree
MUTANT_JOBS ?= 4

.PHONY: mutants
mutants:
	@$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)
