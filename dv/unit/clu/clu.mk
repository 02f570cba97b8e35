# Cluster unit testbench against the fixed-point reference model.

CLU_DIR     := dv/unit/clu
CLU_BUILD   := $(BUILD)/clu
CLU_MODEL_C := dv/model/ajk_model.c dv/model/ajk_model_float.c dv/model/ajk_case.c dv/model/ajk_dpi.c

# Runs as name:seed. The random_state run also starts every register of the unit at random.
CLU_SEED_NOMINAL      := 1
CLU_SEED_ALTERNATE    := 2
CLU_SEED_RANDOM_STATE := 3
CLU_RUNS := nominal:$(CLU_SEED_NOMINAL) alternate:$(CLU_SEED_ALTERNATE) random_state:$(CLU_SEED_RANDOM_STATE)

# Every run repeats for each engine count (make test-clu CLU_ENGINE_COUNTS=3 for one).
CLU_ENGINE_COUNTS ?= 1 2 3 4

CLU_DPI_LIB := $(CLU_BUILD)/libajk_dpi.so
CLU_SIM = $(SIM) -f $(CLU_DIR)/clu.f $(call SIM_DPI_LIB,$(abspath $(CLU_DPI_LIB))) --top tb_clu

.PHONY: test-clu

test: test-clu

test-clu:
	@mkdir -p $(CLU_BUILD)
	$(call dv_dpi_build,$(CLU_DPI_LIB),$(CLU_MODEL_C))
	@passed=0; failed=0; \
	for engines in $(CLU_ENGINE_COUNTS); do \
	for run in $(CLU_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; log=$(CLU_BUILD)/$${name}_e$$engines.log; \
	  extra=""; \
	  if [ "$$name" = random_state ]; then extra="$(call SIM_RANDOM_STATE,$$seed,ajk_clu)"; fi; \
	  $(TIMED) $${log%.log}.time $(CLU_SIM) --seed $$seed +seed=$$seed $(call SIM_PARAM,CLU_ENGINES=$$engines) $$extra \
	    > $$log 2>&1; \
	  status=$$?; \
	  run_passed=$$(grep -c '^PASS ' $$log); run_failed=$$(grep -c '^FAIL ' $$log); \
	  passed=$$((passed + run_passed)); failed=$$((failed + run_failed)); \
	  grep -h '^FAIL ' $$log | sed "s/^/$$name, $$engines engines: /"; \
	  if [ $$status -ne 0 ] || ! grep -q '^[0-9]* passed, [0-9]* failed$$' $$log; then \
	    echo "$$name, $$engines engines: run ended with status $$status or without its summary, see $$log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	done; \
	echo "clu: $$passed passed, $$failed failed in $(call cpu_total,$(CLU_BUILD))"; \
	[ $$failed -eq 0 ]
