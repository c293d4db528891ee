/* Tile encoding by the reference model for the scp_bacd testbench */

#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"

static scp_syntax syntax;
static scp_encoder encoder;
static int encoder_open;
static int lossless_on;
static int lossless_k;

/* Start a tile from the testbench's context table */
void tb_model_tile_start(const int table[512], int ts_on, int quant, int chroma, int tile_qp,
                         int rice) {
  uint32_t words[SCP_TABLE_ENTRIES];
  int i;

  if (encoder_open) scp_bitbuf_free(&encoder.out);
  memset(&encoder, 0, sizeof(encoder));
  memset(&syntax, 0, sizeof(syntax));
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) words[i] = (uint32_t)table[i];
  scp_ctx_init(syntax.ctx, words);
  syntax.quant = quant;
  syntax.chroma = chroma;
  syntax.prev_qp = tile_qp;
  syntax.ts_on = ts_on;
  lossless_on = quant == 3;
  lossless_k = rice;
  scp_enc_start(&encoder);
  encoder_open = 1;
}

/* Lossless frames, coded here from the coding specification: no transform-skip flag, and
   Rice parameter max(1, k - (max(qp, 4) - 4) div 6) in pass 3 and the bypass pass */
static int lossless_rice(int qp) {
  int steps = ((qp > 4 ? qp : 4) - 4) / 6;
  return lossless_k - steps > 1 ? lossless_k - steps : 1;
}

static void put_exp_golomb(uint32_t value, int k) {
  while (value >= (1u << k)) {
    scp_enc_bypass(&encoder, 1);
    value -= 1u << k;
    k++;
  }
  scp_enc_bypass(&encoder, 0);
  scp_enc_bypass_bits(&encoder, value, k);
}

static void put_rice(uint32_t value, int m) {
  uint32_t i;
  if ((value >> m) < 6) {
    for (i = 0; i < (value >> m); i++) scp_enc_bypass(&encoder, 1);
    scp_enc_bypass(&encoder, 0);
    scp_enc_bypass_bits(&encoder, value & ((1u << m) - 1), m);
  } else {
    for (i = 0; i < 6; i++) scp_enc_bypass(&encoder, 1);
    put_exp_golomb(value - (6u << m), m + 1);
  }
}

static int sign_at(const scp_block *blk, int x, int y) {
  int32_t v;
  if (x < 0 || y < 0) return 0;
  v = blk->level[(y << blk->lws) + x];
  return v > 0 ? 1 : v < 0 ? -1 : 0;
}

static void put_ctx(int index, int bin) { scp_enc_ctx(&encoder, &syntax.ctx[index], bin); }

static void lossless_residual(const scp_block *blk, int mt) {
  static const int gtx[4] = {CTX_TS_GT3, CTX_TS_GT5, CTX_TS_GT7, CTX_TS_GT9};
  int chroma = blk->comp != 0;
  int groups = blk->stored >> 4;
  int rem = (7 * blk->stored) >> 2;
  int bypass_on = 0;
  int any = 0;
  int coded[64] = {0};
  int g;

  for (g = 0; g < groups; g++) {
    int at[16], pass1[16], bypass[16], flags[16], open[16];
    int count1 = 0, count_bypass = 0, flag = 0, spent = 0;
    scp_pos first = scp_scan_pos(blk->lws, blk->lhs, 16 * g);
    int left = scp_group_index(blk->lws, blk->lhs, (first.x >> 2) - 1, first.y >> 2);
    int above = scp_group_index(blk->lws, blk->lhs, first.x >> 2, (first.y >> 2) - 1);
    int n, i;

    for (n = 0; n < 16; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      at[n] = (p.y << blk->lws) + p.x;
      flag |= blk->level[at[n]] != 0;
    }

    /* Group flag, inferred for the last group after empty ones */
    if (g < groups - 1 || any) {
      put_ctx(CTX_TS_CGF + 3 * chroma + (left >= 0 ? coded[left] : 0) +
                  (above >= 0 ? coded[above] : 0),
              flag);
    }
    coded[g] = flag;
    any |= flag;
    if (!flag) continue;

    /* Pass 1 */
    for (n = 0; n < 16; n++) {
      int x = at[n] & ((1 << blk->lws) - 1);
      int y = at[n] >> blk->lws;
      int32_t q = blk->level[at[n]];
      int a = sign_at(blk, x - 1, y);
      int b = sign_at(blk, x, y - 1);
      int u = (a != 0) + (b != 0);
      int v = (a == -b) ? 0 : (a >= 0 && b >= 0) ? 1 : 2;
      if (bypass_on || rem < 4) {
        bypass_on = 1;
        bypass[count_bypass++] = n;
        continue;
      }
      put_ctx(CTX_TS_SIG + 3 * chroma + u, q != 0);
      rem--;
      if (q) {
        put_ctx(CTX_TS_SIGN + 3 * chroma + v, q < 0);
        put_ctx(CTX_TS_GT1 + 3 * chroma + u, abs(q) > 1);
        rem -= 2;
        if (abs(q) > 1) {
          put_ctx(CTX_TS_PAR + chroma, (abs(q) - 2) & 1);
          rem--;
          pass1[count1++] = n;
        }
      }
    }

    /* Pass 2 */
    for (i = 0; i < count1; i++) {
      int32_t q = abs(blk->level[at[pass1[i]]]);
      int bin = 1;
      flags[i] = 0;
      open[i] = 1;
      if (spent || rem < 4) {
        spent = 1;
        continue;
      }
      while (bin && flags[i] < 4) {
        bin = q > 3 + 2 * flags[i];
        put_ctx(gtx[flags[i]] + chroma, bin);
        rem--;
        flags[i]++;
      }
      open[i] = bin;
    }

    /* Pass 3 and the bypass pass */
    for (i = 0; i < count1; i++) {
      if (open[i]) put_rice((uint32_t)((abs(blk->level[at[pass1[i]]]) - 2 - 2 * flags[i]) >> 1), mt);
    }
    for (i = 0; i < count_bypass; i++) {
      int32_t q = blk->level[at[bypass[i]]];
      put_rice((uint32_t)abs(q), mt);
      if (q) scp_enc_bypass(&encoder, q < 0);
    }
  }
}

static void lossless_block(scp_block *blk) {
  int delta = blk->qp - syntax.prev_qp;
  int chroma = blk->comp != 0;
  scp_enc_term(&encoder, 0);
  put_ctx(CTX_ROW_START, blk->row_start);
  scp_enc_bypass_bits(&encoder, (uint32_t)(blk->lw - 2), 3);
  scp_enc_bypass_bits(&encoder, (uint32_t)(blk->lh - 2), 3);
  scp_enc_bypass_bits(&encoder, (uint32_t)blk->comp, 2);
  put_ctx(CTX_QP_DELTA, delta != 0);
  if (delta) {
    scp_enc_bypass(&encoder, delta < 0);
    put_exp_golomb((uint32_t)(abs(delta) - 1), 0);
  }
  syntax.prev_qp = blk->qp;
  put_ctx(CTX_CBF + chroma, blk->cbf);
  if (blk->cbf) lossless_residual(blk, lossless_rice(blk->qp));
}

/* Code one block, its levels in raster order of the stored region */
void tb_model_block(int lw, int lh, int comp, int row_start, int qp, int cbf, int ts,
                    const int levels[1024]) {
  scp_block *blk = calloc(1, sizeof(scp_block));
  int i;

  if (!blk) abort();
  scp_block_shape(blk, lw, lh);
  blk->comp = comp;
  blk->row_start = row_start;
  blk->qp = qp;
  blk->ts = ts;
  for (i = 0; i < blk->stored; i++) blk->level[i] = levels[i];
  blk->last_scan = scp_last_scan(blk);
  blk->cbf = cbf && blk->last_scan >= 0;
  if (lossless_on) lossless_block(blk);
  else scp_encode_block(&syntax, &encoder, blk);
  free(blk);
}

/* End the tile or start its tail escape: a terminate bin of 1 and the flush */
int tb_model_tile_end(void) {
  scp_enc_term(&encoder, 1);
  scp_enc_flush(&encoder);
  return (int)encoder.out.bytes;
}

int tb_model_byte(int index) {
  if (index < 0 || (size_t)index >= encoder.out.bytes) return -1;
  return encoder.out.data[index];
}
