#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ajk_model.h"

/* RUN SETTINGS */
#define TRIALS_DEFAULT 10000
#define RATES          4

static const double rates[RATES] = {0.001, 0.002, 0.004, 0.008};
static const char *const codes[] = {"gross_144", "cluster_one_type"};

/* xorshift64*, one stream per code and rate */
static uint64_t next_random(uint64_t *state) {
  *state ^= *state >> 12;
  *state ^= *state << 25;
  *state ^= *state >> 27;
  return *state * 0x2545F4914F6CDD1Dull;
}

static double uniform(uint64_t *state) { return (double)(next_random(state) >> 11) * (1.0 / 9007199254740992.0); }

/* Loads a case at rate p: priors of every column group follow p. With plain
 * set, TYPES is written as 0, as the build without the cluster engine reads it. */
static int load(const char *dir, const char *name, double p, int plain, ajk_case_t *c, ajk_model_t *m) {
  char path[1024];
  snprintf(path, sizeof(path), "%s/%s.case", dir, name);
  if (ajk_case_load(path, c) != 0) return -1;
  ajk_model_init(m, AJK_M_LANES_DEFAULT, !plain, 1, AJK_M_ENGINES_DEFAULT);
  for (int i = 0; i < c->writes; i++) ajk_model_reg_write(m, c->write_addr[i], c->write_data[i], 0xF, 1);
  int prior = (int)lround(8.0 * log((1.0 - p) / p));
  if (prior > AJK_M_LLR_MAX) prior = AJK_M_LLR_MAX;
  for (int g = 0; g < AJK_M_MAX_COLS; g++) {
    ajk_model_reg_write(m, 0x040 + 4u * (uint32_t)g, (uint32_t)prior & 0x3FFu, 0xF, 1);
    ajk_model_set_real_prior(m, g, log((1.0 - p) / p));
  }
  return ajk_model_commit(m);
}

static int failure(const ajk_case_t *c, const ajk_result_t *res, const uint8_t *error) {
  return !res->converged || ajk_case_logical_failure(c, error, res->correction);
}

int main(int argc, char **argv) {
  const char *dir = argc > 1 ? argv[1] : "dv/tests/cases";
  int trials = argc > 2 ? atoi(argv[2]) : TRIALS_DEFAULT;
  static ajk_case_t c;
  static ajk_model_t fixed_model, plain_model;
  static ajk_result_t res;
  uint8_t error[AJK_M_MAX_COLUMNS], syndrome[AJK_M_MAX_CHECKS];
  int passed = 0, failed = 0;

  printf("%-18s %8s %7s %7s %7s %7s %s\n", "code", "p", "trials", "double", "fixed", "plain", "fixed within 10% + 3");
  for (size_t n = 0; n < sizeof(codes) / sizeof(codes[0]); n++)
    for (int r = 0; r < RATES; r++) {
      if (load(dir, codes[n], rates[r], 1, &c, &plain_model) != 0 ||
          load(dir, codes[n], rates[r], 0, &c, &fixed_model) != 0) {
        printf("%s: case does not load or commit\n", codes[n]);
        failed++;
        continue;
      }
      uint64_t state = 0x6A6B61ull + 1000003ull * n + 7919ull * (uint64_t)r;
      int count_double = 0, count_fixed = 0, count_plain = 0;
      for (int trial = 0; trial < trials; trial++) {
        for (int col = 0; col < c.columns; col++) error[col] = uniform(&state) < rates[r];
        ajk_model_syndrome(&fixed_model.cfg, error, syndrome);
        ajk_model_decode(&fixed_model, syndrome, 0, AJK_MODE_DOUBLE, -1, &res);
        count_double += failure(&c, &res, error);
        ajk_model_decode(&fixed_model, syndrome, 0, AJK_MODE_FIXED, -1, &res);
        count_fixed += failure(&c, &res, error);
        ajk_model_decode(&plain_model, syndrome, 0, AJK_MODE_FIXED, -1, &res);
        count_plain += failure(&c, &res, error);
      }
      int within = abs(count_fixed - count_double) <= count_double / 10 + 3;
      printf("%-18s %8g %7d %7d %7d %7d %s\n", codes[n], rates[r], trials, count_double, count_fixed,
             count_plain, within ? "yes" : "NO");
      if (within)
        passed++;
      else
        failed++;
    }
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
