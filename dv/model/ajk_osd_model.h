#ifndef AJK_OSD_MODEL_H
#define AJK_OSD_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* FULL SIZE */
#define AJK_OSD_M_ROWS        144
#define AJK_OSD_M_COLS        288
#define AJK_OSD_M_SINGLES     128
#define AJK_OSD_M_LAMBDA      16
#define AJK_OSD_M_BLOCK_ROWS  4
#define AJK_OSD_M_BLOCK_COLS  8
#define AJK_OSD_M_SLOTS       8
#define AJK_OSD_M_RWORDS      ((AJK_OSD_M_ROWS + 63) / 64)  /* words of a check vector */
#define AJK_OSD_M_CWORDS      ((AJK_OSD_M_COLS + 63) / 64)  /* words of a column set */
#define AJK_OSD_M_CORR_BEATS  AJK_OSD_M_CWORDS

/* RESPONSES */
#define AJK_OSD_RESP_OKAY     0
#define AJK_OSD_RESP_SLVERR   2

/* COMMIT ERROR CODES */
enum {
  AJK_OSD_M_CERR_NONE = 0,
  AJK_OSD_M_CERR_LIFT = 1,
  AJK_OSD_M_CERR_SHAPE = 2,
  AJK_OSD_M_CERR_SIZE = 3,
  AJK_OSD_M_CERR_SLOT = 4,
  AJK_OSD_M_CERR_DUPLICATE = 5,
  AJK_OSD_M_CERR_BLOCK_MONO = 6,
  AJK_OSD_M_CERR_COL_WEIGHT = 7,
  AJK_OSD_M_CERR_SEARCH = 8
};

/* RESULT ERROR CODES */
enum {
  AJK_OSD_M_JOB_OK = 0,
  AJK_OSD_M_JOB_SYND_SHORT = 1,
  AJK_OSD_M_JOB_SYND_LONG = 2,
  AJK_OSD_M_JOB_SOFT_SHORT = 3,
  AJK_OSD_M_JOB_SOFT_LONG = 4,
  AJK_OSD_M_JOB_UNPAIRED_SYND = 5,
  AJK_OSD_M_JOB_UNPAIRED_SOFT = 6
};

typedef struct {
  uint64_t w[AJK_OSD_M_RWORDS];
} ajk_osd_rvec_t;  /* bit c is check c */

typedef struct {
  uint64_t w[AJK_OSD_M_CWORDS];
} ajk_osd_cset_t;  /* bit q is natural column q */

/* BIT VECTORS */
int ajk_osd_rvec_get(const ajk_osd_rvec_t *v, int bit);
void ajk_osd_rvec_flip(ajk_osd_rvec_t *v, int bit);
void ajk_osd_rvec_xor(ajk_osd_rvec_t *v, const ajk_osd_rvec_t *other);
int ajk_osd_rvec_zero(const ajk_osd_rvec_t *v);
int ajk_osd_rvec_lowest(const ajk_osd_rvec_t *v);  /* -1 when zero */
int ajk_osd_rvec_weight(const ajk_osd_rvec_t *v);
int ajk_osd_rvec_equal(const ajk_osd_rvec_t *a, const ajk_osd_rvec_t *b);
int ajk_osd_cset_get(const ajk_osd_cset_t *s, int bit);
void ajk_osd_cset_flip(ajk_osd_cset_t *s, int bit);
void ajk_osd_cset_xor(ajk_osd_cset_t *s, const ajk_osd_cset_t *other);
int ajk_osd_cset_weight(const ajk_osd_cset_t *s);
int ajk_osd_cset_equal(const ajk_osd_cset_t *a, const ajk_osd_cset_t *b);

/* H times a column set over the first cols columns */
void ajk_osd_h_times(const ajk_osd_rvec_t *h, int cols, const ajk_osd_cset_t *set, ajk_osd_rvec_t *out);

/* REGISTERS AND CONFIGURATION */
typedef struct {
  uint32_t ctrl;
  uint32_t geometry;
  uint32_t row[AJK_OSD_M_BLOCK_ROWS];
  uint32_t slot[AJK_OSD_M_BLOCK_ROWS][AJK_OSD_M_SLOTS];
  uint32_t mode;
  uint32_t search;
  uint32_t cost[AJK_OSD_M_BLOCK_COLS];
} ajk_osd_regs_t;

typedef struct {
  int lift_l, lift_m;
  int block_rows, block_cols;
  int rows, cols;
  int force;
  int singles, lambda;             /* K and λ */
  int block_cost[AJK_OSD_M_BLOCK_COLS];
  int cost[AJK_OSD_M_COLS];        /* c_q */
  ajk_osd_rvec_t h[AJK_OSD_M_COLS];  /* column q of H */
} ajk_osd_cfg_t;

typedef struct {
  int max_rows, max_cols, max_singles, max_lambda;
  ajk_osd_regs_t regs;
  int enabled;
  int error;      /* STATUS.ERROR */
  int committed;  /* cfg holds the last successful commit */
  ajk_osd_cfg_t cfg;
} ajk_osd_model_t;

/* Parameters outside 1 .. full size are replaced by the full size, and the call returns -1. */
int ajk_osd_model_init(ajk_osd_model_t *m, int max_rows, int max_cols, int max_singles, int max_lambda);
int ajk_osd_model_reg_write(ajk_osd_model_t *m, uint32_t addr, uint32_t data, uint32_t strb, int idle);
/* Counters read 0, STATUS shows IDLE from idle and BUSY 0, and CTRL.FLUSH reads 0, because
   only the testbench knows them. Returns the response. */
int ajk_osd_model_reg_read(const ajk_osd_model_t *m, uint32_t addr, int idle, uint32_t *data);
uint32_t ajk_osd_model_capacity(const ajk_osd_model_t *m);
int ajk_osd_commit_check(const ajk_osd_regs_t *regs, int max_rows, int max_cols, int max_singles,
                         int max_lambda);
void ajk_osd_build_cfg(const ajk_osd_regs_t *regs, ajk_osd_cfg_t *cfg);
/* Commit as a CTRL write from 0 to 1 while idle does it; returns the code. */
int ajk_osd_model_commit(ajk_osd_model_t *m);

/* ELIMINATION */
typedef struct {
  int rows, cols;
  int order[AJK_OSD_M_COLS];          /* π(t) */
  int rank;
  int pivot_col[AJK_OSD_M_ROWS];      /* natural column of pivot k */
  int pivot_check[AJK_OSD_M_ROWS];
  ajk_osd_rvec_t pivot_vec[AJK_OSD_M_ROWS];
  ajk_osd_cset_t pivot_tag[AJK_OSD_M_ROWS];
  int is_pivot[AJK_OSD_M_COLS];
  int nonpivots;                      /* N */
  int nonpivot_col[AJK_OSD_M_COLS];   /* n_1 at [0] */
  ajk_osd_cset_t nonpivot_tag[AJK_OSD_M_COLS];
  ajk_osd_rvec_t residual;            /* z */
  ajk_osd_cset_t e0;
} ajk_osd_elim_t;

/* Sort by soft value ascending, ties by ascending natural index. */
void ajk_osd_order(int cols, const int *soft, int *order);
void ajk_osd_eliminate(int rows, int cols, const ajk_osd_rvec_t *h, const int *order,
                       const ajk_osd_rvec_t *syndrome, ajk_osd_elim_t *el);

/* CANDIDATES */
typedef struct {
  int index;
  int cost;
  ajk_osd_cset_t set;
} ajk_osd_choice_t;

/* Candidate of an index; 0 when it is skipped or past the last pair. */
int ajk_osd_candidate(const ajk_osd_elim_t *el, int singles, int lambda, int index, ajk_osd_cset_t *set);
int ajk_osd_candidate_count(int singles, int lambda);  /* indices 0 .. count - 1 */
int ajk_osd_set_cost(const ajk_osd_cset_t *set, int cols, const int *cost);
void ajk_osd_choose(const ajk_osd_elim_t *el, int singles, int lambda, const int *cost,
                    ajk_osd_choice_t *choice);

/* JOB */
typedef struct {
  int bypassed;
  int solved;
  int rank;
  int residual;
  int index;
  int cost;
  ajk_osd_cset_t correction;
  ajk_osd_elim_t elim;   /* valid when not bypassed */
} ajk_osd_result_t;

/* soft holds cols values, syndrome is s */
void ajk_osd_decode(const ajk_osd_cfg_t *cfg, const ajk_osd_rvec_t *syndrome, const int *soft,
                    ajk_osd_result_t *res);
uint64_t ajk_osd_status_beat(const ajk_osd_result_t *res, int tag);
uint64_t ajk_osd_error_beat(int tag, int error);
int ajk_osd_corr_beats(int cols);
uint64_t ajk_osd_corr_beat(const ajk_osd_cset_t *correction, int cols, int beat);

#ifdef __cplusplus
}
#endif

#endif
