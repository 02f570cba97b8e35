#include <dirent.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ajk_osd_model.h"

static int passed, failed;

#define EXPECT_EQ(name, actual, expected)                                                  \
  do {                                                                                     \
    long long actual_value = (long long)(actual), expected_value = (long long)(expected); \
    if (actual_value == expected_value) {                                                  \
      passed++;                                                                            \
    } else {                                                                               \
      failed++;                                                                            \
      printf("FAIL %s: got %lld, expected %lld\n", name, actual_value, expected_value);    \
    }                                                                                      \
  } while (0)

#define EXPECT_TRUE(name, condition) EXPECT_EQ(name, (condition) != 0, 1)

/* DPI FUNCTIONS UNDER TEST */
void ajk_osd_dpi_reset(int max_rows, int max_cols, int max_singles, int max_lambda);
int ajk_osd_dpi_reg_write(unsigned addr, unsigned data, unsigned strb, int idle);
unsigned ajk_osd_dpi_reg_read(unsigned addr, int idle);
int ajk_osd_dpi_reg_read_resp(unsigned addr);
int ajk_osd_dpi_enabled(void);
int ajk_osd_dpi_rows(void);
int ajk_osd_dpi_cols(void);
int ajk_osd_dpi_h(int check, int column);
void ajk_osd_dpi_job_clear(void);
void ajk_osd_dpi_set_syndrome(int check, int value);
void ajk_osd_dpi_set_soft(int column, int value);
void ajk_osd_dpi_run(void);
uint64_t ajk_osd_dpi_status(int tag);
int ajk_osd_dpi_corr_beats(void);
uint64_t ajk_osd_dpi_corr_beat(int beat);
int ajk_osd_dpi_bypassed(void);
int ajk_osd_dpi_rank(void);
int ajk_osd_dpi_nonpivots(void);
int ajk_osd_dpi_order(int position);
int ajk_osd_dpi_is_pivot(int column);

/* RANDOM NUMBERS */

static uint64_t rng_state;

static void rng_seed(const char *name) {
  rng_state = 0x243F6A8885A308D3ull;
  for (const char *c = name; *c; c++) rng_state = (rng_state ^ (uint64_t)(unsigned char)*c) * 0x100000001B3ull;
  if (rng_state == 0) rng_state = 1;
}

static uint64_t rng_next(void) {
  rng_state ^= rng_state >> 12;
  rng_state ^= rng_state << 25;
  rng_state ^= rng_state >> 27;
  return rng_state * 0x2545F4914F6CDD1Dull;
}

static int rng_below(int n) { return n <= 1 ? 0 : (int)(rng_next() % (uint64_t)n); }
static int rng_range(int low, int high) { return low + rng_below(high - low + 1); }

/* GAUSS-JORDAN REFERENCE */

/* Row c of H as a bit set over columns; also the syndrome at bit cols. */
#define GJ_WORDS ((AJK_OSD_M_COLS + 1 + 63) / 64)

typedef struct {
  uint64_t w[GJ_WORDS];
} gj_row_t;

typedef struct {
  int rank;
  int lead[AJK_OSD_M_ROWS];      /* order position of the leading one of row i */
  int pivot[AJK_OSD_M_COLS];     /* natural column is a pivot */
  int in_image;
  ajk_osd_cset_t e0;             /* when in_image */
  ajk_osd_cset_t a[AJK_OSD_M_COLS];  /* by natural column, for non-pivots */
} gj_t;

static int gj_get(const gj_row_t *r, int bit) { return (int)((r->w[bit >> 6] >> (bit & 63)) & 1u); }
static void gj_set(gj_row_t *r, int bit) { r->w[bit >> 6] |= (uint64_t)1 << (bit & 63); }

/* Row-by-row Gauss-Jordan on H with its columns permuted by order, augmented with s. */
static void gauss_jordan(int rows, int cols, const uint8_t h[][AJK_OSD_M_COLS], const int *order,
                         const uint8_t *s, gj_t *g) {
  static gj_row_t mat[AJK_OSD_M_ROWS];
  memset(g, 0, sizeof(*g));
  memset(mat, 0, sizeof(mat));
  for (int c = 0; c < rows; c++) {
    for (int t = 0; t < cols; t++)
      if (h[c][order[t]]) gj_set(&mat[c], t);
    if (s[c]) gj_set(&mat[c], cols);
  }

  int r = 0;
  for (int t = 0; t < cols && r < rows; t++) {
    int p = r;
    while (p < rows && !gj_get(&mat[p], t)) p++;
    if (p == rows) continue;
    gj_row_t swap = mat[p];
    mat[p] = mat[r];
    mat[r] = swap;
    for (int c = 0; c < rows; c++)
      if (c != r && gj_get(&mat[c], t))
        for (int w = 0; w < GJ_WORDS; w++) mat[c].w[w] ^= mat[r].w[w];
    g->lead[r++] = t;
  }
  g->rank = r;
  for (int i = 0; i < r; i++) g->pivot[order[g->lead[i]]] = 1;

  g->in_image = 1;
  for (int c = r; c < rows; c++)
    if (gj_get(&mat[c], cols)) g->in_image = 0;
  for (int i = 0; i < r; i++)
    if (gj_get(&mat[i], cols)) ajk_osd_cset_flip(&g->e0, order[g->lead[i]]);
  for (int t = 0; t < cols; t++) {
    int q = order[t];
    if (g->pivot[q]) continue;
    for (int i = 0; i < r; i++)
      if (gj_get(&mat[i], t)) ajk_osd_cset_flip(&g->a[q], order[g->lead[i]]);
  }
}

/* Pivot checks and residual by a fully reduced basis: every basis vector is 1 at its own
   check and 0 at every other basis check, so reduction order does not matter. */
static void reduced_basis(int rows, int cols, const uint8_t h[][AJK_OSD_M_COLS], const int *order,
                          const uint8_t *s, int *checks, uint8_t *residual) {
  static uint8_t basis[AJK_OSD_M_ROWS][AJK_OSD_M_ROWS];
  uint8_t v[AJK_OSD_M_ROWS];
  int count = 0;
  for (int t = 0; t < cols; t++) {
    for (int c = 0; c < rows; c++) v[c] = h[c][order[t]];
    for (int j = 0; j < count; j++)
      if (v[checks[j]])
        for (int c = 0; c < rows; c++) v[c] ^= basis[j][c];
    int low = -1;
    for (int c = 0; c < rows && low < 0; c++)
      if (v[c]) low = c;
    if (low < 0) continue;
    for (int j = 0; j < count; j++)
      if (basis[j][low])
        for (int c = 0; c < rows; c++) basis[j][c] ^= v[c];
    memcpy(basis[count], v, (size_t)rows);
    checks[count++] = low;
  }
  memcpy(residual, s, (size_t)rows);
  for (int j = 0; j < count; j++)
    if (residual[checks[j]])
      for (int c = 0; c < rows; c++) residual[c] ^= basis[j][c];
}

/* MATRICES */

typedef struct {
  int rows, cols;
  uint8_t h[AJK_OSD_M_ROWS][AJK_OSD_M_COLS];
  int cost[AJK_OSD_M_COLS];
} matrix_t;

static void to_columns(const matrix_t *mx, ajk_osd_rvec_t *col) {
  memset(col, 0, sizeof(ajk_osd_rvec_t) * AJK_OSD_M_COLS);
  for (int c = 0; c < mx->rows; c++)
    for (int q = 0; q < mx->cols; q++)
      if (mx->h[c][q]) ajk_osd_rvec_flip(&col[q], c);
}

static void to_rvec(int rows, const uint8_t *bits, ajk_osd_rvec_t *v) {
  memset(v, 0, sizeof(*v));
  for (int c = 0; c < rows; c++)
    if (bits[c]) ajk_osd_rvec_flip(v, c);
}

/* Row-wise H·e, written apart from the model's column sums. */
static void times_rows(const matrix_t *mx, const ajk_osd_cset_t *e, uint8_t *out) {
  for (int c = 0; c < mx->rows && c < AJK_OSD_M_ROWS; c++) {
    int parity = 0;
    for (int q = 0; q < mx->cols; q++) parity ^= mx->h[c][q] & ajk_osd_cset_get(e, q);
    out[c] = (uint8_t)parity;
  }
}

static int subset_of_pivots(const ajk_osd_cset_t *set, const int *pivot, int cols) {
  for (int q = 0; q < cols; q++)
    if (ajk_osd_cset_get(set, q) && !pivot[q]) return 0;
  for (int q = cols; q < AJK_OSD_M_CWORDS * 64; q++)
    if (ajk_osd_cset_get(set, q)) return 0;
  return 1;
}

static void random_matrix(matrix_t *mx, int rows, int cols) {
  memset(mx, 0, sizeof(*mx));
  mx->rows = rows;
  mx->cols = cols;
  int kind = rng_below(4);

  if (kind == 0 || kind == 1) {
    int density = kind == 0 ? rng_range(2, 60) : rng_range(1, 5);
    for (int c = 0; c < rows; c++)
      for (int q = 0; q < cols; q++) mx->h[c][q] = (uint8_t)(rng_below(100) < density);
  } else if (kind == 2) {
    /* product of rows x k and k x cols, so the rank is at most k */
    int k = rng_range(0, rows < cols ? rows : cols);
    static uint8_t left[AJK_OSD_M_ROWS][AJK_OSD_M_ROWS], right[AJK_OSD_M_ROWS][AJK_OSD_M_COLS];
    for (int c = 0; c < rows; c++)
      for (int j = 0; j < k; j++) left[c][j] = (uint8_t)rng_below(2);
    for (int j = 0; j < k; j++)
      for (int q = 0; q < cols; q++) right[j][q] = (uint8_t)(rng_below(3) == 0);
    for (int c = 0; c < rows; c++)
      for (int q = 0; q < cols; q++) {
        int bit = 0;
        for (int j = 0; j < k; j++) bit ^= left[c][j] & right[j][q];
        mx->h[c][q] = (uint8_t)bit;
      }
  } else {
    /* sparse columns of weight up to four, as a code has */
    for (int q = 0; q < cols; q++) {
      int weight = rng_range(1, 4);
      for (int i = 0; i < weight; i++) mx->h[rng_below(rows)][q] = 1;
    }
  }

  /* duplicate and zero columns */
  int copies = rng_below(cols / 4 + 1);
  for (int i = 0; i < copies; i++) {
    int from = rng_below(cols), to = rng_below(cols);
    for (int c = 0; c < rows; c++) mx->h[c][to] = mx->h[c][from];
  }
  int zeros = rng_below(cols / 8 + 1);
  for (int i = 0; i < zeros; i++) {
    int to = rng_below(cols);
    for (int c = 0; c < rows; c++) mx->h[c][to] = 0;
  }
  for (int q = 0; q < cols; q++) mx->cost[q] = rng_below(4) == 0 ? rng_below(256) : rng_range(0, 15);
}

static void random_order(int cols, int *order) {
  for (int q = 0; q < cols; q++) order[q] = q;
  for (int q = cols - 1; q > 0; q--) {
    int j = rng_below(q + 1), swap = order[q];
    order[q] = order[j];
    order[j] = swap;
  }
}

/* CANDIDATES BY THE INDEX FORMULA */

typedef struct {
  int index, cost;
  ajk_osd_cset_t set;
} ref_choice_t;

/* Non-pivots in order with their tags from Gauss-Jordan, candidates numbered by the pair
   formula of the algorithm notes. */
static void ref_choose(int cols, const int *order, const gj_t *g, const ajk_osd_cset_t *e0, int singles,
                       int lambda, const int *cost, ref_choice_t *best) {
  int n[AJK_OSD_M_COLS], count = 0;
  for (int t = 0; t < cols; t++)
    if (!g->pivot[order[t]]) n[++count] = order[t];

  best->index = -1;
  for (int slot = 0; slot <= singles + lambda * (lambda - 1) / 2; slot++) {
    int first = 0, second = 0, index = slot;
    if (slot >= 1 && slot <= singles) first = slot;
    if (slot > singles) {
      int found = 0;
      for (int i = 1; i <= lambda && !found; i++)
        for (int j = i + 1; j <= lambda; j++)
          if (singles + 1 + (i - 1) * lambda - i * (i - 1) / 2 + (j - i - 1) == slot) {
            first = i;
            second = j;
            found = 1;
            break;
          }
      if (!found) continue;
    }
    if (first > count || second > count) continue;
    ajk_osd_cset_t set = *e0;
    if (first) {
      ajk_osd_cset_xor(&set, &g->a[n[first]]);
      ajk_osd_cset_flip(&set, n[first]);
    }
    if (second) {
      ajk_osd_cset_xor(&set, &g->a[n[second]]);
      ajk_osd_cset_flip(&set, n[second]);
    }
    int sum = 0;
    for (int q = 0; q < cols; q++)
      if (ajk_osd_cset_get(&set, q)) sum += cost[q];
    if (best->index < 0 || sum < best->cost || (sum == best->cost && index < best->index)) {
      best->index = index;
      best->cost = sum;
      best->set = set;
    }
  }
}

/* ELIMINATION AGAINST GAUSS-JORDAN */

static void check_elimination(const char *label, const matrix_t *mx, const int *order, const uint8_t *s,
                              int singles, int lambda) {
  static ajk_osd_rvec_t col[AJK_OSD_M_COLS];
  static ajk_osd_elim_t el;
  static gj_t g, g_image;
  char name[160];
  ajk_osd_rvec_t sv, hv;
  uint8_t product[AJK_OSD_M_ROWS], image[AJK_OSD_M_ROWS], ref_residual[AJK_OSD_M_ROWS];
  int ref_checks[AJK_OSD_M_ROWS];
  int rows = mx->rows, cols = mx->cols;

  to_columns(mx, col);
  to_rvec(rows, s, &sv);
  ajk_osd_eliminate(rows, cols, col, order, &sv, &el);
  gauss_jordan(rows, cols, mx->h, order, s, &g);

  snprintf(name, sizeof(name), "%s rank", label);
  EXPECT_EQ(name, el.rank, g.rank);
  int pivots_match = el.rank == g.rank;
  for (int k = 0; k < el.rank && pivots_match; k++)
    if (el.pivot_col[k] != order[g.lead[k]]) pivots_match = 0;
  for (int q = 0; q < cols; q++)
    if (el.is_pivot[q] != g.pivot[q]) pivots_match = 0;
  snprintf(name, sizeof(name), "%s pivot columns", label);
  EXPECT_TRUE(name, pivots_match);
  snprintf(name, sizeof(name), "%s non-pivot count", label);
  EXPECT_EQ(name, el.nonpivots, cols - g.rank);
  if (!pivots_match) return;

  /* echelon form and tags of the pivots */
  int echelon = 1;
  for (int k = 0; k < el.rank; k++) {
    if (!ajk_osd_rvec_get(&el.pivot_vec[k], el.pivot_check[k])) echelon = 0;
    if (ajk_osd_rvec_lowest(&el.pivot_vec[k]) != el.pivot_check[k]) echelon = 0;
    for (int j = 0; j < k; j++)
      if (ajk_osd_rvec_get(&el.pivot_vec[k], el.pivot_check[j])) echelon = 0;
    if (!ajk_osd_cset_get(&el.pivot_tag[k], el.pivot_col[k])) echelon = 0;
    for (int q = 0; q < cols; q++) {
      int member = ajk_osd_cset_get(&el.pivot_tag[k], q);
      int earlier = 0;
      for (int j = 0; j <= k; j++) earlier |= el.pivot_col[j] == q;
      if (member && !earlier) echelon = 0;
    }
    ajk_osd_h_times(col, cols, &el.pivot_tag[k], &hv);
    if (!ajk_osd_rvec_equal(&hv, &el.pivot_vec[k])) echelon = 0;
  }
  snprintf(name, sizeof(name), "%s pivot echelon and tags", label);
  EXPECT_TRUE(name, echelon);

  /* pivot checks against a fully reduced basis */
  reduced_basis(rows, cols, mx->h, order, s, ref_checks, ref_residual);
  int checks_match = 1;
  for (int k = 0; k < el.rank; k++) checks_match &= el.pivot_check[k] == ref_checks[k];
  snprintf(name, sizeof(name), "%s pivot checks", label);
  EXPECT_TRUE(name, checks_match);

  /* A_i */
  int tags_match = 1;
  for (int i = 0; i < el.nonpivots; i++) {
    int q = el.nonpivot_col[i];
    if (g.pivot[q] || !ajk_osd_cset_equal(&el.nonpivot_tag[i], &g.a[q])) tags_match = 0;
    if (!subset_of_pivots(&el.nonpivot_tag[i], g.pivot, cols)) tags_match = 0;
    ajk_osd_h_times(col, cols, &el.nonpivot_tag[i], &hv);
    if (!ajk_osd_rvec_equal(&hv, &col[q])) tags_match = 0;
    if (i > 0) {
      int before = -1, now = -1;
      for (int t = 0; t < cols; t++) {
        if (order[t] == el.nonpivot_col[i - 1]) before = t;
        if (order[t] == q) now = t;
      }
      if (before >= now) tags_match = 0;
    }
  }
  snprintf(name, sizeof(name), "%s non-pivot tags", label);
  EXPECT_TRUE(name, tags_match);

  /* e0 and the residual */
  times_rows(mx, &el.e0, product);
  int residual_match = 1, zero = 1;
  for (int c = 0; c < rows; c++) {
    if (product[c] != (s[c] ^ ajk_osd_rvec_get(&el.residual, c))) residual_match = 0;
    if (ajk_osd_rvec_get(&el.residual, c) != ref_residual[c]) residual_match = 0;
    if (ref_residual[c]) zero = 0;
  }
  for (int c = rows; c < AJK_OSD_M_RWORDS * 64; c++)
    if (ajk_osd_rvec_get(&el.residual, c)) residual_match = 0;
  for (int k = 0; k < el.rank; k++)
    if (ajk_osd_rvec_get(&el.residual, el.pivot_check[k])) residual_match = 0;
  snprintf(name, sizeof(name), "%s H e0 = s + z, z zero at pivot checks", label);
  EXPECT_TRUE(name, residual_match);
  snprintf(name, sizeof(name), "%s e0 in the pivot columns", label);
  EXPECT_TRUE(name, subset_of_pivots(&el.e0, g.pivot, cols));
  snprintf(name, sizeof(name), "%s residual zero exactly in the image", label);
  EXPECT_EQ(name, zero, g.in_image);
  if (g.in_image) {
    snprintf(name, sizeof(name), "%s e0 as Gauss-Jordan", label);
    EXPECT_TRUE(name, ajk_osd_cset_equal(&el.e0, &g.e0));
  }

  /* s + z lies in the image, and its unique solution is e0 */
  for (int c = 0; c < rows; c++) image[c] = (uint8_t)(s[c] ^ ref_residual[c]);
  gauss_jordan(rows, cols, mx->h, order, image, &g_image);
  snprintf(name, sizeof(name), "%s e0 solves s + z", label);
  EXPECT_TRUE(name, g_image.in_image && ajk_osd_cset_equal(&el.e0, &g_image.e0));

  /* choice against the index formula */
  ajk_osd_choice_t choice;
  ref_choice_t ref;
  ajk_osd_choose(&el, singles, lambda, mx->cost, &choice);
  ref_choose(cols, order, &g, &g_image.e0, singles, lambda, mx->cost, &ref);
  snprintf(name, sizeof(name), "%s choice K=%d lambda=%d", label, singles, lambda);
  EXPECT_TRUE(name, choice.index == ref.index && choice.cost == ref.cost && ajk_osd_cset_equal(&choice.set, &ref.set));
}

static void test_random_elimination(void) {
  static matrix_t mx;
  int order[AJK_OSD_M_COLS];
  uint8_t s[AJK_OSD_M_ROWS];
  char label[96];
  ajk_osd_cset_t x;

  rng_seed("osd-model-gauss-jordan");
  for (int trial = 0; trial < 300; trial++) {
    int rows, cols;
    switch (trial % 5) {
      case 0: rows = rng_range(1, 8); cols = rng_range(1, 16); break;
      case 1: rows = rng_range(1, 40); cols = rng_range(1, 80); break;
      case 2: rows = rng_range(40, 144); cols = rng_range(rows, 288); break;
      case 3: rows = 144; cols = 288; break;
      default: rows = rng_range(1, 144); cols = rng_range(1, 288); break;
    }
    random_matrix(&mx, rows, cols);
    random_order(cols, order);
    int singles = rng_below(4) == 0 ? rng_range(0, 3) : rng_range(0, 128);
    int lambda = rng_below(4) == 0 ? rng_range(0, 2) : rng_range(0, 16);

    /* a syndrome in the image, a random one and zero */
    memset(&x, 0, sizeof(x));
    for (int q = 0; q < cols; q++)
      if (rng_below(8) == 0) ajk_osd_cset_flip(&x, q);
    times_rows(&mx, &x, s);
    snprintf(label, sizeof(label), "gj %d (%dx%d) image", trial, rows, cols);
    check_elimination(label, &mx, order, s, singles, lambda);

    for (int c = 0; c < rows; c++) s[c] = (uint8_t)rng_below(2);
    snprintf(label, sizeof(label), "gj %d (%dx%d) random", trial, rows, cols);
    check_elimination(label, &mx, order, s, singles, lambda);

    memset(s, 0, sizeof(s));
    snprintf(label, sizeof(label), "gj %d (%dx%d) zero", trial, rows, cols);
    check_elimination(label, &mx, order, s, singles, lambda);
  }
}

/* ORDER */

static void test_order(void) {
  int soft[AJK_OSD_M_COLS], order[AJK_OSD_M_COLS], expected[AJK_OSD_M_COLS];
  char name[64];

  rng_seed("osd-model-order");
  for (int trial = 0; trial < 200; trial++) {
    int cols = rng_range(1, 288);
    int spread = trial % 4 == 0 ? 1 : trial % 4 == 1 ? 3 : 4096;
    for (int q = 0; q < cols; q++) soft[q] = rng_below(spread) - (spread == 4096 ? 2048 : 0);
    ajk_osd_order(cols, soft, order);

    /* insertion sort, stable on the natural index */
    for (int q = 0; q < cols; q++) {
      int t = q;
      while (t > 0 && soft[expected[t - 1]] > soft[q]) {
        expected[t] = expected[t - 1];
        t--;
      }
      expected[t] = q;
    }
    snprintf(name, sizeof(name), "order %d (%d columns)", trial, cols);
    EXPECT_EQ(name, memcmp(order, expected, (size_t)cols * sizeof(int)), 0);
  }

  /* the order as ranks: a column's position counts the columns before it */
  for (int trial = 0; trial < 50; trial++) {
    int cols = rng_range(1, 288), rank_ok = 1;
    for (int q = 0; q < cols; q++) soft[q] = rng_below(trial % 2 ? 5 : 4096) - 2048;
    ajk_osd_order(cols, soft, order);
    for (int q = 0; q < cols; q++) {
      int rank = 0;
      for (int p = 0; p < cols; p++) rank += soft[p] < soft[q] || (soft[p] == soft[q] && p < q);
      rank_ok &= order[rank] == q;
    }
    snprintf(name, sizeof(name), "order by rank count %d", trial);
    EXPECT_TRUE(name, rank_ok);
  }

  int same[4] = {7, 7, 7, 7};
  ajk_osd_order(4, same, order);
  EXPECT_TRUE("order of equal values is natural", order[0] == 0 && order[1] == 1 && order[2] == 2 && order[3] == 3);
  int extremes[5] = {2047, -2047, 0, -2048, 2047};
  ajk_osd_order(5, extremes, order);
  EXPECT_TRUE("order at the extremes",
              order[0] == 3 && order[1] == 1 && order[2] == 2 && order[3] == 0 && order[4] == 4);
}

/* REGISTER HELPERS */

static int wr(ajk_osd_model_t *m, uint32_t addr, uint32_t data) {
  return ajk_osd_model_reg_write(m, addr, data, 0xF, 1);
}

static void set_geometry(ajk_osd_model_t *m, int l, int mm, int rows, int cols) {
  wr(m, 0x00C, (uint32_t)(l | mm << 4 | rows << 8 | cols << 12));
}

static void set_slot(ajk_osd_model_t *m, int row, int k, int bcol, int x, int y) {
  wr(m, 0x100 + 0x20u * row + 4u * k, (uint32_t)(bcol | x << 4 | y << 8));
}

static int commit(ajk_osd_model_t *m) {
  int resp = ajk_osd_model_reg_write(m, 0x004, 1, 0xF, 1);
  return resp == AJK_OSD_RESP_OKAY ? 0 : m->error;
}

/* Case files: only GEOMETRY, ROW and SLOT writes are taken, because the other decoder
   registers have no counterpart here. */
static int load_case(ajk_osd_model_t *m, const char *dir, const char *file) {
  char path[512], line[8192];
  snprintf(path, sizeof(path), "%s/%s", dir, file);
  FILE *f = fopen(path, "r");
  if (f == NULL) {
    printf("FAIL cannot open case %s\n", path);
    failed++;
    return -1;
  }
  while (fgets(line, sizeof(line), f) != NULL) {
    unsigned addr, data;
    if (sscanf(line, "write %x %x", &addr, &data) != 2) continue;
    if (addr == 0x00C || (addr >= 0x020 && addr < 0x030) || (addr >= 0x100 && addr < 0x180))
      if (wr(m, addr, data) != AJK_OSD_RESP_OKAY) {
        printf("FAIL case %s write %03x refused\n", file, addr);
        failed++;
      }
  }
  fclose(f);
  return 0;
}

/* FULL DECODE REFERENCE */

/* H from the check lists of the block columns, the other way round from the model's slots. */
static void ref_h(const ajk_osd_regs_t *r, matrix_t *mx) {
  int l = (int)(r->geometry & 0xF), mm = (int)((r->geometry >> 4) & 0xF);
  int block_rows = (int)((r->geometry >> 8) & 7), block_cols = (int)((r->geometry >> 12) & 0xF);
  int lm = l * mm;
  memset(mx, 0, sizeof(*mx));
  mx->rows = block_rows * lm;
  mx->cols = block_cols * lm;
  for (int c = 0; c < block_cols; c++)
    for (int row = 0; row < block_rows; row++)
      for (int k = 0; k < (int)(r->row[row] & 0xF); k++) {
        uint32_t slot = r->slot[row][k];
        if ((int)(slot & 7) != c) continue;
        int a = (int)((slot >> 4) & 0xF), b = (int)((slot >> 8) & 0xF);
        for (int i = 0; i < l; i++)
          for (int j = 0; j < mm; j++)
            mx->h[row * lm + ((i - a + l) % l) * mm + (j - b + mm) % mm][c * lm + i * mm + j] ^= 1;
      }
  for (int q = 0; q < mx->cols; q++) mx->cost[q] = (int)(r->cost[q / lm] & 0xFF);
}

typedef struct {
  int bypassed, solved, rank, residual, index, cost;
  ajk_osd_cset_t correction;
} ref_result_t;

static void ref_decode(const ajk_osd_regs_t *r, const uint8_t *s, const int *soft, ref_result_t *res) {
  static matrix_t mx;
  static gj_t g, g_image;
  int order[AJK_OSD_M_COLS], checks[AJK_OSD_M_ROWS];
  uint8_t product[AJK_OSD_M_ROWS], residual[AJK_OSD_M_ROWS];
  ajk_osd_cset_t hard;

  ref_h(r, &mx);
  memset(res, 0, sizeof(*res));
  memset(&hard, 0, sizeof(hard));
  for (int q = 0; q < mx.cols; q++)
    if (soft[q] < 0) ajk_osd_cset_flip(&hard, q);
  times_rows(&mx, &hard, product);
  if (!(r->mode & 1) && memcmp(product, s, (size_t)mx.rows) == 0) {
    res->bypassed = 1;
    res->solved = 1;
    res->correction = hard;
    return;
  }

  for (int q = 0; q < mx.cols; q++) {
    int t = q;
    while (t > 0 && soft[order[t - 1]] > soft[q]) {
      order[t] = order[t - 1];
      t--;
    }
    order[t] = q;
  }
  gauss_jordan(mx.rows, mx.cols, mx.h, order, s, &g);
  reduced_basis(mx.rows, mx.cols, mx.h, order, s, checks, residual);
  for (int c = 0; c < mx.rows; c++) residual[c] ^= s[c];
  gauss_jordan(mx.rows, mx.cols, mx.h, order, residual, &g_image);

  ref_choice_t choice;
  ref_choose(mx.cols, order, &g, &g_image.e0, (int)(r->search & 0xFF), (int)((r->search >> 8) & 0x1F), mx.cost,
             &choice);
  res->rank = g.rank;
  res->index = choice.index;
  res->cost = choice.cost;
  res->correction = choice.set;
  times_rows(&mx, &choice.set, product);
  for (int c = 0; c < mx.rows; c++) res->residual += product[c] ^ s[c];
  res->solved = res->residual == 0;
}

/* Outcomes seen by compare_decode, which the random runs must all reach. */
static struct {
  int bypassed, index0, single, pair, unsolved, deficient, skipped;
} seen;

/* Status beat packed from the interface's field table. */
static uint64_t ref_status(const ref_result_t *r, int tag) {
  uint64_t beat = (uint64_t)tag;
  if (r->solved) beat |= 1ull << 8;
  if (!r->bypassed) beat |= 1ull << 9;
  beat |= (uint64_t)r->rank << 16;
  beat |= (uint64_t)r->residual << 24;
  beat |= (uint64_t)r->index << 40;
  beat |= (uint64_t)r->cost << 48;
  return beat;
}

static int compare_decode(const char *label, const ajk_osd_model_t *m, const uint8_t *s, const int *soft) {
  ajk_osd_result_t res;
  ref_result_t ref;
  ajk_osd_rvec_t sv;
  char name[400];

  to_rvec(m->cfg.rows, s, &sv);
  ajk_osd_decode(&m->cfg, &sv, soft, &res);
  ref_decode(&m->regs, s, soft, &ref);
  int same = res.bypassed == ref.bypassed && res.solved == ref.solved && res.rank == ref.rank &&
             res.residual == ref.residual && res.index == ref.index && res.cost == ref.cost &&
             ajk_osd_cset_equal(&res.correction, &ref.correction);
  snprintf(name, sizeof(name), "%s decode as reference", label);
  EXPECT_TRUE(name, same);
  if (!same)
    printf("  model: bypass %d solved %d rank %d residual %d index %d cost %d; reference: %d %d %d %d %d %d\n",
           res.bypassed, res.solved, res.rank, res.residual, res.index, res.cost, ref.bypassed, ref.solved,
           ref.rank, ref.residual, ref.index, ref.cost);
  snprintf(name, sizeof(name), "%s SOLVED is RESIDUAL 0", label);
  EXPECT_EQ(name, res.solved, res.residual == 0);
  snprintf(name, sizeof(name), "%s status beat", label);
  EXPECT_EQ(name, ajk_osd_status_beat(&res, 0xA5), ref_status(&ref, 0xA5));

  int singles = m->cfg.singles, lambda = m->cfg.lambda;
  seen.bypassed += res.bypassed;
  if (!res.bypassed) {
    int n = res.elim.nonpivots;
    seen.index0 += res.index == 0;
    seen.single += res.index >= 1 && res.index <= singles;
    seen.pair += res.index > singles;
    seen.unsolved += !res.solved;
    seen.deficient += res.rank < m->cfg.rows;
    seen.skipped += singles > n || lambda > n;
  }
  return same;
}

/* A syndrome of a random error (or a random syndrome), with soft values that mostly agree with
   the error. A spread of 0 gives soft values whose hard decision is exactly the error. */
static void random_job(const ajk_osd_model_t *m, uint8_t *s, int *soft, int in_image, int spread) {
  matrix_t *mx = malloc(sizeof(matrix_t));
  ajk_osd_cset_t e;
  ref_h(&m->regs, mx);
  memset(&e, 0, sizeof(e));
  for (int q = 0; q < mx->cols; q++) {
    int flip = rng_below(20) == 0;
    if (flip) ajk_osd_cset_flip(&e, q);
    if (spread == 0) {
      soft[q] = flip ? -rng_range(1, 2048) : rng_range(0, 2047);
      continue;
    }
    soft[q] = rng_below(spread) - spread / 2;
    if (rng_below(4) == 0) soft[q] = flip ? -rng_range(1, 2047) : rng_range(0, 2047);
  }
  times_rows(mx, &e, s);
  if (!in_image)
    for (int c = 0; c < mx->rows; c++) s[c] = (uint8_t)rng_below(2);
  free(mx);
}

/* A random legal code, slots drawn until the rules hold. */
static void random_code(ajk_osd_model_t *m, int max_rows, int max_cols) {
  int l, mm, block_rows, block_cols;
  do {
    l = rng_range(1, 12);
    mm = rng_range(1, 12);
    block_rows = rng_range(1, 4);
    block_cols = rng_range(1, 8);
  } while (block_rows * l * mm > max_rows || block_cols * l * mm > max_cols);
  set_geometry(m, l, mm, block_rows, block_cols);

  int weight[8] = {0};
  for (int row = 0; row < block_rows; row++) {
    int d = rng_range(1, 8), used = 0, per_col[8] = {0};
    int bcols[8], xs[8], ys[8];
    for (int attempt = 0; attempt < 200 && used < d; attempt++) {
      int bcol = rng_below(block_cols), x = rng_below(l), y = rng_below(mm), clash = 0;
      for (int k = 0; k < used; k++) clash |= bcols[k] == bcol && xs[k] == x && ys[k] == y;
      if (clash || per_col[bcol] >= 3 || weight[bcol] >= 4) continue;
      bcols[used] = bcol;
      xs[used] = x;
      ys[used] = y;
      per_col[bcol]++;
      weight[bcol]++;
      used++;
    }
    if (used == 0) {
      /* every block column has weight 4, so the code ends at this row */
      set_geometry(m, l, mm, row, block_cols);
      break;
    }
    wr(m, 0x020 + 4u * row, (uint32_t)used);
    for (int k = 0; k < used; k++) set_slot(m, row, k, bcols[k], xs[k], ys[k]);
  }
  for (int c = 0; c < 8; c++) wr(m, 0x320 + 4u * c, (uint32_t)(rng_below(3) == 0 ? rng_below(256) : rng_range(1, 12)));
  wr(m, 0x300, (uint32_t)rng_below(2));
  wr(m, 0x304, (uint32_t)(rng_range(0, m->max_singles) | rng_range(0, m->max_lambda) << 8));
}

static void test_random_codes(void) {
  static ajk_osd_model_t m;
  uint8_t s[AJK_OSD_M_ROWS];
  int soft[AJK_OSD_M_COLS];
  char label[96];

  rng_seed("osd-model-random-codes");
  for (int trial = 0; trial < 150; trial++) {
    ajk_osd_model_init(&m, 144, 288, 128, 16);
    random_code(&m, 144, 288);
    int code = commit(&m);
    snprintf(label, sizeof(label), "random code %d commits", trial);
    EXPECT_EQ(label, code, 0);
    if (code != 0) continue;
    for (int job = 0; job < 5; job++) {
      random_job(&m, s, soft, job != 1, job == 3 ? 3 : job == 4 ? 0 : 800);
      snprintf(label, sizeof(label), "random code %d job %d", trial, job);
      compare_decode(label, &m, s, soft);
    }
  }
}

/* DIRECTED ELIMINATION CASES */

static void test_review_example(void) {
  /* Columns b = 01 and a = 11 taken in that order with s = 10. Either way of reading the bit
     strings gives pivot 0 = b, pivot 1 = a with tag {a, b}, and the syndrome takes pivot 1
     only, so e0 = {a, b}. */
  for (int reading = 0; reading < 2; reading++) {
    ajk_osd_rvec_t h[2], s;
    ajk_osd_elim_t el;
    int order[2] = {0, 1};  /* b is column 0, a is column 1 */
    int low = reading == 0 ? 0 : 1, high = 1 - low;  /* check of the first written bit */
    memset(h, 0, sizeof(h));
    memset(&s, 0, sizeof(s));
    ajk_osd_rvec_flip(&h[0], high);
    ajk_osd_rvec_flip(&h[1], low);
    ajk_osd_rvec_flip(&h[1], high);
    ajk_osd_rvec_flip(&s, low);
    ajk_osd_eliminate(2, 2, h, order, &s, &el);
    EXPECT_EQ("review example rank", el.rank, 2);
    EXPECT_TRUE("review example pivots b then a", el.pivot_col[0] == 0 && el.pivot_col[1] == 1);
    EXPECT_TRUE("review example pivot checks", el.pivot_check[0] == high && el.pivot_check[1] == low);
    EXPECT_TRUE("review example tag of a is {a, b}",
                ajk_osd_cset_get(&el.pivot_tag[1], 0) && ajk_osd_cset_get(&el.pivot_tag[1], 1));
    EXPECT_TRUE("review example e0 = {a, b}", ajk_osd_cset_get(&el.e0, 0) && ajk_osd_cset_get(&el.e0, 1) &&
                                                  ajk_osd_cset_weight(&el.e0) == 2);
    EXPECT_TRUE("review example residual 0", ajk_osd_rvec_zero(&el.residual));
  }
}

static void test_outside_image(void) {
  /* H = [11; 11] at lift 1: rank 1, pivot 0 at check 0, column 1 a non-pivot with A = {0}. */
  static ajk_osd_model_t m;
  ajk_osd_result_t res;
  ajk_osd_rvec_t s;
  int soft[2] = {-5, 3};

  ajk_osd_model_init(&m, 144, 288, 128, 16);
  set_geometry(&m, 1, 1, 2, 2);
  wr(&m, 0x020, 2);
  wr(&m, 0x024, 2);
  set_slot(&m, 0, 0, 0, 0, 0);
  set_slot(&m, 0, 1, 1, 0, 0);
  set_slot(&m, 1, 0, 0, 0, 0);
  set_slot(&m, 1, 1, 1, 0, 0);
  wr(&m, 0x320, 5);
  wr(&m, 0x324, 5);
  wr(&m, 0x304, 1 | 2 << 8);
  EXPECT_EQ("outside image commit", commit(&m), 0);

  /* s = 01: e0 = {}, z = 01, candidate 1 = {0, 1} costs 10, the pair is skipped */
  memset(&s, 0, sizeof(s));
  ajk_osd_rvec_flip(&s, 1);
  ajk_osd_decode(&m.cfg, &s, soft, &res);
  EXPECT_EQ("s=01 not bypassed", res.bypassed, 0);
  EXPECT_EQ("s=01 index", res.index, 0);
  EXPECT_EQ("s=01 cost", res.cost, 0);
  EXPECT_EQ("s=01 residual", res.residual, 1);
  EXPECT_EQ("s=01 solved", res.solved, 0);
  EXPECT_EQ("s=01 rank", res.rank, 1);
  EXPECT_EQ("s=01 correction", ajk_osd_cset_weight(&res.correction), 0);
  EXPECT_EQ("s=01 status beat", ajk_osd_status_beat(&res, 0x5A),
            0x5Aull | 1ull << 9 | 1ull << 16 | 1ull << 24);

  /* s = 10: e0 = {0} costs 5, candidate 1 = {1} costs 5, so the lower index wins */
  memset(&s, 0, sizeof(s));
  ajk_osd_rvec_flip(&s, 0);
  ajk_osd_decode(&m.cfg, &s, soft, &res);
  EXPECT_EQ("cost tie index", res.index, 0);
  EXPECT_EQ("cost tie cost", res.cost, 5);
  EXPECT_TRUE("cost tie correction {0}",
              ajk_osd_cset_get(&res.correction, 0) && ajk_osd_cset_weight(&res.correction) == 1);
  EXPECT_EQ("cost tie residual", res.residual, 1);
  EXPECT_EQ("cost tie status beat", ajk_osd_status_beat(&res, 1),
            1ull | 1ull << 9 | 1ull << 16 | 1ull << 24 | 5ull << 48);

  /* a cheaper column 1 makes candidate 1 win */
  m.regs.cost[1] = 3;
  ajk_osd_build_cfg(&m.regs, &m.cfg);
  ajk_osd_decode(&m.cfg, &s, soft, &res);
  EXPECT_EQ("cheaper single index", res.index, 1);
  EXPECT_EQ("cheaper single cost", res.cost, 3);
  EXPECT_TRUE("cheaper single correction {1}",
              ajk_osd_cset_get(&res.correction, 1) && ajk_osd_cset_weight(&res.correction) == 1);
  EXPECT_EQ("cheaper single residual", res.residual, 1);

  /* no hard decision can reproduce an odd-weight syndrome, also with FORCE 0 and x̂ = 0 */
  int zero_soft[2] = {0, 0};
  ajk_osd_decode(&m.cfg, &s, zero_soft, &res);
  EXPECT_EQ("outside image never bypassed", res.bypassed, 0);
  compare_decode("outside image", &m, (const uint8_t[]){1, 0}, soft);
}

/* A lift-1 repetition-like code with few non-pivots, so that singles and pairs run past N. */
static void test_skipped_candidates(void) {
  static ajk_osd_model_t m;
  ajk_osd_result_t res;
  ajk_osd_rvec_t s;
  ajk_osd_cset_t set;

  /* H = [1 1 0 0 0; 0 1 1 0 0; 0 0 1 1 1] (block columns at lift 1): rank 3, N = 2 */
  ajk_osd_model_init(&m, 144, 288, 128, 16);
  set_geometry(&m, 1, 1, 3, 5);
  wr(&m, 0x020, 2);
  set_slot(&m, 0, 0, 0, 0, 0);
  set_slot(&m, 0, 1, 1, 0, 0);
  wr(&m, 0x024, 2);
  set_slot(&m, 1, 0, 1, 0, 0);
  set_slot(&m, 1, 1, 2, 0, 0);
  wr(&m, 0x028, 3);
  set_slot(&m, 2, 0, 2, 0, 0);
  set_slot(&m, 2, 1, 3, 0, 0);
  set_slot(&m, 2, 2, 4, 0, 0);
  for (int c = 0; c < 5; c++) wr(&m, 0x320 + 4u * c, 10);
  wr(&m, 0x300, 1);
  wr(&m, 0x304, 5 | 4 << 8);
  EXPECT_EQ("skip commit", commit(&m), 0);

  /* natural order: pivots 0, 1, 2 (checks 0, 1, 2), non-pivots n1 = 3 and n2 = 4 */
  int soft[5] = {0, 0, 0, 0, 0};
  memset(&s, 0, sizeof(s));
  ajk_osd_rvec_flip(&s, 2);
  ajk_osd_decode(&m.cfg, &s, soft, &res);
  EXPECT_EQ("skip rank", res.elim.rank, 3);
  EXPECT_EQ("skip non-pivots", res.elim.nonpivots, 2);
  EXPECT_TRUE("skip n1 n2", res.elim.nonpivot_col[0] == 3 && res.elim.nonpivot_col[1] == 4);
  /* pivot 2 has vector {check 2} and tag {0, 1, 2}, so e0 = A_1 = A_2 = {0, 1, 2} */
  EXPECT_TRUE("skip e0", ajk_osd_cset_weight(&res.elim.e0) == 3 && ajk_osd_cset_get(&res.elim.e0, 0) &&
                             ajk_osd_cset_get(&res.elim.e0, 1) && ajk_osd_cset_get(&res.elim.e0, 2));
  EXPECT_EQ("skip candidate count", ajk_osd_candidate_count(5, 4), 12);
  int kept = 0;
  for (int index = 0; index < 12; index++) kept += ajk_osd_candidate(&res.elim, 5, 4, index, &set);
  EXPECT_EQ("skip kept candidates", kept, 4);  /* e0, n1, n2, pair (1,2) */
  EXPECT_EQ("skip single 3 skipped", ajk_osd_candidate(&res.elim, 5, 4, 3, &set), 0);
  EXPECT_EQ("skip pair (1,2) at index 6", ajk_osd_candidate(&res.elim, 5, 4, 6, &set), 1);
  EXPECT_TRUE("skip pair (1,2) is e0 + {3, 4}",
              ajk_osd_cset_weight(&set) == 5 && ajk_osd_cset_get(&set, 3) && ajk_osd_cset_get(&set, 4));
  EXPECT_EQ("skip pair (1,3) skipped", ajk_osd_candidate(&res.elim, 5, 4, 7, &set), 0);
  /* e0 costs 30, the singles {3} and {4} cost 10 each: index 1 wins over 2 */
  EXPECT_EQ("skip choice index", res.index, 1);
  EXPECT_EQ("skip choice cost", res.cost, 10);
  EXPECT_TRUE("skip correction {3}", ajk_osd_cset_weight(&res.correction) == 1 && ajk_osd_cset_get(&res.correction, 3));
  EXPECT_EQ("skip solved", res.solved, 1);

  /* K and lambda far above N: e0 costs 90, each single 1 */
  m.regs.search = 128 | 16 << 8;
  m.regs.cost[0] = m.regs.cost[1] = m.regs.cost[2] = 30;
  m.regs.cost[3] = m.regs.cost[4] = 1;
  ajk_osd_build_cfg(&m.regs, &m.cfg);
  ajk_osd_decode(&m.cfg, &s, soft, &res);
  EXPECT_EQ("K and lambda above N index", res.index, 1);
  EXPECT_EQ("K and lambda above N cost", res.cost, 1);

  /* K = lambda = 0 is OSD-0 and returns e0 */
  m.regs.search = 0;
  ajk_osd_build_cfg(&m.regs, &m.cfg);
  ajk_osd_decode(&m.cfg, &s, soft, &res);
  EXPECT_EQ("OSD-0 index", res.index, 0);
  EXPECT_EQ("OSD-0 cost", res.cost, 90);
  EXPECT_TRUE("OSD-0 correction is e0", ajk_osd_cset_equal(&res.correction, &res.elim.e0));

  compare_decode("skipped candidates", &m, (const uint8_t[]){0, 0, 1}, soft);
}

/* H = [1 0 1 0; 0 1 0 1] at lift 1: pivots 0 and 1, n1 = 2 with A = {0}, n2 = 3 with A = {1}.
   For s = 11, e0 = {0, 1}, the singles are {1, 2} and {0, 3}, and the pair is {2, 3}. */
static void test_pair_choice(void) {
  static ajk_osd_model_t m;
  ajk_osd_result_t res;
  ajk_osd_rvec_t s;
  int soft[4] = {0, 0, 0, 0};
  struct {
    int singles, lambda, index, cost;
  } cases[] = {{5, 4, 6, 2}, {128, 16, 129, 2}, {0, 2, 1, 2}, {5, 1, 1, 101}, {0, 0, 0, 200}, {1, 0, 1, 101}};
  char name[64];

  ajk_osd_model_init(&m, 144, 288, 128, 16);
  set_geometry(&m, 1, 1, 2, 4);
  wr(&m, 0x020, 2);
  set_slot(&m, 0, 0, 0, 0, 0);
  set_slot(&m, 0, 1, 2, 0, 0);
  wr(&m, 0x024, 2);
  set_slot(&m, 1, 0, 1, 0, 0);
  set_slot(&m, 1, 1, 3, 0, 0);
  wr(&m, 0x320, 100);
  wr(&m, 0x324, 100);
  wr(&m, 0x328, 1);
  wr(&m, 0x32C, 1);
  EXPECT_EQ("pair code commit", commit(&m), 0);
  memset(&s, 0, sizeof(s));
  ajk_osd_rvec_flip(&s, 0);
  ajk_osd_rvec_flip(&s, 1);
  for (size_t t = 0; t < sizeof(cases) / sizeof(cases[0]); t++) {
    m.regs.search = (uint32_t)(cases[t].singles | cases[t].lambda << 8);
    ajk_osd_build_cfg(&m.regs, &m.cfg);
    ajk_osd_decode(&m.cfg, &s, soft, &res);
    snprintf(name, sizeof(name), "pair code K=%d lambda=%d index", cases[t].singles, cases[t].lambda);
    EXPECT_EQ(name, res.index, cases[t].index);
    snprintf(name, sizeof(name), "pair code K=%d lambda=%d cost", cases[t].singles, cases[t].lambda);
    EXPECT_EQ(name, res.cost, cases[t].cost);
    snprintf(name, sizeof(name), "pair code K=%d lambda=%d solved", cases[t].singles, cases[t].lambda);
    EXPECT_TRUE(name, res.solved && res.residual == 0 && res.rank == 2);
    compare_decode(name, &m, (const uint8_t[]){1, 1}, soft);
  }
  m.regs.search = 5 | 4 << 8;
  ajk_osd_build_cfg(&m.regs, &m.cfg);
  ajk_osd_decode(&m.cfg, &s, soft, &res);
  EXPECT_TRUE("pair code correction {2, 3}", ajk_osd_cset_weight(&res.correction) == 2 &&
                                                 ajk_osd_cset_get(&res.correction, 2) &&
                                                 ajk_osd_cset_get(&res.correction, 3));
  EXPECT_EQ("pair code status beat", ajk_osd_status_beat(&res, 0xFF),
            0xFFull | 1ull << 8 | 1ull << 9 | 2ull << 16 | 6ull << 40 | 2ull << 48);

  /* ties between classes: costs of columns 0 to 3, then the expected index and cost */
  struct {
    int cost[4], index, total;
  } ties[] = {{{5, 5, 5, 5}, 0, 10}, {{6, 6, 5, 5}, 6, 10}, {{6, 4, 4, 6}, 1, 8}, {{6, 6, 4, 6}, 1, 10},
              {{6, 6, 6, 4}, 2, 10}, {{0, 0, 0, 0}, 0, 0}, {{255, 255, 255, 255}, 0, 510}};
  for (size_t t = 0; t < sizeof(ties) / sizeof(ties[0]); t++) {
    for (int c = 0; c < 4; c++) m.regs.cost[c] = (uint32_t)ties[t].cost[c];
    ajk_osd_build_cfg(&m.regs, &m.cfg);
    ajk_osd_decode(&m.cfg, &s, soft, &res);
    snprintf(name, sizeof(name), "cost tie case %zu", t);
    EXPECT_TRUE(name, res.index == ties[t].index && res.cost == ties[t].total);
  }
}

/* Soft values at the limits and bypass. */
static void test_soft_extremes(void) {
  static ajk_osd_model_t m;
  ajk_osd_result_t res;
  ajk_osd_rvec_t s;
  int soft[5];

  ajk_osd_model_init(&m, 144, 288, 128, 16);
  set_geometry(&m, 1, 1, 3, 5);
  wr(&m, 0x020, 2);
  set_slot(&m, 0, 0, 0, 0, 0);
  set_slot(&m, 0, 1, 1, 0, 0);
  wr(&m, 0x024, 2);
  set_slot(&m, 1, 0, 1, 0, 0);
  set_slot(&m, 1, 1, 2, 0, 0);
  wr(&m, 0x028, 3);
  set_slot(&m, 2, 0, 2, 0, 0);
  set_slot(&m, 2, 1, 3, 0, 0);
  set_slot(&m, 2, 2, 4, 0, 0);
  for (int c = 0; c < 5; c++) wr(&m, 0x320 + 4u * c, 1);
  wr(&m, 0x304, 2 | 2 << 8);
  EXPECT_EQ("extremes commit", commit(&m), 0);

  /* all zero soft values and s = 0: bypass with FORCE 0 */
  memset(soft, 0, sizeof(soft));
  memset(&s, 0, sizeof(s));
  ajk_osd_decode(&m.cfg, &s, soft, &res);
  EXPECT_EQ("zero soft bypassed", res.bypassed, 1);
  EXPECT_EQ("zero soft bypass status", ajk_osd_status_beat(&res, 0x11), 0x11ull | 1ull << 8);

  /* x̂ = {4} reproduces s = check 2 */
  soft[4] = -2047;
  ajk_osd_rvec_flip(&s, 2);
  ajk_osd_decode(&m.cfg, &s, soft, &res);
  EXPECT_EQ("-2047 bypassed", res.bypassed, 1);
  EXPECT_TRUE("-2047 bypass correction",
              ajk_osd_cset_weight(&res.correction) == 1 && ajk_osd_cset_get(&res.correction, 4));

  /* -2048 from the 12-bit field sorts first, and with FORCE the elimination runs */
  m.regs.mode = 1;
  ajk_osd_build_cfg(&m.regs, &m.cfg);
  int forced[5] = {2047, 2047, -2048, 2047, -2047};
  ajk_osd_decode(&m.cfg, &s, forced, &res);
  EXPECT_EQ("FORCE runs the elimination", res.bypassed, 0);
  EXPECT_TRUE("order at the extremes first pivots", res.elim.pivot_col[0] == 2 && res.elim.pivot_col[1] == 4);
  /* column 0 is the third pivot, columns 1 and 3 reduce to zero */
  EXPECT_EQ("extremes rank", res.elim.rank, 3);
  compare_decode("soft extremes", &m, (const uint8_t[]){0, 0, 1}, forced);

  /* all equal soft values give the natural order */
  int equal[5] = {-9, -9, -9, -9, -9};
  ajk_osd_decode(&m.cfg, &s, equal, &res);
  EXPECT_TRUE("equal soft values natural pivots",
              res.elim.pivot_col[0] == 0 && res.elim.pivot_col[1] == 1 && res.elim.pivot_col[2] == 2);
  compare_decode("equal soft", &m, (const uint8_t[]){0, 0, 1}, equal);
}

/* THE DECODER'S CODES */

static void test_cases(const char *dir) {
  static const char *files[] = {"cluster_two_types.case", "cluster_one_type.case", "cluster_three_types.case",
                                "lift1_surface5.case", "gross_144.case", "toric_6x6.case", "hgp_7x7.case"};
  static ajk_osd_model_t m;
  uint8_t s[AJK_OSD_M_ROWS];
  int soft[AJK_OSD_M_COLS];
  char label[128];

  rng_seed("osd-model-decoder-codes");
  for (size_t f = 0; f < sizeof(files) / sizeof(files[0]); f++) {
    ajk_osd_model_init(&m, 144, 288, 128, 16);
    if (load_case(&m, dir, files[f]) != 0) continue;
    for (int c = 0; c < 8; c++) wr(&m, 0x320 + 4u * c, (uint32_t)(37 + 3 * c));
    wr(&m, 0x300, 1);
    wr(&m, 0x304, 128 | 16 << 8);
    snprintf(label, sizeof(label), "%s commit", files[f]);
    EXPECT_EQ(label, commit(&m), 0);
    if (!m.enabled) continue;

    int lm = m.cfg.lift_l * m.cfg.lift_m;
    if (f < 3) {
      /* 12 x 6, three block columns with the identity last */
      snprintf(label, sizeof(label), "%s size", files[f]);
      EXPECT_TRUE(label, m.cfg.rows == 72 && m.cfg.cols == 216);
      int weights_ok = 1;
      for (int q = 0; q < m.cfg.cols; q++)
        weights_ok &= ajk_osd_rvec_weight(&m.cfg.h[q]) == (q < 2 * lm ? 3 : 1);
      for (int q = 2 * lm; q < 3 * lm; q++) weights_ok &= ajk_osd_rvec_get(&m.cfg.h[q], q - 2 * lm);
      snprintf(label, sizeof(label), "%s column weights and identity", files[f]);
      EXPECT_TRUE(label, weights_ok);
    }

    for (int job = 0; job < 24; job++) {
      random_job(&m, s, soft, job % 3 != 2, job % 4 == 3 ? 2 : 600);
      m.regs.mode = (uint32_t)(job % 2);
      m.regs.search = job % 5 == 4 ? 0u : (uint32_t)(rng_range(0, 128) | rng_range(0, 16) << 8);
      ajk_osd_build_cfg(&m.regs, &m.cfg);
      snprintf(label, sizeof(label), "%s job %d", files[f], job);
      compare_decode(label, &m, s, soft);
      if (f < 3) {
        ajk_osd_result_t res;
        ajk_osd_rvec_t sv;
        to_rvec(m.cfg.rows, s, &sv);
        ajk_osd_decode(&m.cfg, &sv, soft, &res);
        snprintf(label, sizeof(label), "%s job %d full rank solves", files[f], job);
        EXPECT_TRUE(label, res.solved && (res.bypassed || res.rank == 72));
      }
    }
  }
}

/* Every case file: the commit code of this block, then random jobs on those that commit.
   The decoder's codes 2 to 7 are rules of this block too, its LIFT fails here only outside
   1 to 12, and its later codes have no rule here. */
static void test_all_cases(const char *dir) {
  static ajk_osd_model_t m;
  uint8_t s[AJK_OSD_M_ROWS];
  int soft[AJK_OSD_M_COLS];
  char label[320], path[512], line[8192];
  int files = 0;

  DIR *folder = opendir(dir);
  if (folder == NULL) {
    printf("FAIL cannot open the case folder %s\n", dir);
    failed++;
    return;
  }
  rng_seed("osd-model-every-case");
  struct dirent *entry;
  while ((entry = readdir(folder)) != NULL) {
    size_t length = strlen(entry->d_name);
    if (length < 5 || strcmp(entry->d_name + length - 5, ".case") != 0) continue;
    files++;
    snprintf(path, sizeof(path), "%s/%s", dir, entry->d_name);
    FILE *f = fopen(path, "r");
    if (f == NULL) {
      printf("FAIL cannot open case %s\n", path);
      failed++;
      continue;
    }
    int decoder_code = 0;
    uint32_t geometry = 0;
    while (fgets(line, sizeof(line), f) != NULL) {
      unsigned addr, data;
      if (sscanf(line, "write %x %x", &addr, &data) == 2 && addr == 0x00C) geometry = data;
      sscanf(line, "expect_error %d", &decoder_code);
    }
    fclose(f);

    int l = (int)(geometry & 0xF), mm = (int)((geometry >> 4) & 0xF), expected = 0;
    if (decoder_code == 1) expected = (l < 1 || l > 12 || mm < 1 || mm > 12) ? 1 : 0;
    if (decoder_code >= 2 && decoder_code <= 7) expected = decoder_code;

    ajk_osd_model_init(&m, 144, 288, 128, 16);
    if (load_case(&m, dir, entry->d_name) != 0) continue;
    for (int c = 0; c < 8; c++) wr(&m, 0x320 + 4u * c, (uint32_t)rng_range(1, 40));
    wr(&m, 0x304, 128 | 16 << 8);
    snprintf(label, sizeof(label), "%s commit code", entry->d_name);
    EXPECT_EQ(label, commit(&m), expected);
    if (!m.enabled) continue;
    for (int job = 0; job < 6; job++) {
      random_job(&m, s, soft, job % 3 != 2, job == 5 ? 2 : 700);
      m.regs.mode = (uint32_t)(job % 2);
      ajk_osd_build_cfg(&m.regs, &m.cfg);
      snprintf(label, sizeof(label), "%s job %d", entry->d_name, job);
      compare_decode(label, &m, s, soft);
    }
  }
  closedir(folder);
  EXPECT_TRUE("case files found", files >= 20);
}

/* Syndrome bits past the last check are ignored, and equal costs leave index 0. */
static void test_syndrome_and_cost_edges(void) {
  static ajk_osd_model_t m;
  ajk_osd_result_t res, clean;
  ajk_osd_rvec_t s;
  int soft[AJK_OSD_M_COLS];
  uint8_t bits[AJK_OSD_M_ROWS];

  rng_seed("osd-model-edges");
  ajk_osd_model_init(&m, 144, 288, 128, 16);
  set_geometry(&m, 5, 3, 2, 3);  /* 30 rows, 45 columns */
  wr(&m, 0x020, 3);
  set_slot(&m, 0, 0, 0, 0, 0);
  set_slot(&m, 0, 1, 1, 1, 2);
  set_slot(&m, 0, 2, 2, 3, 1);
  wr(&m, 0x024, 2);
  set_slot(&m, 1, 0, 0, 2, 2);
  set_slot(&m, 1, 1, 2, 4, 0);
  wr(&m, 0x300, 1);
  wr(&m, 0x304, 10 | 6 << 8);
  EXPECT_EQ("edge code commit", commit(&m), 0);

  for (int trial = 0; trial < 20; trial++) {
    random_job(&m, bits, soft, trial % 2, 300);
    to_rvec(30, bits, &s);
    ajk_osd_decode(&m.cfg, &s, soft, &clean);
    for (int c = 30; c < AJK_OSD_M_ROWS; c++)
      if (rng_below(2)) ajk_osd_rvec_flip(&s, c);
    ajk_osd_rvec_flip(&s, 30);
    ajk_osd_decode(&m.cfg, &s, soft, &res);
    EXPECT_TRUE("bits past the last check ignored", res.index == clean.index && res.cost == clean.cost &&
                                                        res.residual == clean.residual &&
                                                        ajk_osd_cset_equal(&res.correction, &clean.correction));
    for (int q = 45; q < AJK_OSD_M_COLS; q++) soft[q] = -1;
    ajk_osd_decode(&m.cfg, &s, soft, &res);
    EXPECT_TRUE("soft values past the last column ignored",
                res.index == clean.index && ajk_osd_cset_equal(&res.correction, &clean.correction));
    EXPECT_TRUE("correction within the columns", ajk_osd_corr_beat(&res.correction, 45, 0) >> 45 == 0);
  }

  /* every cost 0: every candidate ties, so e0 at index 0 */
  for (int trial = 0; trial < 10; trial++) {
    random_job(&m, bits, soft, trial % 2, 300);
    to_rvec(30, bits, &s);
    ajk_osd_decode(&m.cfg, &s, soft, &res);
    EXPECT_TRUE("zero costs choose e0", res.index == 0 && res.cost == 0 &&
                                            ajk_osd_cset_equal(&res.correction, &res.elim.e0));
  }

  /* equal non-zero costs: the first single of least weight wins */
  for (int c = 0; c < 3; c++) m.regs.cost[c] = 7;
  ajk_osd_build_cfg(&m.regs, &m.cfg);
  for (int trial = 0; trial < 20; trial++) {
    random_job(&m, bits, soft, trial % 2, 2);
    compare_decode("equal costs", &m, bits, soft);
  }
}

/* REGISTER RULES */

static void test_commit_codes(void) {
  static ajk_osd_model_t m;
  char name[64];

  /* a legal base: lift 3 x 2, one row, two block columns */
  struct {
    const char *what;
    int code;
  } expect[] = {{"good", 0},        {"l = 0", 1},        {"m = 13", 1},        {"lift and shape", 1},
                {"rows = 0", 2},    {"cols = 9", 2},     {"rows = 5", 2},      {"cols 289", 3},
                {"rows 145", 3},    {"d = 0", 4},        {"d = 9", 4},         {"bcol", 4},
                {"x_exp", 4},       {"y_exp", 4},        {"duplicate", 5},     {"block mono", 6},
                {"col weight", 7},  {"K = 129", 8},      {"lambda = 17", 8},   {"unused slot", 0},
                {"slot before search", 4}};
  int cases = (int)(sizeof(expect) / sizeof(expect[0]));

  for (int t = 0; t < cases; t++) {
    ajk_osd_model_init(&m, 144, 288, 128, 16);
    set_geometry(&m, 3, 2, 1, 2);
    wr(&m, 0x020, 2);
    set_slot(&m, 0, 0, 0, 0, 0);
    set_slot(&m, 0, 1, 1, 1, 1);
    wr(&m, 0x304, 128 | 16 << 8);
    switch (t) {
      case 1: set_geometry(&m, 0, 2, 1, 2); break;
      case 2: set_geometry(&m, 3, 13, 1, 2); break;
      case 3: set_geometry(&m, 13, 2, 0, 2); break;
      case 4: set_geometry(&m, 3, 2, 0, 2); break;
      case 5: set_geometry(&m, 3, 2, 1, 9); break;
      case 6: set_geometry(&m, 3, 2, 5, 2); break;
      case 7: set_geometry(&m, 12, 12, 1, 3); break;   /* 432 columns */
      case 8: set_geometry(&m, 12, 12, 2, 1); break;   /* 288 rows, 144 columns */
      case 9: wr(&m, 0x020, 0); break;
      case 10: wr(&m, 0x020, 9); break;
      case 11: set_slot(&m, 0, 1, 2, 0, 0); break;
      case 12: set_slot(&m, 0, 1, 1, 3, 0); break;
      case 13: set_slot(&m, 0, 1, 1, 0, 2); break;
      case 14: set_slot(&m, 0, 1, 0, 0, 0); break;
      case 15:
        wr(&m, 0x020, 4);
        set_slot(&m, 0, 1, 0, 1, 0);
        set_slot(&m, 0, 2, 0, 2, 0);
        set_slot(&m, 0, 3, 0, 0, 1);
        break;
      case 16:
        set_geometry(&m, 3, 2, 2, 2);
        wr(&m, 0x020, 3);
        set_slot(&m, 0, 1, 0, 1, 0);
        set_slot(&m, 0, 2, 0, 2, 0);
        wr(&m, 0x024, 2);
        set_slot(&m, 1, 0, 0, 0, 0);
        set_slot(&m, 1, 1, 0, 0, 1);
        break;
      case 17: wr(&m, 0x304, 129 | 16 << 8); break;
      case 18: wr(&m, 0x304, 128 | 17 << 8); break;
      case 19: set_slot(&m, 0, 5, 7, 15, 15); break;  /* past d, so not used */
      case 20:
        set_slot(&m, 0, 1, 5, 0, 0);
        wr(&m, 0x304, 255 | 31 << 8);
        break;
      default: break;
    }
    snprintf(name, sizeof(name), "commit code %s", expect[t].what);
    int code = commit(&m);
    EXPECT_EQ(name, code, expect[t].code);
    snprintf(name, sizeof(name), "commit %s ENABLE and ERROR", expect[t].what);
    uint32_t status;
    ajk_osd_model_reg_read(&m, 0x008, 1, &status);
    EXPECT_EQ(name, status, (uint32_t)(code == 0) | 1u << 1 | (uint32_t)code << 4);
  }

  /* a success clears ERROR, and the last good configuration stays */
  ajk_osd_model_init(&m, 144, 288, 128, 16);
  set_geometry(&m, 3, 2, 1, 2);
  wr(&m, 0x020, 1);
  EXPECT_EQ("first commit", commit(&m), 0);
  EXPECT_EQ("disable", wr(&m, 0x004, 0), AJK_OSD_RESP_OKAY);
  wr(&m, 0x020, 0);
  EXPECT_EQ("failing commit", commit(&m), 4);
  EXPECT_EQ("failed commit keeps ENABLE 0", m.enabled, 0);
  EXPECT_TRUE("failed commit keeps the last configuration", m.committed && m.cfg.cols == 12);
  wr(&m, 0x020, 1);
  EXPECT_EQ("recommit", commit(&m), 0);
  uint32_t status;
  ajk_osd_model_reg_read(&m, 0x008, 1, &status);
  EXPECT_EQ("success clears ERROR", status, 3u);
}

/* Every rule evaluated over the whole image, then the first failing one in table order. */
static int ref_commit_code(const ajk_osd_regs_t *r, int max_rows, int max_cols, int max_singles, int max_lambda) {
  int l = (int)(r->geometry & 0xF), mm = (int)((r->geometry >> 4) & 0xF);
  int block_rows = (int)((r->geometry >> 8) & 7), block_cols = (int)((r->geometry >> 12) & 0xF);
  int fails[9] = {0};
  int column_slots[16] = {0};

  fails[1] = !(l >= 1 && l <= 12 && mm >= 1 && mm <= 12);
  fails[2] = !(block_rows >= 1 && block_rows <= 4 && block_cols >= 1 && block_cols <= 8);
  fails[3] = block_cols * l * mm > max_cols || block_rows * l * mm > max_rows;
  for (int row = 0; row < 4; row++) {
    if (row >= block_rows) continue;
    int d = (int)(r->row[row] & 0xF), row_slots[16] = {0};
    if (d == 0 || d > 8) fails[4] = 1;
    for (int k = 0; k < d && k < 8; k++) {
      int bcol = (int)(r->slot[row][k] & 7), x = (int)((r->slot[row][k] >> 4) & 0xF);
      int y = (int)((r->slot[row][k] >> 8) & 0xF);
      if (bcol >= block_cols || x >= l || y >= mm) fails[4] = 1;
      for (int k2 = 0; k2 < k; k2++)
        if (r->slot[row][k2] == r->slot[row][k]) fails[5] = 1;
      row_slots[bcol]++;
      column_slots[bcol]++;
    }
    for (int c = 0; c < 16; c++) fails[6] |= row_slots[c] > 3;
  }
  for (int c = 0; c < 16; c++) fails[7] |= column_slots[c] > 4;
  fails[8] = (int)(r->search & 0xFF) > max_singles || (int)((r->search >> 8) & 0x1F) > max_lambda;
  for (int code = 1; code <= 8; code++)
    if (fails[code]) return code;
  return 0;
}

static void test_random_commits(void) {
  static ajk_osd_model_t m;
  static const int params[2][4] = {{144, 288, 128, 16}, {16, 32, 8, 4}};
  int codes[9] = {0};
  char name[64];

  rng_seed("osd-model-random-commits");
  for (int trial = 0; trial < 4000; trial++) {
    const int *p = params[trial % 2];
    ajk_osd_model_init(&m, p[0], p[1], p[2], p[3]);
    int small = trial % 2;
    int l = rng_below(8) == 0 ? rng_below(16) : rng_range(1, small ? 4 : 12);
    int mm = rng_below(8) == 0 ? rng_below(16) : rng_range(1, small ? 4 : 12);
    int block_rows = rng_below(8) == 0 ? rng_below(8) : rng_range(1, small ? 2 : 4);
    int block_cols = rng_below(8) == 0 ? rng_below(16) : rng_range(1, small ? 4 : 8);
    set_geometry(&m, l, mm, block_rows, block_cols);
    for (int row = 0; row < 4; row++) {
      wr(&m, 0x020 + 4u * row, (uint32_t)(rng_below(10) == 0 ? rng_below(16) : rng_range(1, 4)));
      for (int k = 0; k < 8; k++) {
        int bcol = rng_below(block_cols > 0 ? block_cols + (rng_below(10) == 0) : 8);
        int x = rng_below(10) == 0 ? rng_below(16) : rng_below(l > 0 ? l : 1);
        int y = rng_below(10) == 0 ? rng_below(16) : rng_below(mm > 0 ? mm : 1);
        if (rng_below(6) == 0 && k > 0) {
          m.regs.slot[row][k] = m.regs.slot[row][rng_below(k)];
          continue;
        }
        set_slot(&m, row, k, bcol & 7, x, y);
      }
    }
    int singles = rng_below(6) == 0 ? rng_below(256) : rng_range(0, p[2]);
    int lambda = rng_below(6) == 0 ? rng_below(32) : rng_range(0, p[3]);
    wr(&m, 0x304, (uint32_t)(singles | lambda << 8));
    int want = ref_commit_code(&m.regs, p[0], p[1], p[2], p[3]);
    codes[want]++;
    snprintf(name, sizeof(name), "random commit %d", trial);
    EXPECT_EQ(name, commit(&m), want);
  }
  for (int code = 0; code <= 8; code++) {
    snprintf(name, sizeof(name), "random commits reach code %d", code);
    EXPECT_TRUE(name, codes[code] > 0);
  }
}

static void test_register_access(void) {
  static ajk_osd_model_t m;
  uint32_t data;
  char name[80];

  ajk_osd_model_init(&m, 144, 288, 128, 16);

  /* reset values and read-only registers */
  EXPECT_EQ("ID", (ajk_osd_model_reg_read(&m, 0x000, 1, &data), data), 0xA6D50000u);
  EXPECT_EQ("CAPACITY full", (ajk_osd_model_reg_read(&m, 0x018, 1, &data), data),
            144u | 128u << 8 | 288u << 16 | 16u << 25);
  EXPECT_EQ("STATUS after reset", (ajk_osd_model_reg_read(&m, 0x008, 1, &data), data), 2u);
  static const uint32_t cfg_addrs[] = {0x00C, 0x020, 0x02C, 0x100, 0x17C, 0x300, 0x304, 0x320, 0x33C};
  static const uint32_t cfg_masks[] = {0xF7FF, 0xF, 0xF, 0xFF7, 0xFF7, 0x1, 0x1FFF, 0xFF, 0xFF};
  for (size_t i = 0; i < sizeof(cfg_addrs) / sizeof(cfg_addrs[0]); i++) {
    snprintf(name, sizeof(name), "reset value %03x", cfg_addrs[i]);
    EXPECT_EQ(name, (ajk_osd_model_reg_read(&m, cfg_addrs[i], 1, &data), data), 0);
    snprintf(name, sizeof(name), "write %03x", cfg_addrs[i]);
    EXPECT_EQ(name, wr(&m, cfg_addrs[i], 0xFFFFFFFFu), AJK_OSD_RESP_OKAY);
    snprintf(name, sizeof(name), "mask %03x", cfg_addrs[i]);
    EXPECT_EQ(name, (ajk_osd_model_reg_read(&m, cfg_addrs[i], 1, &data), data), cfg_masks[i]);
  }

  /* offsets that map no register here, the decoder's own among them */
  static const uint32_t unmapped[] = {0x010, 0x014, 0x01C, 0x030, 0x040, 0x05C, 0x002, 0x00D, 0x180, 0x021,
                                      0x101, 0x302, 0x381, 0x00E,
                                      0x200, 0x204, 0x2FC, 0x308, 0x31C, 0x340, 0x37C, 0x390, 0xFFC};
  for (size_t i = 0; i < sizeof(unmapped) / sizeof(unmapped[0]); i++) {
    snprintf(name, sizeof(name), "write unmapped %03x", unmapped[i]);
    EXPECT_EQ(name, wr(&m, unmapped[i], 1), AJK_OSD_RESP_SLVERR);
    snprintf(name, sizeof(name), "read unmapped %03x", unmapped[i]);
    int resp = ajk_osd_model_reg_read(&m, unmapped[i], 1, &data);
    EXPECT_TRUE(name, resp == AJK_OSD_RESP_SLVERR && data == 0);
  }

  /* read-only registers */
  static const uint32_t read_only[] = {0x000, 0x008, 0x018, 0x380, 0x384, 0x388, 0x38C};
  for (size_t i = 0; i < sizeof(read_only) / sizeof(read_only[0]); i++) {
    snprintf(name, sizeof(name), "write read-only %03x", read_only[i]);
    EXPECT_EQ(name, wr(&m, read_only[i], 0), AJK_OSD_RESP_SLVERR);
    snprintf(name, sizeof(name), "read %03x", read_only[i]);
    EXPECT_EQ(name, ajk_osd_model_reg_read(&m, read_only[i], 1, &data), AJK_OSD_RESP_OKAY);
  }
  EXPECT_EQ("ID unchanged", (ajk_osd_model_reg_read(&m, 0x000, 1, &data), data), 0xA6D50000u);

  /* partial strobes */
  for (uint32_t strb = 0; strb < 0xF; strb++) {
    snprintf(name, sizeof(name), "strobe %x on SEARCH", strb);
    EXPECT_EQ(name, ajk_osd_model_reg_write(&m, 0x304, 0, strb, 1), AJK_OSD_RESP_SLVERR);
  }
  EXPECT_EQ("partial strobe changes nothing", (ajk_osd_model_reg_read(&m, 0x304, 1, &data), data), 0x1FFFu);
  EXPECT_EQ("partial strobe on CTRL", ajk_osd_model_reg_write(&m, 0x004, 1, 0x7, 1), AJK_OSD_RESP_SLVERR);
  EXPECT_EQ("partial strobe on CTRL changes nothing", m.enabled, 0);

  /* CFG while not idle, ENABLE 0 to 1 while not idle */
  ajk_osd_model_init(&m, 144, 288, 128, 16);
  set_geometry(&m, 3, 2, 1, 2);
  wr(&m, 0x020, 1);
  EXPECT_EQ("CFG while not idle", ajk_osd_model_reg_write(&m, 0x300, 1, 0xF, 0), AJK_OSD_RESP_SLVERR);
  EXPECT_EQ("CFG while not idle changes nothing", m.regs.mode, 0);
  EXPECT_EQ("ENABLE while not idle", ajk_osd_model_reg_write(&m, 0x004, 1, 0xF, 0), AJK_OSD_RESP_SLVERR);
  EXPECT_TRUE("ENABLE while not idle changes nothing", !m.enabled && !m.committed && m.error == 0);
  EXPECT_EQ("CTRL 0 while not idle", ajk_osd_model_reg_write(&m, 0x004, 0, 0xF, 0), AJK_OSD_RESP_OKAY);

  /* enabled: CFG refused, MODE included; CTRL always writable */
  EXPECT_EQ("FLUSH with ENABLE", wr(&m, 0x004, 0xFFFFFFFFu), AJK_OSD_RESP_SLVERR);
  EXPECT_EQ("FLUSH with ENABLE changes nothing", m.enabled, 0);
  EXPECT_EQ("FLUSH while disabled", ajk_osd_model_reg_write(&m, 0x004, 2, 0xF, 0), AJK_OSD_RESP_OKAY);
  EXPECT_EQ("FLUSH again while one runs", ajk_osd_model_reg_write(&m, 0x004, 0xFFFFFFFEu, 0xF, 0),
            AJK_OSD_RESP_OKAY);
  EXPECT_EQ("enable", wr(&m, 0x004, 0xFFFFFFFDu), AJK_OSD_RESP_OKAY);
  EXPECT_EQ("CTRL reads ENABLE only", (ajk_osd_model_reg_read(&m, 0x004, 1, &data), data), 1u);
  EXPECT_EQ("MODE while enabled", wr(&m, 0x300, 1), AJK_OSD_RESP_SLVERR);
  EXPECT_EQ("SEARCH while enabled", wr(&m, 0x304, 1), AJK_OSD_RESP_SLVERR);
  EXPECT_EQ("COST while enabled", wr(&m, 0x320, 1), AJK_OSD_RESP_SLVERR);
  EXPECT_EQ("GEOMETRY while enabled", wr(&m, 0x00C, 0), AJK_OSD_RESP_SLVERR);
  EXPECT_EQ("MODE unchanged", m.regs.mode, 0);
  m.regs.row[0] = 0;  /* would fail a new commit */
  EXPECT_EQ("ENABLE 1 again does not commit", ajk_osd_model_reg_write(&m, 0x004, 1, 0xF, 0), AJK_OSD_RESP_OKAY);
  EXPECT_TRUE("still enabled without a commit", m.enabled && m.error == 0);
  EXPECT_EQ("FLUSH while enabled", wr(&m, 0x004, 2), AJK_OSD_RESP_SLVERR);
  EXPECT_TRUE("FLUSH while enabled changes nothing", m.enabled != 0);
  m.regs.row[0] = 1;
  EXPECT_EQ("disable while not idle", ajk_osd_model_reg_write(&m, 0x004, 0, 0xF, 0), AJK_OSD_RESP_OKAY);
  EXPECT_EQ("disabled", m.enabled, 0);
  EXPECT_EQ("CFG while disabled and not idle", ajk_osd_model_reg_write(&m, 0x300, 1, 0xF, 0), AJK_OSD_RESP_SLVERR);
  EXPECT_EQ("CFG while disabled and idle", wr(&m, 0x300, 1), AJK_OSD_RESP_OKAY);
  EXPECT_EQ("MODE reads back", (ajk_osd_model_reg_read(&m, 0x300, 1, &data), data), 1u);
  EXPECT_EQ("STATUS disabled and busy", (ajk_osd_model_reg_read(&m, 0x008, 0, &data), data), 0u);

  /* a failed commit answers SLVERR and leaves ENABLE at 0 */
  wr(&m, 0x304, 200);
  EXPECT_EQ("commit with K = 200", wr(&m, 0x004, 1), AJK_OSD_RESP_SLVERR);
  EXPECT_EQ("ENABLE after failed commit", (ajk_osd_model_reg_read(&m, 0x004, 1, &data), data), 0u);
  EXPECT_EQ("STATUS after failed commit", (ajk_osd_model_reg_read(&m, 0x008, 1, &data), data), 2u | 8u << 4);

  /* the address is 12 bits wide */
  EXPECT_EQ("address wraps at 12 bits", (ajk_osd_model_reg_read(&m, 0x1000, 1, &data), data), 0xA6D50000u);
}

static void test_reduced_capacity(void) {
  static ajk_osd_model_t m;
  uint32_t data;

  ajk_osd_model_init(&m, 16, 32, 8, 4);
  EXPECT_EQ("CAPACITY reduced", (ajk_osd_model_reg_read(&m, 0x018, 1, &data), data),
            16u | 8u << 8 | 32u << 16 | 4u << 25);
  EXPECT_EQ("bad parameters rejected", ajk_osd_model_init(&m, 145, 32, 8, 4), -1);
  EXPECT_EQ("bad parameters give full size", m.max_rows, 144);

  struct {
    int l, mm, rows, cols, singles, lambda, code;
  } cases[] = {{4, 4, 1, 2, 8, 4, 0},  {4, 4, 1, 3, 8, 4, 3}, {4, 4, 2, 1, 8, 4, 3}, {4, 4, 1, 2, 9, 4, 8},
               {4, 4, 1, 2, 8, 5, 8},  {2, 2, 4, 8, 8, 4, 0}, {1, 1, 4, 8, 0, 0, 0}, {4, 5, 1, 1, 0, 0, 3},
               {0, 4, 1, 1, 0, 0, 1}};
  for (size_t t = 0; t < sizeof(cases) / sizeof(cases[0]); t++) {
    char name[64];
    ajk_osd_model_init(&m, 16, 32, 8, 4);
    set_geometry(&m, cases[t].l, cases[t].mm, cases[t].rows, cases[t].cols);
    for (int row = 0; row < cases[t].rows; row++) {
      wr(&m, 0x020 + 4u * row, 1);
      set_slot(&m, row, 0, row % cases[t].cols, 0, 0);
    }
    wr(&m, 0x304, (uint32_t)(cases[t].singles | cases[t].lambda << 8));
    snprintf(name, sizeof(name), "reduced commit %zu", t);
    EXPECT_EQ(name, commit(&m), cases[t].code);
  }

  /* a decode at the reduced size */
  rng_seed("osd-model-reduced");
  for (int trial = 0; trial < 60; trial++) {
    uint8_t s[AJK_OSD_M_ROWS];
    int soft[AJK_OSD_M_COLS];
    char label[64];
    ajk_osd_model_init(&m, 16, 32, 8, 4);
    random_code(&m, 16, 32);
    snprintf(label, sizeof(label), "reduced random code %d commits", trial);
    EXPECT_EQ(label, commit(&m), 0);
    if (!m.enabled) continue;
    random_job(&m, s, soft, trial % 2, trial % 3 == 0 ? 2 : 400);
    snprintf(label, sizeof(label), "reduced random code %d", trial);
    compare_decode(label, &m, s, soft);
  }
}

/* DPI */

static void test_dpi(const char *dir) {
  static ajk_osd_model_t m;
  uint8_t s[AJK_OSD_M_ROWS];
  int soft[AJK_OSD_M_COLS];
  char path[512], line[8192];

  ajk_osd_dpi_reset(144, 288, 128, 16);
  EXPECT_EQ("dpi rows before commit", ajk_osd_dpi_rows(), 0);
  EXPECT_EQ("dpi CAPACITY", ajk_osd_dpi_reg_read(0x018, 1), 144u | 128u << 8 | 288u << 16 | 16u << 25);
  EXPECT_EQ("dpi read unmapped", ajk_osd_dpi_reg_read_resp(0x010), 2);
  EXPECT_EQ("dpi read mapped", ajk_osd_dpi_reg_read_resp(0x304), 0);

  ajk_osd_model_init(&m, 144, 288, 128, 16);
  snprintf(path, sizeof(path), "%s/cluster_two_types.case", dir);
  FILE *f = fopen(path, "r");
  if (f == NULL) {
    printf("FAIL cannot open case %s\n", path);
    failed++;
    return;
  }
  while (fgets(line, sizeof(line), f) != NULL) {
    unsigned addr, data;
    if (sscanf(line, "write %x %x", &addr, &data) != 2) continue;
    int expected = wr(&m, addr, data);
    EXPECT_EQ("dpi case write response", ajk_osd_dpi_reg_write(addr, data, 0xF, 1), expected);
  }
  fclose(f);
  for (int c = 0; c < 3; c++) {
    wr(&m, 0x320 + 4u * c, 20u + (uint32_t)c);
    ajk_osd_dpi_reg_write(0x320 + 4u * c, 20u + (uint32_t)c, 0xF, 1);
  }
  wr(&m, 0x304, 128 | 16 << 8);
  ajk_osd_dpi_reg_write(0x304, 128 | 16 << 8, 0xF, 1);
  EXPECT_EQ("dpi commit", ajk_osd_dpi_reg_write(0x004, 1, 0xF, 1), commit(&m) == 0 ? 0 : 2);
  EXPECT_EQ("dpi enabled", ajk_osd_dpi_enabled(), 1);
  EXPECT_TRUE("dpi rows and cols", ajk_osd_dpi_rows() == 72 && ajk_osd_dpi_cols() == 216);
  int h_same = 1;
  for (int c = 0; c < 72; c++)
    for (int q = 0; q < 216; q++) h_same &= ajk_osd_dpi_h(c, q) == ajk_osd_rvec_get(&m.cfg.h[q], c);
  EXPECT_TRUE("dpi H", h_same);
  EXPECT_EQ("dpi H out of range", ajk_osd_dpi_h(72, 0), 0);

  rng_seed("osd-model-dpi");
  for (int job = 0; job < 20; job++) {
    ajk_osd_result_t res;
    ajk_osd_rvec_t sv;
    char name[64];
    random_job(&m, s, soft, job % 4 != 3, job % 5 == 0 ? 2 : 500);
    if (job == 7) memset(soft, 0, sizeof(soft));
    ajk_osd_dpi_job_clear();
    for (int c = 0; c < 72; c++) ajk_osd_dpi_set_syndrome(c, s[c]);
    for (int q = 0; q < 216; q++) ajk_osd_dpi_set_soft(q, soft[q] & 0xFFF);  /* the raw field */
    ajk_osd_dpi_run();
    to_rvec(72, s, &sv);
    ajk_osd_decode(&m.cfg, &sv, soft, &res);
    snprintf(name, sizeof(name), "dpi job %d status", job);
    EXPECT_EQ(name, ajk_osd_dpi_status(job), ajk_osd_status_beat(&res, job));
    snprintf(name, sizeof(name), "dpi job %d beats", job);
    EXPECT_EQ(name, ajk_osd_dpi_corr_beats(), 4);
    int beats_same = 1;
    for (int b = 0; b < 4; b++) {
      uint64_t word = 0;
      for (int i = 0; i < 64 && 64 * b + i < 216; i++)
        word |= (uint64_t)ajk_osd_cset_get(&res.correction, 64 * b + i) << i;
      beats_same &= ajk_osd_dpi_corr_beat(b) == word;
    }
    snprintf(name, sizeof(name), "dpi job %d correction", job);
    EXPECT_TRUE(name, beats_same);
    snprintf(name, sizeof(name), "dpi job %d facts", job);
    int pivots = 0;
    for (int q = 0; q < 216; q++) pivots += ajk_osd_dpi_is_pivot(q);
    EXPECT_TRUE(name, ajk_osd_dpi_bypassed() == res.bypassed &&
                          ajk_osd_dpi_rank() == (res.bypassed ? 0 : res.elim.rank) && pivots == ajk_osd_dpi_rank() &&
                          ajk_osd_dpi_nonpivots() == (res.bypassed ? 0 : 216 - res.elim.rank));
    int order[AJK_OSD_M_COLS], order_same = 1;
    ajk_osd_order(216, soft, order);
    for (int t = 0; t < 216; t++) order_same &= ajk_osd_dpi_order(t) == order[t];
    snprintf(name, sizeof(name), "dpi job %d order", job);
    EXPECT_TRUE(name, order_same && ajk_osd_dpi_order(216) == -1);
  }

  /* the reduced build through the DPI */
  ajk_osd_dpi_reset(16, 32, 8, 4);
  EXPECT_EQ("dpi reduced CAPACITY", ajk_osd_dpi_reg_read(0x018, 1), 16u | 8u << 8 | 32u << 16 | 4u << 25);
  EXPECT_EQ("dpi reset disables", ajk_osd_dpi_enabled(), 0);
}

int main(int argc, char **argv) {
  const char *cases = argc > 1 ? argv[1] : "dv/tests/cases";

  test_order();
  test_review_example();
  test_outside_image();
  test_skipped_candidates();
  test_pair_choice();
  test_soft_extremes();
  test_random_elimination();
  test_random_codes();
  test_cases(cases);
  test_all_cases(cases);
  test_syndrome_and_cost_edges();
  test_commit_codes();
  test_random_commits();
  test_register_access();
  test_reduced_capacity();
  test_dpi(cases);

  /* every outcome class was reached by the decodes above */
  printf("decodes: %d bypassed, %d e0, %d singles, %d pairs, %d unsolved, %d rank deficient, %d with skips\n",
         seen.bypassed, seen.index0, seen.single, seen.pair, seen.unsolved, seen.deficient, seen.skipped);
  EXPECT_TRUE("bypassed decodes seen", seen.bypassed > 0);
  EXPECT_TRUE("e0 chosen", seen.index0 > 0);
  EXPECT_TRUE("a single chosen", seen.single > 0);
  EXPECT_TRUE("a pair chosen", seen.pair > 0);
  EXPECT_TRUE("unsolved decodes seen", seen.unsolved > 0);
  EXPECT_TRUE("rank-deficient codes seen", seen.deficient > 0);
  EXPECT_TRUE("skipped candidates seen", seen.skipped > 0);

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
