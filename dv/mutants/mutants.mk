.PHONY: mutants

# MUTANTS_ROWS limits the run to the listed ids
mutants:
	MUTANTS_JOBS=$(JOBS) MUTANTS_DIR=$(abspath $(BUILD))/mutants dv/mutants/run.sh $(MUTANTS_ROWS)
