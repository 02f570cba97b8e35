# Top-level tests: every row of the test list on its seed, on every build the row names.

DV_TB_F         := dv/tb/ajk_tb.f
DV_TEST_LIST    := dv/tests/tests.list
DV_TEST_DIR     := $(BUILD)/test
DV_TEST_TIMEOUT ?= 420
DV_CHECKERS     := $(filter-out rtl/checkers/ajk_osd_%,$(wildcard rtl/checkers/*.sv))
# the proved properties run in every simulation too
DV_FORMAL_F     := dv/formal/ajk_formal_checkers.f
DV_MODEL_C      := dv/model/ajk_model.c dv/model/ajk_model_float.c dv/model/ajk_case.c \
                   dv/model/ajk_dpi.c
# "all" in the test list means the shipped builds. The engine builds are not shipped and run
# only where a row names them.
DV_BUILDS       := default no_cluster no_soft
DV_ENGINE_BUILDS := engines1 engines2 engines4
DV_PARAMS_default    :=
DV_PARAMS_no_cluster := $(call SIM_PARAM,CLUSTER_ENABLE=0)
DV_PARAMS_no_soft    := $(call SIM_PARAM,SOFT_OUTPUT_ENABLE=0)
DV_PARAMS_engines1   := $(call SIM_PARAM,CLU_ENGINES=1)
DV_PARAMS_engines2   := $(call SIM_PARAM,CLU_ENGINES=2)
DV_PARAMS_engines4   := $(call SIM_PARAM,CLU_ENGINES=4)

DV_COMMA := ,
dv_word       = $(word $(2),$(subst /, ,$(1)))
dv_row_builds = $(if $(filter all,$(1)),$(DV_BUILDS),$(subst $(DV_COMMA), ,$(1)))

# Rows as test/seed-name/seed/builds/known, one run per build: BUILD/TEST.SEEDNAME
DV_ROWS := $(shell awk 'NF >= 5 && $$1 ~ /^[a-z]/ { print $$1 "/" $$2 "/" $$3 "/" $$4 "/" $$5 }' \
             $(DV_TEST_LIST))
DV_RUNS := $(foreach r,$(DV_ROWS),$(foreach b,$(call dv_row_builds,$(call dv_word,$(r),4)),\
             $(b)/$(call dv_word,$(r),1).$(call dv_word,$(r),2)))
$(foreach r,$(DV_ROWS),$(eval DV_SEED_$(call dv_word,$(r),1).$(call dv_word,$(r),2) := \
  $(call dv_word,$(r),3)))
$(foreach r,$(DV_ROWS),$(eval DV_KNOWN_$(call dv_word,$(r),1).$(call dv_word,$(r),2) := \
  $(call dv_word,$(r),5)))

dv_build = $(patsubst %/,%,$(dir $(1)))
dv_test  = $(basename $(notdir $(1)))
dv_seed  = $(DV_SEED_$(notdir $(1)))

# DPI MODEL
# The test runs load the C model as one library built before them, because the simulator would
# otherwise compile the C sources again in every run. Other callers of dv_sim give the sources.
DV_SIM_MODEL = $(DV_MODEL_C) -Idv/model
DV_DPI_LIB   = $(DV_TEST_DIR)/libajk_dpi.so

# $(call dv_dpi_build,LIBRARY,SOURCES) with its time file beside the library
define dv_dpi_build
@mkdir -p $(dir $(1))
@$(TIMED) $(basename $(1)).time $(CC) $(SIM_DPI_CFLAGS) -Idv/model $(2) -lm -o $(1) \
  > $(basename $(1)).log 2>&1 || { cat $(basename $(1)).log; echo "$(1): build failed"; exit 1; }
endef

$(DV_DPI_LIB): $(DV_MODEL_C) dv/model/ajk_model.h
	$(call dv_dpi_build,$@,$(DV_MODEL_C))

# One simulation. The status file holds pass or fail; a run passes only when the simulator
# exits 0 and the log carries the test's own pass line.
dv_sim = $(SIM) -f $(RTL_F) $(DV_CHECKERS) -f $(DV_FORMAL_F) -f $(DV_TB_F) $(DV_SIM_MODEL) --top tb \
  --seed $(2) $(call SIM_RANDOM_STATE,$(2),$(TOP)) $(DV_PARAMS_$(3)) +TEST=$(1)

$(DV_TEST_DIR)/%.status: DV_SIM_MODEL = $(call SIM_DPI_LIB,$(abspath $(DV_DPI_LIB)))
$(DV_TEST_DIR)/%.status: | $(DV_DPI_LIB)
	@mkdir -p $(@D)
	@$(TIMED) $(DV_TEST_DIR)/$*.time timeout $(DV_TEST_TIMEOUT) \
	  $(call dv_sim,$(call dv_test,$*),$(call dv_seed,$*),$(call dv_build,$*)) $(call dv_length,$(call dv_test,$*)) \
	  > $(DV_TEST_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then echo "wall-clock limit of $(DV_TEST_TIMEOUT) s" >> $(DV_TEST_DIR)/$*.log; fi; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED $(call dv_test,$*)$$" $(DV_TEST_DIR)/$*.log; \
	then echo pass > $@; else echo fail > $@; fi; \
	echo "$* $$(cat $@) in $(call cpu_seconds,$(DV_TEST_DIR)/$*.time)"

# CI LENGTH
# CI runs a long random row on its fixed seed with fewer jobs than its full length, given here
# as the row's plusargs. make soak runs every test named here at its full length, on every build
# its rows name. A make call with DV_FULL_LENGTH=1 runs every test at its full length.
DV_CI_LENGTH_soak       := +SOAK_JOBS=500
DV_CI_LENGTH_soak_reset := +SOAK_JOBS=300
DV_FULL_LENGTH ?=
dv_length = $(if $(DV_FULL_LENGTH),,$(DV_CI_LENGTH_$(1)))
DV_SHORTENED := $(patsubst DV_CI_LENGTH_%,%,$(filter DV_CI_LENGTH_%,$(.VARIABLES)))

.PHONY: dv-test dv-runs dv-run soak

test: dv-test

# The runs never fail the call, so that a target ordered after them runs either way. dv-test
# judges them.
dv-runs:
	@rm -rf $(DV_TEST_DIR)
	@mkdir -p $(DV_TEST_DIR)
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) \
	  $(addprefix $(DV_TEST_DIR)/,$(addsuffix .status,$(DV_RUNS))) || true

dv-test: dv-runs
	@$(call dv_summary,$(DV_TEST_DIR),$(DV_RUNS))

# Full-length runs of the shortened tests, outside CI
DV_SOAK_DIR  := $(BUILD)/soak
DV_SOAK_RUNS := $(foreach r,$(DV_RUNS),$(if $(filter $(DV_SHORTENED),$(call dv_test,$(r))),$(r)))
soak:
	@rm -rf $(DV_SOAK_DIR)
	@mkdir -p $(DV_SOAK_DIR)
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) DV_TEST_DIR=$(DV_SOAK_DIR) DV_FULL_LENGTH=1 \
	  DV_TEST_TIMEOUT=7200 $(addprefix $(DV_SOAK_DIR)/,$(addsuffix .status,$(DV_SOAK_RUNS))) || true
	@$(call dv_summary,$(DV_SOAK_DIR),$(DV_SOAK_RUNS))

# Checks the list, then reports every run of the folder given first: a known issue that fails
# is listed and does not fail the target.
define dv_summary
rows=$$(grep -v '^[[:space:]]*#' $(DV_TEST_LIST) | grep -c '[^[:space:]]'); \
if [ "$$rows" != "$(words $(DV_ROWS))" ] || [ "$$rows" = 0 ]; then \
  echo "$(DV_TEST_LIST): $(words $(DV_ROWS)) of $$rows rows parsed"; exit 1; fi; \
bad="$(filter-out $(addsuffix /%,$(DV_BUILDS) $(DV_ENGINE_BUILDS)),$(DV_RUNS))"; \
if [ -n "$$bad" ]; then echo "$(DV_TEST_LIST): unknown build in $$bad"; exit 1; fi; \
passed=0; failed=0; known=0; \
for run in $(foreach r,$(2),$(r):$(DV_KNOWN_$(notdir $(r)))); do \
  name=$${run%%:*}; flag=$${run##*:}; \
  status=$$(cat $(1)/$$name.status 2>/dev/null || echo fail); \
  key=$${name#*/}; test=$${key%%.*}; seedname=$${key#*.}; \
  if [ "$$status" = pass ]; then passed=$$((passed + 1)); \
    if [ "$$flag" = known ]; then echo "known issue passes: $$name"; fi; \
  elif [ "$$flag" = known ]; then known=$$((known + 1)); \
    reason=$$(awk -v t=$$test -v s=$$seedname '$$1 == t && $$2 == s { $$1 = $$2 = $$3 = $$4 = $$5 = ""; sub(/^ +/, ""); print }' $(DV_TEST_LIST)); \
    echo "KNOWN ISSUE $$name: $$reason ($(1)/$$name.log)"; \
  else failed=$$((failed + 1)); echo "FAILED $$name ($(1)/$$name.log)"; fi; \
done; \
echo "$$known known issues failed"; \
echo "$$passed passed, $$failed failed in $(call cpu_total,$(1))"; \
[ $$failed -eq 0 ]
endef

# One test by hand: make dv-run TEST=reg_access SEED=1 DV_BUILD=default
DV_BUILD ?= default
SEED     ?= 1
dv-run:
	@mkdir -p $(DV_TEST_DIR)
	set -o pipefail; $(call dv_sim,$(TEST),$(SEED),$(DV_BUILD)) $(call dv_length,$(TEST)) 2>&1 | tee $(DV_TEST_DIR)/$(TEST).log

# The same testbench in Verilator, for line and branch coverage:
# make dv-verilate DV_BUILD=default DV_VL_FLAGS=--coverage, then run Vtb +TEST=NAME
DV_VL_DIR   := $(BUILD)/verilator
DV_VL_FLAGS ?=
.PHONY: dv-verilate
dv-verilate:
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(DV_VL_FLAGS) \
	  -Mdir $(DV_VL_DIR)/$(DV_BUILD) -CFLAGS "-O1 -I$(CURDIR)/dv/model" \
	  -f $(RTL_F) $(DV_CHECKERS) -f $(DV_FORMAL_F) -f $(DV_TB_F) $(DV_MODEL_C) --top-module tb \
	  $(DV_PARAMS_$(DV_BUILD))
