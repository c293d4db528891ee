/* Unit-level model calls */

#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

static scp_encoder coder;

/* Encoder lane session for unit tests of the quantizer */
typedef struct {
  scp_syntax syn;
  scp_encoder enc;
  scp_context shadow[SCP_LAG_MAX][SCP_TABLE_ENTRIES];
  /* Stored counts of the last SCP_LAG_MAX blocks, oldest first, for the retirement lag */
  scp_block *recent;
  int lag;
  int block;
} lane_session;

static lane_session *lane;

/* Arithmetic encoder */

void scp_model_coder_reset(void) {
  scp_bitbuf_free(&coder.out);
  memset(&coder, 0, sizeof(coder));
  scp_enc_start(&coder);
}

void scp_model_coder_ctx(int prob, int bin) {
  scp_enc_prob(&coder, (unsigned)prob & 0x7FFF, bin & 1);
}

void scp_model_coder_bypass(int bin) {
  scp_enc_bypass(&coder, bin & 1);
}

void scp_model_coder_term(int bin) {
  scp_enc_term(&coder, bin & 1);
}

void scp_model_coder_flush(void) {
  scp_enc_flush(&coder);
}

long long scp_model_coder_bitpos(void) {
  return (long long)coder.bitpos;
}

int scp_model_coder_range(void) {
  return (int)coder.range;
}

int scp_model_coder_bytes(void) {
  return (int)coder.out.bytes;
}

int scp_model_coder_byte(int index) {
  if (index < 0 || (size_t)index >= coder.out.bytes) return -1;
  return coder.out.data[index];
}

/* Quantizer and dequantizer of one block */

static void unit_block(const int cfg[8], const int weights[64], scp_qparams *qparams,
                       scp_block *blk) {
  int i;
  memset(qparams, 0, sizeof(*qparams));
  qparams->bit_depth = cfg[SCP_U_BIT_DEPTH];
  qparams->quant = cfg[SCP_U_QUANT];
  qparams->scaling = cfg[SCP_U_SCALING];
  for (i = 0; i < 3 * 64; i++) qparams->weight[i / 64][i % 64] = (uint8_t)weights[i % 64];
  scp_block_shape(blk, cfg[SCP_U_LW], cfg[SCP_U_LH]);
  blk->qp = cfg[SCP_U_QP];
  blk->comp = cfg[SCP_U_COMP];
}

static int unit_cfg_valid(const int cfg[8], const int weights[64]) {
  int i;
  if (cfg[SCP_U_LW] < 2 || cfg[SCP_U_LW] > 6 || cfg[SCP_U_LH] < 2 || cfg[SCP_U_LH] > 6) return 0;
  if (cfg[SCP_U_QP] < 0 || cfg[SCP_U_QP] > 63) return 0;
  if (cfg[SCP_U_BIT_DEPTH] < 8 || cfg[SCP_U_BIT_DEPTH] > 16) return 0;
  if (cfg[SCP_U_QUANT] < 0 || cfg[SCP_U_QUANT] > 2) return 0;
  if (cfg[SCP_U_COMP] < 0 || cfg[SCP_U_COMP] > 2) return 0;
  for (i = 0; cfg[SCP_U_SCALING] && i < 64; i++) {
    if (weights[i] < 1 || weights[i] > 255) return 0;
  }
  return 1;
}

int scp_model_quantize(const int cfg[8], const int weights[64], const int coefs[1024],
                       int levels[1024], int residuals[1024]) {
  scp_qparams qparams;
  scp_block *blk;
  int last;
  int i;

  if (!unit_cfg_valid(cfg, weights)) return -2;
  blk = calloc(1, sizeof(scp_block));
  if (!blk) abort();
  unit_block(cfg, weights, &qparams, blk);
  for (i = 0; i < blk->stored; i++) blk->coef[i] = (int16_t)coefs[i];

  /* Quantize twice, since the residuals come from the levels before sign hiding */
  scp_quantize_residuals(&qparams, blk, residuals);
  if (qparams.quant == QUANT_TCQ) {
    scp_context initial[SCP_TABLE_ENTRIES];
    scp_tables_ensure();
    scp_ctx_init(initial, scp_tables[0]);
    scp_trellis_block(&qparams, blk, initial, 0, NULL);
  } else {
    scp_quantize(&qparams, blk);
  }

  for (i = 0; i < blk->stored; i++) levels[i] = blk->level[i];
  last = blk->last_scan;
  free(blk);
  return last;
}

int scp_model_wbound(int lw, int lh, const int levels[1024]) {
  scp_block *blk;
  int bound;
  int i;

  if (lw < 2 || lw > 6 || lh < 2 || lh > 6) return -1;
  blk = calloc(1, sizeof(scp_block));
  if (!blk) abort();
  scp_block_shape(blk, lw, lh);
  for (i = 0; i < blk->stored; i++) blk->level[i] = levels[i];
  blk->last_scan = scp_last_scan(blk);
  blk->cbf = blk->last_scan >= 0;
  bound = (int)scp_wbound(blk);
  free(blk);
  return bound;
}

int scp_model_dequantize(const int cfg[8], const int weights[64], const int levels[1024],
                         int coefs[1024]) {
  scp_qparams qparams;
  scp_block *blk;
  int stored;
  int i;

  if (!unit_cfg_valid(cfg, weights)) return -1;
  blk = calloc(1, sizeof(scp_block));
  if (!blk) abort();
  unit_block(cfg, weights, &qparams, blk);
  for (i = 0; i < blk->stored; i++) blk->level[i] = levels[i];
  blk->last_scan = scp_last_scan(blk);
  scp_dequantize(&qparams, blk);
  for (i = 0; i < blk->stored; i++) coefs[i] = blk->out[i];
  stored = blk->stored;
  free(blk);
  return stored;
}

/* Transform-skip blocks */

static int unit_ts_valid(const int cfg[8]) {
  if (cfg[SCP_U_LW] < 2 || cfg[SCP_U_LW] > SCP_TS_MAX_LOG2) return 0;
  if (cfg[SCP_U_LH] < 2 || cfg[SCP_U_LH] > SCP_TS_MAX_LOG2) return 0;
  if (cfg[SCP_U_QP] < 0 || cfg[SCP_U_QP] > 63) return 0;
  return cfg[SCP_U_COMP] >= 0 && cfg[SCP_U_COMP] <= 2;
}

static scp_block *unit_ts_block(const int cfg[8], scp_qparams *qparams) {
  scp_block *blk = calloc(1, sizeof(scp_block));
  if (!blk) abort();
  memset(qparams, 0, sizeof(*qparams));
  qparams->bit_depth = 10;
  scp_block_shape(blk, cfg[SCP_U_LW], cfg[SCP_U_LH]);
  blk->qp = cfg[SCP_U_QP];
  blk->comp = cfg[SCP_U_COMP];
  blk->ts = 1;
  return blk;
}

int scp_model_ts_quantize(const int cfg[8], const int samples[1024], int levels[1024]) {
  scp_qparams qparams;
  scp_block *blk;
  int stored;
  int i;

  if (!unit_ts_valid(cfg)) return -2;
  blk = unit_ts_block(cfg, &qparams);
  for (i = 0; i < blk->stored; i++) blk->coef[i] = (int16_t)samples[i];
  scp_quantize(&qparams, blk);
  for (i = 0; i < blk->stored; i++) levels[i] = blk->level[i];
  stored = blk->stored;
  free(blk);
  return stored;
}

int scp_model_ts_wbound(int lw, int lh, const int levels[1024]) {
  scp_block *blk;
  int bound;
  int i;

  if (lw < 2 || lw > SCP_TS_MAX_LOG2 || lh < 2 || lh > SCP_TS_MAX_LOG2) return -1;
  blk = calloc(1, sizeof(scp_block));
  if (!blk) abort();
  scp_block_shape(blk, lw, lh);
  blk->ts = 1;
  for (i = 0; i < blk->stored; i++) blk->level[i] = levels[i];
  blk->last_scan = scp_last_scan(blk);
  blk->cbf = blk->last_scan >= 0;
  bound = (int)scp_wbound(blk);
  free(blk);
  return bound;
}

int scp_model_ts_dequantize(const int cfg[8], const int levels[1024], int samples[1024]) {
  scp_qparams qparams;
  scp_block *blk;
  int stored;
  int i;

  if (!unit_ts_valid(cfg)) return -1;
  blk = unit_ts_block(cfg, &qparams);
  for (i = 0; i < blk->stored; i++) blk->level[i] = levels[i];
  blk->last_scan = scp_last_scan(blk);
  scp_dequantize(&qparams, blk);
  for (i = 0; i < blk->stored; i++) samples[i] = blk->out[i];
  stored = blk->stored;
  free(blk);
  return stored;
}

int scp_model_trellis(const int cfg[8], const int weights[64], const int coefs[1024],
                      const int shadow[208], int levels[1024]) {
  scp_qparams qparams;
  scp_block *blk;
  uint8_t pq[SCP_TABLE_ENTRIES];
  int last;
  int i;

  if (!unit_cfg_valid(cfg, weights)) return -2;
  blk = calloc(1, sizeof(scp_block));
  if (!blk) abort();
  unit_block(cfg, weights, &qparams, blk);
  qparams.quant = QUANT_TCQ;
  for (i = 0; i < blk->stored; i++) blk->coef[i] = (int16_t)coefs[i];

  /* Contexts without a shadow entry are never read by the trellis */
  memset(pq, 0, sizeof(pq));
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    int entry = scp_shadow_entry(i);
    if (entry >= 0) pq[i] = (uint8_t)(shadow[entry] & 63);
  }
  scp_trellis_block_pq(&qparams, blk, pq, NULL);

  for (i = 0; i < blk->stored; i++) levels[i] = blk->level[i];
  last = blk->last_scan;
  free(blk);
  return last;
}

void scp_model_initial_shadow(int bank, int shadow[208]) {
  scp_context initial[SCP_TABLE_ENTRIES];
  uint8_t pq[SCP_TABLE_ENTRIES];
  int i;

  scp_tables_ensure();
  scp_ctx_init(initial, scp_tables[bank & 1]);
  scp_shadow_pq(initial, pq);
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    if (scp_shadow_entry(i) >= 0) shadow[scp_shadow_entry(i)] = pq[i];
  }
}

void scp_model_lane_start(int bank, int chroma, int init_qp) {
  int k;

  scp_tables_ensure();
  if (!lane) lane = calloc(1, sizeof(lane_session));
  if (!lane) abort();
  scp_bitbuf_free(&lane->enc.out);
  free(lane->recent);
  memset(lane, 0, sizeof(*lane));
  lane->recent = calloc(SCP_LAG_MAX, sizeof(scp_block));
  if (!lane->recent) abort();
  lane->lag = SCP_LAG_MIN;
  scp_ctx_init(lane->syn.ctx, scp_tables[bank & 1]);
  lane->syn.chroma = chroma & 3;
  lane->syn.prev_qp = init_qp;
  for (k = 0; k < SCP_LAG_MAX; k++) memcpy(lane->shadow[k], lane->syn.ctx, sizeof(lane->syn.ctx));
  scp_enc_start(&lane->enc);
}

/* Lane block of either kind */
static int lane_block(const int cfg[8], const int weights[64], const int coefs[1024], int ts,
                      int levels[1024], int shadow[208]) {
  scp_qparams qparams;
  scp_block *blk;
  uint8_t pq[SCP_TABLE_ENTRIES];
  int last;
  int back;
  int i;

  if (!lane || !unit_cfg_valid(cfg, weights) || cfg[SCP_U_ROW_START] < 0 || cfg[SCP_U_ROW_START] > 1) {
    return -2;
  }
  blk = calloc(1, sizeof(scp_block));
  if (!blk) abort();
  unit_block(cfg, weights, &qparams, blk);
  blk->row_start = cfg[SCP_U_ROW_START];
  for (i = 0; i < blk->stored; i++) blk->coef[i] = (int16_t)coefs[i];

  /* Keep the last SCP_LAG_MAX stored counts, block k last, which is all the lag reads */
  if (lane->block >= SCP_LAG_MAX) {
    for (i = 1; i < SCP_LAG_MAX; i++) lane->recent[i - 1].stored = lane->recent[i].stored;
    lane->recent[SCP_LAG_MAX - 1].stored = blk->stored;
    lane->lag = scp_retire_lag(lane->recent, SCP_LAG_MAX - 1, lane->lag);
  } else {
    lane->recent[lane->block].stored = blk->stored;
    lane->lag = scp_retire_lag(lane->recent, lane->block, lane->lag);
  }
  back = (lane->block - lane->lag) & (SCP_LAG_MAX - 1);

  /* Quantize with the contexts after block k - d(k), then code the block */
  scp_shadow_pq(lane->shadow[back], pq);
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    if (scp_shadow_entry(i) >= 0) shadow[scp_shadow_entry(i)] = pq[i];
  }
  blk->ts = ts;
  if (qparams.quant == QUANT_TCQ && !ts) {
    scp_trellis_block(&qparams, blk, lane->shadow[back], 0, NULL);
  } else {
    scp_quantize(&qparams, blk);
  }
  if (!blk->cbf) blk->ts = 0;
  lane->syn.quant = qparams.quant;
  scp_encode_block(&lane->syn, &lane->enc, blk);
  memcpy(lane->shadow[lane->block & (SCP_LAG_MAX - 1)], lane->syn.ctx, sizeof(lane->syn.ctx));
  lane->block++;

  /* Keep the coder's output from growing over a long session */
  if (lane->enc.out.bytes > (1u << 20)) lane->enc.out.bytes = 0;

  for (i = 0; i < blk->stored; i++) levels[i] = blk->level[i];
  last = blk->last_scan;
  free(blk);
  return last;
}

int scp_model_lane_block(const int cfg[8], const int weights[64], const int coefs[1024],
                         int levels[1024], int shadow[208]) {
  return lane_block(cfg, weights, coefs, 0, levels, shadow);
}

void scp_model_lane_set_ts(int on) {
  if (lane) lane->syn.ts_on = on != 0;
}

int scp_model_lane_ts_block(const int cfg[8], const int samples[1024], int levels[1024],
                            int shadow[208]) {
  static const int flat[64] = {0};
  int settings[8];

  if (!lane || !lane->syn.ts_on || !unit_ts_valid(cfg)) return -2;
  memcpy(settings, cfg, sizeof(settings));
  settings[SCP_U_SCALING] = 0;
  settings[SCP_U_BIT_DEPTH] = 10;
  return lane_block(settings, flat, samples, 1, levels, shadow);
}
