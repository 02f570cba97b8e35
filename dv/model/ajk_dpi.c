#include <math.h>
#include <stdint.h>
#include <string.h>

#include "ajk_model.h"

/* Simulators may build this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

/* STATE */
static ajk_model_t model;
static int model_ready;
static ajk_result_t result;
static ajk_case_t loaded_case;
static uint8_t syndrome[AJK_M_MAX_CHECKS];
static uint8_t error[AJK_M_MAX_COLUMNS];
static ajk_pass_in_t pass_in;
static ajk_pass_out_t pass_out;

static int in_range(int value, int limit) { return value >= 0 && value < limit; }

/* Default build until ajk_dpi_reset names one. */
static void ensure(void) {
  if (model_ready) return;
  ajk_model_init(&model, AJK_M_LANES_DEFAULT, 1, 1, AJK_M_ENGINES_DEFAULT);
  model_ready = 1;
}

/* BUILD AND REGISTERS */

void ajk_dpi_reset(int lanes, int cluster_enable, int soft_enable, int engines) {
  ajk_model_init(&model, lanes, cluster_enable, soft_enable, engines);
  model_ready = 1;
  memset(&result, 0, sizeof(result));
  memset(syndrome, 0, sizeof(syndrome));
  memset(error, 0, sizeof(error));
}

int ajk_dpi_reg_write(unsigned addr, unsigned data, unsigned strb, int idle) {
  ensure();
  return ajk_model_reg_write(&model, addr, data, strb, idle);
}

unsigned ajk_dpi_reg_read(unsigned addr, int idle) {
  ensure();
  uint32_t data;
  ajk_model_reg_read(&model, addr, idle, &data);
  return data;
}

int ajk_dpi_reg_read_resp(unsigned addr) {
  ensure();
  uint32_t data;
  return ajk_model_reg_read(&model, addr, 1, &data);
}

int ajk_dpi_commit(void) {
  ensure();
  return ajk_model_commit(&model);
}
int ajk_dpi_enabled(void) { return model.enabled; }
int ajk_dpi_columns(void) { return model.committed ? model.cfg.columns : 0; }
int ajk_dpi_checks(void) { return model.committed ? model.cfg.checks : 0; }
int ajk_dpi_pass_count(void) { return model.committed ? model.cfg.pass_count : 0; }

int ajk_dpi_derived(int which, int index) {
  return model.committed ? ajk_model_derived(&model.cfg, model.lanes, which, index) : -1;
}

int ajk_dpi_pass_kind(int pass) {
  return model.committed && in_range(pass, model.cfg.pass_count) ? model.cfg.pass_kind[pass] : -1;
}

int ajk_dpi_pass_index(int pass) {
  return model.committed && in_range(pass, model.cfg.pass_count) ? model.cfg.pass_index[pass] : -1;
}

/* SYNDROME AND ERROR */

void ajk_dpi_clear_syndrome(void) { memset(syndrome, 0, sizeof(syndrome)); }

void ajk_dpi_set_syndrome(int word_index, uint64_t word) {
  for (int b = 0; b < 64; b++)
    if (in_range(64 * word_index + b, AJK_M_MAX_CHECKS)) syndrome[64 * word_index + b] = (word >> b) & 1u;
}

uint64_t ajk_dpi_get_syndrome(int word_index) {
  uint64_t word = 0;
  for (int b = 0; b < 64; b++)
    if (in_range(64 * word_index + b, AJK_M_MAX_CHECKS))
      word |= (uint64_t)(syndrome[64 * word_index + b] & 1u) << b;
  return word;
}

void ajk_dpi_clear_error(void) { memset(error, 0, sizeof(error)); }

void ajk_dpi_set_error(int word_index, uint64_t word) {
  for (int b = 0; b < 64; b++)
    if (in_range(64 * word_index + b, AJK_M_MAX_COLUMNS)) error[64 * word_index + b] = (word >> b) & 1u;
}

void ajk_dpi_random_error(unsigned seed, unsigned ppm) {
  uint64_t state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed << 1 | 1u);
  memset(error, 0, sizeof(error));
  for (int c = 0; c < ajk_dpi_columns(); c++) {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    error[c] = (state >> 11) % 1000000u < ppm;
  }
}

void ajk_dpi_syndrome_of_error(void) {
  if (!model.committed) return;
  memset(syndrome, 0, sizeof(syndrome));
  ajk_model_syndrome(&model.cfg, error, syndrome);
}

/* DECODE */

int ajk_dpi_decode(int mode, int tag, int abort_at) {
  return ajk_model_decode(&model, syndrome, tag, mode, abort_at, &result);
}

void ajk_dpi_packet_error(int tag, int error_code) { ajk_model_packet_error(&model, tag, error_code, &result); }

int ajk_dpi_res_beats(void) { return result.res_beats; }

uint64_t ajk_dpi_res_beat(int beat) {
  return in_range(beat, result.res_beats) ? result.res_beat[beat] : 0;
}

int ajk_dpi_soft_beats(void) { return result.soft_beats; }

uint64_t ajk_dpi_soft_beat(int beat) {
  return in_range(beat, result.soft_beats) ? result.soft_beat[beat] : 0;
}

int ajk_dpi_posterior(int column) { return in_range(column, result.columns) ? result.posterior[column] : 0; }

int ajk_dpi_osc_count(int column) { return in_range(column, result.columns) ? result.osc[column] : 0; }

int ajk_dpi_logical_failure(void) { return ajk_case_logical_failure(&loaded_case, error, result.correction); }

/* CASE FILES */

int ajk_dpi_load_case(const char *path) {
  ensure();
  if (ajk_case_load(path, &loaded_case) != 0) return -1;
  ajk_model_init(&model, model.lanes, model.cluster_enable, model.soft_enable, model.engines);
  for (int c = 0; c < AJK_M_MAX_COLS; c++)
    if (loaded_case.prob[c] > 0.0 && loaded_case.prob[c] < 1.0) {
      double p = loaded_case.prob[c];
      ajk_model_set_real_prior(&model, c, log((1.0 - p) / p));
    }
  return ajk_case_apply(&loaded_case, &model);
}

int ajk_dpi_case_writes(void) { return loaded_case.writes; }

unsigned ajk_dpi_case_write_addr(int index) {
  return in_range(index, loaded_case.writes) ? loaded_case.write_addr[index] : 0;
}

unsigned ajk_dpi_case_write_data(int index) {
  return in_range(index, loaded_case.writes) ? loaded_case.write_data[index] : 0;
}

int ajk_dpi_case_expect_error(void) { return loaded_case.expect_error; }
int ajk_dpi_case_logicals(void) { return loaded_case.logicals; }
int ajk_dpi_case_qubits(void) { return loaded_case.qubits; }

uint64_t ajk_dpi_case_logical_word(int op, int word_index) {
  uint64_t word = 0;
  if (!in_range(op, loaded_case.logicals)) return 0;
  for (int b = 0; b < 64; b++)
    if (in_range(64 * word_index + b, AJK_M_MAX_COLUMNS))
      word |= (uint64_t)(loaded_case.logical[op][64 * word_index + b] & 1u) << b;
  return word;
}

/* ONE PASS */

void ajk_dpi_pass_clear(void) {
  memset(&pass_in, 0, sizeof(pass_in));
  memset(&pass_out, 0, sizeof(pass_out));
}

void ajk_dpi_pass_set_post(int column, int value) {
  if (in_range(column, AJK_M_MAX_COLUMNS)) pass_in.post[column] = value;
}

void ajk_dpi_pass_set_old(int role, int position, int slot, int value) {
  if (in_range(role, 2) && in_range(position, AJK_M_MAX_POS) && in_range(slot, AJK_M_MAX_SLOTS))
    pass_in.old[role][position][slot] = value;
}

int ajk_dpi_pass_run(int pass) {
  if (!model.committed) return -1;
  memcpy(pass_in.syndrome, syndrome, sizeof(pass_in.syndrome));
  return ajk_model_pass(&model.cfg, pass, &pass_in, &pass_out);
}

#define EDGE_GETTER(name, field)                                                                  \
  int name(int role, int position, int slot) {                                                    \
    if (!in_range(role, 2) || !in_range(position, AJK_M_MAX_POS) || !in_range(slot, AJK_M_MAX_SLOTS)) \
      return 0;                                                                                   \
    return pass_out.field[role][position][slot];                                                  \
  }

EDGE_GETTER(ajk_dpi_pass_edge, edge)
EDGE_GETTER(ajk_dpi_pass_input, v)
EDGE_GETTER(ajk_dpi_pass_new, mu_new)
EDGE_GETTER(ajk_dpi_pass_damped, mu)
EDGE_GETTER(ajk_dpi_pass_contrib, contrib)

int ajk_dpi_pass_cluster(int position, int which) {
  if (!in_range(position, AJK_M_MAX_POS) || !in_range(which, AJK_CLU_VALUES)) return 0;
  return pass_out.cluster[position][which];
}

int ajk_dpi_edge_column(int row, int position, int slot) {
  if (!model.committed || !in_range(row, model.cfg.block_rows) || !in_range(slot, model.cfg.row_weight[row]) ||
      !in_range(position, model.cfg.l * model.cfg.m))
    return -1;
  return ajk_model_edge_column(&model.cfg, row, position, slot);
}

#ifdef __cplusplus
}
#endif
