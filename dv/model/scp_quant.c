/* Quantizer, sign hiding and dequantizer */

#include <string.h>

#include "scp_internal.h"

static const int64_t forward_scale[2][6] = {{26214, 23302, 20560, 18396, 16384, 14564},
                                            {18396, 16384, 14564, 13107, 11651, 10280}};
static const int64_t inverse_scale[2][6] = {{40, 45, 51, 57, 64, 72}, {57, 64, 72, 80, 90, 102}};

void scp_block_shape(scp_block *blk, int lw, int lh) {
  blk->lw = lw;
  blk->lh = lh;
  blk->lws = lw > 5 ? 5 : lw;
  blk->lhs = lh > 5 ? 5 : lh;
  blk->stored = 1 << (blk->lws + blk->lhs);
}

static int scp_weight(const scp_qparams *qp, const scp_block *blk, int x, int y) {
  if (!qp->scaling) return 16;
  return qp->weight[blk->comp][8 * ((y << 3) >> blk->lh) + ((x << 3) >> blk->lw)];
}

static int beta_of(const scp_block *blk) {
  return (blk->lw + blk->lh + 1) >> 1;
}

static int bit_length(uint32_t value) {
  int bits = 0;
  while (value) {
    bits++;
    value >>= 1;
  }
  return bits;
}

int scp_last_scan(const scp_block *blk) {
  int s;
  for (s = blk->stored - 1; s >= 0; s--) {
    scp_pos p = scp_scan_pos(blk->lws, blk->lhs, s);
    if (blk->level[(p.y << blk->lws) + p.x]) return s;
  }
  return -1;
}

/* Sign hiding */

typedef struct {
  int32_t level[16];
  int residual[16];
  int negative[16];
  int limit_n;
  int last_n;
} hiding_group;

static int first_last(const int32_t *level, int *first, int *last) {
  int n;
  *first = -1;
  *last = -1;
  for (n = 0; n < 16; n++) {
    if (!level[n]) continue;
    if (*first < 0) *first = n;
    *last = n;
  }
  return *first >= 0;
}

int scp_hiding_holds(const int32_t *level) {
  int first;
  int last;
  int n;
  uint32_t sum = 0;

  if (!first_last(level, &first, &last) || last - first <= 3) return 1;
  for (n = 0; n < 16; n++) sum += (uint32_t)(level[n] < 0 ? -level[n] : level[n]);
  return (int)(sum & 1) == (level[first] < 0);
}

static int group_valid_after(const hiding_group *g, int n, int32_t level) {
  int32_t trial[16];
  int first;
  int last;

  memcpy(trial, g->level, sizeof(trial));
  trial[n] = level;
  if (!first_last(trial, &first, &last) || last - first <= 3) return 0;
  return scp_hiding_holds(trial);
}

static void hide_group(hiding_group *g) {
  int best_n = -1;
  int32_t best_level = 0;
  int best_cost = 0;
  int n;

  if (scp_hiding_holds(g->level)) return;

  for (n = 15; n >= 0; n--) {
    int32_t magnitude = g->level[n] < 0 ? -g->level[n] : g->level[n];
    int limit = g->negative[n] ? SCP_LEVEL_MIN_NEG : SCP_LEVEL_MAX;

    /* Try raising first */
    if (magnitude + 1 <= limit && n <= g->limit_n) {
      int cost = 128 - g->residual[n] + (magnitude == 0 ? 256 : 0);
      int32_t level = g->negative[n] ? -(magnitude + 1) : magnitude + 1;
      if (group_valid_after(g, n, level) && (best_n < 0 || cost < best_cost)) {
        best_n = n;
        best_level = level;
        best_cost = cost;
      }
    }

    /* Try lowering */
    if (magnitude >= 1 && !(n == g->last_n && magnitude == 1)) {
      int cost = 128 + g->residual[n];
      int32_t level = g->level[n] < 0 ? -(magnitude - 1) : magnitude - 1;
      if (group_valid_after(g, n, level) && (best_n < 0 || cost < best_cost)) {
        best_n = n;
        best_level = level;
        best_cost = cost;
      }
    }
  }

  if (best_n >= 0) g->level[best_n] = best_level;
}

/* Forward quantizer */

/* QP of a transform-skip block's step, at least the floor that keeps the step at 1 or more */
static int ts_qp(const scp_block *blk) {
  return blk->qp < SCP_TS_QP_FLOOR ? SCP_TS_QP_FLOOR : blk->qp;
}

void scp_quantize_residuals(const scp_qparams *qp, scp_block *blk, int *residual) {
  int beta = beta_of(blk);
  int gamma = 2 * beta - blk->lw - blk->lh;
  int p = blk->qp / 6;
  int m = blk->qp % 6;
  int shift = 41 + p - qp->bit_depth - beta;
  int ws = 1 << blk->lws;
  int i;

  /* Flat weight, square scale and a shift free of bit depth and size */
  if (blk->ts) {
    gamma = 0;
    p = ts_qp(blk) / 6;
    m = ts_qp(blk) % 6;
    shift = 26 + p;
  }

  for (i = 0; i < blk->stored; i++) {
    int x = i & (ws - 1);
    int y = i >> blk->lws;
    int64_t w = blk->ts ? 16 : scp_weight(qp, blk, x, y);
    int64_t recip = (131072 + w) / (2 * w);
    int64_t c = blk->coef[i];
    int64_t a = (c < 0 ? -c : c) * forward_scale[gamma][m] * recip;
    int64_t magnitude = (a + ((int64_t)171 << (shift - 9))) >> shift;
    int64_t r;

    if (c >= 0) {
      if (magnitude > SCP_LEVEL_MAX) magnitude = SCP_LEVEL_MAX;
      blk->level[i] = (int32_t)magnitude;
    } else {
      if (magnitude > SCP_LEVEL_MIN_NEG) magnitude = SCP_LEVEL_MIN_NEG;
      blk->level[i] = (int32_t)-magnitude;
    }
    r = (a - (magnitude << shift)) >> (shift - 8);
    if (r < -512) r = -512;
    if (r > 511) r = 511;
    residual[i] = (int)r;
  }

  blk->last_scan = scp_last_scan(blk);
  blk->cbf = blk->last_scan >= 0;
}

void scp_quantize(const scp_qparams *qp, scp_block *blk) {
  int residual[SCP_MAX_STORED];

  scp_quantize_residuals(qp, blk, residual);
  if (qp->quant == QUANT_SDH && blk->cbf && !blk->ts) {
    int groups = (blk->last_scan >> 4) + 1;
    int g;
    for (g = 0; g < groups; g++) {
      hiding_group hg;
      int index[16];
      int n;
      for (n = 0; n < 16; n++) {
        scp_pos pos = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
        index[n] = (pos.y << blk->lws) + pos.x;
        hg.level[n] = blk->level[index[n]];
        hg.residual[n] = residual[index[n]];
        hg.negative[n] = blk->coef[index[n]] < 0;
      }
      hg.limit_n = (g == (blk->last_scan >> 4)) ? (blk->last_scan & 15) : 15;
      hg.last_n = (g == (blk->last_scan >> 4)) ? (blk->last_scan & 15) : -1;
      hide_group(&hg);
      for (n = 0; n < 16; n++) blk->level[index[n]] = hg.level[n];
    }
  }
}

/* Block bit bound */

static uint32_t bypass_bound(int32_t level) {
  uint32_t magnitude = (uint32_t)(level < 0 ? -level : level);
  return magnitude ? (uint32_t)(12 + 2 * bit_length(magnitude)) : 6;
}

/* Context-coded bins of a transform-skip position: sig, sign, gt1, par, then gt3 to gt9 */
static int ts_context_bins(int32_t level) {
  int magnitude = level < 0 ? -level : level;
  if (magnitude < 2) return 1 + 2 * magnitude;
  return 5 + ((magnitude - 2) >> 1 < 3 ? (magnitude - 2) >> 1 : 3);
}

/* Bound of a transform-skip block: every group flag, and bins only in coded groups */
static uint32_t ts_wbound(const scp_block *blk) {
  int rem0 = (7 * blk->stored) >> 2;
  int groups = blk->stored >> 4;
  int context_bins = 0;
  uint32_t bypass = 0;
  int g;
  int n;

  for (g = 0; g < groups; g++) {
    int32_t level[16];
    int coded = 0;
    for (n = 0; n < 16; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      level[n] = blk->level[(p.y << blk->lws) + p.x];
      coded |= level[n] != 0;
    }
    if (!coded) continue;
    for (n = 0; n < 16; n++) {
      context_bins += ts_context_bins(level[n]);
      bypass += level[n] ? bypass_bound(level[n]) : (uint32_t)(5 + (blk->mt > 1 ? blk->mt : 1));
    }
  }
  if (context_bins > rem0) context_bins = rem0;
  return (uint32_t)(7 * (32 + groups + context_bins) + 40) + bypass;
}

uint32_t scp_wbound(const scp_block *blk) {
  int rem0 = (7 * blk->stored) >> 2;
  int positions;
  int context_bins;
  uint32_t bound;
  int s;

  if (!blk->cbf) return 264;
  if (blk->ts) return ts_wbound(blk);
  positions = blk->last_scan + 1;
  context_bins = 4 * positions < rem0 ? 4 * positions : rem0;
  bound = (uint32_t)(7 * (32 + (blk->last_scan >> 4) + 1 + context_bins) + 40);
  for (s = 0; s < positions; s++) {
    scp_pos p = scp_scan_pos(blk->lws, blk->lhs, s);
    bound += bypass_bound(blk->level[(p.y << blk->lws) + p.x]);
  }
  return bound;
}

/* Bound of a transform-skip block over every group and position, as coded before the bound
   over coded groups */
uint32_t scp_wbound_all_groups(const scp_block *blk) {
  int s;
  uint32_t bound;
  if (!blk->cbf || !blk->ts) return scp_wbound(blk);
  bound = (uint32_t)(7 * (32 + (blk->stored >> 4) + ((7 * blk->stored) >> 2)) + 40);
  for (s = 0; s < blk->stored; s++) bound += bypass_bound(blk->level[s]);
  return bound;
}

/* Transform-skip reconstruction, equation (5) */

static void dequantize_ts(scp_block *blk) {
  int p = ts_qp(blk) / 6;
  int m = ts_qp(blk) % 6;
  int64_t scale = inverse_scale[0][m] << (p + 4);
  int i;

  for (i = 0; i < blk->stored; i++) {
    int64_t t = (scale * blk->level[i] + 512) >> 10;
    if (t < -32768) t = -32768;
    if (t > 32767) t = 32767;
    blk->out[i] = (int16_t)t;
  }
}

/* Dequantizer, equation (4) */

static const int tcq_next[4][2] = {{0, 2}, {2, 0}, {1, 3}, {3, 1}};

void scp_dequantize(const scp_qparams *qp, scp_block *blk) {
  int beta = beta_of(blk);
  int gamma = 2 * beta - blk->lw - blk->lh;
  int tcq = qp->quant == QUANT_TCQ;
  int qp_eff = tcq ? blk->qp + 1 : blk->qp;
  int p = qp_eff / 6;
  int m = qp_eff % 6;
  int b = qp->bit_depth + beta - (tcq ? 4 : 5);
  int64_t scale = inverse_scale[gamma][m] << p;
  int state[SCP_MAX_STORED];
  int ws = 1 << blk->lws;
  int s;
  int i;

  if (blk->ts) {
    dequantize_ts(blk);
    return;
  }

  memset(state, 0, sizeof(state));
  if (tcq && blk->last_scan >= 0) {
    int st = 0;
    for (s = blk->last_scan; s >= 0; s--) {
      scp_pos pos = scp_scan_pos(blk->lws, blk->lhs, s);
      int index = (pos.y << blk->lws) + pos.x;
      int32_t level = blk->level[index];
      state[index] = st;
      st = tcq_next[st][(level < 0 ? -level : level) & 1];
    }
  }

  for (i = 0; i < blk->stored; i++) {
    int64_t q = blk->level[i];
    int64_t t;
    if (tcq && q) q = 2 * q - (q > 0 ? 1 : -1) * (state[i] >> 1);
    t = ((int64_t)scp_weight(qp, blk, i & (ws - 1), i >> blk->lws) * scale * q +
         ((1ll << b) >> 1)) >> b;
    if (t < -32768) t = -32768;
    if (t > 32767) t = 32767;
    blk->out[i] = (int16_t)t;
  }
}
