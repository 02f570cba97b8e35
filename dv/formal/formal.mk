# Proofs of the syndrome input, the output buffers and the sequencer, and of the post-processor's
# chain and result order, with cover runs that show the proof environments are not vacuous.
# Every task runs in its own folder.

BUILD ?= build
JOBS  ?= $(shell nproc)
SUB_JOBS ?= $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))

FORMAL_DIR     := dv/formal
FORMAL_BUILD   := $(abspath $(BUILD))/formal
FORMAL_TASKS   := host_input/prove host_input/cover \
                  host_output/prove_soft host_output/prove_no_soft \
                  host_output/data_no_soft host_output/soft_data \
                  host_output/cover \
                  seq/prove_plain seq/prove_cluster seq/prove_fold2 \
                  seq/progress_plain seq/progress_cluster seq/progress_fold2 \
                  seq/beats_plain seq/beats_cluster seq/beats_fold2 \
                  seq/cover_plain seq/cover_cluster seq/cover_fold2 \
                  vnu/own vnu/values vnu/cover \
                  osd_elim/prove osd_elim/cover \
                  osd_pair/order osd_pair/order_full osd_pair/progress osd_pair/cover \
                  osd_pair/cover_small
# Every process of a task may use FORMAL_CPU_LIMIT seconds of CPU. The wall-clock limit only
# catches a hang, because a loaded machine stretched tasks of 60 to 130 CPU seconds past 600 s.
# The limit is twenty minutes, because pdr's time on osd_pair/progress is not repeatable: runs of
# the same model took from under one to under five CPU minutes, and one gave no answer in ten.
FORMAL_CPU_LIMIT ?= 1200
FORMAL_TIMEOUT   ?= 3600
# the peak memory of each task goes on its time line too, for the summary
FORMAL_TIMED    = /usr/bin/time -f '%U %S %e %M' -o

.PHONY: formal formal-run

formal:
	@rm -rf $(FORMAL_BUILD)
	@mkdir -p $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -f Makefile BUILD=$(BUILD) -k $(SUB_JOBS) \
	  $(addprefix $(FORMAL_BUILD)/,$(addsuffix .done,$(subst /,.,$(FORMAL_TASKS)))) || true
	@echo "formal: $(call cpu_total,$(FORMAL_BUILD))"
	@python3 $(FORMAL_DIR)/formal_summary.py $(FORMAL_BUILD) $(subst /,.,$(FORMAL_TASKS))

$(FORMAL_BUILD)/%.done:
	@cd $(FORMAL_DIR) && ulimit -t $(FORMAL_CPU_LIMIT) && $(FORMAL_TIMED) $(FORMAL_BUILD)/$*.time timeout $(FORMAL_TIMEOUT) \
	  sby -f $(word 1,$(subst ., ,$*)).sby -d $(FORMAL_BUILD)/$* $(word 2,$(subst ., ,$*)) \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	  echo "$$?" > $@; echo "$* finished ($$(cat $@)) in $(call cpu_seconds,$(FORMAL_BUILD)/$*.time)"

# One task by hand: make formal-run FORMAL_TASK=seq/prove_plain
formal-run:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && sby -f $(firstword $(subst /, ,$(FORMAL_TASK))).sby \
	  -d $(FORMAL_BUILD)/$(subst /,.,$(FORMAL_TASK)) $(lastword $(subst /, ,$(FORMAL_TASK)))
