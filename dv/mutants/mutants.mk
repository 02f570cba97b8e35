.PHONY: mutants

mutants:
	MUTANTS_JOBS=$(JOBS) MUTANTS_DIR=$(abspath $(BUILD))/mutants dv/mutants/run.sh
