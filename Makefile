# Ajka-GBP build and test entry points.

SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
# A sub-make joins the jobserver of a parallel call (make -j), and starts JOBS jobs of its own
# otherwise, so that targets given together share the cores.
SUB_JOBS     = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))
.DEFAULT_GOAL := all

include tools/tools.mk

# CPU TIME
# A timed command writes its user, system and wall seconds to the file named first, and
# cpu_seconds reads them back for the run's result line.
TIMED       = /usr/bin/time -f '%U %S %e' -o
cpu_seconds = $$(tail -n 1 $(1) 2>/dev/null | awk '{ printf "%.0f s wall, %.0f s CPU", $$3, $$1 + $$2 }')
# total CPU minutes of the time files under a folder
cpu_total   = $$(find $(1) -name '*.time' -exec tail -q -n 1 {} + 2>/dev/null | \
                awk '{ cpu += $$1 + $$2 } END { printf "%.1f CPU minutes", cpu / 60 }')

RTL_F       := rtl/ajk.f
TOP         := ajk_top
BUILDS      := default no_cluster no_soft
PARAMS_default    :=
PARAMS_no_cluster := -GCLUSTER_ENABLE=0
PARAMS_no_soft    := -GSOFT_OUTPUT_ENABLE=0

# Engine counts besides the default, not shipped, checked by lint and elab too
CHECK_BUILDS      := $(BUILDS) engines1 engines2 engines4
PARAMS_engines1   := -GCLU_ENGINES=1
PARAMS_engines2   := -GCLU_ENGINES=2
PARAMS_engines4   := -GCLU_ENGINES=4

.PHONY: all lint test elab model clean

all: lint test elab

# LINT, every build side by side
lint:
	@$(MAKE) --no-print-directory $(SUB_JOBS) $(addprefix lint-verilator-,$(CHECK_BUILDS)) \
	  $(addprefix lint-slang-,$(CHECK_BUILDS))
	@echo "lint: Verilator and slang clean on $(CHECK_BUILDS)"

lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	@$(TIMED) $(BUILD)/lint/verilator_$*.time verilator --lint-only -Wall -Irtl/include rtl/lint_waivers.vlt \
	  -f $(RTL_F) --top-module $(TOP) $(PARAMS_$*) && \
	  echo "lint verilator $*: clean in $(call cpu_seconds,$(BUILD)/lint/verilator_$*.time)"

lint-slang-%:
	@mkdir -p $(BUILD)/lint
	@$(TIMED) $(BUILD)/lint/slang_$*.time slang -Irtl/include -f $(RTL_F) --top $(TOP) $(PARAMS_$*) -Wextra -Werror -q && \
	  echo "lint slang $*: clean in $(call cpu_seconds,$(BUILD)/lint/slang_$*.time)"

# STRUCTURAL CHECK
elab:
	@$(MAKE) --no-print-directory $(SUB_JOBS) $(addprefix elab-,$(CHECK_BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@$(TIMED) $(BUILD)/elab/elab_$*.time $(call ELAB_CHECK,$(TOP),$(RTL_F)) $(PARAMS_$*) > $(BUILD)/elab/elab_$*.log 2>&1; \
	  status=$$?; tail -n 20 $(BUILD)/elab/elab_$*.log; \
	  if [ $$status -eq 0 ]; then echo "elab $*: no latch, loop, undriven or multiply driven net" \
	    "in $(call cpu_seconds,$(BUILD)/elab/elab_$*.time)"; fi; \
	  exit $$status

clean:
	rm -rf $(BUILD)

# generated cases must match their generator
test: cases-check

include dv/model/model.mk
include dv/dv.mk
include dv/accuracy.mk
include dv/unit/clu/clu.mk
include dv/unit/osd_elim/osd_elim.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include dv/osd/osd.mk
include dv/osd/osd_accuracy.mk
include dv/osd/chain/chain.mk
include dv/formal/formal.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gl.mk
