/* Trellis quantizer */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "scp_cost_table.h"
#include "scp_internal.h"

static const int64_t forward_scale[2][6] = {{26214, 23302, 20560, 18396, 16384, 14564},
                                            {18396, 16384, 14564, 13107, 11651, 10280}};
static const int64_t inverse_scale[2][6] = {{40, 45, 51, 57, 64, 72}, {57, 64, 72, 80, 90, 102}};
static const int tcq_next[4][2] = {{0, 2}, {2, 0}, {1, 3}, {3, 1}};
static const int group_idx[32] = {0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
                                  8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9};

#define STATES 4
#define TEMPLATE 5
#define RICE_PREFIX 6

enum { FROM_CODED = 1, FROM_U_FIRST = 2, FROM_U_SECOND = 3, FROM_GROUP_ZERO = 4 };

/* One survivor. Levels are signed, in raster order of the stored region. */
typedef struct {
  int valid;
  double metric;
  int rem;
  int last_scan;
  int pass3_scan;
  uint64_t zero_groups;
  int32_t level[SCP_MAX_STORED];
} path;

typedef struct {
  int exact;
  int stored;
  int lws;
  int lhs;
  int lw;
  int lh;
  int ws;
  int hs;
  int chroma;
  int rem0;
  int start_group;

  /* Reconstruction and lambda */
  int64_t scale;
  int b;
  int64_t lambda_int;
  double lambda;

  /* Rates: a context bin of value x costs bin[ctx][x], a bypass bin bypass */
  double bin[SCP_TABLE_ENTRIES][2];
  double bypass;

  /* Per scan position */
  int raster[SCP_MAX_STORED];
  uint8_t x[SCP_MAX_STORED];
  uint8_t y[SCP_MAX_STORED];
  int64_t coef[SCP_MAX_STORED];
  int64_t weight[SCP_MAX_STORED];
  int32_t qa[2][SCP_MAX_STORED];
  int64_t d0[SCP_MAX_STORED];
  int16_t tmpl_scan[SCP_MAX_STORED][TEMPLATE];

  /* Per group */
  int flagged[64];
  int cgf_ctx[64];
  int64_t group_d0[64];

  path zero;
} trellis;

/* A level of the step that is not yet on the path */
typedef struct {
  int scan;
  int32_t magnitude;
} pending;

static int64_t scp_weight_at(const scp_qparams *qp, const scp_block *blk, int x, int y) {
  if (!qp->scaling) return 16;
  return qp->weight[blk->comp][8 * ((y << 3) >> blk->lh) + ((x << 3) >> blk->lw)];
}

static int rice_param(int a) {
  if (a < 7) return 0;
  if (a < 14) return 1;
  if (a < 28) return 2;
  return 3;
}

static int rice_length(uint32_t value, int m) {
  uint32_t prefix = value >> m;
  int k = m + 1;
  int bits = RICE_PREFIX;
  if (prefix < RICE_PREFIX) return (int)prefix + 1 + m;
  value -= (uint32_t)RICE_PREFIX << m;
  while (value >= (1u << k)) {
    bits++;
    value -= 1u << k;
    k++;
  }
  return bits + 1 + k;
}

static int partial_of(int32_t a) {
  return a <= 3 ? a : 4 + (a & 1);
}

static int32_t magnitude_of(int32_t level) {
  return level < 0 ? -level : level;
}

/* Rates and costs */

static double cost_of(const trellis *tr, double rate) {
  if (tr->exact) return tr->lambda * rate;
  return (double)((tr->lambda_int * (int64_t)rate) >> 10);
}

static void last_context(int l, int chroma, int *offset, int *shift) {
  static const int luma_offset[5] = {0, 3, 6, 10, 15};
  static const int luma_shift[5] = {0, 1, 1, 1, 1};
  if (chroma) {
    *offset = 20;
    *shift = l - 2 < 2 ? l - 2 : 2;
  } else {
    *offset = luma_offset[l - 2];
    *shift = luma_shift[l - 2];
  }
}

static double last_coordinate_rate(const trellis *tr, int value, int dim, int l, int base) {
  int c_max = group_idx[dim - 1];
  int prefix = group_idx[value];
  int offset;
  int shift;
  double rate = 0;
  int i;
  last_context(l, tr->chroma, &offset, &shift);
  for (i = 0; i < prefix; i++) rate += tr->bin[base + offset + (i >> shift)][1];
  if (prefix < c_max) rate += tr->bin[base + offset + (prefix >> shift)][0];
  if (prefix > 3) rate += tr->bypass * ((prefix >> 1) - 1);
  return rate;
}

static double last_rate(const trellis *tr, int scan) {
  return last_coordinate_rate(tr, tr->x[scan], tr->ws, tr->lw, CTX_LAST_X) +
         last_coordinate_rate(tr, tr->y[scan], tr->hs, tr->lh, CTX_LAST_Y) +
         tr->bin[CTX_CBF + tr->chroma][1];
}

typedef struct {
  int partial;
  int nonzero;
  int sum;
  int pass3;
} position_rating;

static double level_rate(const trellis *tr, int scan, int state, int32_t a, int is_last,
                         const position_rating *rating) {
  int d = tr->x[scan] + tr->y[scan];
  double rate = 0;
  int offset;
  int fg;

  if (rating->pass3) {
    int m = rice_param(rating->sum);
    int32_t pos0 = (state < 2 ? 1 : 2) << m;
    int32_t value = a == 0 ? pos0 : a <= pos0 ? a - 1 : a;
    return tr->bypass * (rice_length((uint32_t)value, m) + (a > 0));
  }

  if (!is_last) {
    int fs = (1 + rating->partial) >> 1;
    int t = state > 1 ? state - 1 : 0;
    int ctx;
    if (fs > 3) fs = 3;
    if (tr->chroma) {
      ctx = CTX_SIG + 36 + 8 * t + fs + (d < 2 ? 4 : 0);
    } else {
      ctx = CTX_SIG + 12 * t + fs + (d < 2 ? 8 : d < 5 ? 4 : 0);
    }
    rate += tr->bin[ctx][a != 0];
  }
  if (a == 0) return rate;

  fg = rating->partial - rating->nonzero;
  if (fg > 4) fg = 4;
  if (is_last) {
    offset = 0;
  } else if (tr->chroma) {
    offset = fg + (d == 0 ? 6 : 1);
  } else {
    offset = fg + (d == 0 ? 16 : d < 3 ? 11 : d < 10 ? 6 : 1);
  }
  if (tr->chroma) offset += 21;

  rate += tr->bin[CTX_GT1 + offset][a > 1] + tr->bypass;
  if (a > 1) rate += tr->bin[CTX_PAR + offset][(a - 2) & 1] + tr->bin[CTX_GT3 + offset][a > 3];
  if (a > 3) rate += tr->bypass * rice_length((uint32_t)((a - 4) >> 1), rice_param(rating->sum - 20));
  return rate;
}

/* Reconstruction and distortion */

static double distortion(const trellis *tr, int scan, int state, int32_t a) {
  int64_t c = tr->coef[scan];
  int64_t qstar;
  int64_t t;
  int64_t diff;
  if (a == 0) return (double)tr->d0[scan];
  qstar = 2 * (int64_t)a - (state >> 1);
  if (c < 0) qstar = -qstar;
  t = (tr->weight[scan] * tr->scale * qstar + ((1ll << tr->b) >> 1)) >> tr->b;
  if (t < -32768) t = -32768;
  if (t > 32767) t = 32767;
  diff = c - t;
  return (double)(diff * diff);
}

static int32_t candidate(const trellis *tr, int scan, int k, int parity) {
  int32_t qa = tr->qa[k][scan];
  return (qa & 1) == parity ? qa : qa + 1;
}

/* Template sums */

static int step_in_group(int scan) {
  return (15 - (scan & 15)) >> 1;
}

/* Sums of the integer trellis: the lagged survivor, current group, steps up to t - 2 */
static void lagged_rating(const trellis *tr, const path *lag, int scan, int pass3,
                          position_rating *rating) {
  int limit = step_in_group(scan) - 2;
  int i;
  memset(rating, 0, sizeof(*rating));
  rating->pass3 = pass3;
  for (i = 0; i < TEMPLATE; i++) {
    int ts = tr->tmpl_scan[scan][i];
    int32_t a;
    if (ts < 0 || (ts >> 4) != (scan >> 4) || step_in_group(ts) > limit) continue;
    a = magnitude_of(lag->level[tr->raster[ts]]);
    rating->partial += partial_of(a);
    rating->nonzero += a > 0;
    rating->sum += a < 15 ? a : 15;
  }
}

/* Sums of the reference trellis: the survivor itself, every template position */
static void exact_rating(const trellis *tr, const path *from, const pending *extra, int scan,
                         int rem, position_rating *rating) {
  int i;
  memset(rating, 0, sizeof(*rating));
  rating->pass3 = rem < 4;
  for (i = 0; i < TEMPLATE; i++) {
    int ts = tr->tmpl_scan[scan][i];
    int in_pass3;
    int32_t a;
    if (ts < 0) continue;
    if (extra && extra->scan == ts) {
      a = extra->magnitude;
      in_pass3 = 0;
    } else {
      a = magnitude_of(from->level[tr->raster[ts]]);
      in_pass3 = from->pass3_scan >= 0 && ts <= from->pass3_scan;
    }
    if (!in_pass3) {
      rating->partial += partial_of(a);
      rating->nonzero += a > 0;
    }
    rating->sum += a;
  }
}

/* Context-coded bins of a position, counted against the path's budget */
static int bins_used(const trellis *tr, const path *from, const pending *extra, int scan,
                     int32_t a, int is_last, int last_scan, int rem) {
  int sig = !is_last;
  if (rem < 4) return 0;

  /* The reference counts the sig bin that the syntax infers at n = 0 as the syntax does */
  if (tr->exact && sig && (scan & 15) == 0 && (scan >> 4) > 0 && (scan >> 4) < (last_scan >> 4)) {
    int seen = extra && extra->scan >> 4 == scan >> 4 && extra->magnitude != 0;
    int n;
    for (n = 1; n < 16 && !seen; n++) seen = from->level[tr->raster[(scan & ~15) + n]] != 0;
    if (!seen) sig = 0;
  }
  return sig + (a >= 1) + 2 * (a >= 2);
}

/* Pick 0 or the even nonzero candidate for a position of parity 0 */
static int32_t choose_even(const trellis *tr, int scan, int state, const position_rating *rating,
                           double *value) {
  int32_t v = candidate(tr, scan, state >> 1, 0);
  double zero = tr->d0[scan] + cost_of(tr, level_rate(tr, scan, state, 0, 0, rating));
  double coded;
  if (v == 0) {
    *value = zero;
    return 0;
  }
  coded = distortion(tr, scan, state, v) + cost_of(tr, level_rate(tr, scan, state, v, 0, rating));
  if (coded < zero) {
    *value = coded;
    return v;
  }
  *value = zero;
  return 0;
}

/* Level of a non-last position of a given parity, with its distortion plus cost */
static int32_t pick_level(const trellis *tr, int scan, int state, int parity,
                          const position_rating *rating, double *value) {
  int32_t v;
  if (!parity) return choose_even(tr, scan, state, rating, value);
  v = candidate(tr, scan, state >> 1, 1);
  *value = distortion(tr, scan, state, v) + cost_of(tr, level_rate(tr, scan, state, v, 0, rating));
  return v;
}

static void copy_path(const trellis *tr, path *to, const path *from) {
  to->valid = from->valid;
  to->metric = from->metric;
  to->rem = from->rem;
  to->last_scan = from->last_scan;
  to->pass3_scan = from->pass3_scan;
  to->zero_groups = from->zero_groups;
  memcpy(to->level, from->level, sizeof(int32_t) * (size_t)tr->stored);
}

/* Put a level on a path and charge its bins */
static void place(const trellis *tr, path *p, int scan, int32_t a, int is_last) {
  int used;
  if (p->rem < 4 && p->pass3_scan < 0) p->pass3_scan = scan;
  used = bins_used(tr, p, NULL, scan, a, is_last, p->last_scan, p->rem);
  p->rem -= used;
  p->level[tr->raster[scan]] = tr->coef[scan] < 0 ? -a : a;
}

typedef struct {
  int valid;
  double value;
  int kind;
  int from;
  int32_t first;
  int32_t second;
} choice;

static void offer(choice *best, double value, int kind, int from, int32_t first, int32_t second) {
  if (best->valid && !(value < best->value)) return;
  best->valid = 1;
  best->value = value;
  best->kind = kind;
  best->from = from;
  best->first = first;
  best->second = second;
}

/* Block setup */

static void setup(trellis *tr, const scp_qparams *qp, const scp_block *blk) {
  int beta = (blk->lw + blk->lh + 1) >> 1;
  int gamma = 2 * beta - blk->lw - blk->lh;
  int p = blk->qp / 6;
  int m = blk->qp % 6;
  int shift = 41 + p - qp->bit_depth - beta;
  int qp1 = blk->qp + 1;
  int p1 = qp1 / 6;
  int m1 = qp1 % 6;
  int shift1 = 41 + p1 - qp->bit_depth - beta;
  int64_t threshold = ((int64_t)1 << shift) - ((int64_t)171 << (shift - 9));
  int64_t a2 = inverse_scale[gamma][m1] * inverse_scale[gamma][m1];
  int groups = blk->stored >> 4;
  int e;
  int s;
  int g;

  tr->stored = blk->stored;
  tr->lws = blk->lws;
  tr->lhs = blk->lhs;
  tr->lw = blk->lw;
  tr->lh = blk->lh;
  tr->ws = 1 << blk->lws;
  tr->hs = 1 << blk->lhs;
  tr->chroma = blk->comp != 0;
  tr->rem0 = (7 * blk->stored) >> 2;
  tr->scale = inverse_scale[gamma][m1] << p1;
  tr->b = qp->bit_depth + beta - 4;

  /* Lambda, Delta^2 / 8 a bit */
  e = 2 * p1 + 12 - 2 * tr->b;
  tr->lambda_int = e >= 0 ? a2 << e : (a2 + ((int64_t)1 << (-e - 1))) >> (-e);
  tr->lambda = ldexp((double)a2, e - 5);
  /* Scale lambda only for a design attempt of the rate-distortion measurement */
  if (scp_opt_trellis_lambda != 256) {
    tr->lambda_int = (tr->lambda_int * scp_opt_trellis_lambda) >> 8;
    tr->lambda *= scp_opt_trellis_lambda / 256.0;
  }

  /* Positions */
  memset(tr->flagged, 0, sizeof(tr->flagged));
  memset(tr->group_d0, 0, sizeof(tr->group_d0));
  for (s = 0; s < blk->stored; s++) {
    scp_pos pos = scp_scan_pos(blk->lws, blk->lhs, s);
    int index = (pos.y << blk->lws) + pos.x;
    int64_t c = blk->coef[index];
    int64_t magnitude = c < 0 ? -c : c;
    int64_t w = scp_weight_at(qp, blk, pos.x, pos.y);
    int64_t recip = (131072 + w) / (2 * w);
    int64_t z = (2 * magnitude * forward_scale[gamma][m1] * recip) >> shift1;
    int64_t limit = c >= 0 ? SCP_LEVEL_MAX : SCP_LEVEL_MIN_NEG;
    int k;
    tr->raster[s] = index;
    tr->x[s] = pos.x;
    tr->y[s] = pos.y;
    tr->coef[s] = c;
    tr->weight[s] = w;
    tr->d0[s] = c * c;
    tr->group_d0[s >> 4] += c * c;
    for (k = 0; k < 2; k++) {
      int64_t qa = (z + k) >> 1;
      tr->qa[k][s] = (int32_t)(qa < limit - 1 ? qa : limit - 1);
    }
    if (magnitude * recip * forward_scale[gamma][m] >= threshold) tr->flagged[s >> 4] = 1;
  }

  /* Template positions as scan indices */
  for (s = 0; s < blk->stored; s++) {
    static const int dx[TEMPLATE] = {1, 2, 0, 0, 1};
    static const int dy[TEMPLATE] = {0, 0, 1, 2, 1};
    int i;
    for (i = 0; i < TEMPLATE; i++) {
      int tx = tr->x[s] + dx[i];
      int ty = tr->y[s] + dy[i];
      tr->tmpl_scan[s][i] = -1;
      if (tx < tr->ws && ty < tr->hs) {
        tr->tmpl_scan[s][i] =
            (int16_t)(16 * scp_group_index(tr->lws, tr->lhs, tx >> 2, ty >> 2) +
                      scp_group_index(4, 4, tx & 3, ty & 3));
      }
    }
  }

  /* Start group and coded-group contexts from the group maxima */
  tr->start_group = -1;
  for (g = 0; g < groups; g++) {
    if (tr->flagged[g]) tr->start_group = g;
  }
  for (g = 0; g < groups; g++) {
    scp_pos first = scp_scan_pos(blk->lws, blk->lhs, 16 * g);
    int right = scp_group_index(blk->lws, blk->lhs, (first.x >> 2) + 1, first.y >> 2);
    int below = scp_group_index(blk->lws, blk->lhs, first.x >> 2, (first.y >> 2) + 1);
    int neighbour = (right >= 0 && tr->flagged[right]) | (below >= 0 && tr->flagged[below]);
    tr->cgf_ctx[g] = CTX_CGF + 2 * tr->chroma + neighbour;
  }

  memset(&tr->zero, 0, sizeof(tr->zero));
  tr->zero.valid = 1;
  tr->zero.rem = tr->rem0;
  tr->zero.last_scan = -1;
  tr->zero.pass3_scan = -1;
}

static void set_rates_int(trellis *tr, const uint8_t *pq) {
  int i;
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    tr->bin[i][0] = scp_cost0[pq[i] & 63];
    tr->bin[i][1] = scp_cost1[pq[i] & 63];
  }
  tr->bypass = 32;
}

static void set_rates_exact(trellis *tr, const scp_context *ctx) {
  int i;
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    double p = ((double)ctx[i].p0 + (double)ctx[i].p1) / 2.0;
    /* Keep a zero estimate finite; the default table never gets there */
    if (p < 0.5) p = 0.5;
    tr->bin[i][1] = -log2(p / 32768.0);
    tr->bin[i][0] = -log2(1.0 - p / 32768.0);
  }
  tr->bypass = 1;
}

/* Forward pass, block end and read-back */

static void run(trellis *tr, scp_block *blk, scp_trellis_stats *stats) {
  path *pool = calloc(3 * STATES + STATES, sizeof(path));
  path *prev2 = pool;
  path *prev1 = pool + STATES;
  path *out = pool + 2 * STATES;
  path *start = pool + 3 * STATES;
  double uncoded = 0;
  int steps = 8 * (tr->start_group + 1);
  choice final_choice;
  int t;
  int i;

  if (!pool) abort();

  for (t = 0; t < steps; t++) {
    int g = tr->start_group - t / 8;
    int offset = t % 8;
    int scan_a = 16 * g + 15 - 2 * offset;
    int scan_b = scan_a - 1;
    int first_of_group = offset == 0;
    int last_of_group = offset == 7;
    choice best[STATES];
    position_rating rate_a;
    position_rating rate_b;
    double value_a;
    double value_b;
    int s;
    int e;

    if (first_of_group) {
      for (s = 0; s < STATES; s++) copy_path(tr, &start[s], &prev1[s]);
    }
    memset(best, 0, sizeof(best));

    /* Coded predecessors */
    for (s = 0; s < STATES; s++) {
      const path *from = &prev1[s];
      const path *lag = t >= 2 && prev2[s].valid ? &prev2[s] : &tr->zero;
      double group_rate = first_of_group && g > 0 ? cost_of(tr, tr->bin[tr->cgf_ctx[g]][1]) : 0;
      int r1;
      int r2;
      if (!from->valid) continue;
      for (r1 = 0; r1 < 2; r1++) {
        int state_b = tcq_next[s][r1];
        int32_t level_a;
        int rem_b;
        if (tr->exact) {
          exact_rating(tr, from, NULL, scan_a, from->rem, &rate_a);
        } else {
          lagged_rating(tr, lag, scan_a, lag->rem - 8 < 4, &rate_a);
        }
        level_a = pick_level(tr, scan_a, s, r1, &rate_a, &value_a);
        for (r2 = 0; r2 < 2; r2++) {
          int32_t level_b;
          if (tr->exact) {
            pending extra = {scan_a, level_a};
            rem_b = from->rem -
                    bins_used(tr, from, &extra, scan_a, level_a, 0, from->last_scan, from->rem);
            exact_rating(tr, from, &extra, scan_b, rem_b, &rate_b);
          } else {
            lagged_rating(tr, lag, scan_b, lag->rem - 12 < 4, &rate_b);
          }
          level_b = pick_level(tr, scan_b, state_b, r2, &rate_b, &value_b);
          e = tcq_next[state_b][r2];
          offer(&best[e], from->metric + value_a + value_b + group_rate, FROM_CODED, s, level_a,
                level_b);
        }
      }
    }

    /* Leave the uncoded state at the first position */
    for (e = 0; e < STATES; e++) {
      int r1 = e & 1;
      int state_b = tcq_next[0][r1];
      int r2 = tcq_next[state_b][0] == e ? 0 : 1;
      int32_t level_a = candidate(tr, scan_a, 0, r1);
      position_rating last_rating;
      double value;
      int32_t level_b;
      if (level_a == 0) continue;
      memset(&last_rating, 0, sizeof(last_rating));
      if (tr->exact) exact_rating(tr, &tr->zero, NULL, scan_a, tr->rem0, &last_rating);
      value = uncoded + distortion(tr, scan_a, 0, level_a) +
              cost_of(tr, level_rate(tr, scan_a, 0, level_a, 1, &last_rating)) +
              cost_of(tr, last_rate(tr, scan_a));
      if (tr->exact) {
        pending extra = {scan_a, level_a};
        path *probe = &tr->zero;
        int rem_b;
        probe->last_scan = scan_a;
        rem_b = tr->rem0 - bins_used(tr, probe, &extra, scan_a, level_a, 1, scan_a, tr->rem0);
        exact_rating(tr, probe, &extra, scan_b, rem_b, &rate_b);
        probe->last_scan = -1;
      } else {
        lagged_rating(tr, &tr->zero, scan_b, tr->rem0 - 12 < 4, &rate_b);
      }
      level_b = pick_level(tr, scan_b, state_b, r2, &rate_b, &value_b);
      offer(&best[e], value + value_b, FROM_U_FIRST, -1, level_a, level_b);
    }

    /* Leave the uncoded state at the second position */
    for (e = 0; e < STATES; e += 2) {
      int32_t level_b = candidate(tr, scan_b, 0, e >> 1);
      position_rating last_rating;
      if (level_b == 0) continue;
      memset(&last_rating, 0, sizeof(last_rating));
      if (tr->exact) exact_rating(tr, &tr->zero, NULL, scan_b, tr->rem0, &last_rating);
      offer(&best[e],
            uncoded + tr->d0[scan_a] + distortion(tr, scan_b, 0, level_b) +
                cost_of(tr, level_rate(tr, scan_b, 0, level_b, 1, &last_rating)) +
                cost_of(tr, last_rate(tr, scan_b)),
            FROM_U_SECOND, -1, 0, level_b);
    }

    /* Zero the whole group */
    if (last_of_group && g > 0) {
      for (e = 0; e < STATES; e++) {
        if (!start[e].valid) continue;
        offer(&best[e],
              start[e].metric + (double)tr->group_d0[g] +
                  cost_of(tr, tr->bin[tr->cgf_ctx[g]][0]),
              FROM_GROUP_ZERO, e, 0, 0);
      }
    }

    /* Build the survivors */
    for (e = 0; e < STATES; e++) {
      path *to = &out[e];
      const choice *c = &best[e];
      if (!c->valid) {
        to->valid = 0;
        continue;
      }
      switch (c->kind) {
        case FROM_CODED:
          copy_path(tr, to, &prev1[c->from]);
          place(tr, to, scan_a, c->first, 0);
          place(tr, to, scan_b, c->second, 0);
          break;
        case FROM_U_FIRST:
          copy_path(tr, to, &tr->zero);
          to->last_scan = scan_a;
          place(tr, to, scan_a, c->first, 1);
          place(tr, to, scan_b, c->second, 0);
          break;
        case FROM_U_SECOND:
          copy_path(tr, to, &tr->zero);
          to->last_scan = scan_b;
          place(tr, to, scan_b, c->second, 1);
          break;
        default:
          copy_path(tr, to, &start[e]);
          to->zero_groups |= 1ull << g;
          break;
      }
      to->valid = 1;
      to->metric = c->value;
    }
    uncoded += (double)(tr->d0[scan_a] + tr->d0[scan_b]);

    /* Rotate the generations, so that prev2 holds the survivors after step t - 1 */
    {
      path *free_set = prev2;
      prev2 = prev1;
      prev1 = out;
      out = free_set;
    }
  }

  /* Pick the block end */
  memset(&final_choice, 0, sizeof(final_choice));
  for (i = 0; i < STATES; i++) {
    if (prev1[i].valid) offer(&final_choice, prev1[i].metric, FROM_CODED, i, 0, 0);
  }
  offer(&final_choice, uncoded + cost_of(tr, tr->bin[CTX_CBF + tr->chroma][0]), 0, -1, 0, 0);

  memset(blk->level, 0, sizeof(int32_t) * (size_t)tr->stored);
  if (final_choice.kind == FROM_CODED) {
    const path *win = &prev1[final_choice.from];
    memcpy(blk->level, win->level, sizeof(int32_t) * (size_t)tr->stored);
    if (stats) {
      stats->zero_groups = win->zero_groups;
      stats->pass3_scan = win->pass3_scan;
    }
  }
  if (stats) stats->metric = final_choice.value;
  free(pool);
}

void scp_trellis_block(const scp_qparams *qp, scp_block *blk, const scp_context *shadow,
                       int exact, scp_trellis_stats *stats) {
  trellis *tr = calloc(1, sizeof(trellis));
  if (!tr) abort();

  if (stats) {
    memset(stats, 0, sizeof(*stats));
    stats->pass3_scan = -1;
  }
  setup(tr, qp, blk);
  tr->exact = exact;
  if (exact) {
    set_rates_exact(tr, shadow);
  } else {
    uint8_t pq[SCP_TABLE_ENTRIES];
    scp_shadow_pq(shadow, pq);
    set_rates_int(tr, pq);
  }

  if (tr->start_group < 0) {
    memset(blk->level, 0, sizeof(int32_t) * (size_t)blk->stored);
    if (stats) stats->metric = -1;
  } else {
    run(tr, blk, stats);
  }
  if (stats) {
    stats->lambda = tr->lambda;
    stats->lambda_int = tr->lambda_int;
    stats->start_group = tr->start_group;
  }
  blk->last_scan = scp_last_scan(blk);
  blk->cbf = blk->last_scan >= 0;
  free(tr);
}

void scp_trellis_block_pq(const scp_qparams *qp, scp_block *blk, const uint8_t *pq,
                          scp_trellis_stats *stats) {
  scp_context shadow[SCP_TABLE_ENTRIES];
  int i;

  /* Estimates whose quantized probability is exactly pq */
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    shadow[i].p0 = shadow[i].p1 = (uint16_t)((pq[i] & 63) << 9);
    shadow[i].s0 = shadow[i].s1 = 0;
  }
  scp_trellis_block(qp, blk, shadow, 0, stats);
}

void scp_shadow_pq(const scp_context *ctx, uint8_t *pq) {
  int i;
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) pq[i] = (uint8_t)((((unsigned)ctx[i].p0 + ctx[i].p1) >> 1) >> 9);
}

int scp_shadow_entry(int ctx) {
  if (ctx >= 0 && ctx < 60) return ctx;
  if (ctx >= 128 && ctx < 224) return 60 + ctx - 128;
  if (ctx >= 256 && ctx < 308) return 156 + ctx - 256;
  return -1;
}
