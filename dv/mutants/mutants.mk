# One-line RTL faults, each planted in its own copy of the tree
# Four tests at a time at most, and no more than the machine has cores, so
# that each test has a core of its own
MUTANT_JOBS ?= $(shell n=$$(nproc); [ $$n -gt 4 ] && n=4; echo $$n)

.PHONY: mutants
mutants:
	@$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)
