# Mutant runs, deliberate faults applied to copies of the design (kept out of TESTS)
MUTANTS_ARGS ?=

.PHONY: mutants
mutants:
	$(PYTHON) scripts/mutants_run.py --out $(BUILD_DIR)/mutants $(MUTANTS_ARGS)
