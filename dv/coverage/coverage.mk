# Line, branch and functional coverage of the top-level tests, measured with Verilator because
# the simulator counts none. The default build is measured. The builds without the cluster
# engine or the soft stream are not: their compiles cost about 40 CPU minutes, and together
# they reached 3 lines of ajk_host_output.v and 1 branch of ajk_host_commit.v that the default
# build does not elaborate or reach. make test runs their rows.

BUILD ?= build
JOBS  ?= $(shell nproc)
SUB_JOBS ?= $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))

COV_BUILD     := $(BUILD)/coverage
COV_RUN_DIR   := $(COV_BUILD)/run
COV_TIMEOUT   ?= 900
COV_MEMORY_KB ?= 4000000
COV_TARGET    ?= 90
COV_EXCLUDE   := dv/coverage/exclusions.txt
COV_TEST_LIST := dv/tests/tests.list
COV_MODEL_C   := dv/model/ajk_model.c dv/model/ajk_model_float.c dv/model/ajk_case.c \
                 dv/model/ajk_dpi.c
COV_FILES     := -f rtl/ajk.f -f rtl/ajk_checkers.f -f dv/formal/ajk_formal_checkers.f \
                 -f dv/tb/ajk_tb.f
COV_SOURCES   := $(shell cat rtl/ajk.f rtl/ajk_checkers.f dv/formal/ajk_formal_checkers.f \
                   dv/tb/ajk_tb.f | grep -v '^+') $(wildcard dv/tb/*.svh) $(COV_MODEL_C) \
                 rtl/include/ajk_defs.vh rtl/ajk.f rtl/ajk_checkers.f \
                 dv/formal/ajk_formal_checkers.f dv/tb/ajk_tb.f

# BUILDS AND TESTS
# Coverage is measured on a subset of the rows, chosen so that merged line and branch coverage
# stay at least 95% and every covergroup bin is hit. The subset was taken from the per-run
# data of a measurement of 50 rows of the default build: it is the cheapest set of rows found
# that reaches every line, branch and bin that the 50 reached, plus decode_random_codes.third,
# the one row that draws a code of three block rows, less reg_rules_edges and
# layered_plain_rows_types, which cost 3 CPU minutes for 3 branches and 1 line. make test runs
# every row.
COV_BUILDS            := default
COV_PARAMS_default    :=

# registers, commits and streams
COV_TESTS_default := reg_access.base commit_order.base drained_status.base
# codes, lifts and schedules
COV_TESTS_default += layered_lift_max.base layered_cross_row.base lift_max.base zero_syndrome.base \
                     saturating_priors.base cluster_weights.base
# aborts and resets
COV_TESTS_default += abort_before_first.base abort_result_waiting.base reset_aimed.base
# random mixes
COV_TESTS_default += stress.base random_cluster_codes.base decode_random_codes.base \
                     decode_random_codes.third

# Seeds of the test list, as COV_SEED_test.seedname
$(foreach r,$(shell awk 'NF >= 5 && $$1 ~ /^[a-z]/ { print $$1 "." $$2 ":" $$3 }' \
    $(COV_TEST_LIST)),$(eval COV_SEED_$(firstword $(subst :, ,$(r))) := $(lastword $(subst :, ,$(r)))))

COV_RUNS := $(foreach b,$(COV_BUILDS),$(addprefix $(b)/,$(COV_TESTS_$(b))))

cov_build = $(patsubst %/,%,$(dir $(1)))
cov_test  = $(basename $(notdir $(1)))
cov_seed  = $(COV_SEED_$(notdir $(1)))

# Slow (construction) code is compiled without optimization: it is most of the C++ and runs once.
# Verilator writes the C++ and the compile runs as a sub-make of this call, so that it takes the
# cores of the call's jobserver. The builds compile one after another to bound memory, because a
# default-build compile takes up to 5 GB.
# Functions are split at 3000 statements, which shrinks the generated C++ by a sixth and saves
# about a quarter of its compile CPU time.
COV_VERILATOR = verilator --main --exe --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style -Irtl/include -Idv/model -Idv/formal \
  --top-module tb --output-split 30000 --output-split-cfuncs 3000 --verilate-jobs 1 \
  -CFLAGS -I$(abspath dv/model)
COV_CXX_FLAGS = OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1

.PHONY: coverage coverage-build

coverage: coverage-build
	@missing=""; for run in $(COV_RUNS); do \
	  if [ -z "$$(awk -v key=$${run#*/} '$$1 "." $$2 == key' $(COV_TEST_LIST))" ]; then \
	    missing="$$missing $$run"; fi; done; \
	if [ -n "$$missing" ]; then echo "coverage: not in $(COV_TEST_LIST):$$missing"; exit 1; fi
	@rm -rf $(COV_RUN_DIR) $(OSD_COV_RUN_DIR)
	@$(MAKE) --no-print-directory -f Makefile BUILD=$(BUILD) -k $(SUB_JOBS) \
	  $(addprefix $(COV_RUN_DIR)/,$(addsuffix .status,$(COV_RUNS))) $(OSD_COV_STATUS) || true
	@echo "coverage: runs took $(call cpu_total,$(COV_RUN_DIR))"
	@echo "coverage: post-processor runs took $(call cpu_total,$(OSD_COV_RUN_DIR))"
	@python3 dv/coverage/coverage_report.py --runs $(COV_RUN_DIR) --tests $(COV_TEST_LIST) \
	  --exclude $(COV_EXCLUDE) --target $(COV_TARGET) --out $(COV_BUILD) \
	  --osd-runs $(OSD_COV_RUN_DIR) --osd-tests $(OSD_COV_TEST_LIST) --osd-target $(OSD_COV_TARGET) \
	  --osd $(OSD_COV_RUNS) -- $(COV_RUNS)

coverage-build:
	@for build in $(COV_BUILDS); do \
	  $(MAKE) --no-print-directory -f Makefile BUILD=$(BUILD) $(SUB_JOBS) $(COV_BUILD)/obj_$$build/Vtb || exit 1; \
	done
	@$(MAKE) --no-print-directory -f Makefile BUILD=$(BUILD) $(SUB_JOBS) $(OSD_COV_OBJ)/Vtb_osd

# The Verilator step and the compile are timed apart.
$(COV_BUILD)/obj_%/Vtb: $(COV_SOURCES)
	@mkdir -p $(COV_BUILD)
	@rm -rf $(COV_BUILD)/obj_$*
	@$(TIMED) $(COV_BUILD)/build_$*.verilate.time $(COV_VERILATOR) $(COV_PARAMS_$*) $(COV_FILES) \
	  $(COV_MODEL_C) -Mdir $(COV_BUILD)/obj_$* -o Vtb > $(COV_BUILD)/build_$*.log 2>&1 || \
	  { grep -E '^%Error' $(COV_BUILD)/build_$*.log; \
	    echo "coverage: the $* testbench does not build, see $(COV_BUILD)/build_$*.log"; exit 1; }
	@$(TIMED) $(COV_BUILD)/build_$*.compile.time $(MAKE) --no-print-directory -C $(COV_BUILD)/obj_$* \
	  -f Vtb.mk $(COV_CXX_FLAGS) Vtb >> $(COV_BUILD)/build_$*.log 2>&1 || \
	  { grep -E 'error' $(COV_BUILD)/build_$*.log | head -n 20; \
	    echo "coverage: the $* testbench does not compile, see $(COV_BUILD)/build_$*.log"; exit 1; }
	@echo "coverage: built $* in $(call cpu_seconds,$(COV_BUILD)/build_$*.verilate.time) (Verilator)" \
	  "and $(call cpu_seconds,$(COV_BUILD)/build_$*.compile.time) (C++)"

# One run: the status file holds pass or fail, and the coverage data lands beside it. A failed
# $error is logged and the run goes on to the end, so that its coverage is still written. The
# memory cap stops a run that grows without bound before it starves the machine.
.SECONDEXPANSION:
$(COV_RUN_DIR)/%.status: $$(COV_BUILD)/obj_$$(call cov_build,$$*)/Vtb
	@mkdir -p $(@D)
	@ulimit -v $(COV_MEMORY_KB); $(TIMED) $(COV_RUN_DIR)/$*.time timeout $(COV_TIMEOUT) $< +TEST=$(call cov_test,$*) \
	  +verilator+seed+$(call cov_seed,$*) +verilator+rand+reset+2 +verilator+error+limit+100 \
	  +verilator+coverage+file+$(COV_RUN_DIR)/$*.dat $(call dv_length,$(call cov_test,$*)) \
	  > $(COV_RUN_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then echo "wall-clock limit of $(COV_TIMEOUT) s" >> $(COV_RUN_DIR)/$*.log; fi; \
	if [ $$status -eq 0 ] && ! grep -q '%Error' $(COV_RUN_DIR)/$*.log && \
	  grep -q "^TEST PASSED $(call cov_test,$*)$$" $(COV_RUN_DIR)/$*.log; \
	then echo pass > $@; else echo fail > $@; fi; \
	echo "coverage run $* $$(cat $@) in $(call cpu_seconds,$(COV_RUN_DIR)/$*.time)"

# POST-PROCESSOR
# The post-processor's testbench is compiled once, at the osd_small sizes, and runs every row of
# its test list whose builds column names osd_small (or all). Each of those runs takes under a
# CPU second, so the compile is most of the cost. Its C++ is compiled in 12 files, because most
# of its 280 small files cost more to start than to compile (195 against 350 CPU seconds). Left out are the rows of the full build
# alone: the acceptance codes and the latency, interval and bypass timing rows.
# osd.mk is read after this file, so its names are used in recipes only.
OSD_COV_OBJ       := $(COV_BUILD)/osd_obj
OSD_COV_RUN_DIR   := $(COV_BUILD)/osd_run
OSD_COV_TARGET    ?= 90
OSD_COV_TEST_LIST := dv/osd/tests.list
OSD_COV_SOURCES   := $(shell cat rtl/ajk_osd.f rtl/ajk_osd_checkers.f dv/osd/ajk_osd_tb.f | grep -v '^+') \
                     $(wildcard dv/osd/*.svh dv/tb/*.svh rtl/include/*.vh dv/model/ajk_osd_*) \
                     rtl/ajk_osd.f rtl/ajk_osd_checkers.f dv/osd/ajk_osd_tb.f

OSD_COV_ROWS   := $(shell awk 'NF >= 5 && $$1 ~ /^[a-z]/ && ($$4 == "all" || $$4 ~ /(^|,)osd_small(,|$$)/) \
                    { print $$1 "." $$2 ":" $$3 }' $(OSD_COV_TEST_LIST))
OSD_COV_RUNS   := $(foreach r,$(OSD_COV_ROWS),osd_small/$(firstword $(subst :, ,$(r))))
OSD_COV_STATUS := $(addprefix $(OSD_COV_RUN_DIR)/,$(addsuffix .status,$(OSD_COV_RUNS)))
$(foreach r,$(OSD_COV_ROWS),$(eval OSD_COV_SEED_$(firstword $(subst :, ,$(r))) := $(lastword $(subst :, ,$(r)))))

OSD_COV_VERILATOR = verilator --main --exe --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style -Irtl/include -Idv/model --top-module tb_osd --prefix Vtb_osd \
  --output-split 30000 --output-groups 12 --verilate-jobs 1 -CFLAGS -I$(abspath dv/model)

$(OSD_COV_OBJ)/Vtb_osd: $(OSD_COV_SOURCES)
	@mkdir -p $(COV_BUILD)
	@rm -rf $(OSD_COV_OBJ)
	@$(TIMED) $(COV_BUILD)/build_osd_small.verilate.time $(OSD_COV_VERILATOR) $(OSD_PARAMS_osd_small) \
	  -f $(OSD_RTL_F) -f $(OSD_CHECKERS_F) -f $(OSD_TB_F) $(OSD_MODEL_C) -Mdir $(OSD_COV_OBJ) -o Vtb_osd \
	  > $(COV_BUILD)/build_osd_small.log 2>&1 || \
	  { grep -E '^%Error' $(COV_BUILD)/build_osd_small.log; \
	    echo "coverage: the post-processor testbench does not build, see $(COV_BUILD)/build_osd_small.log"; exit 1; }
	@$(TIMED) $(COV_BUILD)/build_osd_small.compile.time $(MAKE) --no-print-directory -C $(OSD_COV_OBJ) \
	  -f Vtb_osd.mk $(COV_CXX_FLAGS) Vtb_osd >> $(COV_BUILD)/build_osd_small.log 2>&1 || \
	  { grep -E 'error' $(COV_BUILD)/build_osd_small.log | head -n 20; \
	    echo "coverage: the post-processor testbench does not compile, see $(COV_BUILD)/build_osd_small.log"; exit 1; }
	@echo "coverage: built osd_small in $(call cpu_seconds,$(COV_BUILD)/build_osd_small.verilate.time) (Verilator)" \
	  "and $(call cpu_seconds,$(COV_BUILD)/build_osd_small.compile.time) (C++)"

$(OSD_COV_RUN_DIR)/osd_small/%.status: $(OSD_COV_OBJ)/Vtb_osd
	@mkdir -p $(@D)
	@ulimit -v $(COV_MEMORY_KB); $(TIMED) $(@D)/$*.time timeout $(COV_TIMEOUT) $< +TEST=$(basename $*) \
	  +verilator+seed+$(OSD_COV_SEED_$*) +verilator+rand+reset+2 +verilator+error+limit+100 \
	  +verilator+coverage+file+$(@D)/$*.dat > $(@D)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then echo "wall-clock limit of $(COV_TIMEOUT) s" >> $(@D)/$*.log; fi; \
	if [ $$status -eq 0 ] && ! grep -q '%Error' $(@D)/$*.log && \
	  grep -q "^TEST PASSED $(basename $*)$$" $(@D)/$*.log; \
	then echo pass > $@; else echo fail > $@; fi; \
	echo "coverage run osd_small/$* $$(cat $@) in $(call cpu_seconds,$(@D)/$*.time)"
