#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "ajk_osd_model.h"

/* Simulators may build this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

/* STATE */
static ajk_osd_model_t osd_model;
static int osd_ready;
static ajk_osd_rvec_t osd_syndrome;
static int osd_soft[AJK_OSD_M_COLS];
static ajk_osd_result_t osd_result;
static int osd_result_cols;
static int osd_result_order[AJK_OSD_M_COLS];

/* Full size until ajk_osd_dpi_reset names a build. */
static void osd_ensure(void) {
  if (osd_ready) return;
  ajk_osd_model_init(&osd_model, AJK_OSD_M_ROWS, AJK_OSD_M_COLS, AJK_OSD_M_SINGLES, AJK_OSD_M_LAMBDA);
  osd_ready = 1;
}

/* BUILD AND REGISTERS */

void ajk_osd_dpi_reset(int max_rows, int max_cols, int max_singles, int max_lambda) {
  if (ajk_osd_model_init(&osd_model, max_rows, max_cols, max_singles, max_lambda) != 0)
    fprintf(stderr, "ajk_osd_dpi_reset: parameters %d %d %d %d outside the full size, full size used\n",
            max_rows, max_cols, max_singles, max_lambda);
  osd_ready = 1;
  memset(&osd_syndrome, 0, sizeof(osd_syndrome));
  memset(osd_soft, 0, sizeof(osd_soft));
  memset(&osd_result, 0, sizeof(osd_result));
  osd_result_cols = 0;
}

int ajk_osd_dpi_reg_write(unsigned addr, unsigned data, unsigned strb, int idle) {
  osd_ensure();
  return ajk_osd_model_reg_write(&osd_model, addr, data, strb, idle);
}

unsigned ajk_osd_dpi_reg_read(unsigned addr, int idle) {
  uint32_t data;
  osd_ensure();
  ajk_osd_model_reg_read(&osd_model, addr, idle, &data);
  return data;
}

int ajk_osd_dpi_reg_read_resp(unsigned addr) {
  uint32_t data;
  osd_ensure();
  return ajk_osd_model_reg_read(&osd_model, addr, 1, &data);
}

int ajk_osd_dpi_enabled(void) {
  osd_ensure();
  return osd_model.enabled;
}

int ajk_osd_dpi_rows(void) { return osd_model.committed ? osd_model.cfg.rows : 0; }
int ajk_osd_dpi_cols(void) { return osd_model.committed ? osd_model.cfg.cols : 0; }

int ajk_osd_dpi_h(int check, int column) {
  if (!osd_model.committed || check < 0 || check >= osd_model.cfg.rows || column < 0 ||
      column >= osd_model.cfg.cols)
    return 0;
  return ajk_osd_rvec_get(&osd_model.cfg.h[column], check);
}

/* JOB */

void ajk_osd_dpi_job_clear(void) {
  memset(&osd_syndrome, 0, sizeof(osd_syndrome));
  memset(osd_soft, 0, sizeof(osd_soft));
}

void ajk_osd_dpi_set_syndrome(int check, int value) {
  if (check < 0 || check >= AJK_OSD_M_ROWS) return;
  if (ajk_osd_rvec_get(&osd_syndrome, check) != (value & 1)) ajk_osd_rvec_flip(&osd_syndrome, check);
}

/* The value is taken as its low 12 bits, signed. */
void ajk_osd_dpi_set_soft(int column, int value) {
  if (column < 0 || column >= AJK_OSD_M_COLS) return;
  int field = value & 0xFFF;
  osd_soft[column] = field >= 0x800 ? field - 0x1000 : field;
}

void ajk_osd_dpi_run(void) {
  osd_ensure();
  if (!osd_model.committed) {
    fprintf(stderr, "ajk_osd_dpi_run: no committed configuration\n");
    memset(&osd_result, 0, sizeof(osd_result));
    osd_result_cols = 0;
    return;
  }
  ajk_osd_decode(&osd_model.cfg, &osd_syndrome, osd_soft, &osd_result);
  osd_result_cols = osd_model.cfg.cols;
  ajk_osd_order(osd_result_cols, osd_soft, osd_result_order);
}

uint64_t ajk_osd_dpi_status(int tag) { return ajk_osd_status_beat(&osd_result, tag); }
int ajk_osd_dpi_corr_beats(void) { return ajk_osd_corr_beats(osd_result_cols); }
uint64_t ajk_osd_dpi_corr_beat(int beat) { return ajk_osd_corr_beat(&osd_result.correction, osd_result_cols, beat); }
int ajk_osd_dpi_bypassed(void) { return osd_result.bypassed; }

/* Facts of the elimination, 0 for a bypassed job. */
int ajk_osd_dpi_rank(void) { return osd_result.bypassed ? 0 : osd_result.elim.rank; }
int ajk_osd_dpi_nonpivots(void) { return osd_result.bypassed ? 0 : osd_result.elim.nonpivots; }

/* The order is that of the job's soft values also for a bypassed job, as the order unit ranks
   every record. */
int ajk_osd_dpi_order(int position) {
  if (position < 0 || position >= osd_result_cols) return -1;
  return osd_result_order[position];
}

int ajk_osd_dpi_is_pivot(int column) {
  if (osd_result.bypassed || column < 0 || column >= osd_result_cols) return 0;
  return osd_result.elim.is_pivot[column];
}

#ifdef __cplusplus
}
#endif
