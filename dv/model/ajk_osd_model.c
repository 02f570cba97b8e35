#include <stdlib.h>
#include <string.h>

#include "ajk_osd_model.h"

/* BIT VECTORS */

static int popcount64(uint64_t x) {
  int count = 0;
  while (x) {
    x &= x - 1;
    count++;
  }
  return count;
}

static int lowest64(uint64_t x) {
  int bit = 0;
  while (!(x & 1u)) {
    x >>= 1;
    bit++;
  }
  return bit;
}

int ajk_osd_rvec_get(const ajk_osd_rvec_t *v, int bit) { return (int)((v->w[bit >> 6] >> (bit & 63)) & 1u); }
void ajk_osd_rvec_flip(ajk_osd_rvec_t *v, int bit) { v->w[bit >> 6] ^= (uint64_t)1 << (bit & 63); }

void ajk_osd_rvec_xor(ajk_osd_rvec_t *v, const ajk_osd_rvec_t *other) {
  for (int i = 0; i < AJK_OSD_M_RWORDS; i++) v->w[i] ^= other->w[i];
}

int ajk_osd_rvec_zero(const ajk_osd_rvec_t *v) {
  for (int i = 0; i < AJK_OSD_M_RWORDS; i++)
    if (v->w[i]) return 0;
  return 1;
}

int ajk_osd_rvec_lowest(const ajk_osd_rvec_t *v) {
  for (int i = 0; i < AJK_OSD_M_RWORDS; i++)
    if (v->w[i]) return 64 * i + lowest64(v->w[i]);
  return -1;
}

int ajk_osd_rvec_weight(const ajk_osd_rvec_t *v) {
  int weight = 0;
  for (int i = 0; i < AJK_OSD_M_RWORDS; i++) weight += popcount64(v->w[i]);
  return weight;
}

int ajk_osd_rvec_equal(const ajk_osd_rvec_t *a, const ajk_osd_rvec_t *b) {
  return memcmp(a->w, b->w, sizeof(a->w)) == 0;
}

int ajk_osd_cset_get(const ajk_osd_cset_t *s, int bit) { return (int)((s->w[bit >> 6] >> (bit & 63)) & 1u); }
void ajk_osd_cset_flip(ajk_osd_cset_t *s, int bit) { s->w[bit >> 6] ^= (uint64_t)1 << (bit & 63); }

void ajk_osd_cset_xor(ajk_osd_cset_t *s, const ajk_osd_cset_t *other) {
  for (int i = 0; i < AJK_OSD_M_CWORDS; i++) s->w[i] ^= other->w[i];
}

int ajk_osd_cset_weight(const ajk_osd_cset_t *s) {
  int weight = 0;
  for (int i = 0; i < AJK_OSD_M_CWORDS; i++) weight += popcount64(s->w[i]);
  return weight;
}

int ajk_osd_cset_equal(const ajk_osd_cset_t *a, const ajk_osd_cset_t *b) {
  return memcmp(a->w, b->w, sizeof(a->w)) == 0;
}

void ajk_osd_h_times(const ajk_osd_rvec_t *h, int cols, const ajk_osd_cset_t *set, ajk_osd_rvec_t *out) {
  memset(out, 0, sizeof(*out));
  for (int q = 0; q < cols; q++)
    if (ajk_osd_cset_get(set, q)) ajk_osd_rvec_xor(out, &h[q]);
}

/* REGISTER MAP */

#define REG_ID          0x000u
#define REG_CTRL        0x004u
#define REG_STATUS      0x008u
#define REG_GEOMETRY    0x00Cu
#define REG_CAPACITY    0x018u
#define REG_ROW_BASE    0x020u
#define REG_SLOT_BASE   0x100u
#define REG_MODE        0x300u
#define REG_SEARCH      0x304u
#define REG_COST_BASE   0x320u
#define REG_SYND_COUNT  0x380u
#define REG_BYP_COUNT   0x38Cu
#define ID_VALUE        0xA6D50000u

#define MASK_GEOMETRY   0xF7FFu
#define MASK_ROW        0xFu
#define MASK_SLOT       0xFF7u
#define MASK_MODE       0x1u
#define MASK_SEARCH     0x1FFFu
#define MASK_COST       0xFFu

/* The configuration register at an address, or NULL. */
static uint32_t *cfg_reg(ajk_osd_regs_t *r, uint32_t addr, uint32_t *mask) {
  if (addr == REG_GEOMETRY) {
    *mask = MASK_GEOMETRY;
    return &r->geometry;
  }
  if (addr >= REG_ROW_BASE && addr < REG_ROW_BASE + 4u * AJK_OSD_M_BLOCK_ROWS) {
    *mask = MASK_ROW;
    return &r->row[(addr - REG_ROW_BASE) >> 2];
  }
  if (addr >= REG_SLOT_BASE && addr < REG_SLOT_BASE + 0x20u * AJK_OSD_M_BLOCK_ROWS) {
    *mask = MASK_SLOT;
    return &r->slot[(addr - REG_SLOT_BASE) >> 5][((addr - REG_SLOT_BASE) & 0x1Fu) >> 2];
  }
  if (addr == REG_MODE) {
    *mask = MASK_MODE;
    return &r->mode;
  }
  if (addr == REG_SEARCH) {
    *mask = MASK_SEARCH;
    return &r->search;
  }
  if (addr >= REG_COST_BASE && addr < REG_COST_BASE + 4u * AJK_OSD_M_BLOCK_COLS) {
    *mask = MASK_COST;
    return &r->cost[(addr - REG_COST_BASE) >> 2];
  }
  return NULL;
}

static int read_only_reg(uint32_t addr) {
  return addr == REG_ID || addr == REG_STATUS || addr == REG_CAPACITY ||
         (addr >= REG_SYND_COUNT && addr <= REG_BYP_COUNT);
}

static int clamp_param(int value, int full, int *bad) {
  if (value < 1 || value > full) {
    *bad = 1;
    return full;
  }
  return value;
}

int ajk_osd_model_init(ajk_osd_model_t *m, int max_rows, int max_cols, int max_singles, int max_lambda) {
  int bad = 0;
  memset(m, 0, sizeof(*m));
  m->max_rows = clamp_param(max_rows, AJK_OSD_M_ROWS, &bad);
  m->max_cols = clamp_param(max_cols, AJK_OSD_M_COLS, &bad);
  m->max_singles = clamp_param(max_singles, AJK_OSD_M_SINGLES, &bad);
  m->max_lambda = clamp_param(max_lambda, AJK_OSD_M_LAMBDA, &bad);
  return bad ? -1 : 0;
}

uint32_t ajk_osd_model_capacity(const ajk_osd_model_t *m) {
  return ((uint32_t)m->max_rows & 0xFFu) | (((uint32_t)m->max_singles & 0xFFu) << 8) |
         (((uint32_t)m->max_cols & 0x1FFu) << 16) | (((uint32_t)m->max_lambda & 0x1Fu) << 25);
}

int ajk_osd_model_reg_write(ajk_osd_model_t *m, uint32_t addr, uint32_t data, uint32_t strb, int idle) {
  addr &= 0xFFFu;
  if ((strb & 0xFu) != 0xFu || (addr & 3u)) return AJK_OSD_RESP_SLVERR;

  /* CTRL */
  if (addr == REG_CTRL) {
    int enable = (int)(data & 1u);
    int flush = (int)((data >> 1) & 1u);
    /* A flush starts only with ENABLE 0 written while it reads 0; whether one runs is the
       testbench's to track, as it tracks IDLE. */
    if (flush && (enable || m->enabled)) return AJK_OSD_RESP_SLVERR;
    if (enable && !m->enabled) {
      if (!idle) return AJK_OSD_RESP_SLVERR;
      return ajk_osd_model_commit(m) == AJK_OSD_M_CERR_NONE ? AJK_OSD_RESP_OKAY : AJK_OSD_RESP_SLVERR;
    }
    m->enabled = enable;
    m->regs.ctrl = (uint32_t)enable;
    return AJK_OSD_RESP_OKAY;
  }

  /* CFG */
  uint32_t mask;
  uint32_t *reg = cfg_reg(&m->regs, addr, &mask);
  if (reg == NULL) return AJK_OSD_RESP_SLVERR;
  if (m->enabled || !idle) return AJK_OSD_RESP_SLVERR;
  *reg = data & mask;
  return AJK_OSD_RESP_OKAY;
}

int ajk_osd_model_reg_read(const ajk_osd_model_t *m, uint32_t addr, int idle, uint32_t *data) {
  *data = 0;
  addr &= 0xFFFu;
  if (addr & 3u) return AJK_OSD_RESP_SLVERR;
  if (addr == REG_ID) {
    *data = ID_VALUE;
    return AJK_OSD_RESP_OKAY;
  }
  if (addr == REG_CTRL) {
    *data = (uint32_t)(m->enabled != 0);
    return AJK_OSD_RESP_OKAY;
  }
  if (addr == REG_STATUS) {
    *data = (uint32_t)(m->enabled != 0) | ((uint32_t)(idle != 0) << 1) | (((uint32_t)m->error & 0xFu) << 4);
    return AJK_OSD_RESP_OKAY;
  }
  if (addr == REG_CAPACITY) {
    *data = ajk_osd_model_capacity(m);
    return AJK_OSD_RESP_OKAY;
  }
  if (read_only_reg(addr)) return AJK_OSD_RESP_OKAY;
  uint32_t mask;
  uint32_t *reg = cfg_reg((ajk_osd_regs_t *)&m->regs, addr, &mask);
  if (reg == NULL) return AJK_OSD_RESP_SLVERR;
  *data = *reg;
  return AJK_OSD_RESP_OKAY;
}

/* COMMIT RULES */

static int geo_l(const ajk_osd_regs_t *r) { return (int)(r->geometry & 0xFu); }
static int geo_m(const ajk_osd_regs_t *r) { return (int)((r->geometry >> 4) & 0xFu); }
static int geo_rows(const ajk_osd_regs_t *r) { return (int)((r->geometry >> 8) & 0x7u); }
static int geo_cols(const ajk_osd_regs_t *r) { return (int)((r->geometry >> 12) & 0xFu); }
static int row_d(const ajk_osd_regs_t *r, int row) { return (int)(r->row[row] & 0xFu); }
static int slot_bcol(const ajk_osd_regs_t *r, int row, int k) { return (int)(r->slot[row][k] & 7u); }
static int slot_x(const ajk_osd_regs_t *r, int row, int k) { return (int)((r->slot[row][k] >> 4) & 0xFu); }
static int slot_y(const ajk_osd_regs_t *r, int row, int k) { return (int)((r->slot[row][k] >> 8) & 0xFu); }

int ajk_osd_commit_check(const ajk_osd_regs_t *r, int max_rows, int max_cols, int max_singles,
                         int max_lambda) {
  int l = geo_l(r), m = geo_m(r), block_rows = geo_rows(r), block_cols = geo_cols(r);

  if (l < 1 || l > 12 || m < 1 || m > 12) return AJK_OSD_M_CERR_LIFT;
  if (block_rows < 1 || block_rows > 4 || block_cols < 1 || block_cols > 8) return AJK_OSD_M_CERR_SHAPE;
  if (block_cols * l * m > max_cols || block_rows * l * m > max_rows) return AJK_OSD_M_CERR_SIZE;

  for (int row = 0; row < block_rows; row++) {
    int d = row_d(r, row);
    if (d < 1 || d > 8) return AJK_OSD_M_CERR_SLOT;
    for (int k = 0; k < d; k++)
      if (slot_bcol(r, row, k) >= block_cols || slot_x(r, row, k) >= l || slot_y(r, row, k) >= m)
        return AJK_OSD_M_CERR_SLOT;
  }

  for (int row = 0; row < block_rows; row++)
    for (int k1 = 0; k1 < row_d(r, row); k1++)
      for (int k2 = k1 + 1; k2 < row_d(r, row); k2++)
        if (slot_bcol(r, row, k1) == slot_bcol(r, row, k2) && slot_x(r, row, k1) == slot_x(r, row, k2) &&
            slot_y(r, row, k1) == slot_y(r, row, k2))
          return AJK_OSD_M_CERR_DUPLICATE;

  for (int row = 0; row < block_rows; row++) {
    int per_col[AJK_OSD_M_BLOCK_COLS] = {0};
    for (int k = 0; k < row_d(r, row); k++)
      if (++per_col[slot_bcol(r, row, k)] > 3) return AJK_OSD_M_CERR_BLOCK_MONO;
  }

  int weight[AJK_OSD_M_BLOCK_COLS] = {0};
  for (int row = 0; row < block_rows; row++)
    for (int k = 0; k < row_d(r, row); k++)
      if (++weight[slot_bcol(r, row, k)] > 4) return AJK_OSD_M_CERR_COL_WEIGHT;

  int singles = (int)(r->search & 0xFFu), lambda = (int)((r->search >> 8) & 0x1Fu);
  if (singles > max_singles || lambda > max_lambda) return AJK_OSD_M_CERR_SEARCH;
  return AJK_OSD_M_CERR_NONE;
}

/* Registers that passed the commit rules into counts, costs and H. */
void ajk_osd_build_cfg(const ajk_osd_regs_t *r, ajk_osd_cfg_t *cfg) {
  int l = geo_l(r), m = geo_m(r);
  int lm = l * m;

  memset(cfg, 0, sizeof(*cfg));
  cfg->lift_l = l;
  cfg->lift_m = m;
  cfg->block_rows = geo_rows(r);
  cfg->block_cols = geo_cols(r);
  cfg->rows = cfg->block_rows * lm;
  cfg->cols = cfg->block_cols * lm;
  cfg->force = (int)(r->mode & 1u);
  cfg->singles = (int)(r->search & 0xFFu);
  cfg->lambda = (int)((r->search >> 8) & 0x1Fu);
  for (int c = 0; c < AJK_OSD_M_BLOCK_COLS; c++) cfg->block_cost[c] = (int)(r->cost[c] & 0xFFu);
  for (int q = 0; q < cfg->cols; q++) cfg->cost[q] = cfg->block_cost[q / lm];

  for (int row = 0; row < cfg->block_rows; row++)
    for (int k = 0; k < row_d(r, row); k++) {
      int bcol = slot_bcol(r, row, k), a = slot_x(r, row, k), b = slot_y(r, row, k);
      for (int i = 0; i < l; i++)
        for (int j = 0; j < m; j++) {
          int check = row * lm + i * m + j;
          int column = bcol * lm + ((i + a) % l) * m + (j + b) % m;
          ajk_osd_rvec_flip(&cfg->h[column], check);
        }
    }
}

int ajk_osd_model_commit(ajk_osd_model_t *m) {
  int code = ajk_osd_commit_check(&m->regs, m->max_rows, m->max_cols, m->max_singles, m->max_lambda);
  m->error = code;
  if (code != AJK_OSD_M_CERR_NONE) return code;
  ajk_osd_build_cfg(&m->regs, &m->cfg);
  m->committed = 1;
  m->enabled = 1;
  m->regs.ctrl = 1u;
  return code;
}

/* ORDER */

static const int *sort_soft;

static int by_soft(const void *a, const void *b) {
  int qa = *(const int *)a, qb = *(const int *)b;
  if (sort_soft[qa] != sort_soft[qb]) return sort_soft[qa] < sort_soft[qb] ? -1 : 1;
  return qa < qb ? -1 : (qa > qb);
}

void ajk_osd_order(int cols, const int *soft, int *order) {
  for (int q = 0; q < cols; q++) order[q] = q;
  sort_soft = soft;
  qsort(order, (size_t)cols, sizeof(int), by_soft);
}

/* PIVOTS AND REDUCTION */

/* Reduces v and its tag by every pivot in the order found. */
static void reduce(const ajk_osd_elim_t *el, ajk_osd_rvec_t *v, ajk_osd_cset_t *tag) {
  for (int k = 0; k < el->rank; k++)
    if (ajk_osd_rvec_get(v, el->pivot_check[k])) {
      ajk_osd_rvec_xor(v, &el->pivot_vec[k]);
      ajk_osd_cset_xor(tag, &el->pivot_tag[k]);
    }
}

void ajk_osd_eliminate(int rows, int cols, const ajk_osd_rvec_t *h, const int *order,
                       const ajk_osd_rvec_t *syndrome, ajk_osd_elim_t *el) {
  memset(el, 0, sizeof(*el));
  el->rows = rows;
  el->cols = cols;
  memcpy(el->order, order, (size_t)cols * sizeof(int));

  for (int t = 0; t < cols; t++) {
    int q = order[t];
    ajk_osd_rvec_t v = h[q];
    ajk_osd_cset_t tag;
    memset(&tag, 0, sizeof(tag));
    reduce(el, &v, &tag);
    if (!ajk_osd_rvec_zero(&v)) {
      int k = el->rank++;
      ajk_osd_cset_flip(&tag, q);
      el->pivot_col[k] = q;
      el->pivot_check[k] = ajk_osd_rvec_lowest(&v);
      el->pivot_vec[k] = v;
      el->pivot_tag[k] = tag;
      el->is_pivot[q] = 1;
    } else {
      int i = el->nonpivots++;
      el->nonpivot_col[i] = q;
      el->nonpivot_tag[i] = tag;
    }
  }

  /* bits past the last check are not part of s */
  ajk_osd_rvec_t z = *syndrome;
  for (int c = rows; c < AJK_OSD_M_RWORDS * 64; c++)
    if (ajk_osd_rvec_get(&z, c)) ajk_osd_rvec_flip(&z, c);
  reduce(el, &z, &el->e0);
  el->residual = z;
}

/* CANDIDATES */

int ajk_osd_candidate_count(int singles, int lambda) { return 1 + singles + lambda * (lambda - 1) / 2; }

int ajk_osd_candidate(const ajk_osd_elim_t *el, int singles, int lambda, int index, ajk_osd_cset_t *set) {
  int first = 0, second = 0;

  if (index < 0 || index >= ajk_osd_candidate_count(singles, lambda)) return 0;
  if (index >= 1 && index <= singles) {
    first = index;
  } else if (index > singles) {
    int p = index - singles - 1;
    for (int i = 1; i < lambda && !first; i++)
      for (int j = i + 1; j <= lambda; j++)
        if (p-- == 0) {
          first = i;
          second = j;
          break;
        }
  }
  if (first > el->nonpivots || second > el->nonpivots) return 0;

  *set = el->e0;
  if (first) {
    ajk_osd_cset_xor(set, &el->nonpivot_tag[first - 1]);
    ajk_osd_cset_flip(set, el->nonpivot_col[first - 1]);
  }
  if (second) {
    ajk_osd_cset_xor(set, &el->nonpivot_tag[second - 1]);
    ajk_osd_cset_flip(set, el->nonpivot_col[second - 1]);
  }
  return 1;
}

int ajk_osd_set_cost(const ajk_osd_cset_t *set, int cols, const int *cost) {
  int sum = 0;
  for (int q = 0; q < cols; q++)
    if (ajk_osd_cset_get(set, q)) sum += cost[q];
  return sum;
}

void ajk_osd_choose(const ajk_osd_elim_t *el, int singles, int lambda, const int *cost,
                    ajk_osd_choice_t *choice) {
  int count = ajk_osd_candidate_count(singles, lambda);
  ajk_osd_cset_t set;

  memset(choice, 0, sizeof(*choice));
  choice->index = -1;
  for (int index = 0; index < count; index++) {
    if (!ajk_osd_candidate(el, singles, lambda, index, &set)) continue;
    int sum = ajk_osd_set_cost(&set, el->cols, cost);
    if (choice->index < 0 || sum < choice->cost) {
      choice->index = index;
      choice->cost = sum;
      choice->set = set;
    }
  }
}

/* JOB */

void ajk_osd_decode(const ajk_osd_cfg_t *cfg, const ajk_osd_rvec_t *syndrome, const int *soft,
                    ajk_osd_result_t *res) {
  ajk_osd_cset_t hard;
  ajk_osd_rvec_t s, check;

  memset(res, 0, sizeof(*res));
  memset(&hard, 0, sizeof(hard));
  memset(&s, 0, sizeof(s));
  for (int c = 0; c < cfg->rows; c++)
    if (ajk_osd_rvec_get(syndrome, c)) ajk_osd_rvec_flip(&s, c);

  /* bypass */
  for (int q = 0; q < cfg->cols; q++)
    if (soft[q] < 0) ajk_osd_cset_flip(&hard, q);
  ajk_osd_h_times(cfg->h, cfg->cols, &hard, &check);
  if (!cfg->force && ajk_osd_rvec_equal(&check, &s)) {
    res->bypassed = 1;
    res->solved = 1;
    res->correction = hard;
    return;
  }

  /* elimination and choice */
  int order[AJK_OSD_M_COLS];
  ajk_osd_choice_t choice;
  ajk_osd_order(cfg->cols, soft, order);
  ajk_osd_eliminate(cfg->rows, cfg->cols, cfg->h, order, &s, &res->elim);
  ajk_osd_choose(&res->elim, cfg->singles, cfg->lambda, cfg->cost, &choice);
  res->rank = res->elim.rank;
  res->index = choice.index;
  res->cost = choice.cost;
  res->correction = choice.set;

  /* result checked again */
  ajk_osd_h_times(cfg->h, cfg->cols, &res->correction, &check);
  ajk_osd_rvec_xor(&check, &s);
  res->residual = ajk_osd_rvec_weight(&check);
  res->solved = res->residual == 0;
}

uint64_t ajk_osd_status_beat(const ajk_osd_result_t *res, int tag) {
  uint64_t beat = (uint64_t)(tag & 0xFF);
  beat |= (uint64_t)(res->solved != 0) << 8;
  beat |= (uint64_t)(res->bypassed == 0) << 9;
  beat |= (uint64_t)(res->rank & 0xFF) << 16;
  beat |= (uint64_t)(res->residual & 0x1FF) << 24;
  beat |= (uint64_t)(res->index & 0xFF) << 40;
  beat |= (uint64_t)(res->cost & 0xFFFF) << 48;
  return beat;
}

uint64_t ajk_osd_error_beat(int tag, int error) { return (uint64_t)(tag & 0xFF) | ((uint64_t)(error & 7) << 10); }

int ajk_osd_corr_beats(int cols) { return (cols + 63) / 64; }

uint64_t ajk_osd_corr_beat(const ajk_osd_cset_t *correction, int cols, int beat) {
  if (beat < 0 || beat >= ajk_osd_corr_beats(cols)) return 0;
  uint64_t word = correction->w[beat];
  int valid = cols - 64 * beat;
  if (valid < 64) word &= ((uint64_t)1 << valid) - 1u;
  return word;
}
