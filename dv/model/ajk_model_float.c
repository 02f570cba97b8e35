#include <math.h>
#include <string.h>

#include "ajk_model.h"

int ajk_model_residual(const ajk_cfg_t *cfg, const uint8_t *hard, const uint8_t *syndrome);
void ajk_model_pack(const ajk_model_t *m, ajk_result_t *res);
int ajk_model_schedule(const ajk_cfg_t *cfg, int *order);
int ajk_model_decode_real(const ajk_model_t *m, const uint8_t *syndrome, int tag, int abort_at,
                          ajk_result_t *res);

/* Messages keep the range of the fixed model (511/8 nats) so that a check
 * with a single input never sends an infinite value. Nothing is rounded. */
#define LIMIT (AJK_M_LLR_MAX / 8.0)
#define EMPTY HUGE_VAL

static double clip(double x) { return x > LIMIT ? LIMIT : (x < -LIMIT ? -LIMIT : x); }

static double softplus_neg(double t) { return log1p(exp(-fabs(t))); }

/* 2 atanh(tanh(a/2) tanh(b/2)), in a form that stays finite */
static double boxplus(double a, double b) {
  double sign = ((a < 0) != (b < 0)) ? -1.0 : 1.0;
  double low = fabs(a) < fabs(b) ? fabs(a) : fabs(b);
  return sign * low + softplus_neg(a + b) - softplus_neg(a - b);
}

static double maxstar(double x, double y) { return (x > y ? x : y) + softplus_neg(x - y); }

static double join(double x, double y) {
  if (x == EMPTY) return y;
  if (y == EMPTY) return x;
  return boxplus(x, y);
}

static double end_value(double x) { return x == EMPTY ? LIMIT : x; }

static void check_messages(const double *v, int count, double extra, int syndrome, double *out) {
  double forward[AJK_M_MAX_SLOTS + 1], backward[AJK_M_MAX_SLOTS + 1];
  forward[0] = EMPTY;
  for (int k = 1; k < count; k++) forward[k] = join(forward[k - 1], v[k - 1]);
  backward[count - 1] = EMPTY;
  for (int k = count - 2; k >= 0; k--) backward[k] = join(v[k + 1], backward[k + 1]);
  for (int k = 0; k < count; k++) {
    double value = clip(end_value(join(join(forward[k], backward[k]), extra)));
    out[k] = syndrome ? -value : value;
  }
}

static double fold_all(const double *v, int count, int syndrome) {
  double value = EMPTY;
  for (int k = 0; k < count; k++) value = join(value, v[k]);
  value = clip(end_value(value));
  return syndrome ? -value : value;
}

typedef struct {
  double old[AJK_M_MAX_PASSES][2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];
  double mu[2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];
  double weight[2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];
  uint8_t edge[2][AJK_M_MAX_POS][AJK_M_MAX_SLOTS];
} real_state_t;

static void set_edge(real_state_t *st, const ajk_cfg_t *cfg, int pass, int role, int pos, int k,
                     double mu_new, double w) {
  double alpha = cfg->damping / 16.0;
  double old = st->old[pass][role][pos][k];
  st->edge[role][pos][k] = 1;
  st->mu[role][pos][k] = clip(mu_new + alpha * (old - mu_new));
  st->weight[role][pos][k] = w;
}

static void real_pass(const ajk_cfg_t *cfg, real_state_t *st, int pass, const double *post,
                      const uint8_t *syndrome) {
  int lm = cfg->l * cfg->m;
  double (*old)[AJK_M_MAX_POS][AJK_M_MAX_SLOTS] = st->old[pass];
  memset(st->edge, 0, sizeof(st->edge));

  /* PLAIN ROW */
  if (cfg->pass_kind[pass] == AJK_PASS_PLAIN) {
    int row = cfg->pass_index[pass];
    int d = cfg->row_weight[row];
    for (int pos = 0; pos < lm; pos++) {
      double v[AJK_M_MAX_SLOTS], mu_new[AJK_M_MAX_SLOTS];
      for (int k = 0; k < d; k++) v[k] = clip(post[ajk_model_edge_column(cfg, row, pos, k)] - old[0][pos][k]);
      check_messages(v, d, EMPTY, syndrome[row * lm + pos] & 1, mu_new);
      for (int k = 0; k < d; k++) set_edge(st, cfg, pass, 0, pos, k, mu_new[k], 1.0);
    }
    return;
  }

  /* CLUSTER TYPE */
  int t = cfg->pass_index[pass];
  int r1 = cfg->type_row1[t], r2 = cfg->type_row2[t];
  const int *s = cfg->type_slot[t];
  double w_rem = cfg->type_w_rem[t] / 16.0, w_pair = cfg->type_w_pair[t] / 16.0;
  int rem1[AJK_M_MAX_SLOTS], rem2[AJK_M_MAX_SLOTS];
  int n1 = 0, n2 = 0;
  for (int k = 0; k < cfg->row_weight[r1]; k++)
    if (k != s[0] && k != s[1]) rem1[n1++] = k;
  for (int k = 0; k < cfg->row_weight[r2]; k++)
    if (k != s[2] && k != s[3]) rem2[n2++] = k;

  for (int p = 0; p < lm; p++) {
    int i = p / cfg->m, j = p % cfg->m;
    int p2 = ((i + cfg->type_dx[t]) % cfg->l) * cfg->m + (j + cfg->type_dy[t]) % cfg->m;
    int s1 = syndrome[r1 * lm + p] & 1;
    int s2 = syndrome[r2 * lm + p2] & 1;
    double v1[AJK_M_MAX_SLOTS], in1[AJK_M_MAX_SLOTS], in2[AJK_M_MAX_SLOTS];
    double msg1[AJK_M_MAX_SLOTS], msg2[AJK_M_MAX_SLOTS];

    for (int k = 0; k < cfg->row_weight[r1]; k++)
      v1[k] = clip(post[ajk_model_edge_column(cfg, r1, p, k)] - old[0][p][k]);
    for (int n = 0; n < n1; n++) in1[n] = v1[rem1[n]];
    for (int n = 0; n < n2; n++)
      in2[n] = clip(post[ajk_model_edge_column(cfg, r2, p2, rem2[n])] - old[1][p2][rem2[n]]);

    double l1 = fold_all(in1, n1, s1);
    double l2 = fold_all(in2, n2, s2);
    double va = v1[s[0]], vb = v1[s[1]];
    double e11 = va + vb;
    double parity = clip(maxstar(0, -e11) - maxstar(-vb, -va));
    double to_c2 = clip(parity + l1);
    double at_c1 = clip(parity + l2);

    if (n1 > 0) check_messages(in1, n1, at_c1, s1, msg1);
    if (n2 > 0) check_messages(in2, n2, to_c2, s2, msg2);
    for (int n = 0; n < n1; n++) set_edge(st, cfg, pass, 0, p, rem1[n], msg1[n], w_rem);
    for (int n = 0; n < n2; n++) set_edge(st, cfg, pass, 1, p2, rem2[n], msg2[n], w_rem);

    double w = l1 + l2;
    double d01 = vb + w, d10 = va + w, d11 = e11;
    set_edge(st, cfg, pass, 0, p, s[0], clip(maxstar(0, -d01) - maxstar(-d10, -d11) - va), w_pair);
    set_edge(st, cfg, pass, 0, p, s[1], clip(maxstar(0, -d10) - maxstar(-d01, -d11) - vb), w_pair);
  }
}

static int pass_row(const ajk_cfg_t *cfg, int pass, int role) {
  if (cfg->pass_kind[pass] == AJK_PASS_PLAIN) return cfg->pass_index[pass];
  int t = cfg->pass_index[pass];
  return role ? cfg->type_row2[t] : cfg->type_row1[t];
}

static void run_pass(const ajk_cfg_t *cfg, real_state_t *st, int pass, const double *post,
                     double *acc, const uint8_t *syndrome, int layered) {
  real_pass(cfg, st, pass, post, syndrome);
  for (int role = 0; role < 2; role++) {
    int row = pass_row(cfg, pass, role);
    for (int pos = 0; pos < cfg->l * cfg->m; pos++)
      for (int k = 0; k < cfg->row_weight[row]; k++) {
        if (!st->edge[role][pos][k]) continue;
        double w = st->weight[role][pos][k];
        double delta = clip(w * st->mu[role][pos][k]);
        if (layered) delta -= clip(w * st->old[pass][role][pos][k]);
        acc[ajk_model_edge_column(cfg, row, pos, k)] += delta;
        st->old[pass][role][pos][k] = st->mu[role][pos][k];
      }
  }
}

static void finish(const ajk_model_t *m, const double *post, const uint8_t *hard, int residual,
                   int iterations, int aborted, const int *osc, ajk_result_t *res) {
  res->iterations = iterations;
  res->residual = residual;
  res->aborted = aborted && residual != 0;
  res->converged = residual == 0 && !res->aborted;
  for (int c = 0; c < m->cfg.columns; c++) {
    double scaled = nearbyint(8.0 * post[c]);
    if (scaled > 65535.0) scaled = 65535.0;
    if (scaled < -65535.0) scaled = -65535.0;
    res->correction[c] = hard[c];
    res->posterior_real[c] = post[c];
    res->posterior[c] = (int32_t)scaled;
    res->soft[c] = ajk_sat12((int)scaled);
    res->osc[c] = osc[c];
  }
  ajk_model_pack(m, res);
}

int ajk_model_decode_real(const ajk_model_t *m, const uint8_t *syndrome, int tag, int abort_at,
                          ajk_result_t *res) {
  const ajk_cfg_t *cfg = &m->cfg;
  static real_state_t st;
  static double post[AJK_M_MAX_COLUMNS], next[AJK_M_MAX_COLUMNS];
  uint8_t hard[AJK_M_MAX_COLUMNS], prev[AJK_M_MAX_COLUMNS];
  int osc[AJK_M_MAX_COLUMNS];
  int order[AJK_M_MAX_PASSES];
  int lm = cfg->l * cfg->m;
  int passes = ajk_model_schedule(cfg, order);

  res->tag = tag;
  memset(&st, 0, sizeof(st));
  for (int c = 0; c < cfg->columns; c++) {
    post[c] = cfg->prior_real[c / lm];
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
        run_pass(cfg, &st, order[n], post, next, syndrome, 1);
        memcpy(post, next, sizeof(post));
      }
    } else {
      /* Every type adds into Λ(t) on its own, in type order, so that the
       * rounding of the sum never depends on how types share a pass. */
      for (int c = 0; c < cfg->columns; c++) next[c] = cfg->prior_real[c / lm];
      for (int n = 0; n < passes; n++) run_pass(cfg, &st, order[n], post, next, syndrome, 0);
      memcpy(post, next, sizeof(post));
    }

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
