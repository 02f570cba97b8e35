# Line, branch and functional coverage of the top-level tests, measured with Verilator because
# the simulator counts none. Every shipped build is compiled and its data merged, so that the
# branches of the builds without the cluster engine or the soft output are measured too.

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
# The default build runs every row of the test list that names it, except the reduced accuracy
# run, which is the longest and reaches no line, branch or bin that the others miss, and soak,
# whose 3,000 jobs ran past the 15-minute limit of a coverage run. soak_reset runs the same
# generator with resets and is measured instead. make test runs both in every build they name.
# The other two builds run the tests that reach what differs in them: plain rows only, the register image
# without cluster types, and output buffers without a soft stream.
COV_BUILDS            := default no_cluster no_soft
COV_PARAMS_default    :=
COV_PARAMS_no_cluster := -GCLUSTER_ENABLE=0
COV_PARAMS_no_soft    := -GSOFT_OUTPUT_ENABLE=0

COV_TESTS_default    := $(shell awk 'NF >= 5 && $$1 ~ /^[a-z]/ && $$1 != "accuracy_reduced" && $$1 != "soak" && \
                          ($$4 == "all" || $$4 ~ /(^|,)default(,|$$)/) { print $$1 "." $$2 }' \
                          $(COV_TEST_LIST))
COV_TESTS_no_cluster := reg_access.base commit_rules.base decode_random_codes.third \
                        layered_plain_9x9.base abort_in_check.base packet_errors.base \
                        stress.base
COV_TESTS_no_soft    := reg_access.base output_backpressure.base reconfig_soft_waiting.base \
                        abort_result_waiting.base cluster_one_type.base packet_errors.base \
                        stress.third

# Seeds of the test list, as COV_SEED_test.seedname
$(foreach r,$(shell awk 'NF >= 5 && $$1 ~ /^[a-z]/ { print $$1 "." $$2 ":" $$3 }' \
    $(COV_TEST_LIST)),$(eval COV_SEED_$(firstword $(subst :, ,$(r))) := $(lastword $(subst :, ,$(r)))))

COV_RUNS := $(foreach b,$(COV_BUILDS),$(addprefix $(b)/,$(COV_TESTS_$(b))))

cov_build = $(patsubst %/,%,$(dir $(1)))
cov_test  = $(basename $(notdir $(1)))
cov_seed  = $(COV_SEED_$(notdir $(1)))

# Slow (construction) code is compiled without optimization: it is most of the C++ and runs once.
# The three builds run side by side, each with a third of the jobs, because the compile of one
# keeps only about two cores busy and three at full width would not fit in memory. Beside other
# targets in a parallel make call each build is one job of the jobserver and compiles one file at
# a time, because a compile of the default build takes up to 5 GB.
COV_BUILD_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),1,$(shell echo $$(( ($(JOBS) + 2) / 3 ))))
COV_VERILATOR = verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style -Irtl/include -Idv/model -Idv/formal \
  --top-module tb --output-split 30000 -j $(COV_BUILD_JOBS) --build-jobs $(COV_BUILD_JOBS) \
  -CFLAGS -I$(abspath dv/model) -MAKEFLAGS "-j$(COV_BUILD_JOBS) OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1"

.PHONY: coverage coverage-build

coverage: coverage-build
	@missing=""; for run in $(COV_RUNS); do \
	  if [ -z "$$(awk -v key=$${run#*/} '$$1 "." $$2 == key' $(COV_TEST_LIST))" ]; then \
	    missing="$$missing $$run"; fi; done; \
	if [ -n "$$missing" ]; then echo "coverage: not in $(COV_TEST_LIST):$$missing"; exit 1; fi
	@rm -rf $(COV_RUN_DIR)
	@$(MAKE) --no-print-directory -f dv/coverage/coverage.mk BUILD=$(BUILD) -k $(SUB_JOBS) \
	  $(addprefix $(COV_RUN_DIR)/,$(addsuffix .status,$(COV_RUNS))) || true
	@python3 dv/coverage/coverage_report.py --runs $(COV_RUN_DIR) --tests $(COV_TEST_LIST) \
	  --exclude $(COV_EXCLUDE) --target $(COV_TARGET) --out $(COV_BUILD) $(COV_RUNS)

coverage-build:
	@$(MAKE) --no-print-directory -f dv/coverage/coverage.mk BUILD=$(BUILD) JOBS=$(JOBS) \
	  COV_BUILD_JOBS=$(COV_BUILD_JOBS) $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(words $(COV_BUILDS))) \
	  $(foreach b,$(COV_BUILDS),$(COV_BUILD)/obj_$(b)/Vtb)

$(COV_BUILD)/obj_%/Vtb: $(COV_SOURCES)
	@mkdir -p $(COV_BUILD)
	@rm -rf $(COV_BUILD)/obj_$*
	@$(COV_VERILATOR) $(COV_PARAMS_$*) $(COV_FILES) $(COV_MODEL_C) -Mdir $(COV_BUILD)/obj_$* -o Vtb \
	  > $(COV_BUILD)/build_$*.log 2>&1 || \
	  { grep -E '^%Error' $(COV_BUILD)/build_$*.log; \
	    echo "coverage: the $* testbench does not build, see $(COV_BUILD)/build_$*.log"; exit 1; }
	@echo "coverage: built $*"

# One run: the status file holds pass or fail, and the coverage data lands beside it. A failed
# $error is logged and the run goes on to the end, so that its coverage is still written. The
# memory cap stops a run that grows without bound before it starves the machine.
.SECONDEXPANSION:
$(COV_RUN_DIR)/%.status: $$(COV_BUILD)/obj_$$(call cov_build,$$*)/Vtb
	@mkdir -p $(@D)
	@ulimit -v $(COV_MEMORY_KB); timeout $(COV_TIMEOUT) $< +TEST=$(call cov_test,$*) \
	  +verilator+seed+$(call cov_seed,$*) +verilator+rand+reset+2 +verilator+error+limit+100 \
	  +verilator+coverage+file+$(COV_RUN_DIR)/$*.dat \
	  > $(COV_RUN_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then echo "wall-clock limit of $(COV_TIMEOUT) s" >> $(COV_RUN_DIR)/$*.log; fi; \
	if [ $$status -eq 0 ] && ! grep -q '%Error' $(COV_RUN_DIR)/$*.log && \
	  grep -q "^TEST PASSED $(call cov_test,$*)$$" $(COV_RUN_DIR)/$*.log; \
	then echo pass > $@; else echo fail > $@; fi; \
	echo "coverage run $* $$(cat $@)"
