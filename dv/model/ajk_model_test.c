#include <dirent.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ajk_model.h"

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

/* CONFIGURATION HELPERS */

typedef struct {
  int bcol, x, y;
} slot_t;

static void setup_build(ajk_model_t *m, int lanes, int engines, int l, int mm, int rows, int cols) {
  ajk_model_init(m, lanes, 1, 1, engines);
  ajk_model_reg_write(m, 0x00C, (uint32_t)(l | mm << 4 | rows << 8 | cols << 12), 0xF, 1);
  ajk_model_reg_write(m, 0x010, 20, 0xF, 1);
}

static void setup(ajk_model_t *m, int l, int mm, int rows, int cols) {
  setup_build(m, AJK_M_LANES_DEFAULT, AJK_M_ENGINES_DEFAULT, l, mm, rows, cols);
}

static void set_row(ajk_model_t *m, int row, int d, const slot_t *slots) {
  ajk_model_reg_write(m, 0x020 + 4u * row, (uint32_t)d, 0xF, 1);
  for (int k = 0; k < d; k++)
    ajk_model_reg_write(m, 0x100 + 0x20u * row + 4u * k,
                        (uint32_t)(slots[k].bcol | slots[k].x << 4 | slots[k].y << 8), 0xF, 1);
}

static void set_type(ajk_model_t *m, int t, int r1, int r2, int s1a, int s1b, int s2a, int s2b, int w_rem,
                     int w_pair) {
  ajk_model_reg_write(m, 0x200 + 8u * t,
                      (uint32_t)(r1 | r2 << 2 | s1a << 4 | s1b << 8 | s2a << 12 | s2b << 16), 0xF, 1);
  ajk_model_reg_write(m, 0x204 + 8u * t, (uint32_t)((w_rem & 0x3F) | (w_pair & 0x3F) << 8), 0xF, 1);
}

static int commit(ajk_model_t *m) {
  int resp = ajk_model_reg_write(m, 0x004, 1, 0xF, 1);
  return resp == 0 ? 0 : (int)m->regs.error;
}

/* ARITHMETIC */

static void test_arithmetic(void) {
  char name[64];
  for (int t = 0; t < 200; t++) {
    snprintf(name, sizeof(name), "corr(%d)", t);
    EXPECT_EQ(name, ajk_corr(t), (int)floor(8.0 * log1p(exp(-t / 8.0)) + 0.5));
  }

  /* Hand-worked boxplus */
  EXPECT_EQ("10 boxplus 20", ajk_boxplus(10, 20), 8);
  EXPECT_EQ("-10 boxplus 20", ajk_boxplus(-10, 20), -8);
  EXPECT_EQ("0 boxplus 0", ajk_boxplus(0, 0), 0);
  EXPECT_EQ("3 boxplus 3", ajk_boxplus(3, 3), 0);
  EXPECT_EQ("511 boxplus 511", ajk_boxplus(511, 511), 505);
  EXPECT_EQ("511 boxplus -511", ajk_boxplus(511, -511), -505);
  EXPECT_EQ("-40 boxplus -40", ajk_boxplus(-40, -40), 34);
  EXPECT_EQ("0 boxplus -5", ajk_boxplus(0, -5), 0);

  /* Hand-worked max* */
  EXPECT_EQ("max*(0,0)", ajk_maxstar(0, 0), 6);
  EXPECT_EQ("max*(-8,0)", ajk_maxstar(-8, 0), 3);
  EXPECT_EQ("max*(5,-17)", ajk_maxstar(5, -17), 5);
  EXPECT_EQ("max*(-1022,-1022)", ajk_maxstar(-1022, -1022), -1016);

  /* Damping and weighting, arithmetic shifts */
  EXPECT_EQ("damp 100 0 a8", ajk_damp(100, 0, 8), 50);
  EXPECT_EQ("damp -10 20 a15", ajk_damp(-10, 20, 15), 18);
  EXPECT_EQ("damp 37 -3 a0", ajk_damp(37, -3, 0), 37);
  EXPECT_EQ("damp -511 511 a1", ajk_damp(-511, 511, 1), -447);
  EXPECT_EQ("weigh 5 w8", ajk_weigh(5, 8), 3);
  EXPECT_EQ("weigh -5 w8", ajk_weigh(-5, 8), -2);
  EXPECT_EQ("weigh 511 w-16", ajk_weigh(511, -16), -511);
  EXPECT_EQ("weigh 511 w31", ajk_weigh(511, 31), 511);
  EXPECT_EQ("weigh -300 w16", ajk_weigh(-300, 16), -300);
  EXPECT_EQ("sat10", ajk_sat10(-600), -511);
  EXPECT_EQ("sat12", ajk_sat12(5000), 2047);
}

/* PLAIN CHECKS */

static void test_plain(void) {
  static ajk_model_t m;
  static ajk_pass_in_t in;
  static ajk_pass_out_t out;

  /* d = 2: l = 3, check i reaches columns i and i + 1 */
  setup(&m, 3, 1, 1, 1);
  slot_t two[] = {{0, 0, 0}, {0, 1, 0}};
  set_row(&m, 0, 2, two);
  EXPECT_EQ("d2 commit", commit(&m), 0);
  memset(&in, 0, sizeof(in));
  in.post[0] = 20;
  in.post[1] = -30;
  in.post[2] = 7;
  in.syndrome[0] = 1;
  ajk_model_pass(&m.cfg, 0, &in, &out);
  EXPECT_EQ("d2 check0 slot0", out.mu_new[0][0][0], 30);
  EXPECT_EQ("d2 check0 slot1", out.mu_new[0][0][1], -20);
  EXPECT_EQ("d2 check1 slot0", out.mu_new[0][1][0], 7);
  EXPECT_EQ("d2 check1 slot1", out.mu_new[0][1][1], -30);

  /* d = 3 with stored messages: v = sat10(Λ - μold) */
  setup(&m, 3, 1, 1, 1);
  slot_t three[] = {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}};
  set_row(&m, 0, 3, three);
  ajk_model_reg_write(&m, 0x010, 20 | 8 << 8, 0xF, 1);
  EXPECT_EQ("d3 commit", commit(&m), 0);
  memset(&in, 0, sizeof(in));
  in.post[0] = 15;
  in.post[1] = 25;
  in.post[2] = -500;
  in.old[0][0][0] = 5;
  in.old[0][0][1] = 5;
  in.old[0][0][2] = 40;
  ajk_model_pass(&m.cfg, 0, &in, &out);
  EXPECT_EQ("d3 v2 saturates", out.v[0][0][2], -511);
  EXPECT_EQ("d3 new0", out.mu_new[0][0][0], ajk_boxplus(20, -511));
  EXPECT_EQ("d3 new0 value", out.mu_new[0][0][0], -20);
  EXPECT_EQ("d3 new1", out.mu_new[0][0][1], -10);
  EXPECT_EQ("d3 new2", out.mu_new[0][0][2], 8);
  EXPECT_EQ("d3 damped0", out.mu[0][0][0], -7);
  EXPECT_EQ("d3 damped2", out.mu[0][0][2], 24);

  /* d = 1: an empty fold sends 511, signed by the syndrome */
  setup(&m, 2, 1, 1, 1);
  slot_t one[] = {{0, 0, 0}};
  set_row(&m, 0, 1, one);
  EXPECT_EQ("d1 commit", commit(&m), 0);
  memset(&in, 0, sizeof(in));
  in.syndrome[1] = 1;
  ajk_model_pass(&m.cfg, 0, &in, &out);
  EXPECT_EQ("d1 s0", out.mu_new[0][0][0], 511);
  EXPECT_EQ("d1 s1", out.mu_new[0][1][0], -511);
}

/* Two block rows over lift 3 x 1. Row 0: (C0,1) (C0,x) (C1,1); row 1: (C0,1)
 * (C0,x) (C1,x). Cross-row type with delta 0, rem1 = rem2 = slot 2. */
static void tiny_cluster(ajk_model_t *m) {
  setup(m, 3, 1, 2, 2);
  slot_t row0[] = {{0, 0, 0}, {0, 1, 0}, {1, 0, 0}};
  slot_t row1[] = {{0, 0, 0}, {0, 1, 0}, {1, 1, 0}};
  set_row(m, 0, 3, row0);
  set_row(m, 1, 3, row1);
  ajk_model_reg_write(m, 0x014, 1, 0xF, 1);
  set_type(m, 0, 0, 1, 0, 1, 0, 1, 16, 16);
}

static void test_cluster(void) {
  static ajk_model_t m;
  static ajk_pass_in_t in;
  static ajk_pass_out_t out;

  tiny_cluster(&m);
  EXPECT_EQ("tiny cluster commit", commit(&m), 0);
  EXPECT_EQ("tiny cluster passes", m.cfg.pass_count, 1);
  EXPECT_EQ("tiny cluster delta", m.cfg.type_dx[0] + m.cfg.type_dy[0], 0);
  EXPECT_EQ("tiny cluster slot 1 group rotation", ajk_model_derived(&m.cfg, 121, AJK_DER_SLOT_GROUP_ROT, 1), 1);
  EXPECT_EQ("tiny cluster row 1 slot 2 lane rotation", ajk_model_derived(&m.cfg, 121, AJK_DER_SLOT_LANE_ROT, 10), 0);
  EXPECT_EQ("tiny cluster plain rows", ajk_model_derived(&m.cfg, 121, AJK_DER_PLAIN_COUNT, 0), 0);
  memset(&in, 0, sizeof(in));
  in.post[0] = 12;  /* a */
  in.post[1] = -20; /* b */
  in.post[3] = 40;  /* rem1 of cluster 0 */
  in.post[4] = -8;  /* rem2 of cluster 0 */
  in.syndrome[3] = 1;
  ajk_model_pass(&m.cfg, 0, &in, &out);

  /* L1 = 40, L2 = 8, P = (8 + 3) - 20 = -9, X = 31, V = -1, W = 48 */
  EXPECT_EQ("cluster L1", out.cluster[0][AJK_CLU_L1], 40);
  EXPECT_EQ("cluster L2", out.cluster[0][AJK_CLU_L2], 8);
  EXPECT_EQ("cluster P", out.cluster[0][AJK_CLU_P], -9);
  EXPECT_EQ("cluster X", out.cluster[0][AJK_CLU_X], 31);
  EXPECT_EQ("cluster V", out.cluster[0][AJK_CLU_V], -1);
  EXPECT_EQ("cluster rem1", out.mu_new[0][0][2], -1);
  EXPECT_EQ("cluster rem2", out.mu_new[1][0][2], -31);
  /* D01 = 28, D10 = 60, D11 = -8 */
  EXPECT_EQ("cluster pair a", out.mu_new[0][0][0], -20);
  EXPECT_EQ("cluster pair b", out.mu_new[0][0][1], 12);
  EXPECT_EQ("cluster c2 pair slots idle", out.edge[1][0][0] + out.edge[1][0][1], 0);
  EXPECT_EQ("cluster c2 rem edge", out.edge[1][0][2], 1);

  /* Weights land on the contribution, the stored message stays unweighted */
  ajk_model_reg_write(&m, 0x004, 0, 0xF, 1);
  set_type(&m, 0, 0, 1, 0, 1, 0, 1, 8, -16);
  EXPECT_EQ("weighted commit", commit(&m), 0);
  ajk_model_pass(&m.cfg, 0, &in, &out);
  EXPECT_EQ("weighted rem2 stored", out.mu[1][0][2], -31);
  EXPECT_EQ("weighted rem2 contrib", out.contrib[1][0][2], -15);
  EXPECT_EQ("weighted pair a contrib", out.contrib[0][0][0], 20);
}

/* Lift 2 x 1, one row (C0,1) (C0,x), type 1a = 2b = slot 0, 1b = 2a = slot 1.
 * The type is its own mirror, so each check pair is named twice and the
 * weights are halved. */
static void self_mirror(ajk_model_t *m, int prior) {
  setup(m, 2, 1, 1, 1);
  slot_t row0[] = {{0, 0, 0}, {0, 1, 0}};
  set_row(m, 0, 2, row0);
  ajk_model_reg_write(m, 0x040, (uint32_t)prior & 0x3FFu, 0xF, 1);
  ajk_model_reg_write(m, 0x014, 1, 0xF, 1);
  set_type(m, 0, 0, 0, 0, 1, 1, 0, 8, 8);
}

static void test_self_mirror(void) {
  static ajk_model_t m;
  static ajk_result_t res;
  char name[64];
  uint8_t syndrome[AJK_M_MAX_CHECKS] = {1, 1};

  self_mirror(&m, 4);
  EXPECT_EQ("self-mirror commit", commit(&m), 0);

  /* Each column gets -4 twice at weight 1/2, so Λ stays 0 and v stays 4 */
  for (int t = 1; t <= 5; t++) {
    ajk_model_decode(&m, syndrome, 7, AJK_MODE_FIXED, t, &res);
    snprintf(name, sizeof(name), "self-mirror posterior t=%d", t);
    EXPECT_EQ(name, res.posterior[0], 0);
    snprintf(name, sizeof(name), "self-mirror residual t=%d", t);
    EXPECT_EQ(name, res.residual, 2);
  }
  static ajk_pass_in_t in;
  static ajk_pass_out_t out;
  memset(&in, 0, sizeof(in));
  in.syndrome[0] = in.syndrome[1] = 1;
  in.post[0] = in.post[1] = 4;
  for (int t = 1; t <= 4; t++) {
    ajk_model_pass(&m.cfg, 0, &in, &out);
    snprintf(name, sizeof(name), "self-mirror v t=%d", t);
    EXPECT_EQ(name, out.v[0][0][0], 4);
    for (int c = 0; c < 2; c++) in.post[c] = 4;
    for (int p = 0; p < 2; p++)
      for (int k = 0; k < 2; k++) {
        in.old[0][p][k] = out.mu[0][p][k];
        in.post[ajk_model_edge_column(&m.cfg, 0, p, k)] += out.contrib[0][p][k];
      }
  }
  EXPECT_EQ("self-mirror message", out.mu[0][0][0], -4);
}

/* COMMIT RULES */

/* STORAGE at its edges. Cleared type registers all name rows 0 and 0, so
 * flooding groups them by the engine count, and a type past the sixteenth
 * takes a pass of engine 0 of its own. */
static void test_storage(void) {
  static ajk_model_t m;
  char name[96];
  slot_t one[] = {{0, 0, 0}};
  static const int most_types[AJK_M_MAX_ENGINES + 1] = {0, 16, 24, 26, 28};

  /* Fold 2, one row: engine 0 fills exactly, and engine e >= 1 meets its own limit */
  for (int engines = 1; engines <= AJK_M_MAX_ENGINES; engines++) {
    int most = most_types[engines];
    setup_build(&m, AJK_M_LANES_DEFAULT, engines, 12, 12, 1, 1);
    set_row(&m, 0, 1, one);
    ajk_model_reg_write(&m, 0x014, (uint32_t)most, 0xF, 1);
    snprintf(name, sizeof(name), "storage fold 2, %d engines, %d types", engines, most);
    EXPECT_EQ(name, commit(&m), most > 16 ? 9 : 10);
    ajk_model_reg_write(&m, 0x014, (uint32_t)most + 1, 0xF, 1);
    snprintf(name, sizeof(name), "storage fold 2, %d engines, %d types", engines, most + 1);
    EXPECT_EQ(name, commit(&m), 8);
    ajk_model_reg_write(&m, 0x010, 20u | 1u << 16, 0xF, 1);
    ajk_model_reg_write(&m, 0x014, 16, 0xF, 1);
    snprintf(name, sizeof(name), "storage fold 2, %d engines, layered, 16 types", engines);
    EXPECT_EQ(name, commit(&m), 10);
    ajk_model_reg_write(&m, 0x014, 17, 0xF, 1);
    snprintf(name, sizeof(name), "storage fold 2, %d engines, layered, 17 types", engines);
    EXPECT_EQ(name, commit(&m), 8);
  }

  /* Fold 1, three plain rows, one engine: the rule as it was before engines */
  setup_build(&m, AJK_M_LANES_DEFAULT, 1, 4, 1, 4, 2);
  for (int row = 0; row < 4; row++) set_row(&m, row, 1, one);
  ajk_model_reg_write(&m, 0x014, 31, 0xF, 1);
  EXPECT_EQ("storage 1 engine, three plain rows and 31 types", commit(&m), 8);
  ajk_model_reg_write(&m, 0x014, 30, 0xF, 1);
  EXPECT_EQ("storage 1 engine, three plain rows and 30 types", commit(&m), 8);
  ajk_model_reg_write(&m, 0x014, 28, 0xF, 1);
  EXPECT_EQ("storage 1 engine, three plain rows and 28 types", commit(&m), 9);

  /* Only adjacent types of one ordered row pair share a pass */
  for (int order = 0; order < 3; order++) {
    setup_build(&m, AJK_M_LANES_DEFAULT, 3, 4, 1, 4, 2);
    for (int row = 0; row < 4; row++) set_row(&m, row, 1, one);
    for (int t = 0; t < 16; t++) {
      int r1 = order == 1 ? t / 8 : t % 2;
      int r2 = order == 2 ? 1 - r1 : r1;
      set_type(&m, t, r1, r2, 0, 0, 0, 0, 0, 0);
    }
    static const char *const orders[] = {"alternating", "in two runs", "with rows swapped"};
    static const int most[] = {30, 31, 30};
    ajk_model_reg_write(&m, 0x014, (uint32_t)most[order], 0xF, 1);
    snprintf(name, sizeof(name), "storage 3 engines, row pairs %s, %d types", orders[order], most[order]);
    EXPECT_EQ(name, commit(&m), 9);
    if (most[order] < 31) {
      ajk_model_reg_write(&m, 0x014, (uint32_t)most[order] + 1, 0xF, 1);
      snprintf(name, sizeof(name), "storage 3 engines, row pairs %s, %d types", orders[order], most[order] + 1);
      EXPECT_EQ(name, commit(&m), 8);
    }
  }

  /* One plain row and sixteen types of rows 1 and 1 at a lift that folds into
   * two words, which takes a reduced LANES. Every type repeats type 0, so the
   * first rule past STORAGE that fails is TYPE_REPEAT. */
  slot_t plain_row[] = {{1, 0, 0}};
  slot_t mirror_row[] = {{0, 0, 0}, {0, 3, 0}};
  for (int engines = 1; engines <= AJK_M_MAX_ENGINES; engines++)
    for (int layered = 0; layered < 2; layered++) {
      setup_build(&m, 64, engines, 6, 12, 2, 2);
      set_row(&m, 0, 1, plain_row);
      set_row(&m, 1, 2, mirror_row);
      ajk_model_reg_write(&m, 0x010, 20u | (uint32_t)layered << 16, 0xF, 1);
      for (int t = 0; t < 16; t++) set_type(&m, t, 1, 1, 0, 1, 1, 0, 8, 8);
      ajk_model_reg_write(&m, 0x014, 1, 0xF, 1);
      snprintf(name, sizeof(name), "storage 64 lanes, %d engines, %s, one type", engines,
               layered ? "layered" : "flooding");
      EXPECT_EQ(name, commit(&m), 0);
      EXPECT_EQ("storage 64 lanes fold", m.cfg.fold, 2);
      ajk_model_reg_write(&m, 0x004, 0, 0xF, 1);
      ajk_model_reg_write(&m, 0x014, 16, 0xF, 1);
      snprintf(name, sizeof(name), "storage 64 lanes, %d engines, %s, plain row and 16 types", engines,
               layered ? "layered" : "flooding");
      EXPECT_EQ(name, commit(&m), engines == 1 || layered ? 8 : 12);
    }
}

static void test_commit(void) {
  static ajk_model_t m;
  slot_t gross_like[] = {{0, 0, 0}, {0, 1, 0}, {1, 0, 0}};
  slot_t base[] = {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}, {1, 0, 0}, {1, 2, 0}};

  /* 1 LIFT */
  setup(&m, 0, 1, 1, 1);
  set_row(&m, 0, 1, gross_like);
  EXPECT_EQ("lift l=0", commit(&m), 1);
  setup(&m, 13, 1, 1, 1);
  EXPECT_EQ("lift l=13", commit(&m), 1);
  setup(&m, 11, 12, 1, 1);
  EXPECT_EQ("lift 11x12", commit(&m), 1);
  setup(&m, 12, 12, 1, 1);
  set_row(&m, 0, 1, gross_like);
  EXPECT_EQ("lift 12x12", commit(&m), 0);
  EXPECT_EQ("lift 12x12 fold", m.cfg.fold, 2);
  EXPECT_EQ("12x12 slot group rotation", ajk_model_derived(&m.cfg, 121, AJK_DER_SLOT_GROUP_ROT, 0), 0);
  EXPECT_EQ("12x12 position (5, 7) word", ajk_model_derived(&m.cfg, 121, AJK_DER_WORD_OF, 5 * 12 + 7), 1);
  EXPECT_EQ("12x12 position (5, 7) lane", ajk_model_derived(&m.cfg, 121, AJK_DER_LANE_OF, 5 * 12 + 7), 31);
  EXPECT_EQ("12x12 lane count", ajk_model_derived(&m.cfg, 121, AJK_DER_LANE_COUNT, 0), 72);
  EXPECT_EQ("12x12 unused lane", ajk_model_derived(&m.cfg, 121, AJK_DER_LANE_J, 72), -1);
  EXPECT_EQ("12x12 lane 31 j", ajk_model_derived(&m.cfg, 121, AJK_DER_LANE_J, 31), 7);
  setup(&m, 11, 11, 1, 2);
  set_row(&m, 0, 1, gross_like);
  EXPECT_EQ("lift 11x11", commit(&m), 0);
  EXPECT_EQ("lift 11x11 fold", m.cfg.fold, 1);

  /* 2 SHAPE, checked after LIFT */
  setup(&m, 4, 1, 0, 1);
  EXPECT_EQ("shape rows=0", commit(&m), 2);
  setup(&m, 4, 1, 5, 1);
  EXPECT_EQ("shape rows=5", commit(&m), 2);
  setup(&m, 4, 1, 1, 9);
  EXPECT_EQ("shape cols=9", commit(&m), 2);
  setup(&m, 0, 1, 0, 1);
  EXPECT_EQ("lift before shape", commit(&m), 1);

  /* 3 SIZE */
  setup(&m, 12, 6, 3, 4);
  EXPECT_EQ("size rows 216", commit(&m), 3);
  setup(&m, 12, 12, 1, 3);
  EXPECT_EQ("size cols 432", commit(&m), 3);

  /* 4 SLOT */
  setup(&m, 4, 1, 1, 2);
  EXPECT_EQ("slot d=0", commit(&m), 4);
  set_row(&m, 0, 9, base);
  EXPECT_EQ("slot d=9", commit(&m), 4);
  slot_t far_col[] = {{2, 0, 0}};
  set_row(&m, 0, 1, far_col);
  EXPECT_EQ("slot bcol", commit(&m), 4);
  slot_t far_x[] = {{0, 4, 0}};
  set_row(&m, 0, 1, far_x);
  EXPECT_EQ("slot x", commit(&m), 4);
  slot_t far_y[] = {{0, 0, 1}};
  set_row(&m, 0, 1, far_y);
  EXPECT_EQ("slot y", commit(&m), 4);
  slot_t unused_far[] = {{0, 0, 0}, {7, 15, 15}};
  set_row(&m, 0, 1, unused_far);
  EXPECT_EQ("slot unused ignored", commit(&m), 0);

  /* 5 DUPLICATE, 6 BLOCK_MONO, 7 COL_WEIGHT */
  setup(&m, 4, 1, 2, 2);
  slot_t dup[] = {{0, 1, 0}, {1, 0, 0}, {0, 1, 0}};
  set_row(&m, 0, 3, dup);
  set_row(&m, 1, 1, gross_like);
  EXPECT_EQ("duplicate", commit(&m), 5);
  slot_t four_mono[] = {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}, {0, 3, 0}};
  set_row(&m, 0, 4, four_mono);
  EXPECT_EQ("block mono", commit(&m), 6);
  slot_t three_mono[] = {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}};
  set_row(&m, 0, 3, three_mono);
  slot_t col0_pair[] = {{0, 0, 0}, {0, 3, 0}};
  set_row(&m, 1, 2, col0_pair);
  EXPECT_EQ("col weight", commit(&m), 7);

  test_storage();

  /* 9 TYPE_COUNT */
  setup(&m, 4, 1, 1, 2);
  set_row(&m, 0, 1, gross_like);
  ajk_model_reg_write(&m, 0x014, 17, 0xF, 1);
  EXPECT_EQ("type count 17", commit(&m), 9);

  /* 10 TYPE_SLOTS */
  tiny_cluster(&m);
  set_type(&m, 0, 0, 2, 0, 1, 0, 1, 16, 16);
  EXPECT_EQ("type slots unused row", commit(&m), 10);
  set_type(&m, 0, 0, 1, 0, 3, 0, 1, 16, 16);
  EXPECT_EQ("type slots unused slot", commit(&m), 10);
  set_type(&m, 0, 0, 1, 0, 0, 0, 1, 16, 16);
  EXPECT_EQ("type slots 1a = 1b", commit(&m), 10);
  set_type(&m, 0, 0, 1, 0, 2, 0, 2, 16, 16);
  EXPECT_EQ("type slots other offsets", commit(&m), 10);
  set_type(&m, 0, 0, 1, 0, 2, 0, 1, 16, 16);
  EXPECT_EQ("type slots block columns", commit(&m), 10);
  set_type(&m, 0, 0, 0, 0, 1, 0, 1, 16, 16);
  EXPECT_EQ("type slots same check", commit(&m), 10);

  /* 11 TYPE_SHARE: lift 4 x 1, block 0 = 1 + x + x^2, block 1 = 1 + x^2 */
  setup(&m, 4, 1, 1, 2);
  slot_t share[] = {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}, {1, 0, 0}, {1, 2, 0}};
  set_row(&m, 0, 5, share);
  ajk_model_reg_write(&m, 0x014, 1, 0xF, 1);
  set_type(&m, 0, 0, 0, 2, 4, 0, 3, 16, 16);
  EXPECT_EQ("type share third column", commit(&m), 11);

  /* Lift 4 x 1, block 0 = 1 + x^2, block 1 = x + x^3: checks p and p + 2 share four columns */
  setup(&m, 4, 1, 1, 2);
  slot_t order_two[] = {{0, 0, 0}, {0, 2, 0}, {1, 1, 0}, {1, 3, 0}};
  set_row(&m, 0, 4, order_two);
  ajk_model_reg_write(&m, 0x014, 1, 0xF, 1);
  set_type(&m, 0, 0, 0, 1, 3, 0, 2, 16, 16);
  EXPECT_EQ("type share order two", commit(&m), 11);

  /* 12 TYPE_REPEAT */
  tiny_cluster(&m);
  ajk_model_reg_write(&m, 0x014, 2, 0xF, 1);
  set_type(&m, 1, 0, 1, 1, 0, 1, 0, 16, 16);
  EXPECT_EQ("type repeat equal", commit(&m), 12);
  set_type(&m, 1, 1, 0, 0, 1, 0, 1, 16, 16);
  EXPECT_EQ("type repeat mirror", commit(&m), 12);
  self_mirror(&m, 4);
  EXPECT_EQ("self mirror accepted", commit(&m), 0);

  /* Lowest rule wins: type 0 breaks TYPE_SHARE, type 1 TYPE_SLOTS */
  setup(&m, 4, 1, 1, 2);
  set_row(&m, 0, 5, share);
  ajk_model_reg_write(&m, 0x014, 2, 0xF, 1);
  set_type(&m, 0, 0, 0, 2, 4, 0, 3, 16, 16);
  set_type(&m, 1, 0, 0, 0, 0, 1, 1, 16, 16);
  EXPECT_EQ("rule order across types", commit(&m), 10);
}

/* REGISTERS */

static void test_registers(void) {
  static ajk_model_t m;
  uint32_t data;
  for (int engines = 1; engines <= AJK_M_MAX_ENGINES; engines++) {
    char name[32];
    ajk_model_init(&m, AJK_M_LANES_DEFAULT, 1, 1, engines);
    ajk_model_reg_read(&m, 0x000, 1, &data);
    snprintf(name, sizeof(name), "id value, %d engines", engines);
    EXPECT_EQ(name, data, 0xA6B90379u | (uint32_t)engines << 10);
  }
  ajk_model_init(&m, AJK_M_LANES_DEFAULT, 1, 1, AJK_M_ENGINES_DEFAULT);
  EXPECT_EQ("id read", ajk_model_reg_read(&m, 0x000, 1, &data), 0);
  EXPECT_EQ("id value", data, 0xA6B90F79u);
  EXPECT_EQ("id write", ajk_model_reg_write(&m, 0x000, 1, 0xF, 1), 2);
  EXPECT_EQ("status write", ajk_model_reg_write(&m, 0x008, 1, 0xF, 1), 2);
  EXPECT_EQ("partial strobe", ajk_model_reg_write(&m, 0x00C, 0x1166, 0x3, 1), 2);
  EXPECT_EQ("unmapped write", ajk_model_reg_write(&m, 0x018, 1, 0xF, 1), 2);
  EXPECT_EQ("unmapped read", ajk_model_reg_read(&m, 0x030, 1, &data), 2);
  EXPECT_EQ("unmapped read data", data, 0);
  EXPECT_EQ("geometry write", ajk_model_reg_write(&m, 0x00C, 0xFFFFFFFFu, 0xF, 1), 0);
  ajk_model_reg_read(&m, 0x00C, 1, &data);
  EXPECT_EQ("geometry mask", data, 0xF7FFu);
  EXPECT_EQ("cfg write not idle", ajk_model_reg_write(&m, 0x010, 5, 0xF, 0), 2);
  ajk_model_reg_write(&m, 0x204 + 8 * 15, 0xFFFFFFFFu, 0xF, 1);
  ajk_model_reg_read(&m, 0x204 + 8 * 15, 1, &data);
  EXPECT_EQ("weight mask", data, 0x3F3Fu);
  ajk_model_reg_write(&m, 0x17C, 0xFFFFFFFFu, 0xF, 1);
  ajk_model_reg_read(&m, 0x17C, 1, &data);
  EXPECT_EQ("slot mask", data, 0xFF7u);

  /* Failed commit: SLVERR, ENABLE stays 0, STATUS.ERROR holds the code */
  EXPECT_EQ("failed commit", ajk_model_reg_write(&m, 0x004, 1, 0xF, 1), 2);
  ajk_model_reg_read(&m, 0x008, 1, &data);
  EXPECT_EQ("failed commit status", data, (1u << 1) | (1u << 4));
  self_mirror(&m, 4);
  EXPECT_EQ("enable not idle", ajk_model_reg_write(&m, 0x004, 1, 0xF, 0), 2);
  EXPECT_EQ("enable idle", ajk_model_reg_write(&m, 0x004, 0x1201, 0xF, 1), 0);
  ajk_model_reg_read(&m, 0x004, 1, &data);
  EXPECT_EQ("ctrl readback", data, 0x1201u);
  EXPECT_EQ("cfg write enabled", ajk_model_reg_write(&m, 0x010, 5, 0xF, 1), 2);
  EXPECT_EQ("abort write while busy", ajk_model_reg_write(&m, 0x004, 0x0303, 0xF, 0), 0);
  ajk_model_reg_read(&m, 0x004, 1, &data);
  EXPECT_EQ("abort reads 0", data, 0x0301u);

  /* Without the cluster engine the type registers read 0 and ignore writes */
  ajk_model_init(&m, AJK_M_LANES_DEFAULT, 0, 1, AJK_M_ENGINES_DEFAULT);
  EXPECT_EQ("no cluster types write", ajk_model_reg_write(&m, 0x014, 3, 0xF, 1), 0);
  ajk_model_reg_read(&m, 0x014, 1, &data);
  EXPECT_EQ("no cluster types read", data, 0);
  ajk_model_reg_read(&m, 0x000, 1, &data);
  EXPECT_EQ("no cluster id", data, 0xA6B90279u);

  /* Without the cluster engine every row is plain and the pass table is empty */
  slot_t row0[] = {{0, 0, 0}, {0, 1, 0}, {1, 0, 0}};
  ajk_model_init(&m, AJK_M_LANES_DEFAULT, 0, 1, 4);
  ajk_model_reg_write(&m, 0x00C, 3 | 1 << 4 | 1 << 8 | 2 << 12, 0xF, 1);
  set_row(&m, 0, 3, row0);
  ajk_model_reg_write(&m, 0x014, 1, 0xF, 1);
  set_type(&m, 0, 0, 0, 0, 1, 0, 1, 16, 16);
  EXPECT_EQ("no cluster commit", commit(&m), 0);
  EXPECT_EQ("no cluster passes", ajk_model_derived(&m.cfg, 121, AJK_DER_CPASS_COUNT, 0), 0);
  EXPECT_EQ("no cluster pass type", ajk_model_derived(&m.cfg, 121, AJK_DER_CPASS_TYPE, 0), -1);
  EXPECT_EQ("no cluster engines", m.cfg.engines, 1);

  /* Engine counts outside 1 to 4 */
  ajk_model_init(&m, AJK_M_LANES_DEFAULT, 1, 1, 0);
  EXPECT_EQ("engines 0 taken as 1", m.engines, 1);
  ajk_model_init(&m, AJK_M_LANES_DEFAULT, 1, 1, 7);
  EXPECT_EQ("engines 7 taken as 4", m.engines, 4);
}

/* DECODE */

static void test_decode(void) {
  static ajk_model_t m;
  static ajk_result_t res, fixed, real;
  uint8_t syndrome[AJK_M_MAX_CHECKS] = {0};

  /* Zero syndrome finishes at the prior check */
  tiny_cluster(&m);
  ajk_model_reg_write(&m, 0x040, 40, 0xF, 1);
  ajk_model_reg_write(&m, 0x044, 40, 0xF, 1);
  EXPECT_EQ("decode commit", commit(&m), 0);
  ajk_model_decode(&m, syndrome, 0x5A, AJK_MODE_FIXED, -1, &res);
  EXPECT_EQ("zero syndrome converged", res.converged, 1);
  EXPECT_EQ("zero syndrome iterations", res.iterations, 0);
  EXPECT_EQ("zero syndrome status beat", res.res_beat[0], 0x15Au);
  EXPECT_EQ("zero syndrome beats", res.res_beats, 2);
  EXPECT_EQ("zero syndrome soft beats", res.soft_beats, 2);
  EXPECT_EQ("zero syndrome soft word", res.soft_beat[0], 0x0028002800280028ull);

  /* A single error on column 4 in both schedules and both models */
  uint8_t error[AJK_M_MAX_COLUMNS] = {0};
  error[4] = 1;
  for (int layered = 0; layered < 2; layered++) {
    ajk_model_reg_write(&m, 0x004, 0, 0xF, 1);
    ajk_model_reg_write(&m, 0x010, 20 | (uint32_t)layered << 16, 0xF, 1);
    commit(&m);
    ajk_model_syndrome(&m.cfg, error, syndrome);
    ajk_model_decode(&m, syndrome, 1, AJK_MODE_FIXED, -1, &fixed);
    ajk_model_decode(&m, syndrome, 1, AJK_MODE_DOUBLE, -1, &real);
    EXPECT_EQ(layered ? "layered fixed converged" : "flooding fixed converged", fixed.converged, 1);
    EXPECT_EQ(layered ? "layered double converged" : "flooding double converged", real.converged, 1);
    EXPECT_EQ(layered ? "layered same correction" : "flooding same correction",
              memcmp(fixed.correction, real.correction, 6), 0);
    EXPECT_EQ(layered ? "layered corrects" : "flooding corrects", memcmp(fixed.correction, error, 6), 0);
  }

  /* Cap 0 runs the prior check alone */
  ajk_model_reg_write(&m, 0x004, 0, 0xF, 1);
  ajk_model_reg_write(&m, 0x010, 0, 0xF, 1);
  commit(&m);
  ajk_model_decode(&m, syndrome, 2, AJK_MODE_FIXED, -1, &res);
  EXPECT_EQ("cap 0 iterations", res.iterations, 0);
  EXPECT_EQ("cap 0 residual", res.residual, 2);
  EXPECT_EQ("cap 0 converged", res.converged, 0);

  /* Jobs already accepted decode with the committed configuration after ENABLE is cleared */
  ajk_model_reg_write(&m, 0x004, 0, 0xF, 1);
  ajk_model_reg_write(&m, 0x010, 7, 0xF, 1);
  EXPECT_EQ("decode after disable", ajk_model_decode(&m, syndrome, 2, AJK_MODE_FIXED, -1, &res), 0);
  EXPECT_EQ("decode after disable keeps cap", res.iterations, 0);

  /* Packet error result */
  ajk_model_packet_error(&m, 9, 2, &res);
  EXPECT_EQ("packet error status", res.res_beat[0], 0x809u);
  EXPECT_EQ("packet error correction", res.res_beat[1], 0);
}

/* Two plain checks on the same two columns, lift 1: the layered schedule
 * reads each layer's update, flooding does not. Syndrome (1, 0) lies outside
 * the image, so the decode runs to the cap. */
static void test_schedules(void) {
  static ajk_model_t m;
  static ajk_result_t res;
  uint8_t syndrome[AJK_M_MAX_CHECKS] = {1, 0};
  slot_t both[] = {{0, 0, 0}, {1, 0, 0}};
  static const int layered_post[3][2] = {{10, -4}, {0, 0}, {0, 0}};
  static const int flooding_post[3][2] = {{10, -4}, {10, -4}, {-10, 4}};
  char name[64];

  for (int layered = 0; layered < 2; layered++) {
    setup(&m, 1, 1, 2, 2);
    set_row(&m, 0, 2, both);
    set_row(&m, 1, 2, both);
    ajk_model_reg_write(&m, 0x010, 20u | (uint32_t)layered << 16, 0xF, 1);
    ajk_model_reg_write(&m, 0x040, 10, 0xF, 1);
    ajk_model_reg_write(&m, 0x044, (uint32_t)-4 & 0x3FFu, 0xF, 1);
    EXPECT_EQ("schedule commit", commit(&m), 0);
    for (int t = 0; t <= 2; t++) {
      ajk_model_decode(&m, syndrome, 0, AJK_MODE_FIXED, t, &res);
      for (int c = 0; c < 2; c++) {
        snprintf(name, sizeof(name), "%s posterior t=%d column %d", layered ? "layered" : "flooding", t, c);
        EXPECT_EQ(name, res.posterior[c], layered ? layered_post[t][c] : flooding_post[t][c]);
      }
    }
    ajk_model_decode(&m, syndrome, 0, AJK_MODE_FIXED, -1, &res);
    EXPECT_EQ(layered ? "layered cap" : "flooding cap", res.iterations, 20);
    EXPECT_EQ(layered ? "layered residual" : "flooding residual", res.residual, 1);
  }

  /* Oscillation counts: flooding column 0 flips at t = 2 only */
  ajk_model_reg_write(&m, 0x004, 0, 0xF, 1);
  ajk_model_reg_write(&m, 0x010, 20, 0xF, 1);
  commit(&m);
  ajk_model_decode(&m, syndrome, 0, AJK_MODE_FIXED, 2, &res);
  EXPECT_EQ("oscillation count t=2", res.osc[0], 1);
  EXPECT_EQ("soft field t=2", res.soft_beat[0] & 0xFFFFu, 0x1000u | (0xFFFu & (uint32_t)-10));
}

/* An abort at estimate t reports the state of the uninterrupted decode at t */
static void test_abort(void) {
  static ajk_model_t m;
  static ajk_result_t full, cut;
  uint8_t syndrome[AJK_M_MAX_CHECKS] = {1, 1};
  char name[64];

  self_mirror(&m, 4);
  commit(&m);
  ajk_model_decode(&m, syndrome, 3, AJK_MODE_FIXED, -1, &full);
  EXPECT_EQ("no convergence iterations", full.iterations, 20);
  EXPECT_EQ("no convergence aborted", full.aborted, 0);
  for (int t = 0; t <= 20; t += 5) {
    ajk_model_decode(&m, syndrome, 3, AJK_MODE_FIXED, t, &cut);
    snprintf(name, sizeof(name), "abort at %d aborted", t);
    EXPECT_EQ(name, cut.aborted, 1);
    snprintf(name, sizeof(name), "abort at %d iterations", t);
    EXPECT_EQ(name, cut.iterations, t);
    snprintf(name, sizeof(name), "abort at %d status", t);
    EXPECT_EQ(name, (cut.res_beat[0] >> 8) & 3u, 2u);
  }
  EXPECT_EQ("abort past cap", ajk_model_decode(&m, syndrome, 3, AJK_MODE_FIXED, 21, &cut), -1);

  /* An abort whose check converges ends normally */
  uint8_t zero[AJK_M_MAX_CHECKS] = {0};
  ajk_model_decode(&m, zero, 3, AJK_MODE_FIXED, 0, &cut);
  EXPECT_EQ("abort at converged check", cut.aborted, 0);
  EXPECT_EQ("abort at converged check converged", cut.converged, 1);
}

/* CASE FILES: commit codes, and both models on easy syndromes */

#define MAX_CASES 256
#define MAX_NAME  256

static int case_name_cmp(const void *a, const void *b) { return strcmp((const char *)a, (const char *)b); }

/* A case listed here is reported when its commit code in the default build
 * differs from the one the file expects, and is not counted as a failure. */
static const struct {
  const char *file;
  const char *reason;
} known_issues[] = {
    {NULL, NULL},  /* none at present; the list ends here */
};

static const char *known_issue(const char *file) {
  for (size_t i = 0; known_issues[i].file != NULL; i++)
    if (strcmp(known_issues[i].file, file) == 0) return known_issues[i].reason;
  return NULL;
}

/* Replays a case into a fresh model and commits. layered < 0 keeps the
 * schedule of the file. */
static int load_case(const ajk_case_t *c, int engines, int layered, ajk_model_t *m) {
  ajk_model_init(m, AJK_M_LANES_DEFAULT, 1, 1, engines);
  for (int g = 0; g < AJK_M_MAX_COLS; g++)
    if (c->prob[g] > 0.0 && c->prob[g] < 1.0) ajk_model_set_real_prior(m, g, log((1.0 - c->prob[g]) / c->prob[g]));
  for (int i = 0; i < c->writes; i++) ajk_model_reg_write(m, c->write_addr[i], c->write_data[i], 0xF, 1);
  if (layered >= 0)
    ajk_model_reg_write(m, 0x010, (m->regs.decode & ~(1u << 16)) | (uint32_t)layered << 16, 0xF, 1);
  return ajk_model_commit(m);
}

/* GROUPING AND STORAGE FROM THE REGISTERS */

typedef struct {
  int count;
  int row1[AJK_M_MAX_CPASSES], row2[AJK_M_MAX_CPASSES];
  int type[AJK_M_MAX_CPASSES][AJK_M_MAX_ENGINES];
  int entry[AJK_M_MAX_CPASSES][AJK_M_MAX_ENGINES];
  int own[AJK_M_MAX_ENGINES]; /* passes of every engine */
} pass_table_t;

static int reg_row1(const ajk_regs_t *regs, int t) { return (int)(regs->type[t] & 3u); }
static int reg_row2(const ajk_regs_t *regs, int t) { return (int)((regs->type[t] >> 2) & 3u); }
static int reg_types(const ajk_regs_t *regs) { return (int)(regs->types & 0x1Fu); }
static int reg_type_regs(const ajk_regs_t *regs) { return reg_types(regs) < 16 ? reg_types(regs) : 16; }

/* S of the lift, or 0 when it does not fold into one or two words */
static int fold_of(const ajk_regs_t *regs, int lanes) {
  int l = (int)(regs->geometry & 0xFu), m = (int)((regs->geometry >> 4) & 0xFu);
  for (int fold = 1; fold <= 2; fold++)
    if (l % fold == 0 && (l / fold) * m <= lanes) return fold;
  return 0;
}

static int plain_rows(const ajk_regs_t *regs) {
  int rows = (int)((regs->geometry >> 8) & 7u), plain = 0;
  for (int row = 0; row < rows; row++) {
    int named = 0;
    for (int t = 0; t < reg_type_regs(regs); t++) named |= reg_row1(regs, t) == row || reg_row2(regs, t) == row;
    plain += !named;
  }
  return plain;
}

/* A maximal run of types on one ordered row pair is cut into passes of at
 * most `engines` types, or of one type in layered. */
static void expected_table(const ajk_regs_t *regs, int engines, int fold, pass_table_t *table) {
  int types = reg_type_regs(regs);
  int width = (regs->decode >> 16) & 1u ? 1 : engines;
  int plain = plain_rows(regs);
  memset(table, 0, sizeof(*table));
  for (int run = 0; run < types;) {
    int run_end = run;
    while (run_end < types && reg_row1(regs, run_end) == reg_row1(regs, run) &&
           reg_row2(regs, run_end) == reg_row2(regs, run))
      run_end++;
    for (int first = run; first < run_end; first += width) {
      int c = table->count++;
      table->row1[c] = reg_row1(regs, run);
      table->row2[c] = reg_row2(regs, run);
      for (int e = 0; e < AJK_M_MAX_ENGINES; e++) {
        int present = e < width && first + e < run_end;
        table->type[c][e] = present ? first + e : -1;
        table->entry[c][e] = !present ? -1 : (e == 0 ? (plain + c) * 8 * fold : 8 * fold * table->own[e]);
        table->own[e] += present;
      }
    }
    run = run_end;
  }
}

static int storage_fails(const ajk_regs_t *regs, int lanes, int engines) {
  int rows = (int)((regs->geometry >> 8) & 7u), cols = (int)((regs->geometry >> 12) & 0xFu);
  int fold = fold_of(regs, lanes);
  pass_table_t table;
  if (cols * fold > 8 || rows * fold > 4) return 1;
  expected_table(regs, engines, fold, &table);
  int extra = reg_types(regs) - reg_type_regs(regs);
  if ((plain_rows(regs) + table.count + extra) * 8 * fold > 256) return 1;
  for (int e = 1; e < engines; e++)
    if (table.own[e] * 8 * fold > 16 / (e + 1) * 16) return 1;
  return 0;
}

/* The pass table as the DPI layer reports it, against the recomputed one */
static void check_pass_table(const char *label, const ajk_model_t *m) {
  char name[320];
  pass_table_t table;
  const ajk_cfg_t *cfg = &m->cfg;
  expected_table(&m->regs, m->engines, cfg->fold, &table);
  snprintf(name, sizeof(name), "%s pass count", label);
  EXPECT_EQ(name, ajk_model_derived(cfg, m->lanes, AJK_DER_CPASS_COUNT, 0), table.count);
  for (int c = 0; c <= table.count; c++) {
    int past = c == table.count;
    snprintf(name, sizeof(name), "%s pass %d row 1", label, c);
    EXPECT_EQ(name, ajk_model_derived(cfg, m->lanes, AJK_DER_CPASS_ROW1, c), past ? -1 : table.row1[c]);
    snprintf(name, sizeof(name), "%s pass %d row 2", label, c);
    EXPECT_EQ(name, ajk_model_derived(cfg, m->lanes, AJK_DER_CPASS_ROW2, c), past ? -1 : table.row2[c]);
    for (int e = 0; e < AJK_M_MAX_ENGINES; e++) {
      snprintf(name, sizeof(name), "%s pass %d engine %d type", label, c, e);
      EXPECT_EQ(name, ajk_model_derived(cfg, m->lanes, AJK_DER_CPASS_TYPE, c * 4 + e), past ? -1 : table.type[c][e]);
      snprintf(name, sizeof(name), "%s pass %d engine %d entry", label, c, e);
      EXPECT_EQ(name, ajk_model_derived(cfg, m->lanes, AJK_DER_CPASS_ENTRY, c * 4 + e), past ? -1 : table.entry[c][e]);
    }
  }
}

/* Commit codes for every engine count: rules other than STORAGE never
 * depend on it, and STORAGE fails exactly where the recomputation says. */
static void check_codes(const char *file, const ajk_case_t *c) {
  static ajk_model_t m;
  char name[256];
  int codes[AJK_M_MAX_ENGINES + 1];
  int other = -1;
  for (int engines = 1; engines <= AJK_M_MAX_ENGINES; engines++) {
    int code = codes[engines] = load_case(c, engines, -1, &m);
    if (code == 0 || code >= 8) {
      snprintf(name, sizeof(name), "%s, %d engines, STORAGE %s", file, engines,
               storage_fails(&m.regs, m.lanes, engines) ? "fails" : "passes");
      EXPECT_EQ(name, code == 8, storage_fails(&m.regs, m.lanes, engines));
    }
    if (code != 8 && other < 0) other = code;
    if (code != 8) {
      snprintf(name, sizeof(name), "%s, %d engines, code outside STORAGE", file, engines);
      EXPECT_EQ(name, code, other);
    }
  }
  if (codes[AJK_M_ENGINES_DEFAULT] == c->expect_error && known_issue(file) != NULL)
    printf("known issue passes: %s\n", file);
  if (codes[AJK_M_ENGINES_DEFAULT] != c->expect_error && known_issue(file) != NULL) {
    printf("KNOWN ISSUE %s: commit code %d, file expects %d: %s\n", file, codes[AJK_M_ENGINES_DEFAULT],
           c->expect_error, known_issue(file));
    return;
  }
  snprintf(name, sizeof(name), "%s commit", file);
  EXPECT_EQ(name, codes[AJK_M_ENGINES_DEFAULT], c->expect_error);
}

/* ENGINE COUNT */

static uint32_t next_random(uint32_t *state) {
  *state ^= *state << 13;
  *state ^= *state >> 17;
  *state ^= *state << 5;
  return *state;
}

/* First field in which two results differ, or NULL */
static const char *result_diff(const ajk_result_t *a, const ajk_result_t *b) {
#define SAME(field) (memcmp(&a->field, &b->field, sizeof(a->field)) == 0)
  if (!SAME(tag)) return "tag";
  if (!SAME(converged)) return "converged";
  if (!SAME(aborted)) return "aborted";
  if (!SAME(error)) return "error";
  if (!SAME(iterations)) return "iterations";
  if (!SAME(residual)) return "residual";
  if (!SAME(columns)) return "columns";
  if (!SAME(correction)) return "correction";
  if (!SAME(posterior)) return "posterior";
  if (!SAME(posterior_real)) return "posterior_real";
  if (!SAME(soft)) return "soft";
  if (!SAME(osc)) return "osc";
  if (!SAME(res_beats) || !SAME(res_beat)) return "result beats";
  if (!SAME(soft_beats) || !SAME(soft_beat)) return "soft beats";
#undef SAME
  return NULL;
}

#define ENGINE_SYNDROMES 6

/* Every cluster case decodes alike with 1 to 4 engines, in both schedules and modes */
static void check_engines(const char *file, const ajk_case_t *c) {
  static ajk_model_t models[AJK_M_MAX_ENGINES + 1];
  static ajk_result_t first, other;
  char name[256];
  uint8_t error[AJK_M_MAX_COLUMNS], syndrome[AJK_M_MAX_CHECKS];
  uint32_t state = 0x2545F491u;
  for (const char *p = file; *p; p++) state = state * 31u + (uint8_t)*p;

  for (int layered = 0; layered < 2; layered++) {
    const char *schedule = layered ? "layered" : "flooding";
    int base = 0;
    for (int engines = 1; engines <= AJK_M_MAX_ENGINES; engines++) {
      if (load_case(c, engines, layered, &models[engines]) != 0) continue;
      char label[256];
      snprintf(label, sizeof(label), "%s %s, %d engines,", file, schedule, engines);
      check_pass_table(label, &models[engines]);
      if (base == 0) base = engines;
    }
    if (base == 0) {
      printf("FAIL %s %s: commits with no engine count\n", file, schedule);
      failed++;
      continue;
    }
    const ajk_cfg_t *cfg = &models[base].cfg;

    for (int n = 0; n < ENGINE_SYNDROMES; n++) {
      int weight = n == 0 ? 0 : n, abort_at = n == ENGINE_SYNDROMES - 1 ? (cfg->iter_cap < 2 ? cfg->iter_cap : 2) : -1;
      memset(error, 0, sizeof(error));
      for (int k = 0; k < weight; k++) error[next_random(&state) % (uint32_t)cfg->columns] = 1;
      ajk_model_syndrome(cfg, error, syndrome);
      for (int mode = AJK_MODE_FIXED; mode <= AJK_MODE_DOUBLE; mode++) {
        ajk_model_decode(&models[base], syndrome, n, mode, abort_at, &first);
        for (int engines = base + 1; engines <= AJK_M_MAX_ENGINES; engines++) {
          if (!models[engines].committed) continue;
          ajk_model_decode(&models[engines], syndrome, n, mode, abort_at, &other);
          const char *field = result_diff(&first, &other);
          snprintf(name, sizeof(name), "%s %s %s, error weight %d%s, %d engines against %d, same %s", file, schedule,
                   mode == AJK_MODE_FIXED ? "fixed" : "double", weight, abort_at >= 0 ? " with abort" : "",
                   engines, base, field ? field : "every field");
          EXPECT_EQ(name, field == NULL, 1);
        }
      }
    }
  }
}

static void test_case(const char *dir, const char *file) {
  static ajk_case_t c;
  static ajk_model_t m;
  static ajk_result_t fixed, real;
  char path[1024], name[256];
  uint8_t error[AJK_M_MAX_COLUMNS], syndrome[AJK_M_MAX_CHECKS];

  snprintf(path, sizeof(path), "%s/%s", dir, file);
  snprintf(name, sizeof(name), "%s parses", file);
  EXPECT_EQ(name, ajk_case_load(path, &c), 0);
  check_codes(file, &c);
  int code = load_case(&c, AJK_M_ENGINES_DEFAULT, -1, &m);
  if (code != 0 || c.expect_error != 0) return;
  snprintf(name, sizeof(name), "%s columns", file);
  EXPECT_EQ(name, m.cfg.columns, c.columns);
  if (m.cfg.type_count > 0) check_engines(file, &c);

  /* Zero syndrome, where every prior favours no error */
  int positive = 1;
  for (int g = 0; g < m.cfg.block_cols; g++) positive &= m.cfg.prior[g] > 0;
  memset(syndrome, 0, sizeof(syndrome));
  ajk_model_decode(&m, syndrome, 1, AJK_MODE_FIXED, -1, &fixed);
  snprintf(name, sizeof(name), "%s zero syndrome", file);
  EXPECT_EQ(name, fixed.converged && fixed.iterations == 0, positive);

  /* Single errors on columns spread over the code */
  for (int n = 0; n < 6; n++) {
    int column = (int)((long)n * c.columns / 6 + n * 7) % c.columns;
    memset(error, 0, sizeof(error));
    error[column] = 1;
    ajk_model_syndrome(&m.cfg, error, syndrome);
    ajk_model_decode(&m, syndrome, 2, AJK_MODE_FIXED, -1, &fixed);
    ajk_model_decode(&m, syndrome, 2, AJK_MODE_DOUBLE, -1, &real);
    int fixed_fail = !fixed.converged || ajk_case_logical_failure(&c, error, fixed.correction);
    int real_fail = !real.converged || ajk_case_logical_failure(&c, error, real.correction);
    int widest = 0;
    for (int col = 0; col < m.cfg.columns; col++) {
      int magnitude = fixed.posterior[col] < 0 ? -fixed.posterior[col] : fixed.posterior[col];
      if (magnitude > widest) widest = magnitude;
    }
    snprintf(name, sizeof(name), "%s error on %d, posterior within 17 bits", file, column);
    EXPECT_EQ(name, widest <= 65535, 1);
    snprintf(name, sizeof(name), "%s error on %d, models agree", file, column);
    EXPECT_EQ(name, fixed_fail, real_fail);
    if (strcmp(file, "gross_144.case") == 0 || strcmp(file, "cluster_one_type.case") == 0) {
      snprintf(name, sizeof(name), "%s error on %d, corrected", file, column);
      EXPECT_EQ(name, fixed_fail, 0);
    }
  }
}

static void test_cases(const char *dir) {
  DIR *folder = opendir(dir);
  struct dirent *entry;
  static char names[MAX_CASES][MAX_NAME];
  int count = 0;
  if (folder == NULL) {
    printf("FAIL cannot open case folder %s\n", dir);
    failed++;
    return;
  }
  while ((entry = readdir(folder)) != NULL && count < MAX_CASES) {
    size_t length = strlen(entry->d_name);
    if (length > 5 && length < MAX_NAME && strcmp(entry->d_name + length - 5, ".case") == 0)
      memcpy(names[count++], entry->d_name, length + 1);
  }
  closedir(folder);
  qsort(names, (size_t)count, sizeof(names[0]), case_name_cmp);
  EXPECT_EQ("case files found", count > 0, 1);
  for (int i = 0; i < count; i++) test_case(dir, names[i]);
}

int main(int argc, char **argv) {
  test_arithmetic();
  test_plain();
  test_cluster();
  test_self_mirror();
  test_commit();
  test_registers();
  test_decode();
  test_abort();
  test_schedules();
  if (argc > 1) test_cases(argv[1]);
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
