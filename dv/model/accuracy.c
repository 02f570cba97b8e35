#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ajk_model.h"

/* RUN SETTINGS */
#define TRIALS_DEFAULT 10000
#define RATES          4
#define MAX_PAIRS      32

static const double rates[RATES] = {0.001, 0.002, 0.004, 0.008};
static const char *const codes[] = {"gross_144", "cluster_one_type", "cluster_two_types", "cluster_three_types"};

/* xorshift64*, one stream per code and rate */
static uint64_t next_random(uint64_t *state) {
  *state ^= *state >> 12;
  *state ^= *state << 25;
  *state ^= *state >> 27;
  return *state * 0x2545F4914F6CDD1Dull;
}

static double uniform(uint64_t *state) { return (double)(next_random(state) >> 11) * (1.0 / 9007199254740992.0); }

static uint64_t stream_seed(size_t code, int rate) { return 0x6A6B61ull + 1000003ull * code + 7919ull * (uint64_t)rate; }

static void draw_error(const ajk_case_t *c, double p, uint64_t *state, uint8_t *error) {
  for (int col = 0; col < c->columns; col++) error[col] = uniform(state) < p;
}

/* Loads a case at rate p: priors of every column group follow p. With plain
 * set, TYPES is written as 0, as the build without the cluster engine reads it.
 * With w_rem at 0 or above, every type takes W_REM = w_rem and W_PAIR = w_pair. */
static int load(const char *dir, const char *name, double p, int plain, int w_rem, int w_pair, ajk_case_t *c,
                ajk_model_t *m) {
  char path[1024];
  snprintf(path, sizeof(path), "%s/%s.case", dir, name);
  if (ajk_case_load(path, c) != 0) return -1;
  ajk_model_init(m, AJK_M_LANES_DEFAULT, !plain, 1, AJK_M_ENGINES_DEFAULT);
  for (int i = 0; i < c->writes; i++) {
    uint32_t addr = c->write_addr[i], data = c->write_data[i];
    if (w_rem >= 0 && addr >= 0x204 && addr < 0x280 && (addr & 7) == 4)
      data = ((uint32_t)w_rem & 0x3Fu) | ((uint32_t)w_pair & 0x3Fu) << 8;
    ajk_model_reg_write(m, addr, data, 0xF, 1);
  }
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

static size_t code_index(const char *name) {
  for (size_t n = 0; n < sizeof(codes) / sizeof(codes[0]); n++)
    if (strcmp(codes[n], name) == 0) return n;
  return sizeof(codes) / sizeof(codes[0]);
}

static int rate_index(double p) {
  for (int r = 0; r < RATES; r++)
    if (fabs(rates[r] - p) < 1e-9) return r;
  return RATES;
}

/* ACCEPTANCE TABLE */
static int table(const char *dir, int trials) {
  static ajk_case_t c;
  static ajk_model_t fixed_model, plain_model;
  static ajk_result_t res;
  uint8_t error[AJK_M_MAX_COLUMNS], syndrome[AJK_M_MAX_CHECKS];
  int passed = 0, failed = 0;

  printf("%-20s %8s %7s %7s %7s %7s %7s %s\n", "code", "p", "trials", "double", "fixed", "plain", "plain",
         "fixed within 10% + 3");
  printf("%-20s %8s %7s %7s %7s %7s %7s\n", "", "", "", "", "", "fixed", "double");
  for (size_t n = 0; n < sizeof(codes) / sizeof(codes[0]); n++)
    for (int r = 0; r < RATES; r++) {
      if (load(dir, codes[n], rates[r], 1, -1, 0, &c, &plain_model) != 0 ||
          load(dir, codes[n], rates[r], 0, -1, 0, &c, &fixed_model) != 0) {
        printf("%s: case does not load or commit\n", codes[n]);
        failed++;
        continue;
      }
      uint64_t state = stream_seed(n, r);
      int count_double = 0, count_fixed = 0, count_plain = 0, count_plain_double = 0;
      for (int trial = 0; trial < trials; trial++) {
        draw_error(&c, rates[r], &state, error);
        ajk_model_syndrome(&fixed_model.cfg, error, syndrome);
        ajk_model_decode(&fixed_model, syndrome, 0, AJK_MODE_DOUBLE, -1, &res);
        count_double += failure(&c, &res, error);
        ajk_model_decode(&fixed_model, syndrome, 0, AJK_MODE_FIXED, -1, &res);
        count_fixed += failure(&c, &res, error);
        ajk_model_decode(&plain_model, syndrome, 0, AJK_MODE_FIXED, -1, &res);
        count_plain += failure(&c, &res, error);
        ajk_model_decode(&plain_model, syndrome, 0, AJK_MODE_DOUBLE, -1, &res);
        count_plain_double += failure(&c, &res, error);
      }
      int within = abs(count_fixed - count_double) <= count_double / 10 + 3;
      printf("%-20s %8g %7d %7d %7d %7d %7d %s\n", codes[n], rates[r], trials, count_double, count_fixed,
             count_plain, count_plain_double, within ? "yes" : "NO");
      if (within)
        passed++;
      else
        failed++;
    }
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}

/* WEIGHT SWEEP */
/* Double-precision failures of one code at one rate as plain BP, with the
 * case's own weights and with each weight pair given to every type. A code
 * and rate of the table decode on the table's error stream. */
static int sweep(const char *dir, int trials, const char *name, double p, int pairs, char **pair_text) {
  static ajk_case_t c;
  static ajk_model_t model;
  static ajk_result_t res;
  uint8_t error[AJK_M_MAX_COLUMNS], syndrome[AJK_M_MAX_CHECKS];
  size_t n = code_index(name);
  int r = rate_index(p);

  printf("%-20s %8s %7s %7s %7s %7s\n", "code", "p", "W_REM", "W_PAIR", "trials", "double");
  for (int k = -2; k < pairs; k++) {
    int w_rem = -1, w_pair = 0;
    if (k >= 0 && (sscanf(pair_text[k], "%d/%d", &w_rem, &w_pair) != 2 || w_rem < 0 || w_rem > 31 ||
                   w_pair < -32 || w_pair > 31)) {
      printf("sweep: weight pair %s is not W_REM/W_PAIR in sixteenths\n", pair_text[k]);
      return 1;
    }
    if (load(dir, name, p, k == -2, w_rem, w_pair, &c, &model) != 0) {
      printf("%s: case does not load or commit\n", name);
      return 1;
    }
    uint64_t state = stream_seed(n, r);
    int count = 0;
    for (int trial = 0; trial < trials; trial++) {
      draw_error(&c, p, &state, error);
      ajk_model_syndrome(&model.cfg, error, syndrome);
      ajk_model_decode(&model, syndrome, 0, AJK_MODE_DOUBLE, -1, &res);
      count += failure(&c, &res, error);
    }
    if (k < 0)
      printf("%-20s %8g %7s %7s %7d %7d\n", name, p, k == -2 ? "plain" : "case", k == -2 ? "plain" : "case", trials,
             count);
    else
      printf("%-20s %8g %7d %7d %7d %7d\n", name, p, w_rem, w_pair, trials, count);
  }
  return 0;
}

/* TRACE */
/* The first trial after skip ones that the double model fails with the case's
 * weights and decodes as plain BP, iteration by iteration. */
static int trace(const char *dir, const char *name, double p, int skip) {
  static ajk_case_t c;
  static ajk_model_t cluster_model, plain_model;
  static ajk_result_t res, plain_res;
  uint8_t error[AJK_M_MAX_COLUMNS], syndrome[AJK_M_MAX_CHECKS];
  size_t n = code_index(name);
  int r = rate_index(p);
  if (load(dir, name, p, 1, -1, 0, &c, &plain_model) != 0 || load(dir, name, p, 0, -1, 0, &c, &cluster_model) != 0) {
    printf("trace: %s at p = %g does not load\n", name, p);
    return 1;
  }
  uint64_t state = stream_seed(n, r);
  for (int trial = 0; trial < 100000; trial++) {
    draw_error(&c, p, &state, error);
    ajk_model_syndrome(&cluster_model.cfg, error, syndrome);
    ajk_model_decode(&cluster_model, syndrome, 0, AJK_MODE_DOUBLE, -1, &res);
    ajk_model_decode(&plain_model, syndrome, 0, AJK_MODE_DOUBLE, -1, &plain_res);
    if (!failure(&c, &res, error) || failure(&c, &plain_res, error) || skip-- > 0) continue;

    printf("trial %d of %s at p = %g: clusters %s after %d iterations, plain BP converges after %d\n", trial, name,
           p, res.converged ? "converge to a logical error" : "do not converge", res.iterations,
           plain_res.iterations);
    printf("error columns:");
    for (int col = 0; col < c.columns; col++)
      if (error[col]) printf(" %d", col);
    printf("\n%4s %8s %8s  %s\n", "t", "residual", "weight", "posterior (nats) of the error columns, then flips");
    for (int t = 1; t <= res.iterations; t++) {
      ajk_result_t step;
      ajk_model_decode(&cluster_model, syndrome, 0, AJK_MODE_DOUBLE, t, &step);
      int weight = 0;
      for (int col = 0; col < c.columns; col++) weight += step.correction[col];
      printf("%4d %8d %8d ", t, step.residual, weight);
      for (int col = 0; col < c.columns; col++)
        if (error[col]) printf(" %d:%.2f", col, step.posterior_real[col]);
      printf(" |");
      for (int col = 0; col < c.columns; col++)
        if (step.correction[col] && !error[col]) printf(" %d:%.2f", col, step.posterior_real[col]);
      printf("\n");
    }
    return 0;
  }
  printf("trace: no trial of %s at p = %g fails with clusters and passes plain\n", name, p);
  return 1;
}

int main(int argc, char **argv) {
  const char *dir = argc > 1 ? argv[1] : "dv/tests/cases";
  int trials = argc > 2 ? atoi(argv[2]) : TRIALS_DEFAULT;
  if (argc > 5 && strcmp(argv[3], "sweep") == 0) return sweep(dir, trials, argv[4], atof(argv[5]), argc - 6, argv + 6);
  if (argc > 5 && strcmp(argv[3], "trace") == 0)
    return trace(dir, argv[4], atof(argv[5]), argc > 6 ? atoi(argv[6]) : 0);
  if (argc > 3) {
    printf("usage: accuracy [CASE_DIR [TRIALS [sweep CASE P W_REM/W_PAIR... | trace CASE P [SKIP]]]]\n");
    return 1;
  }
  return table(dir, trials);
}
