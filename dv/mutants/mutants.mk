.PHONY: mutants mutants-prove

# The script starts its own jobs. Beside other targets in a parallel make call it takes half of
# JOBS, so that the simulations and proofs of both fit in memory.
MUTANTS_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),$(shell echo $$(( ($(JOBS) + 1) / 2 ))),$(JOBS))

# With make test among the goals, the mutants wait for the top-level test runs of both blocks
# and take their passes on the unchanged RTL as baselines instead of simulating them again.
MUTANTS_AFTER := $(if $(filter test dv-test,$(MAKECMDGOALS)),dv-runs) \
                 $(if $(filter test osd-test,$(MAKECMDGOALS)),osd-runs)

# MUTANTS_ROWS limits the run to the listed ids
mutants: | $(MUTANTS_AFTER)
	MUTANTS_JOBS=$(MUTANTS_JOBS) MUTANTS_DIR=$(abspath $(BUILD))/mutants \
	  MUTANTS_BASELINES=$(if $(filter dv-runs,$(MUTANTS_AFTER)),$(abspath $(DV_TEST_DIR))) \
	  MUTANTS_OSD_BASELINES=$(if $(filter osd-runs,$(MUTANTS_AFTER)),$(abspath $(OSD_TEST_DIR))) \
	  dv/mutants/run.sh $(MUTANTS_ROWS)

# One row's equivalence proof by hand: make mutants-prove MUTANT=M30 [MUTANT_PROOF=eqy/M30.eqy]
mutants-prove:
	MUTANTS_DIR=$(abspath $(BUILD))/mutants dv/mutants/run.sh --prove $(MUTANT) $(MUTANT_PROOF)
