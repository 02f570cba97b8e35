.PHONY: mutants mutants-prove

# The script starts its own jobs. Beside other targets in a parallel make call it takes half of
# JOBS, so that the simulations and proofs of both fit in memory.
MUTANTS_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),$(shell echo $$(( ($(JOBS) + 1) / 2 ))),$(JOBS))

# MUTANTS_ROWS limits the run to the listed ids
mutants:
	MUTANTS_JOBS=$(MUTANTS_JOBS) MUTANTS_DIR=$(abspath $(BUILD))/mutants dv/mutants/run.sh $(MUTANTS_ROWS)

# One row's equivalence proof by hand: make mutants-prove MUTANT=M18 [MUTANT_PARAMS=LANES=2]
mutants-prove:
	MUTANTS_DIR=$(abspath $(BUILD))/mutants dv/mutants/run.sh --prove $(MUTANT) $(MUTANT_PARAMS)
