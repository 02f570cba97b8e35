# Chained test: the decoder feeding the post-processor through a testbench broadcaster.

CHAIN_DIR   := dv/osd/chain
CHAIN_BUILD := $(BUILD)/chain
CHAIN_SEED  := 1
CHAIN_TIMEOUT ?= 600
CHAIN_MODEL_C := dv/model/ajk_model.c dv/model/ajk_model_float.c dv/model/ajk_case.c dv/model/ajk_dpi.c \
                 dv/model/ajk_osd_model.c dv/model/ajk_osd_dpi.c

# Both blocks share the reset synchronizer and the RAM wrapper, which the decoder's list already holds.
CHAIN_OSD_RTL := $(filter-out +incdir% rtl/ajk_reset_sync.v rtl/ajk_ram_sp.v,$(shell cat rtl/ajk_osd.f))

CHAIN_SIM = $(SIM) -f rtl/ajk.f $(CHAIN_OSD_RTL) -f rtl/ajk_checkers.f -f rtl/ajk_osd_checkers.f \
  -f $(CHAIN_DIR)/chain.f $(CHAIN_MODEL_C) -Idv/model --top tb_chain

.PHONY: test-chain

test: test-chain

test-chain:
	@mkdir -p $(CHAIN_BUILD)
	@$(TIMED) $(CHAIN_BUILD)/chain.time timeout $(CHAIN_TIMEOUT) $(CHAIN_SIM) --seed $(CHAIN_SEED) +seed=$(CHAIN_SEED) \
	  > $(CHAIN_BUILD)/chain.log 2>&1; \
	status=$$?; \
	grep -h '^[0-9]* passed, [0-9]* failed$$' $(CHAIN_BUILD)/chain.log; \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED chain$$' $(CHAIN_BUILD)/chain.log; then \
	  echo "chain: pass in $(call cpu_seconds,$(CHAIN_BUILD)/chain.time)"; \
	else \
	  grep -h 'ERROR\|FAIL' $(CHAIN_BUILD)/chain.log | head -n 20; \
	  echo "chain: fail with status $$status, see $(CHAIN_BUILD)/chain.log"; exit 1; \
	fi
