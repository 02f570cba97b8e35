# Elimination chain testbench against its GF(2) oracle, at full and at reduced size.

OSD_ELIM_DIR   := dv/unit/osd_elim
OSD_ELIM_BUILD := $(BUILD)/osd_elim

# Runs as name:seed:MAX_ROWS. The random_state runs also start every register of the chain at
# random. The early_rows_change runs change cfg_rows a few cycles after a job has left, before
# its beats have gone past the last stage.
OSD_ELIM_RUNS := full:1:144 reduced:2:16 random_state_reduced:3:16 random_state_full:4:144 \
                 early_rows_change:5:16 early_rows_change_full:6:144
OSD_ELIM_EARLY_ARGS := +early_rows_change

# Runs of one size can share a compile through the cache, which starts empty in every call.
OSD_ELIM_CACHE := $(OSD_ELIM_BUILD)/cache
OSD_ELIM_SIM = $(SIM) -f $(OSD_ELIM_DIR)/osd_elim.f $(call SIM_CACHE,$(OSD_ELIM_CACHE)) --top tb_osd_elim

.PHONY: test-osd-elim

test: test-osd-elim

test-osd-elim:
	@rm -rf $(OSD_ELIM_CACHE)
	@mkdir -p $(OSD_ELIM_BUILD)
	@passed=0; failed=0; \
	for run in $(OSD_ELIM_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; rows=$${rest##*:}; \
	  log=$(OSD_ELIM_BUILD)/$$name.log; extra=""; \
	  case $$name in random_state*) extra="$(call SIM_RANDOM_STATE,$$seed,ajk_osd_elim)";; esac; \
	  case $$name in early_rows_change*) extra="$(OSD_ELIM_EARLY_ARGS)";; esac; \
	  $(TIMED) $${log%.log}.time $(OSD_ELIM_SIM) --seed $$seed +seed=$$seed $(call SIM_PARAM,MAX_ROWS=$$rows) $$extra \
	    > $$log 2>&1; \
	  status=$$?; \
	  run_passed=$$(grep -c '^PASS ' $$log); run_failed=$$(grep -c '^FAIL ' $$log); \
	  passed=$$((passed + run_passed)); failed=$$((failed + run_failed)); \
	  grep -h '^FAIL ' $$log | sed "s/^/$$name: /"; \
	  if [ $$status -ne 0 ] || ! grep -q '^[0-9]* passed, [0-9]* failed$$' $$log; then \
	    echo "$$name: run ended with status $$status or without its summary, see $$log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "osd_elim: $$passed passed, $$failed failed in $(call cpu_total,$(OSD_ELIM_BUILD))"; \
	[ $$failed -eq 0 ]
