# Line and branch coverage of the RTL over the test list on the default build, measured with
# Verilator because the simulator counts none.

BUILD ?= build
JOBS  ?= $(shell nproc)

COV_BUILD     := $(BUILD)/coverage
COV_OBJ       := $(COV_BUILD)/obj
COV_BIN       := $(COV_OBJ)/Vtb
COV_RUN_DIR   := $(COV_BUILD)/run
COV_TIMEOUT   ?= 900
COV_MEMORY_KB ?= 4000000
COV_TARGET    ?= 90
COV_EXCLUDE   := dv/coverage/exclusions.txt
COV_MODEL_C   := dv/model/ajk_model.c dv/model/ajk_model_float.c dv/model/ajk_case.c \
                 dv/model/ajk_dpi.c
COV_FILES     := -f rtl/ajk.f -f rtl/ajk_checkers.f -f dv/formal/ajk_formal_checkers.f \
                 -f dv/tb/ajk_tb.f
COV_SOURCES   := $(shell cat rtl/ajk.f rtl/ajk_checkers.f dv/formal/ajk_formal_checkers.f \
                   dv/tb/ajk_tb.f | grep -v '^+') $(wildcard dv/tb/*.svh) $(COV_MODEL_C)

# Rows of the test list that run on the default build, as test.seedname:seed
COV_ROWS := $(shell awk 'NF >= 5 && $$1 ~ /^[a-z]/ && ($$4 == "all" || $$4 ~ /(^|,)default(,|$$)/) \
              { print $$1 "." $$2 ":" $$3 }' dv/tests/tests.list)
COV_RUNS := $(foreach r,$(COV_ROWS),$(firstword $(subst :, ,$(r))))
$(foreach r,$(COV_ROWS),$(eval COV_SEED_$(firstword $(subst :, ,$(r))) := $(lastword $(subst :, ,$(r)))))

# Slow (construction) code is compiled without optimization: it is most of the C++ and runs once.
COV_VERILATOR := verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style -Irtl/include -Idv/model -Idv/formal \
  --top-module tb --output-split 30000 -j $(JOBS) --build-jobs $(JOBS) \
  -CFLAGS -I$(abspath dv/model) -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1"

.PHONY: coverage coverage-build

coverage: coverage-build
	@rm -rf $(COV_RUN_DIR)
	@mkdir -p $(COV_RUN_DIR)
	@$(MAKE) --no-print-directory -f dv/coverage/coverage.mk BUILD=$(BUILD) -k -j$(JOBS) \
	  $(addprefix $(COV_RUN_DIR)/,$(addsuffix .status,$(COV_RUNS))) || true
	@python3 dv/coverage/coverage_report.py --runs $(COV_RUN_DIR) --tests dv/tests/tests.list \
	  --exclude $(COV_EXCLUDE) --target $(COV_TARGET) --out $(COV_BUILD) $(COV_RUNS)

coverage-build: $(COV_BIN)

$(COV_BIN): $(COV_SOURCES) rtl/ajk.f rtl/ajk_checkers.f dv/formal/ajk_formal_checkers.f \
            dv/tb/ajk_tb.f
	@mkdir -p $(COV_BUILD)
	@rm -rf $(COV_OBJ)
	@$(COV_VERILATOR) $(COV_FILES) $(COV_MODEL_C) -Mdir $(COV_OBJ) -o Vtb \
	  > $(COV_BUILD)/build.log 2>&1 || \
	  { grep -E '^%Error' $(COV_BUILD)/build.log; echo "coverage: the testbench does not build, see $(COV_BUILD)/build.log"; exit 1; }

# One run: the status file holds pass or fail, and the coverage data lands beside it. A failed
# $error is logged and the run goes on to the end, so that its coverage is still written. The
# memory cap stops a run that grows without bound before it starves the machine.
$(COV_RUN_DIR)/%.status: $(COV_BIN)
	@ulimit -v $(COV_MEMORY_KB); timeout $(COV_TIMEOUT) $(COV_BIN) +TEST=$(basename $*) +verilator+seed+$(COV_SEED_$*) \
	  +verilator+rand+reset+2 +verilator+error+limit+100 \
	  +verilator+coverage+file+$(COV_RUN_DIR)/$*.dat \
	  > $(COV_RUN_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then echo "wall-clock limit of $(COV_TIMEOUT) s" >> $(COV_RUN_DIR)/$*.log; fi; \
	if [ $$status -eq 0 ] && ! grep -q '%Error' $(COV_RUN_DIR)/$*.log && \
	  grep -q "^TEST PASSED $(basename $*)$$" $(COV_RUN_DIR)/$*.log; \
	then echo pass > $@; else echo fail > $@; fi; \
	echo "coverage run $* $$(cat $@)"
