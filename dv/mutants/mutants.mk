.PHONY: mutants mutants-prove

# MUTANTS_ROWS limits the run to the listed ids
mutants:
	MUTANTS_JOBS=$(JOBS) MUTANTS_DIR=$(abspath $(BUILD))/mutants dv/mutants/run.sh $(MUTANTS_ROWS)

# One row's equivalence proof by hand: make mutants-prove MUTANT=M18 [MUTANT_PARAMS=LANES=2]
mutants-prove:
	MUTANTS_DIR=$(abspath $(BUILD))/mutants dv/mutants/run.sh --prove $(MUTANT) $(MUTANT_PARAMS)
