#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "ajk_model.h"

/* Simulators may build this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

/* STATE */
static ajk_case_t acc_case;
static ajk_model_t acc_cluster;  /* default build */
static ajk_model_t acc_plain;    /* build without the cluster engine */
static ajk_result_t acc_result[2];
static uint64_t acc_state;
static int acc_ppm;
static int acc_prior;
static int acc_open;
static uint8_t acc_error[AJK_M_MAX_COLUMNS];
static uint8_t acc_syndrome[AJK_M_MAX_CHECKS];
static uint8_t judge_error[AJK_M_MAX_COLUMNS];
static uint8_t judge_correction[AJK_M_MAX_COLUMNS];

/* One model as the decoder's accuracy test loads it: the case's writes, then the prior of
   the rate on every column group. */
static int load_model(ajk_model_t *m, int cluster_enable, int engines) {
  ajk_model_init(m, AJK_M_LANES_DEFAULT, cluster_enable, 1, engines);
  for (int i = 0; i < acc_case.writes; i++)
    ajk_model_reg_write(m, acc_case.write_addr[i], acc_case.write_data[i], 0xF, 1);
  for (int g = 0; g < AJK_M_MAX_COLS; g++)
    ajk_model_reg_write(m, 0x040 + 4u * (uint32_t)g, (uint32_t)acc_prior & 0x3FFu, 0xF, 1);
  return ajk_model_commit(m);
}

/* ERROR STREAM */
/* The stream of the decoder's accuracy test: xorshift64* seeded with FNV-1a of
   "SEED/CASE/PPM", one draw a column, an error when the draw modulo 10^6 is below the rate. */
static void seed_stream(const char *key) {
  acc_state = 0xCBF29CE484222325ull;
  for (const char *c = key; *c; c++) {
    acc_state ^= (uint64_t)(int64_t)(signed char)*c;
    acc_state *= 0x100000001B3ull;
  }
  if (acc_state == 0) acc_state = 1;
}

static int draw(void) {
  acc_state ^= acc_state >> 12;
  acc_state ^= acc_state << 25;
  acc_state ^= acc_state >> 27;
  uint64_t x = (acc_state * 0x2545F4914F6CDD1Dull) >> 11;
  return (x % 1000000ull) < (uint64_t)acc_ppm;
}

/* FAILURE */
/* A syndrome mismatch or a logical error of the residue. */
static int failure(const uint8_t *error, const uint8_t *correction) {
  uint8_t want[AJK_M_MAX_CHECKS], got[AJK_M_MAX_CHECKS];
  int checks = ajk_model_syndrome(&acc_cluster.cfg, error, want);
  ajk_model_syndrome(&acc_cluster.cfg, correction, got);
  for (int c = 0; c < checks; c++)
    if (want[c] != got[c]) return 1;
  return ajk_case_logical_failure(&acc_case, error, correction);
}

/* RUN */
/* Loads the case at the rate in parts per million and seeds the error stream with
   "SEED/CASE/PPM". Returns 0, or -1 when the case does not load or either model refuses it. */
int osd_accuracy_open(const char *path, const char *seed_name, const char *case_name, int ppm) {
  char key[512];
  double p = ppm / 1.0e6;
  acc_open = 0;
  if (ppm <= 0 || ppm >= 1000000 || ajk_case_load(path, &acc_case) != 0) return -1;
  acc_ppm = ppm;
  acc_prior = (int)lround(log((1.0 - p) / p) * 8.0);
  if (acc_prior > AJK_M_LLR_MAX) acc_prior = AJK_M_LLR_MAX;
  if (load_model(&acc_cluster, 1, AJK_M_ENGINES_DEFAULT) != 0 || load_model(&acc_plain, 0, 1) != 0) return -1;
  if (acc_cluster.cfg.columns != acc_case.columns) {
    fprintf(stderr, "osd_accuracy_open: %s has %d columns, the model %d\n", path, acc_case.columns,
            acc_cluster.cfg.columns);
    return -1;
  }
  snprintf(key, sizeof(key), "%s/%s/%d", seed_name, case_name, ppm);
  seed_stream(key);
  acc_open = 1;
  return 0;
}

int osd_accuracy_prior(void) { return acc_prior; }
int osd_accuracy_columns(void) { return acc_open ? acc_cluster.cfg.columns : 0; }
int osd_accuracy_rows(void) { return acc_open ? acc_cluster.cfg.checks : 0; }

/* Draws the next trial's error and decodes its syndrome on both fixed-point models. */
int osd_accuracy_trial(void) {
  if (!acc_open) return -1;
  for (int c = 0; c < acc_cluster.cfg.columns; c++) acc_error[c] = (uint8_t)draw();
  ajk_model_syndrome(&acc_cluster.cfg, acc_error, acc_syndrome);
  if (ajk_model_decode(&acc_cluster, acc_syndrome, 0, AJK_MODE_FIXED, -1, &acc_result[0]) != 0 ||
      ajk_model_decode(&acc_plain, acc_syndrome, 0, AJK_MODE_FIXED, -1, &acc_result[1]) != 0)
    return -1;
  return 0;
}

int osd_accuracy_error(int column) {
  return (column >= 0 && column < AJK_M_MAX_COLUMNS) ? acc_error[column] : 0;
}

int osd_accuracy_syndrome(int check) {
  return (check >= 0 && check < AJK_M_MAX_CHECKS) ? acc_syndrome[check] : 0;
}

/* Model 0 is the default build, 1 the build without the cluster engine. */
int osd_accuracy_decoder_failure(int model) {
  return failure(acc_error, acc_result[model != 0].correction);
}

int osd_accuracy_soft_beats(int model) { return acc_result[model != 0].soft_beats; }

uint64_t osd_accuracy_soft_beat(int model, int beat) {
  const ajk_result_t *res = &acc_result[model != 0];
  return (beat >= 0 && beat < res->soft_beats) ? res->soft_beat[beat] : 0;
}

/* JUDGE */
/* Error and correction of an earlier trial, set column by column, then judged as above. */
void osd_accuracy_judge_clear(void) {
  memset(judge_error, 0, sizeof(judge_error));
  memset(judge_correction, 0, sizeof(judge_correction));
}

void osd_accuracy_judge_set(int column, int error, int correction) {
  if (column < 0 || column >= AJK_M_MAX_COLUMNS) return;
  judge_error[column] = (uint8_t)(error & 1);
  judge_correction[column] = (uint8_t)(correction & 1);
}

int osd_accuracy_judge(void) { return failure(judge_error, judge_correction); }

#ifdef __cplusplus
}
#endif
