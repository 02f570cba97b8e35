# Post-processor reference model self-test.

OSD_MODEL_DIR    := dv/model
OSD_MODEL_BUILD  := $(BUILD)/osd_model
OSD_MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -Werror -I$(OSD_MODEL_DIR)
OSD_MODEL_SRCS   := $(OSD_MODEL_DIR)/ajk_osd_model.c $(OSD_MODEL_DIR)/ajk_osd_dpi.c
OSD_MODEL_CASES  := dv/tests/cases

.PHONY: osd-model-test

test: osd-model-test

$(OSD_MODEL_BUILD)/ajk_osd_model_test: $(OSD_MODEL_SRCS) $(OSD_MODEL_DIR)/ajk_osd_model.h \
  $(OSD_MODEL_DIR)/ajk_osd_model_test.c
	@mkdir -p $(OSD_MODEL_BUILD)
	$(CC) $(OSD_MODEL_CFLAGS) $(OSD_MODEL_SRCS) $(OSD_MODEL_DIR)/ajk_osd_model_test.c -o $@

osd-model-test: $(OSD_MODEL_BUILD)/ajk_osd_model_test
	$< $(OSD_MODEL_CASES)
