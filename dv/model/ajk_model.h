#ifndef AJK_MODEL_H
#define AJK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* CAPACITY */
#define AJK_M_MAX_ROWS      4
#define AJK_M_MAX_COLS      8
#define AJK_M_MAX_SLOTS     8
#define AJK_M_MAX_TYPES     16
#define AJK_M_MAX_LIFT      12
#define AJK_M_MAX_POS       144   /* positions of one block, l * m */
#define AJK_M_MAX_COLUMNS   288
#define AJK_M_MAX_CHECKS    144
#define AJK_M_MAX_PASSES    (AJK_M_MAX_ROWS + AJK_M_MAX_TYPES)
#define AJK_M_RES_BEATS     6     /* status beat and five correction beats */
#define AJK_M_SOFT_BEATS    72
#define AJK_M_LANES_DEFAULT 121
#define AJK_M_MAX_ENGINES   4
#define AJK_M_ENGINES_DEFAULT 3
#define AJK_M_MAX_CPASSES   16

/* ARITHMETIC */
#define AJK_M_LLR_MAX       511
#define AJK_M_SOFT_MAX      2047
#define AJK_M_OSC_MAX       15

/* DECODE MODES */
#define AJK_MODE_FIXED      0     /* bit-exact fixed point */
#define AJK_MODE_DOUBLE     1     /* real arithmetic, same schedule */

/* PASS KINDS */
#define AJK_PASS_PLAIN      0
#define AJK_PASS_CLUSTER    1

/* CLUSTER INTERMEDIATES, ajk_pass_out_t.cluster[p][which] */
#define AJK_CLU_L1          0
#define AJK_CLU_L2          1
#define AJK_CLU_P           2
#define AJK_CLU_X           3     /* sat10(P + L1), sent to c2 */
#define AJK_CLU_V           4     /* sat10(P + L2), kept at c1 */
#define AJK_CLU_VALUES      5

/* DERIVED CONFIGURATION, ajk_model_derived(which, index) */
#define AJK_DER_FOLD2           0   /* S = 2 */
#define AJK_DER_LANE_COUNT      1   /* N = G * m */
#define AJK_DER_COLUMNS         2
#define AJK_DER_CHECKS          3
#define AJK_DER_PLAIN_COUNT     4
#define AJK_DER_ROW_PLAIN       5   /* index: block row */
#define AJK_DER_SLOT_WORD_OFF   6   /* index: row * 8 + slot */
#define AJK_DER_SLOT_GROUP_ROT  7   /* q * m, in lanes */
#define AJK_DER_SLOT_LANE_ROT   8
#define AJK_DER_XCHG_WORD_OFF   9   /* index: type */
#define AJK_DER_XCHG_GROUP_ROT  10
#define AJK_DER_XCHG_LANE_ROT   11
#define AJK_DER_LANE_J          12  /* index: lane; -1 for a lane past N, whose value is not specified */
#define AJK_DER_PRIOR           13  /* index: block column */
#define AJK_DER_WORD_OF         14  /* index: position i * m + j within a block */
#define AJK_DER_LANE_OF         15  /* index: position i * m + j within a block */
#define AJK_DER_CPASS_COUNT     16
#define AJK_DER_CPASS_TYPE      17  /* index: pass * 4 + engine; -1 for an idle engine */
#define AJK_DER_CPASS_ENTRY     18  /* index: pass * 4 + engine; -1 for an idle engine */
#define AJK_DER_CPASS_ROW1      19  /* index: pass */
#define AJK_DER_CPASS_ROW2      20  /* index: pass */

/* Register file as the block holds it, with unused bits cleared. */
typedef struct {
  uint32_t ctrl;
  uint32_t error;                 /* STATUS.ERROR */
  uint32_t geometry;
  uint32_t decode;
  uint32_t types;
  uint32_t row[AJK_M_MAX_ROWS];
  uint32_t prior[AJK_M_MAX_COLS];
  uint32_t slot[AJK_M_MAX_ROWS][AJK_M_MAX_SLOTS];
  uint32_t type[AJK_M_MAX_TYPES];
  uint32_t weight[AJK_M_MAX_TYPES];
} ajk_regs_t;

/* Configuration derived by a successful commit. */
typedef struct {
  int l, m;
  int fold;                       /* S, words a block */
  int groups;                     /* G = l / S */
  int lane_count;                 /* G * m */
  int block_rows, block_cols;
  int columns, checks;
  int iter_cap, damping, layered;
  int row_weight[AJK_M_MAX_ROWS];
  int slot_bcol[AJK_M_MAX_ROWS][AJK_M_MAX_SLOTS];
  int slot_x[AJK_M_MAX_ROWS][AJK_M_MAX_SLOTS];
  int slot_y[AJK_M_MAX_ROWS][AJK_M_MAX_SLOTS];
  int prior[AJK_M_MAX_COLS];      /* -512 already replaced by -511 */
  double prior_real[AJK_M_MAX_COLS]; /* nats, for the double model */
  int row_plain[AJK_M_MAX_ROWS];
  int type_count;
  int type_row1[AJK_M_MAX_TYPES], type_row2[AJK_M_MAX_TYPES];
  int type_slot[AJK_M_MAX_TYPES][4]; /* 1a, 1b, 2a, 2b */
  int type_w_rem[AJK_M_MAX_TYPES], type_w_pair[AJK_M_MAX_TYPES];
  int type_dx[AJK_M_MAX_TYPES], type_dy[AJK_M_MAX_TYPES]; /* delta */
  int plain_count;
  int pass_count;
  int pass_kind[AJK_M_MAX_PASSES];   /* AJK_PASS_PLAIN or AJK_PASS_CLUSTER */
  int pass_index[AJK_M_MAX_PASSES];  /* block row or type */
  int engines;
  int cpass_count;
  int cpass_row1[AJK_M_MAX_CPASSES], cpass_row2[AJK_M_MAX_CPASSES];
  int cpass_type[AJK_M_MAX_CPASSES][AJK_M_MAX_ENGINES];  /* -1 for an idle engine */
  int cpass_entry[AJK_M_MAX_CPASSES][AJK_M_MAX_ENGINES]; /* entry base, -1 for an idle engine */
} ajk_cfg_t;

typedef struct {
  int lanes;
  int cluster_enable;
  int soft_enable;
  int engines;                    /* CLU_ENGINES, 1 to 4 */
  ajk_regs_t regs;
  int enabled;                    /* CTRL.ENABLE */
  int committed;                  /* a commit has succeeded since init */
  ajk_cfg_t cfg;                  /* the last committed configuration, also after ENABLE is cleared */
  int real_prior_set[AJK_M_MAX_COLS];
  double real_prior[AJK_M_MAX_COLS];
} ajk_model_t;

/* One job outcome, with the beats that the result and soft streams carry. */
typedef struct {
  int tag;
  int converged, aborted, error;
  int iterations, residual;
  int columns;
  uint8_t correction[AJK_M_MAX_COLUMNS];
  int32_t posterior[AJK_M_MAX_COLUMNS];  /* fixed: Λ(t); double: round(8 Λ(t)) clipped to 17 bits */
  double posterior_real[AJK_M_MAX_COLUMNS]; /* nats, double mode only */
  int soft[AJK_M_MAX_COLUMNS];           /* sat12 of the posterior */
  int osc[AJK_M_MAX_COLUMNS];
  int res_beats;                         /* status beat included */
  uint64_t res_beat[AJK_M_RES_BEATS];
  int soft_beats;
  uint64_t soft_beat[AJK_M_SOFT_BEATS];
} ajk_result_t;

/* Inputs and outputs of one pass, for unit tests of the check units.
 * Stored messages and outputs are indexed [role][position][slot]. The position
 * is that of the check which owns the edge, within its block row (i * m + j).
 * Role 0 is a plain check or the c1 role of a cluster, role 1 the c2 role,
 * which holds messages on the rem2 slots only. Cluster intermediates are
 * indexed by the position of c1. */
typedef struct {
  int32_t post[AJK_M_MAX_COLUMNS];       /* Λ, natural column order */
  int old[2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];
  uint8_t syndrome[AJK_M_MAX_CHECKS];    /* natural check order */
} ajk_pass_in_t;

typedef struct {
  uint8_t edge[2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS]; /* 1 where the pass sends a message */
  int v[2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];        /* sat10(Λ - μold) */
  int mu_new[2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];
  int mu[2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];       /* damped, stored */
  int contrib[2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];  /* c(μ) */
  int weight[2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];
  int cluster[AJK_M_MAX_POS][AJK_CLU_VALUES];
} ajk_pass_out_t;

/* ARITHMETIC */
int ajk_sat10(int x);
int ajk_sat12(int x);
int ajk_corr(int t);
int ajk_boxplus(int a, int b);
int ajk_maxstar(int x, int y);
int ajk_damp(int mu_new, int mu_old, int alpha);
int ajk_weigh(int mu, int w);
int ajk_sext(uint32_t value, int bits);

/* REGISTERS AND COMMIT */
/* An engine count outside 1 to 4 is taken as the nearest supported value. */
void ajk_model_init(ajk_model_t *m, int lanes, int cluster_enable, int soft_enable, int engines);
/* Register write as seen by a block with the given idle state; returns the
 * response, 0 OKAY or 2 SLVERR. Setting ENABLE from 0 to 1 commits. */
int ajk_model_reg_write(ajk_model_t *m, uint32_t addr, uint32_t data, uint32_t strb, int idle);
/* Register read; returns the response and writes the data (0 on SLVERR).
 * STATUS reads with IDLE = idle, BUSY = !idle and COMMITTING = 0. */
int ajk_model_reg_read(const ajk_model_t *m, uint32_t addr, int idle, uint32_t *data);
/* Validate the registers as they stand; returns the commit error code and
 * fills cfg on success. */
int ajk_model_validate(const ajk_regs_t *regs, int lanes, int cluster_enable, int engines, ajk_cfg_t *cfg);
/* Commit as a CTRL write does: returns the error code, sets ENABLE on success. */
int ajk_model_commit(ajk_model_t *m);
/* Real prior of a column group in nats for the double model. Without one the
 * double model uses PRIOR / 8. */
void ajk_model_set_real_prior(ajk_model_t *m, int group, double llr);

/* One value of the derived configuration, or -1 for an index out of range. */
int ajk_model_derived(const ajk_cfg_t *cfg, int lanes, int which, int index);

/* CODE */
/* Column of check (row, pos) through slot k, natural index. */
int ajk_model_edge_column(const ajk_cfg_t *cfg, int row, int pos, int slot);
/* syndrome = H e, natural orders; returns the number of checks. */
int ajk_model_syndrome(const ajk_cfg_t *cfg, const uint8_t *error, uint8_t *syndrome);

/* DECODE */
/* Decode one job. abort_at < 0 decodes to convergence or the cap. With
 * abort_at = t the job ends at the check of x̂(t) as a taken abort does,
 * unless an earlier or that same check converges. Decodes with the last
 * committed configuration whatever ENABLE is now. Returns 0, or -1 when
 * nothing was committed or t is past the cap. */
int ajk_model_decode(const ajk_model_t *m, const uint8_t *syndrome, int tag, int mode, int abort_at,
                     ajk_result_t *res);
/* Result and soft record of a short (1) or long (2) packet. */
void ajk_model_packet_error(const ajk_model_t *m, int tag, int error, ajk_result_t *res);
/* One pass of the fixed-point model (plain row or cluster type, pass order
 * as the algorithm notes give it); returns 0, or -1 for a bad pass index.
 * The pass list keeps one pass a type whatever the engine count. */
int ajk_model_pass(const ajk_cfg_t *cfg, int pass, const ajk_pass_in_t *in, ajk_pass_out_t *out);

/* CASE FILES */
#define AJK_CASE_MAX_WRITES  256
#define AJK_CASE_MAX_LOGICAL 64

typedef struct {
  int writes;
  uint32_t write_addr[AJK_CASE_MAX_WRITES];
  uint32_t write_data[AJK_CASE_MAX_WRITES];
  int columns;
  int logicals;                   /* logical operators of the decoded basis */
  uint8_t logical[AJK_CASE_MAX_LOGICAL][AJK_M_MAX_COLUMNS];
  int qubits;                     /* data columns; the rest are syndrome-error columns */
  double prob[AJK_M_MAX_COLS];    /* error probability per column group, 0 when unstated */
  int expect_error;               /* commit code the case expects */
} ajk_case_t;

/* Parse a case file; returns 0, or -1 with a message on stderr. */
int ajk_case_load(const char *path, ajk_case_t *c);
/* Replay the register writes of a case into an idle model and commit;
 * returns the commit code. */
int ajk_case_apply(const ajk_case_t *c, ajk_model_t *m);
/* 1 when correction + error anticommutes with some logical operator. */
int ajk_case_logical_failure(const ajk_case_t *c, const uint8_t *error, const uint8_t *correction);

#ifdef __cplusplus
}
#endif

#endif
