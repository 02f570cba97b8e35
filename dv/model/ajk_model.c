#include "ajk_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

int ajk_model_decode_real(const ajk_model_t *m, const uint8_t *syndrome, int tag, int abort_at,
                          ajk_result_t *res);
int ajk_model_residual(const ajk_cfg_t *cfg, const uint8_t *hard, const uint8_t *syndrome);
void ajk_model_pack(const ajk_model_t *m, ajk_result_t *res);
int ajk_model_schedule(const ajk_cfg_t *cfg, int *order);

/* ARITHMETIC */

static int clip(int x, int limit) { return x > limit ? limit : (x < -limit ? -limit : x); }

int ajk_sat10(int x) { return clip(x, AJK_M_LLR_MAX); }

int ajk_sat12(int x) { return clip(x, AJK_M_SOFT_MAX); }

/* Floor division by 2^n, so that negative values shift as in hardware. */
static int asr(int x, int n) { return x >= 0 ? (x >> n) : -((-x + (1 << n) - 1) >> n); }

int ajk_sext(uint32_t value, int bits) {
  uint32_t sign = 1u << (bits - 1);
  value &= (1u << bits) - 1u;
  return (int)(value ^ sign) - (int)sign;
}

int ajk_corr(int t) {
  if (t < 0) t = -t;
  if (t == 0) return 6;
  if (t <= 2) return 5;
  if (t <= 4) return 4;
  if (t <= 8) return 3;
  if (t <= 12) return 2;
  if (t <= 21) return 1;
  return 0;
}

int ajk_boxplus(int a, int b) {
  int sign = ((a < 0) != (b < 0)) ? -1 : 1;
  int abs_a = a < 0 ? -a : a;
  int abs_b = b < 0 ? -b : b;
  int low = abs_a < abs_b ? abs_a : abs_b;
  return ajk_sat10(sign * low + ajk_corr(a + b) - ajk_corr(a - b));
}

int ajk_maxstar(int x, int y) { return (x > y ? x : y) + ajk_corr(x - y); }

int ajk_damp(int mu_new, int mu_old, int alpha) {
  return ajk_sat10(mu_new + asr(alpha * (mu_old - mu_new) + 8, 4));
}

int ajk_weigh(int mu, int w) { return ajk_sat10(asr(w * mu + 8, 4)); }

/* Fold with an empty start; EMPTY marks a fold over nothing. */
#define EMPTY 0x7fffffff

static int bp_join(int x, int y) {
  if (x == EMPTY) return y;
  if (y == EMPTY) return x;
  return ajk_boxplus(x, y);
}

static int end_value(int x) { return x == EMPTY ? AJK_M_LLR_MAX : x; }

/* REGISTERS */

#define CTRL_MASK     0x0000FF01u
#define GEOMETRY_MASK 0x0000F7FFu
#define DECODE_MASK   0x00010FFFu
#define TYPES_MASK    0x0000001Fu
#define ROW_MASK      0x0000000Fu
#define PRIOR_MASK    0x000003FFu
#define SLOT_MASK     0x00000FF7u
#define TYPE_MASK     0x0007777Fu
#define WEIGHT_MASK   0x00003F3Fu

#define RESP_OKAY   0
#define RESP_SLVERR 2

static int engine_count(int engines) {
  return engines < 1 ? 1 : (engines > AJK_M_MAX_ENGINES ? AJK_M_MAX_ENGINES : engines);
}

void ajk_model_init(ajk_model_t *m, int lanes, int cluster_enable, int soft_enable, int engines) {
  memset(m, 0, sizeof(*m));
  m->lanes = lanes;
  m->cluster_enable = cluster_enable;
  m->soft_enable = soft_enable;
  m->engines = engine_count(engines);
}

void ajk_model_set_real_prior(ajk_model_t *m, int group, double llr) {
  if (group < 0 || group >= AJK_M_MAX_COLS) return;
  m->real_prior_set[group] = 1;
  m->real_prior[group] = llr;
  m->cfg.prior_real[group] = llr;
}

/* Register behind an address, or NULL. cluster is set for the type registers. */
static uint32_t *reg_at(ajk_regs_t *r, uint32_t addr, uint32_t *mask, int *cluster) {
  *cluster = 0;
  if (addr & 3u) return NULL;
  if (addr == 0x00C) { *mask = GEOMETRY_MASK; return &r->geometry; }
  if (addr == 0x010) { *mask = DECODE_MASK; return &r->decode; }
  if (addr == 0x014) { *mask = TYPES_MASK; *cluster = 1; return &r->types; }
  if (addr >= 0x020 && addr < 0x030) { *mask = ROW_MASK; return &r->row[(addr - 0x020) / 4]; }
  if (addr >= 0x040 && addr < 0x060) { *mask = PRIOR_MASK; return &r->prior[(addr - 0x040) / 4]; }
  if (addr >= 0x100 && addr < 0x180) {
    *mask = SLOT_MASK;
    return &r->slot[(addr - 0x100) / 0x20][((addr - 0x100) % 0x20) / 4];
  }
  if (addr >= 0x200 && addr < 0x280) {
    *cluster = 1;
    if ((addr & 4u) == 0) { *mask = TYPE_MASK; return &r->type[(addr - 0x200) / 8]; }
    *mask = WEIGHT_MASK;
    return &r->weight[(addr - 0x200) / 8];
  }
  return NULL;
}

int ajk_model_commit(ajk_model_t *m) {
  ajk_cfg_t cfg;
  int code = ajk_model_validate(&m->regs, m->lanes, m->cluster_enable, m->engines, &cfg);
  m->regs.error = (uint32_t)code;
  if (code != 0) {
    m->enabled = 0;
    m->regs.ctrl &= ~1u;
    return code;
  }
  for (int c = 0; c < AJK_M_MAX_COLS; c++)
    if (m->real_prior_set[c]) cfg.prior_real[c] = m->real_prior[c];
  m->cfg = cfg;
  m->enabled = 1;
  m->committed = 1;
  m->regs.ctrl |= 1u;
  return 0;
}

int ajk_model_reg_write(ajk_model_t *m, uint32_t addr, uint32_t data, uint32_t strb, int idle) {
  if ((strb & 0xFu) != 0xFu) return RESP_SLVERR;

  /* CTRL */
  if (addr == 0x004) {
    int enable = (int)(data & 1u);
    if (enable && !m->enabled) {
      if (!idle) return RESP_SLVERR;
      m->regs.ctrl = (m->regs.ctrl & 1u) | (data & CTRL_MASK & ~1u);
      return ajk_model_commit(m) == 0 ? RESP_OKAY : RESP_SLVERR;
    }
    m->enabled = enable;
    m->regs.ctrl = data & CTRL_MASK;
    return RESP_OKAY;
  }

  /* CFG */
  uint32_t mask;
  int cluster;
  uint32_t *reg = reg_at(&m->regs, addr, &mask, &cluster);
  if (reg == NULL) return RESP_SLVERR;
  if (cluster && !m->cluster_enable) return RESP_OKAY;
  if (m->enabled || !idle) return RESP_SLVERR;
  *reg = data & mask;
  return RESP_OKAY;
}

int ajk_model_reg_read(const ajk_model_t *m, uint32_t addr, int idle, uint32_t *data) {
  *data = 0;
  if (addr == 0x000) {
    uint32_t engines = m->cluster_enable ? (uint32_t)m->engines : 0u;
    *data = ((uint32_t)m->lanes & 0xFFu) | ((uint32_t)(m->cluster_enable != 0) << 8) |
            ((uint32_t)(m->soft_enable != 0) << 9) | ((engines & 7u) << 10) | (0xA6B9u << 16);
    return RESP_OKAY;
  }
  if (addr == 0x004) {
    *data = m->regs.ctrl & ~2u;
    return RESP_OKAY;
  }
  if (addr == 0x008) {
    *data = (uint32_t)(m->enabled != 0) | ((uint32_t)(idle != 0) << 1) |
            ((uint32_t)(idle == 0) << 2) | ((m->regs.error & 0xFu) << 4);
    return RESP_OKAY;
  }
  uint32_t mask;
  int cluster;
  uint32_t *reg = reg_at((ajk_regs_t *)&m->regs, addr, &mask, &cluster);
  if (reg == NULL) return RESP_SLVERR;
  if (cluster && !m->cluster_enable) return RESP_OKAY;
  *data = *reg;
  return RESP_OKAY;
}

/* COMMIT RULES */

static int slot_bcol(const ajk_regs_t *r, int row, int k) { return (int)(r->slot[row][k] & 7u); }
static int slot_x(const ajk_regs_t *r, int row, int k) { return (int)((r->slot[row][k] >> 4) & 0xFu); }
static int slot_y(const ajk_regs_t *r, int row, int k) { return (int)((r->slot[row][k] >> 8) & 0xFu); }
static int mod(int a, int n) { return ((a % n) + n) % n; }

typedef struct {
  int row1, row2;
  int slot[4];
} type_fields_t;

static type_fields_t type_fields(uint32_t reg) {
  type_fields_t t;
  t.row1 = (int)(reg & 3u);
  t.row2 = (int)((reg >> 2) & 3u);
  t.slot[0] = (int)((reg >> 4) & 7u);
  t.slot[1] = (int)((reg >> 8) & 7u);
  t.slot[2] = (int)((reg >> 12) & 7u);
  t.slot[3] = (int)((reg >> 16) & 7u);
  return t;
}

/* Same pair sets: {(1a,2a),(1b,2b)} of t against (first, second) pairs of u. */
static int same_pairs(const int *t_slot, int u_first_a, int u_second_a, int u_first_b, int u_second_b) {
  int direct = t_slot[0] == u_first_a && t_slot[2] == u_second_a && t_slot[1] == u_first_b &&
               t_slot[3] == u_second_b;
  int crossed = t_slot[0] == u_first_b && t_slot[2] == u_second_b && t_slot[1] == u_first_a &&
                t_slot[3] == u_second_a;
  return direct || crossed;
}

/* Cluster passes over the first type registers, as commit groups them, with
 * every engine's entry base. Returns the pass count. */
static int group_passes(const int *row1, const int *row2, int types, int engines, int layered, int plain,
                        int fold, ajk_cfg_t *cfg) {
  int engine_passes[AJK_M_MAX_ENGINES] = {0};
  int count = 0;
  for (int t = 0; t < types; t++) {
    int c = count - 1, e = 0;
    if (c >= 0)
      while (e < engines && cfg->cpass_type[c][e] >= 0) e++;
    int joins = c >= 0 && !layered && e < engines && cfg->cpass_row1[c] == row1[t] && cfg->cpass_row2[c] == row2[t];
    if (!joins) {
      c = count++;
      e = 0;
      cfg->cpass_row1[c] = row1[t];
      cfg->cpass_row2[c] = row2[t];
      for (int k = 0; k < AJK_M_MAX_ENGINES; k++) cfg->cpass_type[c][k] = cfg->cpass_entry[c][k] = -1;
    }
    cfg->cpass_type[c][e] = t;
    cfg->cpass_entry[c][e] = 8 * fold * (e == 0 ? plain + c : engine_passes[e]);
    engine_passes[e]++;
  }
  return count;
}

int ajk_model_validate(const ajk_regs_t *r, int lanes, int cluster_enable, int engines, ajk_cfg_t *cfg) {
  int l = (int)(r->geometry & 0xFu);
  int m = (int)((r->geometry >> 4) & 0xFu);
  int rows = (int)((r->geometry >> 8) & 7u);
  int cols = (int)((r->geometry >> 12) & 0xFu);
  int types = cluster_enable ? (int)(r->types & 0x1Fu) : 0;
  int d[AJK_M_MAX_ROWS] = {0};
  int fold = 0;

  memset(cfg, 0, sizeof(*cfg));

  /* 1 LIFT */
  if (l < 1 || l > 12 || m < 1 || m > 12) return 1;
  if (l * m <= lanes)
    fold = 1;
  else if (l % 2 == 0 && (l / 2) * m <= lanes)
    fold = 2;
  else
    return 1;

  /* 2 SHAPE */
  if (rows < 1 || rows > 4 || cols < 1 || cols > 8) return 2;

  /* 3 SIZE */
  if (cols * l * m > AJK_M_MAX_COLUMNS || rows * l * m > AJK_M_MAX_CHECKS) return 3;

  /* 4 SLOT */
  for (int row = 0; row < rows; row++) {
    d[row] = (int)(r->row[row] & 0xFu);
    if (d[row] < 1 || d[row] > 8) return 4;
    for (int k = 0; k < d[row]; k++)
      if (slot_bcol(r, row, k) >= cols || slot_x(r, row, k) >= l || slot_y(r, row, k) >= m) return 4;
  }

  /* 5 DUPLICATE */
  for (int row = 0; row < rows; row++)
    for (int k = 0; k < d[row]; k++)
      for (int k2 = k + 1; k2 < d[row]; k2++)
        if (r->slot[row][k] == r->slot[row][k2]) return 5;

  /* 6 BLOCK_MONO */
  for (int row = 0; row < rows; row++)
    for (int c = 0; c < cols; c++) {
      int count = 0;
      for (int k = 0; k < d[row]; k++) count += slot_bcol(r, row, k) == c;
      if (count > 3) return 6;
    }

  /* 7 COL_WEIGHT */
  for (int c = 0; c < cols; c++) {
    int count = 0;
    for (int row = 0; row < rows; row++)
      for (int k = 0; k < d[row]; k++) count += slot_bcol(r, row, k) == c;
    if (count > 4) return 7;
  }

  /* 8 STORAGE */
  int named[AJK_M_MAX_ROWS] = {0};
  int reg_row1[AJK_M_MAX_TYPES], reg_row2[AJK_M_MAX_TYPES];
  int type_regs = types < AJK_M_MAX_TYPES ? types : AJK_M_MAX_TYPES;
  for (int t = 0; t < type_regs; t++) {
    type_fields_t tf = type_fields(r->type[t]);
    reg_row1[t] = tf.row1;
    reg_row2[t] = tf.row2;
    named[tf.row1] = 1;
    named[tf.row2] = 1;
  }
  int plain = 0;
  for (int row = 0; row < rows; row++) plain += !named[row];
  if (cols * fold > 8 || rows * fold > 4) return 8;

  /* Types past the sixteenth have no registers and each takes a pass of engine 0. */
  int engine_total = cluster_enable ? engine_count(engines) : 1;
  int layered = (int)((r->decode >> 16) & 1u);
  int cpasses = group_passes(reg_row1, reg_row2, type_regs, engine_total, layered, plain, fold, cfg);
  if ((plain + cpasses + types - type_regs) * fold * 8 > 256) return 8;
  for (int e = 1; e < engine_total; e++) {
    int own = 0;
    for (int c = 0; c < cpasses; c++) own += cfg->cpass_type[c][e] >= 0;
    if (own * fold * 8 > (16 / (e + 1)) * 16) return 8;
  }

  /* 9 TYPE_COUNT */
  if (types > 16) return 9;

  /* 10 TYPE_SLOTS */
  int dx[AJK_M_MAX_TYPES], dy[AJK_M_MAX_TYPES];
  type_fields_t tf[AJK_M_MAX_TYPES];
  for (int t = 0; t < types; t++) {
    tf[t] = type_fields(r->type[t]);
    int r1 = tf[t].row1, r2 = tf[t].row2;
    int *s = tf[t].slot;
    if (r1 >= rows || r2 >= rows) return 10;
    if (s[0] >= d[r1] || s[1] >= d[r1] || s[2] >= d[r2] || s[3] >= d[r2]) return 10;
    if (s[0] == s[1] || s[2] == s[3]) return 10;
    if (slot_bcol(r, r1, s[0]) != slot_bcol(r, r2, s[2])) return 10;
    if (slot_bcol(r, r1, s[1]) != slot_bcol(r, r2, s[3])) return 10;
    int ax = mod(slot_x(r, r1, s[0]) - slot_x(r, r2, s[2]), l);
    int ay = mod(slot_y(r, r1, s[0]) - slot_y(r, r2, s[2]), m);
    int bx = mod(slot_x(r, r1, s[1]) - slot_x(r, r2, s[3]), l);
    int by = mod(slot_y(r, r1, s[1]) - slot_y(r, r2, s[3]), m);
    if (ax != bx || ay != by) return 10;
    if (r1 == r2 && ax == 0 && ay == 0) return 10;
    dx[t] = ax;
    dy[t] = ay;
  }

  /* 11 TYPE_SHARE */
  for (int t = 0; t < types; t++) {
    int r1 = tf[t].row1, r2 = tf[t].row2;
    int *s = tf[t].slot;
    for (int k1 = 0; k1 < d[r1]; k1++)
      for (int k2 = 0; k2 < d[r2]; k2++) {
        if (slot_bcol(r, r1, k1) != slot_bcol(r, r2, k2)) continue;
        if (mod(slot_x(r, r1, k1) - slot_x(r, r2, k2), l) != dx[t]) continue;
        if (mod(slot_y(r, r1, k1) - slot_y(r, r2, k2), m) != dy[t]) continue;
        if ((k1 == s[0] && k2 == s[2]) || (k1 == s[1] && k2 == s[3])) continue;
        return 11;
      }
  }

  /* 12 TYPE_REPEAT */
  for (int t = 0; t < types; t++)
    for (int u = 0; u < t; u++) {
      int *su = tf[u].slot;
      if (tf[t].row1 == tf[u].row1 && tf[t].row2 == tf[u].row2 &&
          same_pairs(tf[t].slot, su[0], su[2], su[1], su[3]))
        return 12;
      if (tf[t].row1 == tf[u].row2 && tf[t].row2 == tf[u].row1 &&
          same_pairs(tf[t].slot, su[2], su[0], su[3], su[1]))
        return 12;
    }

  /* DERIVED CONFIGURATION */
  cfg->l = l;
  cfg->m = m;
  cfg->fold = fold;
  cfg->groups = l / fold;
  cfg->lane_count = (l / fold) * m;
  cfg->block_rows = rows;
  cfg->block_cols = cols;
  cfg->columns = cols * l * m;
  cfg->checks = rows * l * m;
  cfg->iter_cap = (int)(r->decode & 0xFFu);
  cfg->damping = (int)((r->decode >> 8) & 0xFu);
  cfg->layered = layered;
  for (int row = 0; row < rows; row++) {
    cfg->row_weight[row] = d[row];
    cfg->row_plain[row] = !named[row];
    for (int k = 0; k < d[row]; k++) {
      cfg->slot_bcol[row][k] = slot_bcol(r, row, k);
      cfg->slot_x[row][k] = slot_x(r, row, k);
      cfg->slot_y[row][k] = slot_y(r, row, k);
    }
  }
  for (int c = 0; c < AJK_M_MAX_COLS; c++) {
    int p = ajk_sext(r->prior[c], 10);
    cfg->prior[c] = p < -AJK_M_LLR_MAX ? -AJK_M_LLR_MAX : p;
    cfg->prior_real[c] = cfg->prior[c] / 8.0;
  }
  cfg->type_count = types;
  for (int t = 0; t < types; t++) {
    cfg->type_row1[t] = tf[t].row1;
    cfg->type_row2[t] = tf[t].row2;
    for (int i = 0; i < 4; i++) cfg->type_slot[t][i] = tf[t].slot[i];
    cfg->type_w_rem[t] = ajk_sext(r->weight[t], 6);
    cfg->type_w_pair[t] = ajk_sext(r->weight[t] >> 8, 6);
    cfg->type_dx[t] = dx[t];
    cfg->type_dy[t] = dy[t];
  }
  cfg->engines = engine_total;
  cfg->cpass_count = cpasses;
  cfg->plain_count = plain;
  cfg->pass_count = 0;
  for (int row = 0; row < rows; row++)
    if (cfg->row_plain[row]) {
      cfg->pass_kind[cfg->pass_count] = AJK_PASS_PLAIN;
      cfg->pass_index[cfg->pass_count++] = row;
    }
  for (int t = 0; t < types; t++) {
    cfg->pass_kind[cfg->pass_count] = AJK_PASS_CLUSTER;
    cfg->pass_index[cfg->pass_count++] = t;
  }
  return 0;
}

/* DERIVED VALUES */

/* Word offset, group rotation in lanes and lane rotation of a monomial x^a y^b. */
static int shift_value(const ajk_cfg_t *cfg, int a, int b, int part) {
  if (part == 0) return a % cfg->fold;
  if (part == 1) return (a / cfg->fold) * cfg->m;
  return b;
}

int ajk_model_derived(const ajk_cfg_t *cfg, int lanes, int which, int index) {
  int row = index / AJK_M_MAX_SLOTS, slot = index % AJK_M_MAX_SLOTS;
  int lm = cfg->l * cfg->m;
  switch (which) {
    case AJK_DER_FOLD2: return cfg->fold == 2;
    case AJK_DER_LANE_COUNT: return cfg->lane_count;
    case AJK_DER_COLUMNS: return cfg->columns;
    case AJK_DER_CHECKS: return cfg->checks;
    case AJK_DER_PLAIN_COUNT: {
      int count = 0;
      for (int r = 0; r < cfg->block_rows; r++) count += cfg->row_plain[r];
      return count;
    }
    case AJK_DER_ROW_PLAIN: return index >= 0 && index < AJK_M_MAX_ROWS ? cfg->row_plain[index] : -1;
    case AJK_DER_SLOT_WORD_OFF:
    case AJK_DER_SLOT_GROUP_ROT:
    case AJK_DER_SLOT_LANE_ROT:
      if (index < 0 || row >= cfg->block_rows || slot >= cfg->row_weight[row]) return -1;
      return shift_value(cfg, cfg->slot_x[row][slot], cfg->slot_y[row][slot], which - AJK_DER_SLOT_WORD_OFF);
    case AJK_DER_XCHG_WORD_OFF:
    case AJK_DER_XCHG_GROUP_ROT:
    case AJK_DER_XCHG_LANE_ROT:
      if (index < 0 || index >= cfg->type_count) return -1;
      return shift_value(cfg, cfg->type_dx[index], cfg->type_dy[index], which - AJK_DER_XCHG_WORD_OFF);
    case AJK_DER_LANE_J:
      if (index < 0 || index >= lanes) return -1;
      return index < cfg->lane_count ? index % cfg->m : -1;
    case AJK_DER_PRIOR: return index >= 0 && index < AJK_M_MAX_COLS ? cfg->prior[index] : -1;
    case AJK_DER_WORD_OF:
      return index >= 0 && index < lm ? (index / cfg->m) % cfg->fold : -1;
    case AJK_DER_LANE_OF:
      return index >= 0 && index < lm ? ((index / cfg->m) / cfg->fold) * cfg->m + index % cfg->m : -1;
    case AJK_DER_CPASS_COUNT: return cfg->cpass_count;
    case AJK_DER_CPASS_TYPE:
    case AJK_DER_CPASS_ENTRY: {
      int pass = index / AJK_M_MAX_ENGINES, engine = index % AJK_M_MAX_ENGINES;
      if (index < 0 || pass >= cfg->cpass_count) return -1;
      return which == AJK_DER_CPASS_TYPE ? cfg->cpass_type[pass][engine] : cfg->cpass_entry[pass][engine];
    }
    case AJK_DER_CPASS_ROW1: return index >= 0 && index < cfg->cpass_count ? cfg->cpass_row1[index] : -1;
    case AJK_DER_CPASS_ROW2: return index >= 0 && index < cfg->cpass_count ? cfg->cpass_row2[index] : -1;
    default: return -1;
  }
}

/* CODE */

int ajk_model_edge_column(const ajk_cfg_t *cfg, int row, int pos, int slot) {
  int l = cfg->l, m = cfg->m;
  int i = pos / m, j = pos % m;
  int ci = (i + cfg->slot_x[row][slot]) % l;
  int cj = (j + cfg->slot_y[row][slot]) % m;
  return cfg->slot_bcol[row][slot] * l * m + ci * m + cj;
}

int ajk_model_syndrome(const ajk_cfg_t *cfg, const uint8_t *error, uint8_t *syndrome) {
  int lm = cfg->l * cfg->m;
  for (int row = 0; row < cfg->block_rows; row++)
    for (int pos = 0; pos < lm; pos++) {
      int parity = 0;
      for (int k = 0; k < cfg->row_weight[row]; k++)
        parity ^= error[ajk_model_edge_column(cfg, row, pos, k)] & 1;
      syndrome[row * lm + pos] = (uint8_t)parity;
    }
  return cfg->checks;
}

int ajk_model_residual(const ajk_cfg_t *cfg, const uint8_t *hard, const uint8_t *syndrome) {
  uint8_t check[AJK_M_MAX_CHECKS];
  int weight = 0;
  ajk_model_syndrome(cfg, hard, check);
  for (int c = 0; c < cfg->checks; c++) weight += (check[c] ^ syndrome[c]) & 1;
  return weight;
}

/* Position of c2 for the cluster at c1 position pos. */
static int partner(const ajk_cfg_t *cfg, int t, int pos) {
  int i = pos / cfg->m, j = pos % cfg->m;
  return ((i + cfg->type_dx[t]) % cfg->l) * cfg->m + (j + cfg->type_dy[t]) % cfg->m;
}

/* PASSES */

/* Extrinsic messages of one check over a list of inputs, each with an extra
 * virtual input (EMPTY for a plain check). */
static void check_messages(const int *v, int count, int extra, int syndrome, int *out) {
  int forward[AJK_M_MAX_SLOTS + 1], backward[AJK_M_MAX_SLOTS + 1];
  forward[0] = EMPTY;
  for (int k = 1; k < count; k++) forward[k] = bp_join(forward[k - 1], v[k - 1]);
  backward[count - 1] = EMPTY;
  for (int k = count - 2; k >= 0; k--) backward[k] = bp_join(v[k + 1], backward[k + 1]);
  for (int k = 0; k < count; k++) {
    int value = end_value(bp_join(bp_join(forward[k], backward[k]), extra));
    out[k] = syndrome ? -value : value;
  }
}

static int fold_all(const int *v, int count, int syndrome) {
  int value = EMPTY;
  for (int k = 0; k < count; k++) value = bp_join(value, v[k]);
  value = end_value(value);
  return syndrome ? -value : value;
}

static void finish_edge(const ajk_cfg_t *cfg, const ajk_pass_in_t *in, ajk_pass_out_t *out, int role,
                        int pos, int k, int mu_new, int w) {
  out->edge[role][pos][k] = 1;
  out->mu_new[role][pos][k] = mu_new;
  out->mu[role][pos][k] = ajk_damp(mu_new, in->old[role][pos][k], cfg->damping);
  out->weight[role][pos][k] = w;
  out->contrib[role][pos][k] = ajk_weigh(out->mu[role][pos][k], w);
}

int ajk_model_pass(const ajk_cfg_t *cfg, int pass, const ajk_pass_in_t *in, ajk_pass_out_t *out) {
  int lm = cfg->l * cfg->m;
  memset(out, 0, sizeof(*out));
  if (pass < 0 || pass >= cfg->pass_count) return -1;

  /* PLAIN ROW */
  if (cfg->pass_kind[pass] == AJK_PASS_PLAIN) {
    int row = cfg->pass_index[pass];
    int d = cfg->row_weight[row];
    for (int pos = 0; pos < lm; pos++) {
      int v[AJK_M_MAX_SLOTS], mu_new[AJK_M_MAX_SLOTS];
      for (int k = 0; k < d; k++) {
        v[k] = ajk_sat10(in->post[ajk_model_edge_column(cfg, row, pos, k)] - in->old[0][pos][k]);
        out->v[0][pos][k] = v[k];
      }
      check_messages(v, d, EMPTY, in->syndrome[row * lm + pos] & 1, mu_new);
      for (int k = 0; k < d; k++) finish_edge(cfg, in, out, 0, pos, k, mu_new[k], 16);
    }
    return 0;
  }

  /* CLUSTER TYPE */
  int t = cfg->pass_index[pass];
  int r1 = cfg->type_row1[t], r2 = cfg->type_row2[t];
  const int *s = cfg->type_slot[t];
  int rem1[AJK_M_MAX_SLOTS], rem2[AJK_M_MAX_SLOTS];
  int n1 = 0, n2 = 0;
  for (int k = 0; k < cfg->row_weight[r1]; k++)
    if (k != s[0] && k != s[1]) rem1[n1++] = k;
  for (int k = 0; k < cfg->row_weight[r2]; k++)
    if (k != s[2] && k != s[3]) rem2[n2++] = k;

  for (int p = 0; p < lm; p++) {
    int p2 = partner(cfg, t, p);
    int s1 = in->syndrome[r1 * lm + p] & 1;
    int s2 = in->syndrome[r2 * lm + p2] & 1;
    int v1[AJK_M_MAX_SLOTS], v2[AJK_M_MAX_SLOTS], in1[AJK_M_MAX_SLOTS], in2[AJK_M_MAX_SLOTS];
    int msg1[AJK_M_MAX_SLOTS], msg2[AJK_M_MAX_SLOTS];

    /* Extrinsic inputs */
    for (int k = 0; k < cfg->row_weight[r1]; k++) {
      v1[k] = ajk_sat10(in->post[ajk_model_edge_column(cfg, r1, p, k)] - in->old[0][p][k]);
      out->v[0][p][k] = v1[k];
    }
    for (int i = 0; i < n2; i++) {
      int k = rem2[i];
      v2[k] = ajk_sat10(in->post[ajk_model_edge_column(cfg, r2, p2, k)] - in->old[1][p2][k]);
      out->v[1][p2][k] = v2[k];
    }
    for (int i = 0; i < n1; i++) in1[i] = v1[rem1[i]];
    for (int i = 0; i < n2; i++) in2[i] = v2[rem2[i]];

    /* Conditioning */
    int l1 = fold_all(in1, n1, s1);
    int l2 = fold_all(in2, n2, s2);
    int va = v1[s[0]], vb = v1[s[1]];
    int e11 = va + vb;
    int parity = ajk_sat10(ajk_maxstar(0, -e11) - ajk_maxstar(-vb, -va));
    int to_c2 = ajk_sat10(parity + l1);
    int at_c1 = ajk_sat10(parity + l2);
    out->cluster[p][AJK_CLU_L1] = l1;
    out->cluster[p][AJK_CLU_L2] = l2;
    out->cluster[p][AJK_CLU_P] = parity;
    out->cluster[p][AJK_CLU_X] = to_c2;
    out->cluster[p][AJK_CLU_V] = at_c1;

    /* Remaining columns */
    if (n1 > 0) check_messages(in1, n1, at_c1, s1, msg1);
    if (n2 > 0) check_messages(in2, n2, to_c2, s2, msg2);
    for (int i = 0; i < n1; i++) finish_edge(cfg, in, out, 0, p, rem1[i], msg1[i], cfg->type_w_rem[t]);
    for (int i = 0; i < n2; i++) finish_edge(cfg, in, out, 1, p2, rem2[i], msg2[i], cfg->type_w_rem[t]);

    /* Pair */
    int w = l1 + l2;
    int d01 = vb + w, d10 = va + w, d11 = e11;
    int mu_a = ajk_sat10(ajk_maxstar(0, -d01) - ajk_maxstar(-d10, -d11) - va);
    int mu_b = ajk_sat10(ajk_maxstar(0, -d10) - ajk_maxstar(-d01, -d11) - vb);
    finish_edge(cfg, in, out, 0, p, s[0], mu_a, cfg->type_w_pair[t]);
    finish_edge(cfg, in, out, 0, p, s[1], mu_b, cfg->type_w_pair[t]);
  }
  return 0;
}

/* DECODE */

void ajk_model_pack(const ajk_model_t *m, ajk_result_t *res) {
  int columns = m->cfg.columns;
  res->columns = columns;
  res->res_beat[0] = (uint64_t)(res->tag & 0xFF) | ((uint64_t)(res->converged & 1) << 8) |
                     ((uint64_t)(res->aborted & 1) << 9) | ((uint64_t)(res->error & 3) << 10) |
                     ((uint64_t)(res->iterations & 0xFF) << 16) |
                     ((uint64_t)(res->residual & 0x1FF) << 24);
  res->res_beats = 1 + (columns + 63) / 64;
  for (int b = 1; b < AJK_M_RES_BEATS; b++) res->res_beat[b] = 0;
  for (int c = 0; c < columns; c++)
    if (res->correction[c]) res->res_beat[1 + c / 64] |= 1ull << (c % 64);

  for (int b = 0; b < AJK_M_SOFT_BEATS; b++) res->soft_beat[b] = 0;
  res->soft_beats = m->soft_enable ? (columns + 3) / 4 : 0;
  for (int c = 0; c < columns; c++) {
    uint64_t field = ((uint64_t)res->soft[c] & 0xFFFu) | ((uint64_t)(res->osc[c] & 0xF) << 12);
    res->soft_beat[c / 4] |= field << (16 * (c % 4));
  }
}

void ajk_model_packet_error(const ajk_model_t *m, int tag, int error, ajk_result_t *res) {
  memset(res, 0, sizeof(*res));
  res->tag = tag;
  res->error = error;
  ajk_model_pack(m, res);
}

typedef struct {
  int old[AJK_M_MAX_PASSES][2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];
  ajk_pass_in_t in;
  ajk_pass_out_t out;
} decode_state_t;

/* Passes of an iteration in the order the block runs them: plain rows, then
 * every cluster pass with its engines in order. Returns the count. */
int ajk_model_schedule(const ajk_cfg_t *cfg, int *order) {
  int count = 0;
  for (int p = 0; p < cfg->plain_count; p++) order[count++] = p;
  for (int c = 0; c < cfg->cpass_count; c++)
    for (int e = 0; e < cfg->engines; e++)
      if (cfg->cpass_type[c][e] >= 0) order[count++] = cfg->plain_count + cfg->cpass_type[c][e];
  return count;
}

/* Row that owns the edges of a role in a pass. */
static int pass_row(const ajk_cfg_t *cfg, int pass, int role) {
  if (cfg->pass_kind[pass] == AJK_PASS_PLAIN) return cfg->pass_index[pass];
  int t = cfg->pass_index[pass];
  return role ? cfg->type_row2[t] : cfg->type_row1[t];
}

/* Run one pass on the posteriors, store its messages and add its
 * contributions to acc. Layered adds the change of every contribution. */
static void run_pass(const ajk_cfg_t *cfg, decode_state_t *st, int pass, const int32_t *post,
                     int32_t *acc, int layered) {
  int (*old)[AJK_M_MAX_POS][AJK_M_MAX_SLOTS] = st->old[pass];
  memcpy(st->in.post, post, sizeof(st->in.post));
  memcpy(st->in.old, old, sizeof(st->in.old));
  ajk_model_pass(cfg, pass, &st->in, &st->out);
  for (int role = 0; role < 2; role++) {
    int row = pass_row(cfg, pass, role);
    for (int pos = 0; pos < cfg->l * cfg->m; pos++)
      for (int k = 0; k < cfg->row_weight[row]; k++) {
        if (!st->out.edge[role][pos][k]) continue;
        int w = st->out.weight[role][pos][k];
        int delta = st->out.contrib[role][pos][k];
        if (layered) delta -= ajk_weigh(old[role][pos][k], w);
        acc[ajk_model_edge_column(cfg, row, pos, k)] += delta;
        old[role][pos][k] = st->out.mu[role][pos][k];
      }
  }
}

static void finish(const ajk_model_t *m, const int32_t *post, const uint8_t *hard, int residual,
                   int iterations, int aborted, const int *osc, ajk_result_t *res) {
  const ajk_cfg_t *cfg = &m->cfg;
  res->iterations = iterations;
  res->residual = residual;
  res->converged = residual == 0;
  res->aborted = aborted && residual != 0;
  if (res->aborted) res->converged = 0;
  for (int c = 0; c < cfg->columns; c++) {
    res->correction[c] = hard[c];
    res->posterior[c] = post[c];
    res->soft[c] = ajk_sat12(post[c]);
    res->osc[c] = osc[c];
  }
  ajk_model_pack(m, res);
}

int ajk_model_decode(const ajk_model_t *m, const uint8_t *syndrome, int tag, int mode, int abort_at,
                     ajk_result_t *res) {
  const ajk_cfg_t *cfg = &m->cfg;
  if (!m->committed) return -1;
  if (abort_at > cfg->iter_cap) return -1;
  memset(res, 0, sizeof(*res));
  res->tag = tag;
  if (mode == AJK_MODE_DOUBLE) return ajk_model_decode_real(m, syndrome, tag, abort_at, res);

  static decode_state_t st;
  static int32_t post[AJK_M_MAX_COLUMNS], next[AJK_M_MAX_COLUMNS];
  uint8_t hard[AJK_M_MAX_COLUMNS], prev[AJK_M_MAX_COLUMNS];
  int osc[AJK_M_MAX_COLUMNS];
  int order[AJK_M_MAX_PASSES];
  int lm = cfg->l * cfg->m;
  int passes = ajk_model_schedule(cfg, order);

  memset(&st, 0, sizeof(st));
  memcpy(st.in.syndrome, syndrome, (size_t)cfg->checks);
  for (int c = 0; c < cfg->columns; c++) {
    post[c] = cfg->prior[c / lm];
    hard[c] = post[c] < 0;
    osc[c] = 0;
  }

  /* Prior check */
  int residual = ajk_model_residual(cfg, hard, syndrome);
  if (residual == 0 || cfg->iter_cap == 0 || abort_at == 0) {
    finish(m, post, hard, residual, 0, abort_at == 0, osc, res);
    return 0;
  }

  for (int t = 1; t <= cfg->iter_cap; t++) {
    if (cfg->layered) {
      for (int n = 0; n < passes; n++) {
        memcpy(next, post, sizeof(next));
        run_pass(cfg, &st, order[n], post, next, 1);
        memcpy(post, next, sizeof(post));
      }
    } else {
      for (int c = 0; c < cfg->columns; c++) next[c] = cfg->prior[c / lm];
      for (int n = 0; n < passes; n++) run_pass(cfg, &st, order[n], post, next, 0);
      memcpy(post, next, sizeof(post));
    }

    /* Check of x̂(t) */
    memcpy(prev, hard, sizeof(prev));
    for (int c = 0; c < cfg->columns; c++) {
      hard[c] = post[c] < 0;
      if (hard[c] != prev[c] && osc[c] < AJK_M_OSC_MAX) osc[c]++;
    }
    residual = ajk_model_residual(cfg, hard, syndrome);
    if (residual == 0 || t == cfg->iter_cap || t == abort_at) {
      finish(m, post, hard, residual, t, t == abort_at, osc, res);
      return 0;
    }
  }
  return 0;
}
