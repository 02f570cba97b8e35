# Reference model self-test and accuracy run.

MODEL_DIR     := dv/model
MODEL_BUILD   := $(BUILD)/model
MODEL_CFLAGS  := -std=c99 -O2 -Wall -Wextra -Werror -I$(MODEL_DIR)
MODEL_SRCS    := $(MODEL_DIR)/ajk_model.c $(MODEL_DIR)/ajk_model_float.c $(MODEL_DIR)/ajk_case.c
MODEL_HDRS    := $(MODEL_DIR)/ajk_model.h
CASES_DIR     := dv/tests/cases
ACC_TRIALS    ?= 10000

.PHONY: model-test model-crosscheck model-accuracy cases-check

test: model-test model-crosscheck

$(MODEL_BUILD)/ajk_model_test: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/ajk_model_test.c $(MODEL_DIR)/ajk_dpi.c
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -c $(MODEL_DIR)/ajk_dpi.c -o $(MODEL_BUILD)/ajk_dpi.o
	$(CC) $(MODEL_CFLAGS) $(MODEL_SRCS) $(MODEL_DIR)/ajk_model_test.c -lm -o $@

model-test: $(MODEL_BUILD)/ajk_model_test
	$< $(CASES_DIR)

# A second implementation in Python decodes every case in both schedules and
# compares with the C model through the DPI functions. It also compares the
# commit code and the cluster pass table of every case for 1 to 4 engines.
$(MODEL_BUILD)/libajk_model.so: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/ajk_dpi.c
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -fPIC -shared $(MODEL_SRCS) $(MODEL_DIR)/ajk_dpi.c -lm -o $@

model-crosscheck: $(MODEL_BUILD)/libajk_model.so
	python3 $(MODEL_DIR)/crosscheck.py $< $(CASES_DIR) --errors 2

$(MODEL_BUILD)/accuracy: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/accuracy.c
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) $(MODEL_SRCS) $(MODEL_DIR)/accuracy.c -lm -o $@

model-accuracy: $(MODEL_BUILD)/accuracy
	$< $(CASES_DIR) $(ACC_TRIALS)

# Double-precision failures of the two-type code at one rate over a few weight pairs (W_REM/W_PAIR
# in sixteenths), on the error stream of model-accuracy, and the trace of one trial that clusters
# fail and plain BP decodes. Neither runs in CI.
SWEEP_CASE    ?= cluster_two_types
SWEEP_RATE    ?= 0.008
SWEEP_WEIGHTS ?= 8/16 7/14 6/12 5/10 4/8 3/6 2/4 4/16 4/12 4/4 6/8 6/6 6/4 7/6 7/4 5/4
TRACE_SKIP    ?= 0

.PHONY: accuracy-sweep accuracy-trace

accuracy-sweep: $(MODEL_BUILD)/accuracy
	$< $(CASES_DIR) $(ACC_TRIALS) sweep $(SWEEP_CASE) $(SWEEP_RATE) $(SWEEP_WEIGHTS)

accuracy-trace: $(MODEL_BUILD)/accuracy
	$< $(CASES_DIR) $(ACC_TRIALS) trace $(SWEEP_CASE) $(SWEEP_RATE) $(TRACE_SKIP)

# Regenerates the cases into a scratch folder and compares them with the committed ones.
cases-check:
	@mkdir -p $(BUILD)/cases
	python3 dv/scripts/gen_cases.py --out $(BUILD)/cases
	diff -r $(CASES_DIR) $(BUILD)/cases
