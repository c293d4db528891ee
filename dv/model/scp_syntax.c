/* Block syntax, encoder and parser */

#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"

static const int group_idx[32] = {0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
                                  8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9};
static const int min_in_group[10] = {0, 1, 2, 3, 4, 6, 8, 12, 16, 24};
static const int tcq_next[4][2] = {{0, 2}, {2, 0}, {1, 3}, {3, 1}};

#define RICE_PREFIX 6
#define ESCAPE_ONES_MAX 14
#define QP_ONES_MAX 5

/* Residual state shared by both directions */
typedef struct {
  int ws;
  int hs;
  int chroma;
  int tcq;
  int hiding;
  int state;
  int rem;
  int in_pass3;
  int32_t magnitude[SCP_MAX_STORED];
  int32_t partial[SCP_MAX_STORED];
  uint8_t coded_group[64];
} residual;

static void residual_start(residual *res, const scp_syntax *syn, const scp_block *blk) {
  memset(res, 0, sizeof(*res));
  res->ws = 1 << blk->lws;
  res->hs = 1 << blk->lhs;
  res->chroma = blk->comp != 0;
  res->tcq = syn->quant == QUANT_TCQ;
  res->hiding = syn->quant == QUANT_SDH;
  res->rem = (7 * blk->stored) >> 2;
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

static int rice_param(int a) {
  if (a < 7) return 0;
  if (a < 14) return 1;
  if (a < 28) return 2;
  return 3;
}

static void template_sums(const residual *res, const int32_t *values, int x, int y, int *sum,
                          int *nonzero) {
  static const int dx[5] = {1, 2, 0, 0, 1};
  static const int dy[5] = {0, 0, 1, 2, 1};
  int i;
  *sum = 0;
  *nonzero = 0;
  for (i = 0; i < 5; i++) {
    int tx = x + dx[i];
    int ty = y + dy[i];
    int32_t v;
    if (tx >= res->ws || ty >= res->hs) continue;
    v = values[ty * res->ws + tx];
    *sum += v;
    if (v > 0) (*nonzero)++;
  }
}

static int sig_context(const residual *res, int x, int y, int partial_sum) {
  int fs = (1 + partial_sum) >> 1;
  int t = res->state > 1 ? res->state - 1 : 0;
  int d = x + y;
  if (fs > 3) fs = 3;
  if (res->chroma) return CTX_SIG + 36 + 8 * t + fs + (d < 2 ? 4 : 0);
  return CTX_SIG + 12 * t + fs + (d < 2 ? 8 : d < 5 ? 4 : 0);
}

static int gtx_offset(const residual *res, int x, int y, int partial_sum, int nonzero,
                      int is_last) {
  int fg = partial_sum - nonzero;
  int d = x + y;
  int offset;
  if (fg > 4) fg = 4;
  if (is_last) {
    offset = 0;
  } else if (res->chroma) {
    offset = fg + (d == 0 ? 6 : 1);
  } else {
    offset = fg + (d == 0 ? 16 : d < 3 ? 11 : d < 10 ? 6 : 1);
  }
  return res->chroma ? 21 + offset : offset;
}

static int magnitude_rice(const residual *res, int x, int y, int bias) {
  int sum;
  int nonzero;
  template_sums(res, res->magnitude, x, y, &sum, &nonzero);
  return rice_param(sum - bias);
}

static void step_state(residual *res, int parity) {
  if (res->tcq) res->state = tcq_next[res->state][parity & 1];
}

static int group_neighbours(const residual *res, const scp_block *blk, int g) {
  scp_pos first = scp_scan_pos(blk->lws, blk->lhs, 16 * g);
  int gx = first.x >> 2;
  int gy = first.y >> 2;
  int right = scp_group_index(blk->lws, blk->lhs, gx + 1, gy);
  int below = scp_group_index(blk->lws, blk->lhs, gx, gy + 1);
  int value = 0;
  if (right >= 0) value |= res->coded_group[right];
  if (below >= 0) value |= res->coded_group[below];
  return value;
}

static int pos0_of(const residual *res, int m) {
  return (res->state < 2 ? 1 : 2) << m;
}

/* Transform-skip state shared by both directions */
typedef struct {
  int ws;
  int hs;
  int chroma;
  int groups;
  int rem;
  int in_bypass;
  int32_t level[SCP_MAX_STORED];
  uint8_t coded_group[64];
} ts_residual;

static const int ts_gtx_base[4] = {CTX_TS_GT3, CTX_TS_GT5, CTX_TS_GT7, CTX_TS_GT9};

int scp_ts_context(int ctx) {
  return (ctx >= CTX_TS_SIG && ctx < CTX_TS_GT3 + 2) || (ctx >= CTX_TS_CGF && ctx < CTX_TS_CGF + 6) ||
         (ctx >= CTX_TS_FLAG && ctx < CTX_TS_FLAG + 2) || (ctx >= CTX_TS_SIGN && ctx < CTX_TS_GT9 + 2);
}

static void ts_start(ts_residual *res, const scp_block *blk) {
  memset(res, 0, sizeof(*res));
  res->ws = 1 << blk->lws;
  res->hs = 1 << blk->lhs;
  res->chroma = blk->comp != 0;
  res->groups = blk->stored >> 4;
  res->rem = (7 * blk->stored) >> 2;
}

/* Sign of a neighbour's level, 0 outside the block or when not yet known as nonzero */
static int ts_sign_at(const ts_residual *res, int x, int y) {
  int32_t level;
  if (x < 0 || y < 0) return 0;
  level = res->level[y * res->ws + x];
  return level > 0 ? 1 : level < 0 ? -1 : 0;
}

static int ts_nonzero_neighbours(const ts_residual *res, int x, int y) {
  return (ts_sign_at(res, x - 1, y) != 0) + (ts_sign_at(res, x, y - 1) != 0);
}

static int ts_sign_offset(const ts_residual *res, int x, int y) {
  int left = ts_sign_at(res, x - 1, y);
  int above = ts_sign_at(res, x, y - 1);
  if (left == -above) return 0;
  if (left >= 0 && above >= 0) return 1;
  return 2;
}

static int ts_group_offset(const ts_residual *res, const scp_block *blk, int g) {
  scp_pos first = scp_scan_pos(blk->lws, blk->lhs, 16 * g);
  int gx = first.x >> 2;
  int gy = first.y >> 2;
  int left = scp_group_index(blk->lws, blk->lhs, gx - 1, gy);
  int above = scp_group_index(blk->lws, blk->lhs, gx, gy - 1);
  int value = 0;
  if (left >= 0) value += res->coded_group[left];
  if (above >= 0) value += res->coded_group[above];
  return 3 * res->chroma + value;
}

/* Encoder */

static void encode_eg(scp_encoder *enc, uint32_t value, int k) {
  while (value >= (1u << k)) {
    scp_enc_bypass(enc, 1);
    value -= 1u << k;
    k++;
  }
  scp_enc_bypass(enc, 0);
  scp_enc_bypass_bits(enc, value, k);
}

static void encode_rice(scp_encoder *enc, uint32_t value, int m) {
  uint32_t prefix = value >> m;
  uint32_t i;
  if (prefix < RICE_PREFIX) {
    for (i = 0; i < prefix; i++) scp_enc_bypass(enc, 1);
    scp_enc_bypass(enc, 0);
    scp_enc_bypass_bits(enc, value & ((1u << m) - 1), m);
  } else {
    for (i = 0; i < RICE_PREFIX; i++) scp_enc_bypass(enc, 1);
    encode_eg(enc, value - (RICE_PREFIX << m), m + 1);
  }
}

/* Rice value built bit by bit from the steering choices */
static uint32_t steer_rice(scp_encoder *enc, int m) {
  uint32_t value = 0;
  int prefix = 0;
  int bit;

  while (prefix < RICE_PREFIX && (bit = scp_enc_steer_bit(enc)) == 1) {
    scp_enc_bypass(enc, 1);
    prefix++;
  }
  if (prefix < RICE_PREFIX) {
    scp_enc_bypass(enc, 0);
    value = (uint32_t)prefix << m;
    for (bit = m - 1; bit >= 0; bit--) {
      int b = scp_enc_steer_bit(enc);
      scp_enc_bypass(enc, b);
      value |= (uint32_t)b << bit;
    }
    return value;
  } else {
    int k = m + 1;
    int ones = 0;
    uint32_t u = 0;
    uint32_t suffix = 0;
    while (ones < 8 && scp_enc_steer_bit(enc)) {
      scp_enc_bypass(enc, 1);
      u += 1u << k;
      k++;
      ones++;
    }
    scp_enc_bypass(enc, 0);
    for (bit = k - 1; bit >= 0; bit--) {
      int b = scp_enc_steer_bit(enc);
      scp_enc_bypass(enc, b);
      suffix |= (uint32_t)b << bit;
    }
    return (RICE_PREFIX << m) + u + suffix;
  }
}

static void encode_last(scp_syntax *syn, scp_encoder *enc, int value, int dim, int l, int base,
                        int chroma) {
  int c_max = group_idx[dim - 1];
  int prefix = group_idx[value];
  int offset;
  int shift;
  int i;
  last_context(l, chroma, &offset, &shift);
  for (i = 0; i < prefix; i++) scp_enc_ctx(enc, &syn->ctx[base + offset + (i >> shift)], 1);
  if (prefix < c_max) scp_enc_ctx(enc, &syn->ctx[base + offset + (prefix >> shift)], 0);
}

static void encode_last_suffix(scp_encoder *enc, int value) {
  int prefix = group_idx[value];
  if (prefix > 3) scp_enc_bypass_bits(enc, (uint32_t)(value - min_in_group[prefix]), (prefix >> 1) - 1);
}

static void encode_residual(scp_syntax *syn, scp_encoder *enc, scp_block *blk) {
  residual *res = calloc(1, sizeof(residual));
  scp_context *ctx = syn->ctx;
  int last = blk->last_scan;
  int last_group = last >> 4;
  scp_pos last_pos = scp_scan_pos(blk->lws, blk->lhs, last);
  int rem0;
  int g;

  if (!res) abort();
  residual_start(res, syn, blk);
  rem0 = res->rem;

  /* Code the last position */
  encode_last(syn, enc, last_pos.x, res->ws, blk->lw, CTX_LAST_X, res->chroma);
  encode_last(syn, enc, last_pos.y, res->hs, blk->lh, CTX_LAST_Y, res->chroma);
  encode_last_suffix(enc, last_pos.x);
  encode_last_suffix(enc, last_pos.y);

  for (g = last_group; g >= 0; g--) {
    int start = g == last_group ? (last & 15) : 15;
    int pass1[16];
    int pass3[16];
    int pass1_count = 0;
    int pass3_count = 0;
    int sig_seen = 0;
    int first_nz = -1;
    int last_nz = -1;
    int32_t group_level[16];
    int n;

    for (n = 0; n < 16; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      group_level[n] = blk->level[p.y * res->ws + p.x];
      if (group_level[n]) {
        if (first_nz < 0) first_nz = n;
        last_nz = n;
      }
    }

    /* Code the group flag */
    if (g > 0 && g < last_group) {
      int flag = last_nz >= 0;
      int offset = 2 * res->chroma + group_neighbours(res, blk, g);
      scp_enc_ctx(enc, &ctx[CTX_CGF + offset], flag);
      res->coded_group[g] = (uint8_t)flag;
    } else {
      res->coded_group[g] = 1;
    }
    if (!res->coded_group[g]) {
      for (n = 0; n < 16; n++) step_state(res, 0);
      continue;
    }

    /* Code sig, gt1, par and gt3 */
    for (n = start; n >= 0; n--) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      int index = p.y * res->ws + p.x;
      int32_t magnitude = abs(group_level[n]);
      int is_last = 16 * g + n == last;
      int sum;
      int nonzero;
      int sig;
      int partial;

      if (res->in_pass3 || res->rem < 4) {
        if (!res->in_pass3) {
          blk->pass3_scan = 16 * g + n;
          blk->pass3_mid_group = n != start;
        }
        res->in_pass3 = 1;
        pass3[pass3_count++] = n;
        continue;
      }
      template_sums(res, res->partial, p.x, p.y, &sum, &nonzero);
      sig = magnitude != 0;
      if (!is_last && !(n == 0 && g > 0 && g < last_group && !sig_seen)) {
        scp_enc_ctx(enc, &ctx[sig_context(res, p.x, p.y, sum)], sig);
        res->rem--;
      }
      sig_seen |= sig;
      partial = sig;
      if (sig) {
        int offset = gtx_offset(res, p.x, p.y, sum, nonzero, is_last);
        int gt1 = magnitude > 1;
        scp_enc_ctx(enc, &ctx[CTX_GT1 + offset], gt1);
        res->rem--;
        if (gt1) {
          int par = (magnitude - 2) & 1;
          int gt3 = magnitude > 3;
          scp_enc_ctx(enc, &ctx[CTX_PAR + offset], par);
          scp_enc_ctx(enc, &ctx[CTX_GT3 + offset], gt3);
          res->rem -= 2;
          partial = 2 + par + 2 * gt3;
        }
      }
      res->partial[index] = partial;
      res->magnitude[index] = partial;
      step_state(res, partial);
      pass1[pass1_count++] = n;
    }

    /* Code the remainders */
    for (n = 0; n < pass1_count; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + pass1[n]);
      int index = p.y * res->ws + p.x;
      int32_t magnitude = abs(group_level[pass1[n]]);
      if (magnitude < 4) continue;
      encode_rice(enc, (uint32_t)((magnitude - 4) >> 1), magnitude_rice(res, p.x, p.y, 20));
      res->magnitude[index] = magnitude;
    }

    /* Code levels past the budget */
    for (n = 0; n < pass3_count; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + pass3[n]);
      int index = p.y * res->ws + p.x;
      int32_t magnitude = abs(group_level[pass3[n]]);
      int m = magnitude_rice(res, p.x, p.y, 0);
      int pos0 = pos0_of(res, m);
      uint32_t value;
      if (syn->steer) {
        value = steer_rice(enc, m);
        magnitude = value == (uint32_t)pos0 ? 0 : value < (uint32_t)pos0 ? (int32_t)value + 1 : (int32_t)value;
        group_level[pass3[n]] = magnitude;
        blk->level[index] = magnitude;
      } else {
        if (magnitude == 0) {
          value = (uint32_t)pos0;
        } else if (magnitude <= pos0) {
          value = (uint32_t)magnitude - 1;
        } else {
          value = (uint32_t)magnitude;
        }
        encode_rice(enc, value, m);
      }
      res->magnitude[index] = magnitude;
      step_state(res, magnitude);
    }

    /* Code the signs */
    for (n = start; n >= 0; n--) {
      if (!group_level[n]) continue;
      if (res->hiding && last_nz - first_nz > 3 && n == first_nz) continue;
      if (syn->steer) {
        scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
        int32_t magnitude = abs(group_level[n]);
        group_level[n] = scp_enc_steer_bit(enc) ? -magnitude : magnitude;
        blk->level[p.y * res->ws + p.x] = group_level[n];
      }
      scp_enc_bypass(enc, group_level[n] < 0);
    }
  }

  blk->ctx_bins = rem0 - res->rem;
  free(res);
}

static void encode_ts_residual(scp_syntax *syn, scp_encoder *enc, scp_block *blk) {
  ts_residual *res = calloc(1, sizeof(ts_residual));
  scp_context *ctx = syn->ctx;
  int rice = scp_ll_rice(syn->rice, blk->qp);
  int any_group = 0;
  int rem0;
  int g;

  if (!res) abort();
  ts_start(res, blk);
  rem0 = res->rem;

  for (g = 0; g < res->groups; g++) {
    int index[16];
    int pass1[16];
    int bypass[16];
    int flags[16];
    int ended[16];
    int pass1_count = 0;
    int bypass_count = 0;
    int flag = 0;
    int stopped = 0;
    int n;
    int i;

    for (n = 0; n < 16; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      index[n] = p.y * res->ws + p.x;
      if (blk->level[index[n]]) flag = 1;
    }

    /* Code the group flag, inferred for the last group after only empty ones */
    if (g < res->groups - 1 || any_group) {
      scp_enc_ctx(enc, &ctx[CTX_TS_CGF + ts_group_offset(res, blk, g)], flag);
    }
    res->coded_group[g] = (uint8_t)flag;
    any_group |= flag;
    if (!flag) continue;

    /* Code sig, sign, gt1 and par */
    for (n = 0; n < 16; n++) {
      int x = index[n] & (res->ws - 1);
      int y = index[n] >> blk->lws;
      int32_t level = blk->level[index[n]];
      int32_t magnitude = abs(level);
      int u;

      if (res->in_bypass || res->rem < 4) {
        if (!res->in_bypass) {
          blk->pass3_scan = 16 * g + n;
          blk->pass3_mid_group = n != 0;
        }
        res->in_bypass = 1;
        bypass[bypass_count++] = n;
        continue;
      }
      u = ts_nonzero_neighbours(res, x, y);
      scp_enc_ctx(enc, &ctx[CTX_TS_SIG + 3 * res->chroma + u], magnitude != 0);
      res->rem--;
      if (magnitude) {
        scp_enc_ctx(enc, &ctx[CTX_TS_SIGN + 3 * res->chroma + ts_sign_offset(res, x, y)], level < 0);
        scp_enc_ctx(enc, &ctx[CTX_TS_GT1 + 3 * res->chroma + u], magnitude > 1);
        res->rem -= 2;
        if (magnitude > 1) {
          scp_enc_ctx(enc, &ctx[CTX_TS_PAR + res->chroma], (magnitude - 2) & 1);
          res->rem--;
        }
      }
      res->level[index[n]] = level;
      pass1[pass1_count++] = n;
    }

    /* Code gt3 to gt9 while the budget lasts */
    for (i = 0; i < pass1_count; i++) {
      int32_t magnitude = abs(blk->level[index[pass1[i]]]);
      int bin = 1;
      flags[i] = 0;
      ended[i] = 0;
      if (magnitude < 2) continue;
      if (stopped || res->rem < 4) {
        stopped = 1;
        continue;
      }
      while (bin && flags[i] < 4) {
        bin = magnitude > 3 + 2 * flags[i];
        scp_enc_ctx(enc, &ctx[ts_gtx_base[flags[i]] + res->chroma], bin);
        res->rem--;
        flags[i]++;
      }
      ended[i] = !bin;
    }

    /* Code the remainders */
    for (i = 0; i < pass1_count; i++) {
      int32_t magnitude = abs(blk->level[index[pass1[i]]]);
      if (magnitude < 2 || ended[i]) continue;
      encode_rice(enc, (uint32_t)((magnitude - 2 - 2 * flags[i]) >> 1), rice);
    }

    /* Code the levels past the budget */
    for (i = 0; i < bypass_count; i++) {
      int32_t level = blk->level[index[bypass[i]]];
      encode_rice(enc, (uint32_t)abs(level), rice);
      if (level) scp_enc_bypass(enc, level < 0);
      res->level[index[bypass[i]]] = level;
    }
  }

  blk->ctx_bins = rem0 - res->rem;
  free(res);
}

void scp_encode_block(scp_syntax *syn, scp_encoder *enc, scp_block *blk) {
  int delta = blk->qp - syn->prev_qp;
  int chroma = blk->comp != 0;

  scp_enc_term(enc, 0);
  scp_enc_ctx(enc, &syn->ctx[CTX_ROW_START], blk->row_start);
  scp_enc_bypass_bits(enc, (uint32_t)(blk->lw - 2), 3);
  scp_enc_bypass_bits(enc, (uint32_t)(blk->lh - 2), 3);
  scp_enc_bypass_bits(enc, (uint32_t)blk->comp, 2);
  scp_enc_ctx(enc, &syn->ctx[CTX_QP_DELTA], delta != 0);
  if (delta) {
    scp_enc_bypass(enc, delta < 0);
    encode_eg(enc, (uint32_t)(abs(delta) - 1), 0);
  }
  syn->prev_qp = blk->qp;

  scp_enc_ctx(enc, &syn->ctx[CTX_CBF + chroma], blk->cbf);
  blk->ctx_bins = 0;
  blk->pass3_scan = -1;
  blk->pass3_mid_group = 0;
  if (syn->rice) {
    blk->ts = blk->cbf;
    blk->mt = scp_ll_rice(syn->rice, blk->qp);
  } else if (blk->cbf && syn->ts_on && blk->lw <= SCP_TS_MAX_LOG2 && blk->lh <= SCP_TS_MAX_LOG2) {
    scp_enc_ctx(enc, &syn->ctx[CTX_TS_FLAG + chroma], blk->ts);
  }
  if (blk->cbf && blk->ts) {
    encode_ts_residual(syn, enc, blk);
  } else if (blk->cbf) {
    encode_residual(syn, enc, blk);
  }
  blk->bitpos = enc->bitpos;
}

/* Parser */

static int decode_eg(scp_decoder *dec, int k, int max_ones, uint64_t *value) {
  int ones = 0;
  *value = 0;
  while (scp_dec_bypass(dec)) {
    if (dec->error) return -1;
    if (++ones > max_ones) return -1;
    *value += 1ull << k;
    k++;
  }
  *value += scp_dec_bypass_bits(dec, k);
  return dec->error ? -1 : 0;
}

static int decode_rice(scp_decoder *dec, int m, uint64_t *value) {
  int prefix = 0;
  while (prefix < RICE_PREFIX && scp_dec_bypass(dec)) prefix++;
  if (dec->error) return -1;
  if (prefix < RICE_PREFIX) {
    *value = ((uint64_t)prefix << m) + scp_dec_bypass_bits(dec, m);
    return dec->error ? -1 : 0;
  }
  /* Count the 15 ones of an escape error in the Exp-Golomb part, after the six prefix ones */
  if (decode_eg(dec, m + 1, ESCAPE_ONES_MAX, value)) return -1;
  *value += (uint64_t)RICE_PREFIX << m;
  return 0;
}

static int decode_last(scp_syntax *syn, scp_decoder *dec, int dim, int l, int base, int chroma) {
  int c_max = group_idx[dim - 1];
  int prefix = 0;
  int offset;
  int shift;
  last_context(l, chroma, &offset, &shift);
  while (prefix < c_max && scp_dec_ctx(dec, &syn->ctx[base + offset + (prefix >> shift)])) prefix++;
  return prefix;
}

static int decode_last_suffix(scp_decoder *dec, int prefix) {
  if (prefix <= 3) return prefix;
  return min_in_group[prefix] + (int)scp_dec_bypass_bits(dec, (prefix >> 1) - 1);
}

static int decode_residual(scp_syntax *syn, scp_decoder *dec, scp_block *blk) {
  residual *res = calloc(1, sizeof(residual));
  scp_context *ctx = syn->ctx;
  int prefix_x;
  int prefix_y;
  int last_x;
  int last_y;
  int last;
  int last_group;
  int rem0;
  int g;
  int result = -1;

  if (!res) abort();
  residual_start(res, syn, blk);
  rem0 = res->rem;

  /* Parse the last position */
  prefix_x = decode_last(syn, dec, res->ws, blk->lw, CTX_LAST_X, res->chroma);
  prefix_y = decode_last(syn, dec, res->hs, blk->lh, CTX_LAST_Y, res->chroma);
  last_x = decode_last_suffix(dec, prefix_x);
  last_y = decode_last_suffix(dec, prefix_y);
  if (dec->error) goto done;
  last = 16 * scp_group_index(blk->lws, blk->lhs, last_x >> 2, last_y >> 2) +
         scp_group_index(4, 4, last_x & 3, last_y & 3);
  last_group = last >> 4;
  blk->last_scan = last;

  for (g = last_group; g >= 0; g--) {
    int start = g == last_group ? (last & 15) : 15;
    int pass1[16];
    int pass3[16];
    int pass1_count = 0;
    int pass3_count = 0;
    int sig_seen = 0;
    int first_nz = -1;
    int last_nz = -1;
    uint32_t sum_abs = 0;
    int negative[16];
    int n;

    /* Parse the group flag */
    if (g > 0 && g < last_group) {
      int offset = 2 * res->chroma + group_neighbours(res, blk, g);
      res->coded_group[g] = (uint8_t)scp_dec_ctx(dec, &ctx[CTX_CGF + offset]);
    } else {
      res->coded_group[g] = 1;
    }
    if (dec->error) goto done;
    if (!res->coded_group[g]) {
      for (n = 0; n < 16; n++) step_state(res, 0);
      continue;
    }

    /* Parse sig, gt1, par and gt3 */
    for (n = start; n >= 0; n--) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      int index = p.y * res->ws + p.x;
      int is_last = 16 * g + n == last;
      int sum;
      int nonzero;
      int sig;
      int partial;

      if (res->in_pass3 || res->rem < 4) {
        res->in_pass3 = 1;
        pass3[pass3_count++] = n;
        continue;
      }
      template_sums(res, res->partial, p.x, p.y, &sum, &nonzero);
      if (is_last || (n == 0 && g > 0 && g < last_group && !sig_seen)) {
        sig = 1;
      } else {
        sig = scp_dec_ctx(dec, &ctx[sig_context(res, p.x, p.y, sum)]);
        res->rem--;
      }
      sig_seen |= sig;
      partial = sig;
      if (sig) {
        int offset = gtx_offset(res, p.x, p.y, sum, nonzero, is_last);
        int gt1 = scp_dec_ctx(dec, &ctx[CTX_GT1 + offset]);
        res->rem--;
        if (gt1) {
          int par = scp_dec_ctx(dec, &ctx[CTX_PAR + offset]);
          int gt3 = scp_dec_ctx(dec, &ctx[CTX_GT3 + offset]);
          res->rem -= 2;
          partial = 2 + par + 2 * gt3;
        } else {
          partial = 1;
        }
      }
      if (dec->error) goto done;
      res->partial[index] = partial;
      res->magnitude[index] = partial;
      step_state(res, partial);
      pass1[pass1_count++] = n;
    }

    /* Parse the remainders */
    for (n = 0; n < pass1_count; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + pass1[n]);
      int index = p.y * res->ws + p.x;
      uint64_t value;
      uint64_t magnitude;
      if (res->partial[index] < 4) continue;
      if (decode_rice(dec, magnitude_rice(res, p.x, p.y, 20), &value)) goto done;
      magnitude = (uint64_t)res->partial[index] + 2 * value;
      if (magnitude > SCP_LEVEL_MIN_NEG) goto done;
      res->magnitude[index] = (int32_t)magnitude;
    }

    /* Parse levels past the budget */
    for (n = 0; n < pass3_count; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + pass3[n]);
      int index = p.y * res->ws + p.x;
      int m = magnitude_rice(res, p.x, p.y, 0);
      uint64_t pos0 = (uint64_t)pos0_of(res, m);
      uint64_t value;
      uint64_t magnitude;
      if (decode_rice(dec, m, &value)) goto done;
      if (value == pos0) {
        magnitude = 0;
      } else if (value < pos0) {
        magnitude = value + 1;
      } else {
        magnitude = value;
      }
      if (magnitude > SCP_LEVEL_MIN_NEG) goto done;
      res->magnitude[index] = (int32_t)magnitude;
      step_state(res, (int)magnitude);
    }

    /* Parse the signs */
    for (n = 0; n < 16; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      int32_t magnitude = res->magnitude[p.y * res->ws + p.x];
      negative[n] = 0;
      if (!magnitude) continue;
      if (first_nz < 0) first_nz = n;
      last_nz = n;
      sum_abs += (uint32_t)magnitude;
    }
    for (n = start; n >= 0; n--) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      int32_t magnitude = res->magnitude[p.y * res->ws + p.x];
      if (!magnitude) continue;
      if (res->hiding && last_nz - first_nz > 3 && n == first_nz) {
        negative[n] = (int)(sum_abs & 1);
        continue;
      }
      /* Stop at the sign bin of +32768, before any later bin of the group is needed */
      negative[n] = scp_dec_bypass(dec);
      if (dec->error) goto done;
      if (magnitude == SCP_LEVEL_MIN_NEG && !negative[n]) goto done;
    }

    /* Take a hidden +32768 at the group's last coded sign */
    for (n = 0; n < 16; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      int index = p.y * res->ws + p.x;
      int32_t magnitude = res->magnitude[index];
      if (magnitude == SCP_LEVEL_MIN_NEG && !negative[n]) goto done;
      blk->level[index] = negative[n] ? -magnitude : magnitude;
    }
  }

  blk->ctx_bins = rem0 - res->rem;
  result = 0;

done:
  free(res);
  return result;
}

static int decode_ts_residual(scp_syntax *syn, scp_decoder *dec, scp_block *blk) {
  ts_residual *res = calloc(1, sizeof(ts_residual));
  scp_context *ctx = syn->ctx;
  int rice = scp_ll_rice(syn->rice, blk->qp);
  int any_group = 0;
  int rem0;
  int g;
  int result = -1;

  if (!res) abort();
  ts_start(res, blk);
  rem0 = res->rem;

  for (g = 0; g < res->groups; g++) {
    int index[16];
    int pass1[16];
    int bypass[16];
    int flags[16];
    int ended[16];
    uint32_t magnitude[16];
    int negative[16];
    int pass1_count = 0;
    int bypass_count = 0;
    int flag = 1;
    int stopped = 0;
    int n;
    int i;

    for (n = 0; n < 16; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      index[n] = p.y * res->ws + p.x;
    }

    /* Parse the group flag */
    if (g < res->groups - 1 || any_group) {
      flag = scp_dec_ctx(dec, &ctx[CTX_TS_CGF + ts_group_offset(res, blk, g)]);
    }
    if (dec->error) goto done;
    res->coded_group[g] = (uint8_t)flag;
    any_group |= flag;
    if (!flag) continue;

    /* Parse sig, sign, gt1 and par */
    for (n = 0; n < 16; n++) {
      int x = index[n] & (res->ws - 1);
      int y = index[n] >> blk->lws;
      int u;

      magnitude[n] = 0;
      negative[n] = 0;
      if (res->in_bypass || res->rem < 4) {
        res->in_bypass = 1;
        bypass[bypass_count++] = n;
        continue;
      }
      u = ts_nonzero_neighbours(res, x, y);
      magnitude[n] = (uint32_t)scp_dec_ctx(dec, &ctx[CTX_TS_SIG + 3 * res->chroma + u]);
      res->rem--;
      if (magnitude[n]) {
        negative[n] = scp_dec_ctx(dec, &ctx[CTX_TS_SIGN + 3 * res->chroma + ts_sign_offset(res, x, y)]);
        magnitude[n] += (uint32_t)scp_dec_ctx(dec, &ctx[CTX_TS_GT1 + 3 * res->chroma + u]);
        res->rem -= 2;
        if (magnitude[n] > 1) {
          magnitude[n] += (uint32_t)scp_dec_ctx(dec, &ctx[CTX_TS_PAR + res->chroma]);
          res->rem--;
        }
      }
      if (dec->error) goto done;
      res->level[index[n]] = magnitude[n] ? (negative[n] ? -1 : 1) : 0;
      pass1[pass1_count++] = n;
    }

    /* Parse gt3 to gt9 while the budget lasts */
    for (i = 0; i < pass1_count; i++) {
      int bin = 1;
      flags[i] = 0;
      ended[i] = 0;
      if (magnitude[pass1[i]] < 2) continue;
      if (stopped || res->rem < 4) {
        stopped = 1;
        continue;
      }
      while (bin && flags[i] < 4) {
        bin = scp_dec_ctx(dec, &ctx[ts_gtx_base[flags[i]] + res->chroma]);
        res->rem--;
        flags[i]++;
      }
      ended[i] = !bin;
      magnitude[pass1[i]] += 2 * (uint32_t)(flags[i] - ended[i]);
    }
    if (dec->error) goto done;

    /* Parse the remainders, each range checked at its last bin since its sign came in pass 1 */
    for (i = 0; i < pass1_count; i++) {
      uint64_t value;
      uint64_t level;
      n = pass1[i];
      if (magnitude[n] < 2 || ended[i]) continue;
      if (decode_rice(dec, rice, &value)) goto done;
      level = magnitude[n] + 2 * value;
      if (level > SCP_LEVEL_MIN_NEG || (level == SCP_LEVEL_MIN_NEG && !negative[n])) goto done;
      magnitude[n] = (uint32_t)level;
    }

    /* Parse the levels past the budget, +32768 taken at its sign bin */
    for (i = 0; i < bypass_count; i++) {
      uint64_t value;
      n = bypass[i];
      if (decode_rice(dec, rice, &value)) goto done;
      if (value > SCP_LEVEL_MIN_NEG) goto done;
      magnitude[n] = (uint32_t)value;
      if (value) negative[n] = scp_dec_bypass(dec);
      if (dec->error) goto done;
      if (value == SCP_LEVEL_MIN_NEG && !negative[n]) goto done;
      res->level[index[n]] = negative[n] ? -(int32_t)magnitude[n] : (int32_t)magnitude[n];
    }

    /* Store the levels */
    for (n = 0; n < 16; n++) {
      blk->level[index[n]] = negative[n] ? -(int32_t)magnitude[n] : (int32_t)magnitude[n];
    }
  }

  blk->ctx_bins = rem0 - res->rem;
  blk->last_scan = scp_last_scan(blk);
  result = 0;

done:
  free(res);
  return result;
}

int scp_decode_block(scp_syntax *syn, scp_decoder *dec, scp_block *blk, uint64_t remaining) {
  int lw2;
  int lh2;
  int comp;
  int row_start;
  int chroma;

  if (scp_dec_term(dec)) return dec->error ? -1 : 1;
  if (dec->error) return -1;

  /* Parse the block header, each field checked at its last bin */
  row_start = scp_dec_ctx(dec, &syn->ctx[CTX_ROW_START]);
  lw2 = (int)scp_dec_bypass_bits(dec, 3);
  if (dec->error || lw2 > 4 || (syn->rice && lw2 == 4)) return -1;
  lh2 = (int)scp_dec_bypass_bits(dec, 3);
  if (dec->error || lh2 > 4 || (syn->rice && lh2 == 4)) return -1;

  /* Check the size at the last bin of lh - 2, ahead of the component */
  memset(blk, 0, sizeof(*blk));
  scp_block_shape(blk, lw2 + 2, lh2 + 2);
  blk->row_start = row_start;
  blk->last_scan = -1;
  if (8 + 2 * (uint64_t)blk->stored > remaining) return -1;

  comp = (int)scp_dec_bypass_bits(dec, 2);
  if (dec->error || comp == 3 || (syn->chroma == 0 && comp != 0)) return -1;
  blk->comp = comp;

  /* Parse the QP change */
  blk->qp = syn->prev_qp;
  if (scp_dec_ctx(dec, &syn->ctx[CTX_QP_DELTA])) {
    int negative = scp_dec_bypass(dec);
    uint64_t magnitude;
    if (decode_eg(dec, 0, QP_ONES_MAX, &magnitude)) return -1;
    magnitude += 1;
    if (magnitude > 63) return -1;
    blk->qp = negative ? syn->prev_qp - (int)magnitude : syn->prev_qp + (int)magnitude;
    if (blk->qp < 0 || blk->qp > 63) return -1;
  }
  if (dec->error) return -1;

  chroma = comp != 0;
  blk->cbf = scp_dec_ctx(dec, &syn->ctx[CTX_CBF + chroma]);
  if (dec->error) return -1;
  if (syn->rice) {
    blk->ts = blk->cbf;
    blk->mt = scp_ll_rice(syn->rice, blk->qp);
  } else if (blk->cbf && syn->ts_on && blk->lw <= SCP_TS_MAX_LOG2 && blk->lh <= SCP_TS_MAX_LOG2) {
    blk->ts = scp_dec_ctx(dec, &syn->ctx[CTX_TS_FLAG + chroma]);
    if (dec->error) return -1;
  }
  if (blk->cbf && blk->ts) {
    if (decode_ts_residual(syn, dec, blk)) return -1;
  } else if (blk->cbf && decode_residual(syn, dec, blk)) {
    return -1;
  }
  if (dec->error) return -1;
  syn->prev_qp = blk->qp;
  return 0;
}
