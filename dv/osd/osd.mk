# Post-processor: lint, structural check and tests of ajk_osd_top.

OSD_RTL_F  := rtl/ajk_osd.f
OSD_TOP    := ajk_osd_top
OSD_BUILDS := osd osd_small
OSD_PARAMS_osd       :=
# the reduced sizes of the formal proofs and the layout
OSD_PARAMS_osd_small := -GMAX_ROWS=16 -GMAX_COLS=32 -GMAX_SINGLES=8 -GMAX_LAMBDA=4

.PHONY: osd-lint osd-elab

lint: osd-lint
elab: osd-elab

osd-lint:
	@$(MAKE) --no-print-directory -f Makefile $(SUB_JOBS) $(addprefix osd-lint-verilator-,$(OSD_BUILDS)) \
	  $(addprefix osd-lint-slang-,$(OSD_BUILDS))
	@echo "lint: Verilator and slang clean on $(OSD_BUILDS)"

osd-lint-verilator-%:
	@verilator --lint-only -Wall -Irtl/include rtl/lint_waivers.vlt -f $(OSD_RTL_F) --top-module $(OSD_TOP) \
	  $(OSD_PARAMS_$*) && echo "lint verilator $*: clean"

osd-lint-slang-%:
	@slang -Irtl/include -f $(OSD_RTL_F) --top $(OSD_TOP) $(OSD_PARAMS_$*) -Wextra -Werror -q && \
	  echo "lint slang $*: clean"

osd-elab:
	@$(MAKE) --no-print-directory -f Makefile $(SUB_JOBS) $(addprefix osd-elab-,$(OSD_BUILDS))

osd-elab-%:
	@mkdir -p $(BUILD)/elab
	@$(call ELAB_CHECK,$(OSD_TOP),$(OSD_RTL_F)) $(OSD_PARAMS_$*) > $(BUILD)/elab/elab_$*.log 2>&1; \
	  status=$$?; tail -n 20 $(BUILD)/elab/elab_$*.log; \
	  if [ $$status -eq 0 ]; then echo "elab $*: no latch, loop, undriven or multiply driven net"; fi; \
	  exit $$status

# TESTS
# Every row of the test list on its seed, one simulation per row and build: BUILD/TEST.SEEDNAME.
# A run passes only when the simulator exits 0 and the log carries the test's own pass line.
include dv/model/osd_model.mk

OSD_TB_F         := dv/osd/ajk_osd_tb.f
OSD_CHECKERS_F   := rtl/ajk_osd_checkers.f
OSD_TEST_LIST    := dv/osd/tests.list
OSD_TEST_DIR     := $(BUILD)/osd_test
OSD_TEST_TIMEOUT ?= 300
OSD_MODEL_C      := dv/model/ajk_osd_model.c dv/model/ajk_osd_dpi.c
OSD_SIM_osd       :=
OSD_SIM_osd_small := $(call SIM_PARAM,MAX_ROWS=16) $(call SIM_PARAM,MAX_COLS=32) \
                     $(call SIM_PARAM,MAX_SINGLES=8) $(call SIM_PARAM,MAX_LAMBDA=4)

OSD_COMMA      := ,
osd_word       = $(word $(2),$(subst /, ,$(1)))
osd_row_builds = $(if $(filter all,$(1)),$(OSD_BUILDS),$(subst $(OSD_COMMA), ,$(1)))

# Rows as test/seed-name/seed/builds/known
OSD_ROWS := $(shell awk 'NF >= 5 && $$1 ~ /^[a-z]/ { print $$1 "/" $$2 "/" $$3 "/" $$4 "/" $$5 }' \
              $(OSD_TEST_LIST))
OSD_RUNS := $(foreach r,$(OSD_ROWS),$(foreach b,$(call osd_row_builds,$(call osd_word,$(r),4)),\
              $(b)/$(call osd_word,$(r),1).$(call osd_word,$(r),2)))
$(foreach r,$(OSD_ROWS),$(eval OSD_SEED_$(call osd_word,$(r),1).$(call osd_word,$(r),2) := \
  $(call osd_word,$(r),3)))
$(foreach r,$(OSD_ROWS),$(eval OSD_KNOWN_$(call osd_word,$(r),1).$(call osd_word,$(r),2) := \
  $(call osd_word,$(r),5)))

osd_build = $(patsubst %/,%,$(dir $(1)))
osd_test  = $(basename $(notdir $(1)))
osd_seed  = $(OSD_SEED_$(notdir $(1)))

# The test runs load the C model as one library, as the decoder's do.
OSD_SIM_MODEL = $(OSD_MODEL_C) -Idv/model
OSD_DPI_LIB   = $(OSD_TEST_DIR)/libajk_osd_dpi.so

$(OSD_DPI_LIB): $(OSD_MODEL_C) dv/model/ajk_osd_model.h
	$(call dv_dpi_build,$@,$(OSD_MODEL_C))

osd_sim = $(SIM) -f $(OSD_RTL_F) -f $(OSD_CHECKERS_F) -f $(OSD_TB_F) $(OSD_SIM_MODEL) \
  --top tb_osd --seed $(2) $(call SIM_RANDOM_STATE,$(2),$(OSD_TOP)) $(OSD_SIM_$(3)) +TEST=$(1)

$(OSD_TEST_DIR)/%.status: OSD_SIM_MODEL = $(call SIM_DPI_LIB,$(abspath $(OSD_DPI_LIB)))
$(OSD_TEST_DIR)/%.status: | $(OSD_DPI_LIB)
	@mkdir -p $(@D)
	@$(TIMED) $(OSD_TEST_DIR)/$*.time timeout $(OSD_TEST_TIMEOUT) \
	  $(call osd_sim,$(call osd_test,$*),$(call osd_seed,$*),$(call osd_build,$*)) \
	  > $(OSD_TEST_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then echo "wall-clock limit of $(OSD_TEST_TIMEOUT) s" >> $(OSD_TEST_DIR)/$*.log; fi; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED $(call osd_test,$*)$$" $(OSD_TEST_DIR)/$*.log; \
	then echo pass > $@; else echo fail > $@; fi; \
	grep "^FIGURE " $(OSD_TEST_DIR)/$*.log | sed "s|^|$* |"; \
	echo "$* $$(cat $@) in $(call cpu_seconds,$(OSD_TEST_DIR)/$*.time)"

.PHONY: osd-test osd-runs osd-run

test: osd-test

# The runs never fail the call, so that a target ordered after them runs either way. osd-test
# judges them.
osd-runs:
	@rm -rf $(OSD_TEST_DIR)
	@mkdir -p $(OSD_TEST_DIR)
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) \
	  $(addprefix $(OSD_TEST_DIR)/,$(addsuffix .status,$(OSD_RUNS))) || true

osd-test: osd-runs
	@rows=$$(grep -v '^[[:space:]]*#' $(OSD_TEST_LIST) | grep -c '[^[:space:]]'); \
	if [ "$$rows" != "$(words $(OSD_ROWS))" ] || [ "$$rows" = 0 ]; then \
	  echo "$(OSD_TEST_LIST): $(words $(OSD_ROWS)) of $$rows rows parsed"; exit 1; fi
	@bad="$(filter-out $(addsuffix /%,$(OSD_BUILDS)),$(OSD_RUNS))"; \
	if [ -n "$$bad" ]; then echo "$(OSD_TEST_LIST): unknown build in $$bad"; exit 1; fi
	@passed=0; failed=0; known=0; \
	for run in $(foreach r,$(OSD_RUNS),$(r):$(OSD_KNOWN_$(notdir $(r)))); do \
	  name=$${run%%:*}; flag=$${run##*:}; \
	  status=$$(cat $(OSD_TEST_DIR)/$$name.status 2>/dev/null || echo fail); \
	  key=$${name#*/}; test=$${key%%.*}; seedname=$${key#*.}; \
	  if [ "$$status" = pass ]; then passed=$$((passed + 1)); \
	    if [ "$$flag" = known ]; then echo "known issue passes: $$name"; fi; \
	  elif [ "$$flag" = known ]; then known=$$((known + 1)); \
	    reason=$$(awk -v t=$$test -v s=$$seedname '$$1 == t && $$2 == s { $$1 = $$2 = $$3 = $$4 = $$5 = ""; sub(/^ +/, ""); print }' $(OSD_TEST_LIST)); \
	    echo "KNOWN ISSUE $$name: $$reason ($(OSD_TEST_DIR)/$$name.log)"; \
	  else failed=$$((failed + 1)); echo "FAILED $$name ($(OSD_TEST_DIR)/$$name.log)"; fi; \
	done; \
	echo "post-processor: $$known known issues failed"; \
	echo "post-processor: $$passed passed, $$failed failed in $(call cpu_total,$(OSD_TEST_DIR))"; \
	[ $$failed -eq 0 ]

# One test by hand: make osd-run TEST=reg_access SEED=1 OSD_BUILD=osd
OSD_BUILD ?= osd
osd-run:
	@mkdir -p $(OSD_TEST_DIR)
	set -o pipefail; $(call osd_sim,$(TEST),$(SEED),$(OSD_BUILD)) 2>&1 | tee $(OSD_TEST_DIR)/$(TEST).log
