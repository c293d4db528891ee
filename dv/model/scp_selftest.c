/* Reference model self-test */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

static long failures;
static long checks;

#define EXPECT(cond, ...)          \
  do {                             \
    checks++;                      \
    if (!(cond)) {                 \
      failures++;                  \
      if (failures <= 20) {        \
        printf("  FAIL: ");        \
        printf(__VA_ARGS__);       \
        printf("\n");              \
      }                            \
    }                              \
  } while (0)

static scp_rng test_rng;

static uint32_t draw(uint32_t limit) {
  return scp_rng_next(&test_rng) % limit;
}

/* Hand-worked quantizer and dequantizer values */
static void test_fixed_values(void) {
  scp_qparams qp;
  scp_block *blk = calloc(1, sizeof(scp_block));
  int i;

  printf("fixed quantizer and dequantizer values\n");
  memset(&qp, 0, sizeof(qp));

  /* 16-bit depth, QP 0, weight 1 clamps to the level range */
  qp.bit_depth = 16;
  qp.quant = QUANT_UNIFORM;
  qp.scaling = 1;
  memset(qp.weight, 1, sizeof(qp.weight));
  scp_block_shape(blk, 2, 2);
  blk->qp = 0;
  blk->coef[0] = 32767;
  blk->coef[1] = -32768;
  scp_quantize(&qp, blk);
  EXPECT(blk->level[0] == 32767 && blk->level[1] == -32768, "clamp gives %d %d", blk->level[0],
         blk->level[1]);

  /* Step of 64 at bit depth 10, QP 22, 4x4, flat weights */
  qp.bit_depth = 10;
  qp.scaling = 0;
  memset(blk->coef, 0, sizeof(blk->coef));
  blk->qp = 22;
  blk->coef[0] = 64;
  blk->coef[1] = 43;
  blk->coef[2] = 42;
  blk->coef[3] = -150;
  scp_quantize(&qp, blk);
  EXPECT(blk->level[0] == 1 && blk->level[1] == 1 && blk->level[2] == 0 && blk->level[3] == -2,
         "step 64 gives %d %d %d %d", blk->level[0], blk->level[1], blk->level[2], blk->level[3]);

  /* Equation (4) at bit depth 10, QP 4, level 1 and -3 */
  blk->qp = 4;
  for (i = 0; i < 16; i++) blk->level[i] = 0;
  blk->level[0] = 1;
  blk->level[1] = -3;
  blk->last_scan = 2;
  scp_dequantize(&qp, blk);
  EXPECT(blk->out[0] == 8 && blk->out[1] == -24, "dequantized %d %d", blk->out[0], blk->out[1]);

  /* Clip at bit depth 16, QP 63, weight 255 */
  qp.bit_depth = 16;
  qp.scaling = 1;
  memset(qp.weight, 255, sizeof(qp.weight));
  blk->qp = 63;
  blk->level[0] = 20;
  blk->level[1] = -20;
  scp_dequantize(&qp, blk);
  EXPECT(blk->out[0] == 32767 && blk->out[1] == -32768, "clip gives %d %d", blk->out[0], blk->out[1]);

  /* TCQ reconstruction uses q* = 2q - (s >> 1) sgn(q) */
  qp.bit_depth = 10;
  qp.scaling = 0;
  qp.quant = QUANT_TCQ;
  memset(blk->level, 0, sizeof(blk->level));
  blk->qp = 3;
  blk->level[0] = 2;
  blk->level[4] = 1;
  blk->last_scan = 1;
  scp_dequantize(&qp, blk);
  /* Scan 1 (x 0, y 1) has state 0 and q* 2; scan 0 follows an odd level in state 2, q* 3 */
  EXPECT(blk->out[4] == 8 && blk->out[0] == 12, "tcq gives %d %d", blk->out[4], blk->out[0]);

  free(blk);
}

/* Context indices and bytes worked out by hand */
static int trace_block(int lw, int lh, int comp, int quant, const int *raster, int count,
                       int *trace) {
  scp_block *blk = calloc(1, sizeof(scp_block));
  scp_syntax *syn = calloc(1, sizeof(scp_syntax));
  scp_encoder enc;
  int i;

  scp_ctx_init(syn->ctx, scp_tables[0]);
  syn->chroma = 2;
  syn->quant = quant;
  scp_block_shape(blk, lw, lh);
  blk->comp = comp;
  for (i = 0; i < count; i += 2) blk->level[raster[i]] = raster[i + 1];
  blk->last_scan = scp_last_scan(blk);
  blk->cbf = 1;
  memset(&enc, 0, sizeof(enc));
  enc.trace = trace;
  enc.trace_capacity = 256;
  enc.trace_base = syn->ctx;
  scp_enc_start(&enc);
  scp_encode_block(syn, &enc, blk);
  scp_bitbuf_free(&enc.out);
  free(blk);
  free(syn);
  return enc.trace_count;
}

static void expect_trace(const char *name, const int *got, int got_count, const int *want,
                         int want_count) {
  int same = got_count == want_count;
  int i;
  for (i = 0; same && i < want_count; i++) same = got[i] == want[i];
  EXPECT(same, "%s context sequence differs", name);
  if (!same) {
    printf("    got ");
    for (i = 0; i < got_count; i++) printf(" %d", got[i]);
    printf("\n");
  }
}

static void test_hand_worked(void) {
  static const int small[4] = {0, 1, 1, 2};
  static const int small_luma[12] = {308, 309, 306, 256, 257, 279, 128, 160, 192, 8, 9, 145};
  static const int small_chroma[12] = {308, 309, 307, 276, 277, 299, 149, 181, 213, 40, 41, 156};
  static const int groups[4] = {4 * 8 + 4, 1, 4 * 8 + 0, 1};
  static const int groups_luma[48] = {308, 309, 306, 259, 259, 260, 260, 261, 282, 282, 283, 283,
                                      284, 128, 303, 303, 0,   0,   0,   0,   0,   0,   1,   0,
                                      0,   0,   1,   0,   0,   0,   0,   134, 1,   0,   0,   4,
                                      4,   4,   4,   4,   4,   5,   4,   4,   5,   8,   8,   8};
  static const int tcq[4] = {0, 1, 1, 1};
  static const int tcq_luma[10] = {308, 309, 306, 256, 257, 279, 128, 20, 9, 144};
  int trace[256];
  int count;
  scp_encoder enc;
  scp_decoder dec;

  printf("context selection and bytes worked by hand\n");
  count = trace_block(2, 2, 0, QUANT_UNIFORM, small, 4, trace);
  expect_trace("4x4 luma", trace, count, small_luma, 12);
  count = trace_block(2, 2, 1, QUANT_UNIFORM, small, 4, trace);
  expect_trace("4x4 chroma", trace, count, small_chroma, 12);
  count = trace_block(3, 3, 0, QUANT_UNIFORM, groups, 4, trace);
  expect_trace("8x8 luma groups", trace, count, groups_luma, 48);
  count = trace_block(2, 2, 0, QUANT_TCQ, tcq, 4, trace);
  expect_trace("4x4 TCQ states", trace, count, tcq_luma, 10);

  /* An empty tile is the end bin and its flush */
  memset(&enc, 0, sizeof(enc));
  scp_enc_start(&enc);
  scp_enc_term(&enc, 1);
  scp_enc_flush(&enc);
  EXPECT(enc.out.bytes == 2 && enc.out.data[0] == 0xFE && enc.out.data[1] == 0x80,
         "empty tile gives %zu bytes", enc.out.bytes);
  scp_dec_start(&dec, enc.out.data, enc.out.bytes);
  EXPECT(scp_dec_term(&dec) == 1 && dec.bit == 9, "empty tile decode");
  scp_bitbuf_free(&enc.out);
}

static void random_weights(scp_qparams *qp);
static void random_coefs(scp_block *blk);

/* Trellis cases worked by hand, every context at pq 32 (cost0 and cost1 both 24) */
static void trellis_block(scp_block *blk, int lw, int lh, int qp_value, int depth, int weight,
                          const int *scan_coef, int count, scp_trellis_stats *stats) {
  scp_qparams qp;
  uint8_t pq[SCP_TABLE_ENTRIES];
  int i;

  memset(&qp, 0, sizeof(qp));
  qp.bit_depth = depth;
  qp.quant = QUANT_TCQ;
  qp.scaling = weight != 16;
  memset(qp.weight, weight, sizeof(qp.weight));
  memset(pq, 32, sizeof(pq));
  memset(blk, 0, sizeof(*blk));
  scp_block_shape(blk, lw, lh);
  blk->qp = qp_value;
  for (i = 0; i < count; i += 2) {
    scp_pos p = scp_scan_pos(blk->lws, blk->lhs, scan_coef[i]);
    blk->coef[(p.y << blk->lws) + p.x] = (int16_t)scan_coef[i + 1];
  }
  scp_trellis_block_pq(&qp, blk, pq, stats);
}

static int32_t level_at(const scp_block *blk, int scan) {
  scp_pos p = scp_scan_pos(blk->lws, blk->lhs, scan);
  return blk->level[(p.y << blk->lws) + p.x];
}

/* Code one block with the syntax and parse it back */
static int block_round_trip(scp_block *blk) {
  scp_syntax *syn = calloc(2, sizeof(scp_syntax));
  scp_block *got = calloc(1, sizeof(scp_block));
  scp_encoder enc;
  scp_decoder dec;
  int same;
  int i;

  scp_ctx_init(syn[0].ctx, scp_tables[0]);
  scp_ctx_init(syn[1].ctx, scp_tables[0]);
  syn[0].quant = syn[1].quant = QUANT_TCQ;
  syn[0].chroma = syn[1].chroma = 2;
  syn[0].prev_qp = syn[1].prev_qp = blk->qp;
  memset(&enc, 0, sizeof(enc));
  scp_enc_start(&enc);
  scp_encode_block(&syn[0], &enc, blk);
  scp_enc_term(&enc, 1);
  scp_enc_flush(&enc);
  scp_dec_start(&dec, enc.out.data, enc.out.bytes);
  same = scp_decode_block(&syn[1], &dec, got, 1u << 20) == 0;
  for (i = 0; same && i < blk->stored; i++) same = got->level[i] == blk->level[i];
  scp_bitbuf_free(&enc.out);
  free(got);
  free(syn);
  return same;
}

static void test_trellis(void) {
  scp_block *blk = calloc(1, sizeof(scp_block));
  scp_trellis_stats stats;
  int coefs[64];
  int s;
  int i;

  printf("trellis cases worked by hand\n");

  /*
   * Bit depth 10, QP 3, 4x4, flat weights: the q* step is 4, z = |c| >> 2
   * and Lambda is 256, so a cost is R / 4. A lone 40 is level 5 in Q0 with no
   * error, and the uncoded start must place the last position on it.
   */
  for (s = 0; s < 16; s++) {
    int c = (s & 1) ? -40 : 40;
    int others = 0;
    coefs[0] = s;
    coefs[1] = c;
    trellis_block(blk, 2, 2, 3, 10, 16, coefs, 2, &stats);
    for (i = 0; i < 16; i++) others += i != s && level_at(blk, i) != 0;
    EXPECT(blk->last_scan == s && level_at(blk, s) == (c < 0 ? -5 : 5) && !others,
           "lone %d at scan %d gives last %d, level %d", c, s, blk->last_scan, level_at(blk, s));
  }
  EXPECT(stats.lambda_int == 256, "Lambda %lld at QP 3", (long long)stats.lambda_int);

  /*
   * Exact tie at the block end. At QP 5 the q* step is 5 and Lambda 400. A
   * lone 7 at scan 0: level 1 leaves error 3 (9), rate 56 (cost 21) and
   * last-position rate 72 (cost 28), so 58. The zero block costs 49 plus
   * cost0 of CBF (9), also 58. The coded state comes first and wins. A 6 and
   * an 8 fall either side.
   */
  coefs[0] = 0;
  coefs[1] = 7;
  trellis_block(blk, 2, 2, 5, 10, 16, coefs, 2, &stats);
  EXPECT(blk->cbf && level_at(blk, 0) == 1 && stats.metric == 58.0 && stats.lambda_int == 400,
         "tie gives cbf %d, level %d, metric %.0f", blk->cbf, level_at(blk, 0), stats.metric);
  coefs[1] = 6;
  trellis_block(blk, 2, 2, 5, 10, 16, coefs, 2, &stats);
  EXPECT(!blk->cbf && stats.metric == 45.0, "6 gives cbf %d, metric %.0f", blk->cbf, stats.metric);
  coefs[1] = 8;
  trellis_block(blk, 2, 2, 5, 10, 16, coefs, 2, &stats);
  EXPECT(blk->cbf && level_at(blk, 0) == 1 && stats.metric == 53.0,
         "8 gives cbf %d, level %d, metric %.0f", blk->cbf, level_at(blk, 0), stats.metric);

  /*
   * Zeroed group. At 8x8 the q* step is 2 and Lambda 64, so a cost is R / 16.
   * Coding a 4 alone in group 2 costs at least 21 (CGF 1, fifteen zero sigs
   * 15, level 1 exact at 5), while the group-zero branch costs 16 plus cost0
   * of CGF (1). Groups 3 and 0 hold a 40 at n = 0, level 10 at the last.
   */
  coefs[0] = 48;
  coefs[1] = 40;
  coefs[2] = 32;
  coefs[3] = 4;
  coefs[4] = 0;
  coefs[5] = 40;
  trellis_block(blk, 3, 3, 3, 10, 16, coefs, 6, &stats);
  {
    int group2 = 0;
    for (i = 32; i < 48; i++) group2 += level_at(blk, i) != 0;
    EXPECT(blk->last_scan == 48 && level_at(blk, 48) == 10 && !group2 && level_at(blk, 0) != 0 &&
               (stats.zero_groups & 4),
           "zeroed group: last %d, level %d, %d in group 2, scan 0 %d, zero groups %llx",
           blk->last_scan, level_at(blk, 48), group2, level_at(blk, 0),
           (unsigned long long)stats.zero_groups);
    EXPECT(block_round_trip(blk), "zeroed group round trip");
  }

  /*
   * 16-bit clamp. Bit depth 16, QP 0, weight 1: z is far past the range, so
   * every candidate is lim - 1 or lim, and Lambda is 0.
   */
  for (i = 0; i < 16; i++) {
    coefs[2 * i] = i;
    coefs[2 * i + 1] = i >= 8 ? 32767 : -32768;
  }
  trellis_block(blk, 2, 2, 0, 16, 1, coefs, 32, &stats);
  {
    int bad = 0;
    for (i = 0; i < 16; i++) {
      int32_t level = level_at(blk, i);
      if (i >= 8 ? (level != 32766 && level != 32767) : (level != -32767 && level != -32768)) bad++;
    }
    EXPECT(!bad && blk->last_scan == 15 && stats.lambda_int == 0,
           "clamp: %d levels off the limit, last %d, Lambda %lld", bad, blk->last_scan,
           (long long)stats.lambda_int);
    EXPECT(block_round_trip(blk), "clamp round trip");
  }

  /*
   * Budget out in the middle of the group. Sixteen 40s need levels of 4 or
   * more, so the last position takes 3 bins and the next six take 4 each,
   * leaving 1 of 28 at scan 8.
   */
  for (i = 0; i < 16; i++) {
    coefs[2 * i] = i;
    coefs[2 * i + 1] = 40;
  }
  trellis_block(blk, 2, 2, 3, 10, 16, coefs, 32, &stats);
  EXPECT(stats.pass3_scan == 8 && blk->last_scan == 15, "budget: trellis pass 3 at %d, last %d",
         stats.pass3_scan, blk->last_scan);
  EXPECT(block_round_trip(blk), "budget round trip");
  EXPECT(blk->pass3_scan == 8 && blk->pass3_mid_group, "budget: syntax pass 3 at %d, mid-group %d",
         blk->pass3_scan, blk->pass3_mid_group);

  /*
   * Negated coefficients give negated levels where equation (4) rounds both
   * signs alike: flat weights and a step of whole units (4 + p' >= b), no clip.
   */
  {
    scp_block *mirror = calloc(1, sizeof(scp_block));
    scp_qparams qp;
    uint8_t pq[SCP_TABLE_ENTRIES];
    int round;
    int differ = 0;
    memset(&qp, 0, sizeof(qp));
    qp.quant = QUANT_TCQ;
    qp.bit_depth = 8;
    for (round = 0; round < 200; round++) {
      int lw = 2 + (int)draw(3);
      int lh = 2 + (int)draw(3);
      int beta = (lw + lh + 1) >> 1;
      for (i = 0; i < SCP_TABLE_ENTRIES; i++) pq[i] = (uint8_t)draw(64);
      memset(blk, 0, sizeof(*blk));
      scp_block_shape(blk, lw, lh);
      blk->comp = (int)draw(3);
      blk->qp = 6 * beta - 1 + (int)draw((uint32_t)(65 - 6 * beta));
      random_coefs(blk);
      for (i = 0; i < blk->stored; i++) {
        if (blk->coef[i] > 30000) blk->coef[i] = 30000;
        if (blk->coef[i] < -30000) blk->coef[i] = -30000;
      }
      memcpy(mirror, blk, sizeof(*blk));
      for (i = 0; i < blk->stored; i++) mirror->coef[i] = (int16_t)-blk->coef[i];
      scp_trellis_block_pq(&qp, blk, pq, NULL);
      scp_trellis_block_pq(&qp, mirror, pq, NULL);
      for (i = 0; i < blk->stored; i++) {
        differ += blk->coef[i] ? blk->level[i] != -mirror->level[i] : blk->level[i] != mirror->level[i];
      }
    }
    EXPECT(!differ, "negated coefficients changed %d levels beyond their sign", differ);
    free(mirror);
  }

  free(blk);
}

/* Random bins through the coder and back */
static void test_coder(void) {
  int round;
  printf("arithmetic coder, random bins\n");
  for (round = 0; round < 400; round++) {
    int count = 1 + (int)draw(20000);
    uint8_t *kind = malloc((size_t)count);
    uint8_t *bin = malloc((size_t)count);
    uint16_t *which = malloc(sizeof(uint16_t) * (size_t)count);
    scp_context enc_ctx[SCP_TABLE_ENTRIES];
    scp_context dec_ctx[SCP_TABLE_ENTRIES];
    uint32_t table[SCP_TABLE_ENTRIES];
    scp_encoder enc;
    scp_decoder dec;
    int i;
    int ok = 1;
    int bias = (int)draw(4);

    for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
      table[i] = draw(32768) | draw(16) << 16 | draw(16) << 20;
    }
    scp_ctx_init(enc_ctx, table);
    scp_ctx_init(dec_ctx, table);
    for (i = 0; i < count; i++) {
      kind[i] = (uint8_t)(draw(10) < 6 ? 0 : draw(30) ? 1 : 2);
      which[i] = (uint16_t)draw(16);
      bin[i] = (uint8_t)(bias == 0 ? draw(2) : bias == 1 ? (draw(16) != 0) : bias == 2 ? (draw(16) == 0) : 1);
      if (kind[i] == 2) bin[i] = 0;
    }

    memset(&enc, 0, sizeof(enc));
    scp_bitbuf_init(&enc.out);
    scp_enc_start(&enc);
    for (i = 0; i < count; i++) {
      if (kind[i] == 0) scp_enc_ctx(&enc, &enc_ctx[which[i]], bin[i]);
      if (kind[i] == 1) scp_enc_bypass(&enc, bin[i]);
      if (kind[i] == 2) scp_enc_term(&enc, 0);
    }
    scp_enc_term(&enc, 1);
    scp_enc_flush(&enc);
    EXPECT(!enc.range_fault, "encoder range left its normalized interval, round %d", round);

    scp_dec_start(&dec, enc.out.data, enc.out.bytes);
    for (i = 0; i < count && ok; i++) {
      int got = 0;
      if (kind[i] == 0) got = scp_dec_ctx(&dec, &dec_ctx[which[i]]);
      if (kind[i] == 1) got = scp_dec_bypass(&dec);
      if (kind[i] == 2) got = scp_dec_term(&dec);
      if (got != bin[i]) ok = 0;
    }
    EXPECT(ok, "bin mismatch at %d of %d, round %d", i, count, round);
    EXPECT(scp_dec_term(&dec) == 1 && !dec.error && !dec.range_fault, "end bin, round %d", round);

    /* The decoder stops exactly after the stop bit */
    {
      uint64_t last_one = 8 * enc.out.bytes - 1;
      while (!((enc.out.data[last_one >> 3] >> (7 - (last_one & 7))) & 1)) last_one--;
      EXPECT(dec.bit == last_one + 1, "decoder read %llu bits, stop bit at %llu",
             (unsigned long long)dec.bit, (unsigned long long)last_one);
    }
    scp_bitbuf_free(&enc.out);
    free(kind);
    free(bin);
    free(which);
  }
}

static void random_weights(scp_qparams *qp) {
  int c;
  int i;
  for (c = 0; c < 3; c++) {
    for (i = 0; i < 64; i++) qp->weight[c][i] = (uint8_t)(1 + draw(255));
  }
}

static void random_coefs(scp_block *blk) {
  int style = (int)draw(6);
  int i;
  for (i = 0; i < blk->stored; i++) {
    int32_t c;
    switch (style) {
      case 0:
        c = (int32_t)draw(65536) - 32768;
        break;
      case 1:
        c = draw(8) ? 0 : (int32_t)draw(65536) - 32768;
        break;
      case 2:
        c = (int32_t)draw(64) - 32;
        break;
      case 3:
        c = draw(2) ? 32767 : -32768;
        break;
      case 4:
        c = draw(40) ? 0 : (int32_t)draw(2000) - 1000;
        break;
      default:
        c = ((int32_t)draw(8192) - 4096) >> (((i & 31) + (i >> 5)) >> 3);
        break;
    }
    blk->coef[i] = (int16_t)c;
  }
}

static int group_rule_holds(const scp_block *blk) {
  int g;
  for (g = 0; g < blk->stored / 16; g++) {
    int32_t level[16];
    int n;
    for (n = 0; n < 16; n++) {
      scp_pos p = scp_scan_pos(blk->lws, blk->lhs, 16 * g + n);
      level[n] = blk->level[(p.y << blk->lws) + p.x];
    }
    if (!scp_hiding_holds(level)) return 0;
  }
  return 1;
}

/* Blocks of every shape through quantizer, syntax, coder and parser */
static void test_blocks(void) {
  int round;
  long blocks = 0;
  long budget_mid_group = 0;
  printf("block round trip, every shape, depth, QP and quantizer\n");

  for (round = 0; round < 3000; round++) {
    int count = 1 + (int)draw(6);
    scp_block *blk = calloc((size_t)count, sizeof(scp_block));
    scp_block *got = calloc(1, sizeof(scp_block));
    scp_syntax *syn_enc = calloc(1, sizeof(scp_syntax));
    scp_syntax *syn_dec = calloc(1, sizeof(scp_syntax));
    uint64_t start_bits[8];
    uint32_t table[SCP_TABLE_ENTRIES];
    scp_qparams qp;
    scp_encoder enc;
    scp_decoder dec;
    int start_qp = (int)draw(64);
    int chroma = (int)draw(4);
    int k;
    int i;

    memset(&qp, 0, sizeof(qp));
    qp.bit_depth = 8 + (int)draw(9);
    qp.quant = (int)draw(3);
    qp.scaling = (int)draw(2);
    random_weights(&qp);
    for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
      table[i] = (round & 1) ? (1 + draw(32766)) | draw(8) << 16 | (4 + draw(4)) << 20 : 0x00744000u;
    }
    scp_ctx_init(syn_enc->ctx, table);
    scp_ctx_init(syn_dec->ctx, table);
    syn_enc->quant = syn_dec->quant = qp.quant;
    syn_enc->chroma = syn_dec->chroma = chroma;
    syn_enc->prev_qp = syn_dec->prev_qp = start_qp;

    memset(&enc, 0, sizeof(enc));
    scp_bitbuf_init(&enc.out);
    scp_enc_start(&enc);
    for (k = 0; k < count; k++) {
      int shape = (round * 7 + k) % 25;
      scp_block_shape(&blk[k], 2 + shape / 5, 2 + shape % 5);
      blk[k].comp = chroma ? (int)draw(3) : 0;
      blk[k].row_start = (int)draw(2);
      blk[k].qp = draw(3) ? (int)draw(64) : start_qp;
      random_coefs(&blk[k]);
      if (qp.quant == QUANT_TCQ) {
        scp_trellis_block(&qp, &blk[k], syn_enc->ctx, 0, NULL);
      } else {
        scp_quantize(&qp, &blk[k]);
      }
      blk[k].wbound = scp_wbound(&blk[k]);
      start_bits[k] = enc.bitpos;
      scp_encode_block(syn_enc, &enc, &blk[k]);

      EXPECT(enc.bitpos - start_bits[k] <= blk[k].wbound, "block used %llu bits, bound %u",
             (unsigned long long)(enc.bitpos - start_bits[k]), blk[k].wbound);
      EXPECT(blk[k].ctx_bins <= (7 * blk[k].stored) >> 2, "block took %d context bins of %d",
             blk[k].ctx_bins, (7 * blk[k].stored) >> 2);
      if (qp.quant == QUANT_SDH) EXPECT(group_rule_holds(&blk[k]), "hiding rule broken, round %d", round);
      for (i = 0; i < blk[k].stored; i++) {
        EXPECT(blk[k].level[i] >= -32768 && blk[k].level[i] <= 32767, "level %d out of range",
               blk[k].level[i]);
      }
      budget_mid_group += blk[k].pass3_mid_group;
      blocks++;
    }
    scp_enc_term(&enc, 1);
    scp_enc_flush(&enc);
    EXPECT(!enc.range_fault, "encoder range fault, round %d", round);

    scp_dec_start(&dec, enc.out.data, enc.out.bytes);
    for (k = 0; k < count; k++) {
      int result = scp_decode_block(syn_dec, &dec, got, 1u << 20);
      int same = result == 0 && got->lw == blk[k].lw && got->lh == blk[k].lh &&
                 got->comp == blk[k].comp && got->row_start == blk[k].row_start &&
                 got->qp == blk[k].qp;
      for (i = 0; same && i < blk[k].stored; i++) same = got->level[i] == blk[k].level[i];
      EXPECT(same, "round %d block %d (%dx%d, quant %d, depth %d) decoded differently", round, k,
             1 << blk[k].lw, 1 << blk[k].lh, qp.quant, qp.bit_depth);
      if (!same) break;
    }
    EXPECT(scp_dec_term(&dec) == 1 && !dec.error && !dec.range_fault, "end of tile, round %d", round);

    scp_bitbuf_free(&enc.out);
    free(blk);
    free(got);
    free(syn_enc);
    free(syn_dec);
  }
  printf("  %ld blocks, %ld with the budget running out mid-group\n", blocks, budget_mid_group);
  EXPECT(budget_mid_group > 0, "no block ran out of budget mid-group");
}

/* Frame parameters for a test */
static void base_params(int p[SCP_PARAM_SLOTS], int seed) {
  memset(p, 0, SCP_PARAM_SLOTS * sizeof(int));
  p[SCP_P_SEED] = seed;
  p[SCP_P_CHROMA] = 2;
  p[SCP_P_BIT_DEPTH] = 10;
  p[SCP_P_QP] = 24;
  p[SCP_P_TILE_COLS] = 2;
  p[SCP_P_TILE_ROWS] = 2;
  p[SCP_P_BLOCKS] = 8;
  p[SCP_P_SHAPE] = SCP_SHAPE_RANDOM;
}

static void random_params(int p[SCP_PARAM_SLOTS], int seed) {
  base_params(p, seed);
  p[SCP_P_CHROMA] = (int)draw(4);
  p[SCP_P_BIT_DEPTH] = 8 + (int)draw(9);
  p[SCP_P_QUANT] = (int)draw(3);
  p[SCP_P_SCALING] = (int)draw(2);
  p[SCP_P_QP] = (int)draw(64);
  p[SCP_P_TILE_COLS] = 1 + (int)draw(8);
  p[SCP_P_TILE_ROWS] = 1 + (int)draw(8);
  p[SCP_P_BLOCKS] = (int)draw(p[SCP_P_TILE_COLS] * p[SCP_P_TILE_ROWS] > 16 ? 3 : 12);
  p[SCP_P_ROW_EVERY] = (int)draw(5);
  p[SCP_P_BANK] = (int)draw(2);
  p[SCP_P_SHAPE] = (int)draw(3);
  p[SCP_P_LW] = 2 + (int)draw(5);
  p[SCP_P_LH] = 2 + (int)draw(5);
  p[SCP_P_AMPLITUDE] = draw(2) ? 0 : 1 + (int)draw(32767);
}

/* Encode a frame with the model, store it, decode it and compare */
static int round_trip(const int p[SCP_PARAM_SLOTS], long *escaped) {
  int desc[16];
  int dec_desc[16];
  scp_frame *enc = calloc(1, sizeof(scp_frame));
  scp_frame *dec = calloc(1, sizeof(scp_frame));
  scp_image image;
  scp_image out;
  uint64_t coef_size;
  int t;
  int ok = 1;

  if (scp_model_make_encode(p, desc)) return 0;
  scp_frame_from_desc(enc, desc, 0);
  scp_image_init(&image);
  scp_encode_frame(enc, &image);
  if (enc->frame_status & 0xFF) {
    printf("  frame refused with status 0x%x\n", enc->frame_status);
    ok = 0;
    goto done;
  }
  scp_image_store(&image);

  coef_size = 16 * (uint64_t)enc->tiles;
  for (t = 0; t < enc->tiles; t++) coef_size += enc->tile[t].decoded_bytes;
  memset(dec_desc, 0, sizeof(dec_desc));
  dec_desc[0] = 1 | (desc[0] & 2);
  dec_desc[4] = 0x40000000;
  dec_desc[6] = desc[6];
  dec_desc[7] = desc[7];
  dec_desc[10] = desc[10] + 0x2000;
  dec_desc[11] = desc[11];
  dec_desc[12] = (int)(SCP_HEADER_BYTES + enc->tiles * enc->cap);
  dec_desc[13] = (int)coef_size;
  scp_frame_from_desc(dec, dec_desc, 0);
  scp_image_init(&out);
  scp_decode_frame(dec, &out);

  EXPECT(dec->frame_status == enc->frame_status, "decode status 0x%x, encode status 0x%x",
         dec->frame_status, enc->frame_status);
  for (t = 0; t < enc->tiles; t++) {
    const scp_tile *a = &enc->tile[t];
    const scp_tile *b = &dec->tile[t];
    int k;
    EXPECT(!a->range_fault && !b->range_fault, "range fault in tile %d", t);
    EXPECT(a->blocks == b->blocks && a->decoded_bytes == b->decoded_bytes,
           "tile %d: %u blocks %u bytes coded, %u blocks %u bytes decoded", t, a->blocks,
           a->decoded_bytes, b->blocks, b->decoded_bytes);
    if (a->blocks != b->blocks) {
      ok = 0;
      continue;
    }
    for (k = 0; k < b->block_count; k++) {
      const scp_block *x = &a->blocks_data[k];
      const scp_block *y = &b->blocks_data[k];
      int same = x->lw == y->lw && x->lh == y->lh && x->comp == y->comp && x->escaped == y->escaped;
      int i;
      for (i = 0; same && !x->escaped && i < x->stored; i++) same = x->level[i] == y->level[i];
      for (i = 0; same && x->escaped && i < y->stored; i++) same = y->out[i] == 0;
      if (!same) ok = 0;
      EXPECT(same, "tile %d block %d differs after decode", t, k);
    }
    *escaped += a->escaped;
  }

  scp_image_free(&out);
done:
  scp_image_free(&image);
  scp_frame_free(enc);
  scp_frame_free(dec);
  free(enc);
  free(dec);
  return ok;
}

static void test_frames(void) {
  int round;
  long escaped = 0;
  int p[SCP_PARAM_SLOTS];
  printf("frame round trip through memory, random parameters\n");
  for (round = 0; round < 300; round++) {
    random_params(p, 1000 + round);
    EXPECT(round_trip(p, &escaped), "frame round trip, seed %d", p[SCP_P_SEED]);
  }

  printf("frame round trip, dense frames and 64 tiles\n");
  base_params(p, 77);
  p[SCP_P_SHAPE] = SCP_SHAPE_DENSE;
  p[SCP_P_BLOCKS] = 40;
  EXPECT(round_trip(p, &escaped), "dense frame");
  base_params(p, 78);
  p[SCP_P_TILE_COLS] = 8;
  p[SCP_P_TILE_ROWS] = 8;
  p[SCP_P_BLOCKS] = 3;
  EXPECT(round_trip(p, &escaped), "64 tiles");

  printf("frame round trip, tail escape under tight budgets\n");
  for (round = 0; round < 40; round++) {
    long before = escaped;
    random_params(p, 5000 + round);
    p[SCP_P_QUANT] = (int)draw(3);
    p[SCP_P_BLOCKS] = 12 + (int)draw(20);
    p[SCP_P_TILE_COLS] = 1 + (int)draw(2);
    p[SCP_P_TILE_ROWS] = 1;
    p[SCP_P_CASE] = SCP_CASE_ESCAPE;
    EXPECT(round_trip(p, &escaped), "escape round trip, seed %d", p[SCP_P_SEED]);
    EXPECT(escaped > before, "no block escaped, seed %d", p[SCP_P_SEED]);
  }

  printf("frame round trip, rate control with row starts\n");
  for (round = 0; round < 20; round++) {
    random_params(p, 7000 + round);
    p[SCP_P_QUANT] = (int)draw(3);
    p[SCP_P_BLOCKS] = 30;
    p[SCP_P_ROW_EVERY] = 3;
    p[SCP_P_TILE_COLS] = 1;
    p[SCP_P_TILE_ROWS] = 1;
    p[SCP_P_BUDGET] = (int)(8 * (SCP_HEADER_BYTES + 3000 + draw(20000)));
    EXPECT(round_trip(p, &escaped), "rate control round trip, seed %d", p[SCP_P_SEED]);
  }
}

/* Rate rule worked by hand, one decision at a time */
static void test_rate_rule(void) {
  const int64_t big_tile = 4294967096;     /* 2^32 - 200 */
  const int64_t big_target = 8 * big_tile; /* a cap of 2^32 - 60 bytes and W of 264 */
  const int64_t most = 4294967295;
  printf("rate rule cases worked by hand\n");

  /*
   * Tile of 10,000 coefficients, T = 100,000 and block 0 of 100 coefficients. The mark is at
   * P = 13,625, where 8 P Ctile = T (9 D + Ctile) = 1,090,000,000. Under the mark without the
   * target's eighth, 9 T D / (8 Ctile) = 1,125 bits, block 0 at 1,200 would have met it.
   */
  EXPECT(scp_rate_step(24, 0, 0, 1200, 100000, 100, 10000) == 24, "costly block 0 meets the mark");
  EXPECT(scp_rate_step(24, 0, 0, 13625, 100000, 100, 10000) == 24, "rise on the mark itself");
  EXPECT(scp_rate_step(24, 0, 0, 13626, 100000, 100, 10000) == 25, "no rise one bit above the mark");

  /* A rise in the last three blocks holds the mark, but not the target or a row start */
  EXPECT(scp_rate_step(24, 0, 1, 13626, 100000, 100, 10000) == 24, "mark rises after a recent rise");
  EXPECT(scp_rate_step(24, 0, 1, 100000, 100000, 100, 10000) == 24, "rise on the target itself");
  EXPECT(scp_rate_step(24, 0, 1, 100001, 100000, 100, 10000) == 25, "no rise past the target");
  EXPECT(scp_rate_step(24, 1, 1, 1001, 100000, 100, 10000) == 25, "no row-start rise after a recent rise");
  EXPECT(scp_rate_step(24, 1, 0, 1000, 100000, 100, 10000) == 24, "row-start rise on the trajectory");

  /* Fall below seven eighths of the trajectory at row starts only */
  EXPECT(scp_rate_step(24, 1, 0, 874, 100000, 100, 10000) == 23, "no fall at 874 bits");
  EXPECT(scp_rate_step(24, 1, 0, 875, 100000, 100, 10000) == 24, "fall at seven eighths");
  EXPECT(scp_rate_step(24, 0, 0, 0, 100000, 100, 10000) == 24, "fall without a row start");

  /* Limits of the QP, and a target below zero */
  EXPECT(scp_rate_step(63, 0, 0, 100001, 100000, 100, 10000) == 63, "rise past 63");
  EXPECT(scp_rate_step(0, 1, 0, 0, 100000, 100, 10000) == 0, "fall past 0");
  EXPECT(scp_rate_step(40, 1, 1, 0, -5, 0, 10000) == 41, "no rise with T below zero");

  /*
   * Products at their widths. With P = 9 D + Ctile and T = 8 Ctile both sides of the mark are
   * 8 P Ctile, about 2^67. Then P = Ctile = 2^32 - 1 against T near 2^35 and D = 2^32 - 1 puts
   * T D near 2^67 too.
   */
  EXPECT(scp_rate_step(30, 0, 0, 9 * 10 + big_tile, big_target, 10, big_tile) == 30,
         "rise on the mark at 67 bits");
  EXPECT(scp_rate_step(30, 0, 0, 9 * 10 + big_tile + 1, big_target, 10, big_tile) == 31,
         "no rise one bit above the mark at 67 bits");
  EXPECT(scp_rate_step(30, 1, 0, most, big_target, most, most) == 29, "no fall with T D near 2^67");
  EXPECT(scp_rate_step(30, 1, 0, most, most, most, most) == 30, "step on the trajectory at 64 bits");
}

/* Directed cases of the test plan */
static void test_cases(void) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  int levels[1024];
  long escaped = 0;
  int k;

  printf("directed case: carry through a long 0xFF run\n");
  base_params(p, 11);
  p[SCP_P_CASE] = SCP_CASE_CARRY;
  p[SCP_P_QP] = 0;
  p[SCP_P_TILE_COLS] = 1;
  p[SCP_P_TILE_ROWS] = 1;
  p[SCP_P_BLOCKS] = 4;
  scp_model_make_encode(p, desc);
  scp_model_expect(desc, 0);
  printf("  longest run resolved by a carry: %u bytes\n", scp_last.longest_carry_run);
  EXPECT(scp_last.longest_carry_run >= 100, "carry run of %u bytes only", scp_last.longest_carry_run);
  EXPECT(round_trip(p, &escaped), "carry case round trip");

  printf("directed case: budget runs out mid-group\n");
  base_params(p, 12);
  p[SCP_P_CASE] = SCP_CASE_BUDGET;
  p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
  p[SCP_P_LW] = 2;
  p[SCP_P_LH] = 2;
  scp_model_make_encode(p, desc);
  scp_model_expect(desc, 0);
  {
    int mid = 0;
    int t;
    for (t = 0; t < scp_last.tiles; t++) {
      for (k = 0; k < scp_last.tile[t].block_count; k++) mid += scp_last.tile[t].blocks_data[k].pass3_mid_group;
    }
    printf("  %d blocks switch to pass 3 inside a group\n", mid);
    EXPECT(mid > 0, "budget case never ran out mid-group");
  }
  EXPECT(round_trip(p, &escaped), "budget case round trip");

  printf("directed case: sign hiding at distance 3 and 4\n");
  base_params(p, 13);
  p[SCP_P_CASE] = SCP_CASE_SDH_DIST;
  p[SCP_P_BLOCKS] = 32;
  EXPECT(round_trip(p, &escaped), "distance case round trip");

  printf("directed case: +1, -1, +1 at scan 0, 1 and 6\n");
  base_params(p, 14);
  p[SCP_P_CASE] = SCP_CASE_SDH_MOVE;
  scp_model_make_encode(p, desc);
  scp_model_expect(desc, 0);
  EXPECT(scp_model_block_levels(0, 0, levels) == 16, "block 0 missing");
  printf("  levels at scan 0, 1, 6: %d %d %d\n", levels[0], levels[4], levels[12]);
  EXPECT(levels[0] == 1 && levels[4] == -1 && levels[12] == 2, "parity fix chose %d %d %d",
         levels[0], levels[4], levels[12]);
  EXPECT(round_trip(p, &escaped), "review case round trip");

  printf("directed case: clamp at bit depth 16, QP 0, weight 1\n");
  base_params(p, 15);
  p[SCP_P_CASE] = SCP_CASE_CLAMP;
  scp_model_make_encode(p, desc);
  scp_model_expect(desc, 0);
  scp_model_block_levels(0, 0, levels);
  EXPECT(levels[0] == 32767 || levels[0] == -32768, "level %d not clamped", levels[0]);
  EXPECT(round_trip(p, &escaped), "clamp case round trip");

  printf("directed case: sign hiding at the 16-bit limit\n");
  base_params(p, 16);
  p[SCP_P_CASE] = SCP_CASE_SDH_LIMIT;
  p[SCP_P_BLOCKS] = 16;
  EXPECT(round_trip(p, &escaped), "limit case round trip");

  printf("directed case: bad block header and short directory entry\n");
  base_params(p, 17);
  p[SCP_P_CASE] = SCP_CASE_BAD_HEADER;
  scp_model_make_encode(p, desc);
  scp_model_expect(desc, 0);
  EXPECT(scp_model_tile_result(0, SCP_T_STATUS) == TS_BAD_HEADER, "tile status 0x%llx",
         scp_model_tile_result(0, SCP_T_STATUS));
  EXPECT(scp_model_tile_result(0, SCP_T_BLOCKS) == 4, "blocks coded %lld",
         scp_model_tile_result(0, SCP_T_BLOCKS));
  EXPECT(scp_model_result(SCP_R_IRQ) == 3, "irq %lld", scp_model_result(SCP_R_IRQ));
  p[SCP_P_CASE] = SCP_CASE_DIR_SHORT;
  scp_model_make_encode(p, desc);
  scp_model_expect(desc, 0);
  EXPECT(scp_model_tile_result(0, SCP_T_STATUS) == TS_DIR_ERR, "tile status 0x%llx",
         scp_model_tile_result(0, SCP_T_STATUS));
  EXPECT(scp_model_tile_result(0, SCP_T_BLOCKS) == 7, "blocks coded %lld",
         scp_model_tile_result(0, SCP_T_BLOCKS));

  printf("descriptor and budget errors\n");
  base_params(p, 18);
  scp_model_make_encode(p, desc);
  desc[0] = (desc[0] & ~(3 << 4)) | (3 << 4);
  EXPECT(scp_model_expect(desc, 0) == 1, "quantizer 3 not refused");
  desc[0] = (desc[0] & ~(3 << 4)) | (2 << 4);
  EXPECT(scp_model_expect(desc, 0) == 0, "TCQ encode refused, status 0x%llx",
         scp_model_result(SCP_R_FRAME_STATUS));
  scp_model_make_encode(p, desc);
  desc[3] = 8 * (SCP_HEADER_BYTES + 4 * 63);
  EXPECT(scp_model_expect(desc, 0) == 2, "budget error missing, status 0x%llx",
         scp_model_result(SCP_R_FRAME_STATUS));
}

/* Corrupted streams end in an error or a correct decode, inside their buffers */
static void test_corruption(void) {
  static const int expected_code[10] = {0, 0, 0, 2, 0, 3, 4, 5, 1, 6};
  int kind;
  long silent = 0;
  long errors = 0;
  long decodes = 0;

  printf("corrupted streams\n");
  for (kind = 1; kind <= SCP_CORRUPT_WEIGHT; kind++) {
    int round;
    for (round = 0; round < 60; round++) {
      int p[SCP_PARAM_SLOTS];
      int desc[16];
      int clean[16];
      scp_frame *frame = calloc(1, sizeof(scp_frame));
      scp_frame *reference = calloc(1, sizeof(scp_frame));
      scp_image image;
      scp_image ref_image;
      int t;
      int i;

      random_params(p, 20000 + 100 * kind + round);
      p[SCP_P_BLOCKS] = 1 + (int)draw(6);
      p[SCP_P_QP_MODE] = (int)draw(2);
      p[SCP_P_CORRUPT_SEED] = round + 1;

      /* Clean decode for reference */
      if (scp_model_make_decode(p, clean)) {
        EXPECT(0, "make_decode refused seed %d", p[SCP_P_SEED]);
        continue;
      }
      scp_frame_from_desc(reference, clean, 0);
      scp_image_init(&ref_image);
      scp_decode_frame(reference, &ref_image);
      EXPECT(reference->frame_status == (reference->frame_status & 0x2000u),
             "clean decode status 0x%x", reference->frame_status);

      p[SCP_P_CORRUPT] = kind;
      scp_model_make_decode(p, desc);
      scp_frame_from_desc(frame, desc, 0);
      scp_image_init(&image);
      scp_decode_frame(frame, &image);

      if (expected_code[kind]) {
        EXPECT(frame->check_code == expected_code[kind], "corruption %d gave check code %d", kind,
               frame->check_code);
      }

      /* Every write stays inside the buffer and its tile */
      for (i = 0; i < image.count; i++) {
        const scp_span *span = &image.span[i];
        if (span->addr == frame->record_base) continue;
        EXPECT(span->addr >= frame->coef_base &&
                   span->addr + span->bytes <= frame->coef_base + frame->coef_size,
               "write outside the coefficient buffer, corruption %d", kind);
      }

      for (t = 0; t < frame->tiles && frame->check_code == 0; t++) {
        const scp_tile *a = &frame->tile[t];
        const scp_tile *b = &reference->tile[t];
        int same = a->blocks == b->blocks && a->decoded_bytes == b->decoded_bytes;
        int k;
        decodes++;
        for (k = 0; same && k < a->block_count; k++) {
          int n;
          for (n = 0; same && n < a->blocks_data[k].stored; n++) {
            same = a->blocks_data[k].out[n] == b->blocks_data[k].out[n];
          }
        }
        if (a->status & TS_DECODE_ERR) {
          errors++;
        } else if (!same) {
          silent++;
          EXPECT(kind == SCP_CORRUPT_FLIP, "corruption %d decoded wrongly without an error", kind);
        }
        if (kind == SCP_CORRUPT_TRUNCATE && t == 0) {
          int any = 0;
          int u;
          for (u = 0; u < frame->tiles; u++) any |= (frame->tile[u].status & TS_DECODE_ERR) != 0;
          EXPECT(any, "truncated tile decoded without an error");
        }
      }

      scp_image_free(&image);
      scp_image_free(&ref_image);
      scp_frame_free(frame);
      scp_frame_free(reference);
      free(frame);
      free(reference);
    }
  }
  printf("  %ld tile decodes, %ld decode errors, %ld flipped tiles decoded wrongly without error\n",
         decodes, errors, silent);

  /* Decoded bytes that are not a multiple of 8 fail the field range check */
  {
    int p[SCP_PARAM_SLOTS];
    int desc[16];
    uint8_t value[4];
    uint64_t entry;
    base_params(p, 20999);
    p[SCP_P_TILE_COLS] = 4;
    p[SCP_P_BLOCKS] = 2;
    scp_model_make_decode(p, desc);
    entry = ((uint64_t)(uint32_t)desc[6] | ((uint64_t)(uint32_t)desc[7] << 32)) + 256 + 32 + 12;
    scp_put_le(value, scp_mem_get32(entry) + 2, 4);
    scp_mem_put(entry, value, 4);
    desc[13] += 2;
    scp_model_expect(desc, 0);
    EXPECT(scp_model_result(SCP_R_CHECK_CODE) == 2, "decoded bytes off a word gave check code %lld",
           scp_model_result(SCP_R_CHECK_CODE));
    EXPECT(scp_model_result(SCP_R_FRAME_STATUS) == FS_SETUP_CHECK_ERR,
           "decoded bytes off a word gave status 0x%llx", scp_model_result(SCP_R_FRAME_STATUS));
  }
}

/* Unit-level calls against the frame-level code and hand-worked values */
static void test_unit_calls(void) {
  static int coefs[1024];
  static int levels[1024];
  static int residuals[1024];
  static int out[1024];
  static int weights[64];
  int cfg[8];
  int prob[4000];
  int bin[4000];
  uint8_t bytes[4096];
  scp_decoder dec;
  int count = 4000;
  int ok = 1;
  int i;

  printf("unit-level calls\n");

  /* Run the coder session and decode it back */
  scp_model_coder_reset();
  for (i = 0; i < count; i++) {
    prob[i] = draw(5) ? (int)draw(32768) : -1;
    bin[i] = (int)draw(2);
    if (prob[i] >= 0) {
      scp_model_coder_ctx(prob[i], bin[i]);
    } else {
      scp_model_coder_bypass(bin[i]);
    }
    if (scp_model_coder_range() < 256 || scp_model_coder_range() > 510) ok = 0;
  }
  scp_model_coder_term(1);
  scp_model_coder_flush();
  EXPECT(ok && scp_model_coder_bytes() <= (int)sizeof(bytes), "coder session range or size");
  for (i = 0; i < scp_model_coder_bytes(); i++) bytes[i] = (uint8_t)scp_model_coder_byte(i);
  scp_dec_start(&dec, bytes, (uint64_t)scp_model_coder_bytes());
  for (i = 0; i < count && ok; i++) {
    int got;
    if (prob[i] >= 0) {
      scp_context flat;
      flat.p0 = flat.p1 = (uint16_t)prob[i];
      flat.s0 = flat.s1 = 0;
      got = scp_dec_ctx(&dec, &flat);
    } else {
      got = scp_dec_bypass(&dec);
    }
    ok = got == bin[i];
  }
  EXPECT(ok && scp_dec_term(&dec) == 1, "coder session decoded differently at bin %d", i);

  /* Quantize the parity case of the design review */
  memset(cfg, 0, sizeof(cfg));
  cfg[SCP_U_LW] = 2;
  cfg[SCP_U_LH] = 2;
  cfg[SCP_U_QP] = 22;
  cfg[SCP_U_BIT_DEPTH] = 10;
  cfg[SCP_U_QUANT] = QUANT_SDH;
  coefs[0] = 43;
  coefs[4] = -64;
  coefs[12] = 64;
  EXPECT(scp_model_quantize(cfg, weights, coefs, levels, residuals) == 6, "last scan of the parity case");
  EXPECT(levels[0] == 1 && levels[4] == -1 && levels[12] == 2 && residuals[0] == -84 &&
             residuals[4] == 0,
         "parity case gives %d %d %d, residual %d", levels[0], levels[4], levels[12], residuals[0]);
  EXPECT(scp_model_wbound(2, 2, levels) == 7 * (32 + 1 + 28) + 40 + 6 * 4 + 14 * 2 + 16,
         "bound of the parity case is %d", scp_model_wbound(2, 2, levels));
  memset(levels, 0, sizeof(levels));
  EXPECT(scp_model_wbound(6, 6, levels) == 264, "bound of an empty block");

  /* Dequantize at the clip */
  cfg[SCP_U_LW] = 3;
  cfg[SCP_U_QP] = 63;
  cfg[SCP_U_BIT_DEPTH] = 16;
  cfg[SCP_U_QUANT] = QUANT_UNIFORM;
  cfg[SCP_U_SCALING] = 1;
  for (i = 0; i < 64; i++) weights[i] = 255;
  levels[0] = 26;
  levels[1] = -1;
  EXPECT(scp_model_dequantize(cfg, weights, levels, out) == 32 && out[0] == 32767 && out[1] == -1275,
         "dequantized %d %d", out[0], out[1]);
}

/* The unit trellis call agrees with the frame on each block's own shadow */
static void test_unit_trellis(void) {
  static int coefs[1024];
  static int levels[1024];
  static int weights[64];
  int cfg[8];
  int i;

  int p[SCP_PARAM_SLOTS];
  int desc[16];
  int shadow[208];
  int info[8];
  int got[1024];
  int k;
  int mismatches = 0;
  int blocks = 0;

  printf("unit trellis call against TCQ frames\n");
  base_params(p, 41);
  p[SCP_P_QUANT] = QUANT_TCQ;
  p[SCP_P_SCALING] = 1;
  p[SCP_P_BLOCKS] = 12;
  scp_model_make_encode(p, desc);
  scp_model_expect(desc, 0);
  for (i = 0; i < 64; i++) weights[i] = scp_mem_get8(0x0300000000ull + (uint64_t)i);
  for (k = 0; scp_model_block_info(0, k, info) > 0; k++) {
    int n;
    if (info[SCP_B_COMP] != 0 || info[SCP_B_ESCAPED]) continue;
    memset(cfg, 0, sizeof(cfg));
    cfg[SCP_U_LW] = info[SCP_B_LW];
    cfg[SCP_U_LH] = info[SCP_B_LH];
    cfg[SCP_U_QP] = info[SCP_B_QP];
    cfg[SCP_U_BIT_DEPTH] = 10;
    cfg[SCP_U_QUANT] = QUANT_TCQ;
    cfg[SCP_U_SCALING] = 1;
    n = scp_model_block_input(0, k, coefs);
    EXPECT(scp_model_block_shadow(0, k, shadow) == 208, "no shadow for block %d", k);
    scp_model_block_levels(0, k, levels);
    scp_model_trellis(cfg, weights, coefs, shadow, got);
    for (i = 0; i < n; i++) mismatches += got[i] != levels[i];
    blocks++;
  }
  EXPECT(blocks > 0 && mismatches == 0, "unit trellis differs from the frame in %d levels of %d blocks",
         mismatches, blocks);

  /* The lane session on the same blocks, every component */
  mismatches = 0;
  blocks = 0;
  scp_model_expect(desc, 0);
  scp_model_lane_start(0, 2, 24);
  for (k = 0; scp_model_block_info(0, k, info) > 0 && !info[SCP_B_ESCAPED]; k++) {
    int expected_shadow[208];
    int n;
    memset(cfg, 0, sizeof(cfg));
    cfg[SCP_U_LW] = info[SCP_B_LW];
    cfg[SCP_U_LH] = info[SCP_B_LH];
    cfg[SCP_U_QP] = info[SCP_B_QP];
    cfg[SCP_U_BIT_DEPTH] = 10;
    cfg[SCP_U_QUANT] = QUANT_TCQ;
    cfg[SCP_U_SCALING] = 1;
    cfg[SCP_U_COMP] = info[SCP_B_COMP];
    cfg[SCP_U_ROW_START] = info[SCP_B_ROW_START];
    for (i = 0; i < 64; i++) {
      weights[i] = scp_mem_get8(0x0300000000ull + 64 * (uint64_t)info[SCP_B_COMP] + (uint64_t)i);
    }
    n = scp_model_block_input(0, k, coefs);
    scp_model_block_levels(0, k, levels);
    scp_model_block_shadow(0, k, expected_shadow);
    scp_model_lane_block(cfg, weights, coefs, got, shadow);
    for (i = 0; i < n; i++) mismatches += got[i] != levels[i];
    for (i = 0; i < 208; i++) mismatches += shadow[i] != expected_shadow[i];
    blocks++;
  }
  EXPECT(blocks > 4 && mismatches == 0, "lane session differs from the frame in %d values of %d blocks",
         mismatches, blocks);
  scp_model_initial_shadow(0, shadow);
  EXPECT(shadow[0] == (int)((scp_default_table[0] & 0x7FFF) >> 9) &&
             shadow[207] == (int)((scp_default_table[307] & 0x7FFF) >> 9),
         "initial shadow %d %d", shadow[0], shadow[207]);
}

/* The checks pass on the model's own output and catch planted faults */
static void test_checks(void) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  scp_image image;
  scp_frame *frame = calloc(1, sizeof(scp_frame));
  int i;
  size_t b;
  int result;

  printf("encode and decode checks against written memory\n");
  scp_model_set_option(SCP_OPT_MAX_PRINT, 2);
  base_params(p, 31);
  scp_model_make_encode(p, desc);
  scp_frame_from_desc(frame, desc, 5);
  scp_image_init(&image);
  scp_encode_frame(frame, &image);
  for (i = 0; i < image.count; i++) {
    for (b = 0; b < image.span[i].bytes; b++) {
      uint64_t addr = image.span[i].addr + b;
      scp_mem_write64(addr, (unsigned long long)image.span[i].data[b] << (8 * (addr & 7)),
                      (unsigned char)(1u << (addr & 7)));
    }
  }
  result = scp_model_check_encode(desc, 5);
  EXPECT(result == 0, "clean encode check found %d mismatches", result);
  EXPECT(scp_model_check_encode(desc, 4) > 0, "wrong ring index not caught");

  {
    uint64_t addr = image.span[2].addr;
    unsigned lane = (unsigned)(addr & 7);
    scp_mem_write64(addr, scp_mem_read64(addr) ^ (0x10ull << (8 * lane)), (unsigned char)(1u << lane));
    EXPECT(scp_model_check_encode(desc, 5) == 1, "flipped substream byte not caught");
    scp_mem_write64(addr, scp_mem_read64(addr) ^ (0x10ull << (8 * lane)), (unsigned char)(1u << lane));
  }
  scp_mem_write64(image.span[2].addr + image.span[2].bytes + 8, 0, 0xFF);
  EXPECT(scp_model_check_encode(desc, 5) == 8, "stray slot write not caught");
  scp_image_free(&image);
  scp_frame_free(frame);

  base_params(p, 32);
  p[SCP_P_QUANT] = QUANT_TCQ;
  scp_model_make_decode(p, desc);
  scp_frame_from_desc(frame, desc, 1);
  scp_image_init(&image);
  scp_decode_frame(frame, &image);
  for (i = 0; i < image.count; i++) {
    for (b = 0; b < image.span[i].bytes; b++) {
      uint64_t addr = image.span[i].addr + b;
      scp_mem_write64(addr, (unsigned long long)image.span[i].data[b] << (8 * (addr & 7)),
                      (unsigned char)(1u << (addr & 7)));
    }
  }
  result = scp_model_check_decode(desc, 1);
  EXPECT(result == 0, "clean decode check found %d mismatches", result);
  scp_image_free(&image);
  scp_frame_free(frame);
  free(frame);
  scp_model_set_option(SCP_OPT_MAX_PRINT, 8);
}

/* Encode a frame into a fresh frame structure */
static void encode_desc(scp_frame *frame, const int desc[16], scp_image *image) {
  scp_frame_from_desc(frame, desc, 0);
  scp_image_init(image);
  scp_encode_frame(frame, image);
}

/* Address of block k of tile t in the encoder's input */
static uint64_t input_block(const scp_frame *frame, int t, int k) {
  uint64_t entry = frame->coef_base + 16 * (uint64_t)t;
  uint64_t addr = frame->coef_base + scp_mem_get32(entry);
  int j;
  for (j = 0; j < k; j++) addr += 8 + 2 * (uint64_t)frame->tile[t].blocks_data[j].stored;
  return addr;
}

/* Bytes of a labelled span, or NULL */
static const scp_span *image_span(const scp_image *image, const char *label) {
  int i;
  for (i = 0; i < image->count; i++) {
    if (!strcmp(image->span[i].label, label)) return &image->span[i];
  }
  return NULL;
}

/* Decode with a read fault at byte cut of tile 1's substream, then without it and the tile's
   length cut there, and expect the same tile but for the read error in place of the decode error */
static void read_fault_cuts(const int desc[16], scp_frame *clean, scp_frame *frame) {
  scp_image clean_image;
  scp_image faulted;
  scp_image cut_image;
  scp_frame *cut = calloc(1, sizeof(scp_frame));
  uint64_t entry;
  uint64_t addr;
  uint32_t bytes;
  uint32_t offset;
  int partial = 0;

  if (!cut) abort();
  scp_frame_from_desc(clean, desc, 0);
  scp_image_init(&clean_image);
  scp_decode_frame(clean, &clean_image);
  entry = clean->stream_base + 256 + 32;
  addr = clean->stream_base + clean->tile[1].slot_offset + 4;
  bytes = scp_mem_get32(entry + 4);

  for (offset = 0; offset < bytes; offset += 1 + bytes / 23) {
    const scp_span *got;
    const scp_span *want;
    const scp_span *full;
    uint32_t status;

    /* Faulted decode */
    scp_model_add_fault(addr + offset, addr + offset + 7, 1, 0);
    scp_frame_from_desc(frame, desc, 0);
    scp_image_init(&faulted);
    scp_decode_frame(frame, &faulted);
    scp_model_clear_faults();

    /* Decode of the substream cut at the fault */
    scp_mem_put8(entry + 4, (uint8_t)offset);
    scp_mem_put8(entry + 5, (uint8_t)(offset >> 8));
    scp_mem_put8(entry + 6, (uint8_t)(offset >> 16));
    scp_mem_put8(entry + 7, (uint8_t)(offset >> 24));
    scp_frame_from_desc(cut, desc, 0);
    scp_image_init(&cut_image);
    scp_decode_frame(cut, &cut_image);
    scp_mem_put8(entry + 4, (uint8_t)bytes);
    scp_mem_put8(entry + 5, (uint8_t)(bytes >> 8));
    scp_mem_put8(entry + 6, (uint8_t)(bytes >> 16));
    scp_mem_put8(entry + 7, (uint8_t)(bytes >> 24));

    /* Same blocks, read error for decode error */
    status = cut->tile[1].status;
    if (status & TS_DECODE_ERR) status = (status & ~(uint32_t)TS_DECODE_ERR) | TS_READ_ERR;
    EXPECT(frame->tile[1].status == status && frame->tile[1].blocks == cut->tile[1].blocks &&
               frame->tile[1].decoded_bytes == cut->tile[1].decoded_bytes &&
               frame->tile[1].final_qp == cut->tile[1].final_qp,
           "read fault at byte %u of %u: status 0x%x, %u blocks, against 0x%x, %u blocks cut", offset, bytes,
           frame->tile[1].status, frame->tile[1].blocks, cut->tile[1].status, cut->tile[1].blocks);
    EXPECT(frame->tile[1].status & TS_READ_ERR, "read fault at byte %u of %u: no read error, status 0x%x", offset,
           bytes, frame->tile[1].status);
    EXPECT(frame->tile[0].status == clean->tile[0].status && frame->tile[2].blocks == clean->tile[2].blocks,
           "read fault at byte %u: other tiles changed", offset);

    /* Written blocks are the clean tile's first blocks */
    got = image_span(&faulted, "tile 1 blocks");
    want = image_span(&cut_image, "tile 1 blocks");
    full = image_span(&clean_image, "tile 1 blocks");
    EXPECT((!got && !want) || (got && want && full && got->bytes == want->bytes && got->bytes <= full->bytes &&
                               !memcmp(got->data, want->data, got->bytes) &&
                               !memcmp(got->data, full->data, got->bytes)),
           "read fault at byte %u: written blocks differ", offset);
    if (frame->tile[1].blocks > 0 && frame->tile[1].blocks < clean->tile[1].blocks) partial++;
    scp_image_free(&faulted);
    scp_image_free(&cut_image);
  }
  EXPECT(partial > 4, "read fault cuts: only %d stop in mid-tile", partial);
  scp_image_free(&clean_image);
  scp_frame_free(cut);
  free(cut);
}

static void test_faults(void) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  scp_frame *clean = calloc(1, sizeof(scp_frame));
  scp_frame *frame = calloc(1, sizeof(scp_frame));
  scp_image image;
  scp_image faulted;
  uint64_t addr;
  int first;
  int k;
  int i;
  size_t b;

  printf("bus faults\n");

  /* Read fault in the coefficients of block 5 */
  base_params(p, 51);
  p[SCP_P_TILE_COLS] = 1;
  p[SCP_P_TILE_ROWS] = 1;
  p[SCP_P_BLOCKS] = 12;
  p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
  p[SCP_P_LW] = 3;
  p[SCP_P_LH] = 3;
  scp_model_make_encode(p, desc);
  encode_desc(clean, desc, &image);
  scp_image_free(&image);
  addr = input_block(clean, 0, 5) + 8 + 40;
  scp_model_add_fault(addr, addr, 1, 0);
  encode_desc(frame, desc, &faulted);
  scp_image_free(&faulted);
  EXPECT(frame->tile[0].status == TS_READ_ERR && frame->tile[0].blocks == 5,
         "read fault in block 5: status 0x%x, %u blocks", frame->tile[0].status, frame->tile[0].blocks);
  EXPECT(frame->frame_status == (FS_TILE_ERR | (TS_READ_ERR << 8)) && frame->irq == 3,
         "read fault: frame status 0x%x, irq %d", frame->frame_status, frame->irq);
  for (k = 0; k < 5; k++) {
    int same = clean->tile[0].blocks_data[k].qp == frame->tile[0].blocks_data[k].qp;
    for (i = 0; same && i < frame->tile[0].blocks_data[k].stored; i++) {
      same = clean->tile[0].blocks_data[k].level[i] == frame->tile[0].blocks_data[k].level[i];
    }
    EXPECT(same, "read fault: block %d before it differs from the clean frame", k);
  }
  scp_model_clear_faults();

  /* Read fault on a header two blocks after the tail escape */
  base_params(p, 52);
  p[SCP_P_TILE_COLS] = 1;
  p[SCP_P_TILE_ROWS] = 1;
  p[SCP_P_BLOCKS] = 24;
  p[SCP_P_CASE] = SCP_CASE_ESCAPE;
  scp_model_make_encode(p, desc);
  encode_desc(clean, desc, &image);
  scp_image_free(&image);
  first = -1;
  for (k = 0; k < clean->tile[0].block_count && first < 0; k++) {
    if (clean->tile[0].blocks_data[k].escaped) first = k;
  }
  EXPECT(first >= 0 && first + 2 < clean->tile[0].block_count, "escape frame escapes at %d", first);
  if (first >= 0 && first + 2 < clean->tile[0].block_count) {
    addr = input_block(clean, 0, first + 2);
    scp_model_add_fault(addr + 3, addr + 3, 1, 0);
    encode_desc(frame, desc, &faulted);
    scp_image_free(&faulted);
    EXPECT(frame->tile[0].status == (TS_READ_ERR | TS_ESCAPED) && frame->tile[0].escaped == 2 &&
               frame->tile[0].blocks == (uint32_t)first + 2,
           "read fault after the escape: status 0x%x, %u escaped, %u blocks", frame->tile[0].status,
           frame->tile[0].escaped, frame->tile[0].blocks);
    EXPECT(frame->tile[0].sub_bytes == clean->tile[0].sub_bytes - (clean->tile[0].escaped - 2),
           "read fault after the escape: %zu bytes, clean %zu", frame->tile[0].sub_bytes,
           clean->tile[0].sub_bytes);
    scp_model_clear_faults();
  }

  /* Write fault in the substream of tile 1, whose bytes the check must not expect */
  base_params(p, 53);
  scp_model_make_encode(p, desc);
  encode_desc(clean, desc, &image);
  scp_image_free(&image);
  addr = clean->stream_base + clean->tile[1].slot_offset + 4;
  scp_model_add_fault(addr, addr + 31, 0, 1);
  encode_desc(frame, desc, &faulted);
  EXPECT(frame->tile[1].status == TS_WRITE_ERR && frame->tile[0].status == 0,
         "write fault: tile status 0x%x and 0x%x", frame->tile[0].status, frame->tile[1].status);
  EXPECT(frame->frame_status == (FS_WRITE_ERR | FS_TILE_ERR | (TS_WRITE_ERR << 8)),
         "write fault: frame status 0x%x", frame->frame_status);
  for (i = 0; i < faulted.count; i++) {
    for (b = 0; b < faulted.span[i].bytes; b++) {
      uint64_t byte = faulted.span[i].addr + b;
      if (scp_fault_hits(byte, 1, 1)) continue;
      scp_mem_write64(byte, (unsigned long long)faulted.span[i].data[b] << (8 * (byte & 7)),
                      (unsigned char)(1u << (byte & 7)));
    }
  }
  scp_image_free(&faulted);
  i = scp_model_check_encode(desc, 0);
  EXPECT(i == 0, "write fault: %d mismatches with the faulted bytes dropped", i);
  scp_model_clear_faults();
  i = scp_model_check_encode(desc, 0);
  EXPECT(i > 0, "write fault: dropped bytes and error status not caught without the fault");

  /* Read fault on the first byte of tile 2's substream on decode */
  base_params(p, 54);
  scp_model_make_decode(p, desc);
  scp_frame_from_desc(clean, desc, 0);
  scp_image_init(&image);
  scp_decode_frame(clean, &image);
  scp_image_free(&image);
  addr = clean->stream_base + clean->tile[2].slot_offset + 4;
  scp_model_add_fault(addr, addr + 7, 1, 0);
  scp_frame_from_desc(frame, desc, 0);
  scp_image_init(&faulted);
  scp_decode_frame(frame, &faulted);
  scp_image_free(&faulted);
  EXPECT(frame->tile[2].status == TS_READ_ERR && frame->tile[2].blocks == 0 && frame->tile[2].decoded_bytes == 0,
         "decode read fault: status 0x%x, %u blocks, %u bytes", frame->tile[2].status, frame->tile[2].blocks,
         frame->tile[2].decoded_bytes);
  EXPECT(frame->tile[1].status == clean->tile[1].status && frame->tile[3].blocks == clean->tile[3].blocks,
         "decode read fault: other tiles changed");
  EXPECT(frame->frame_status == (FS_TILE_ERR | (TS_READ_ERR << 8)), "decode read fault: frame status 0x%x",
         frame->frame_status);
  scp_model_clear_faults();

  /* Read faults inside tile 1's substream against the substream cut at the fault */
  read_fault_cuts(desc, clean, frame);

  scp_frame_free(clean);
  scp_frame_free(frame);
  free(clean);
  free(frame);
}

/* Decode error order against read faults
 *
 * Each case codes a tile of five blocks whose block 3 holds one decode error, and the two
 * blocks ahead of it take 0 to 10 extra bypass bins, so that the error's deciding bin can be
 * moved onto the last bit before a byte boundary or onto the first bit after it. */

enum {
  ORDER_SIGN,
  ORDER_LW,
  ORDER_LH,
  ORDER_SIZE,
  ORDER_COMP,
  ORDER_TS_LEVEL,
  ORDER_LL_LW,
  ORDER_KINDS
};

static const char *const order_names[ORDER_KINDS] = {
    "+32768 sign before a second sign", "lw - 2 of 5", "lh - 2 of 6", "8x8 block past the decoded bytes",
    "component 3", "transform-skip +32768 before a second remainder", "lossless lw - 2 of 4"};

/* Bins of a Rice value, as the binarization gives them */
static int order_rice_bins(uint32_t value, int m) {
  int bins;
  int k = m + 1;
  if ((value >> m) < 6) return (int)(value >> m) + 1 + m;
  value -= 6u << m;
  bins = 6;
  while (value >= (1u << k)) {
    value -= 1u << k;
    bins++;
    k++;
  }
  return bins + 1 + k;
}

/* One 4x4 luma block, coded with the level at (0,0) or with cbf 0 */
static void order_block(scp_syntax *syn, scp_encoder *enc, scp_block *blk, int32_t level) {
  memset(blk, 0, sizeof(*blk));
  scp_block_shape(blk, 2, 2);
  blk->qp = syn->prev_qp;
  blk->cbf = level != 0;
  blk->level[0] = level;
  blk->last_scan = scp_last_scan(blk);
  scp_encode_block(syn, enc, blk);
}

/* A level at (0,0) whose bypass bins grow by pad and whose context bins stay the same */
static int32_t order_pad_level(const scp_syntax *syn, int pad) {
  if (syn->rice) return 10 + 2 * (pad << scp_ll_rice(syn->rice, syn->prev_qp));
  return 4 + 2 * pad;
}

static void order_header(scp_syntax *syn, scp_encoder *enc, int lw2, int lh2, int comp, uint64_t *mark,
                         int kind) {
  scp_enc_term(enc, 0);
  scp_enc_ctx(enc, &syn->ctx[CTX_ROW_START], 0);
  scp_enc_bypass_bits(enc, (uint32_t)lw2, 3);
  if (kind == ORDER_LW || kind == ORDER_LL_LW) *mark = enc->bitpos;
  scp_enc_bypass_bits(enc, (uint32_t)lh2, 3);
  if (kind == ORDER_LH || kind == ORDER_SIZE) *mark = enc->bitpos;
  scp_enc_bypass_bits(enc, (uint32_t)comp, 2);
  if (kind == ORDER_COMP) *mark = enc->bitpos;
  scp_enc_ctx(enc, &syn->ctx[CTX_QP_DELTA], 0);
  scp_enc_ctx(enc, &syn->ctx[CTX_CBF], 0);
}

/* Substream of one case with pad extra bins, and the decoder's bit index of the deciding bin */
static size_t order_craft(const int p[SCP_PARAM_SLOTS], int kind, int pad, uint8_t *data, size_t capacity,
                          uint64_t *decide) {
  scp_syntax syn;
  scp_encoder enc;
  scp_block *blk = calloc(1, sizeof(scp_block));
  uint64_t mark = 0;
  size_t bytes;

  if (!blk) abort();
  memset(&syn, 0, sizeof(syn));
  scp_ctx_init(syn.ctx, scp_tables[p[SCP_P_BANK]]);
  syn.quant = p[SCP_P_QUANT];
  syn.chroma = p[SCP_P_CHROMA];
  syn.ts_on = p[SCP_P_TS];
  syn.rice = p[SCP_P_QUANT] == 3 ? p[SCP_P_RICE] : 0;
  syn.prev_qp = syn.rice ? SCP_LL_QP : p[SCP_P_QP];
  memset(&enc, 0, sizeof(enc));
  scp_bitbuf_init(&enc.out);
  scp_enc_start(&enc);

  /* Blocks 0 to 2, the first two padded */
  order_block(&syn, &enc, blk, order_pad_level(&syn, pad < 5 ? pad : 5));
  order_block(&syn, &enc, blk, order_pad_level(&syn, pad < 5 ? 0 : pad - 5));
  order_block(&syn, &enc, blk, order_pad_level(&syn, 1));

  /* Block 3 */
  switch (kind) {
    case ORDER_SIGN:
      memset(blk, 0, sizeof(*blk));
      scp_block_shape(blk, 2, 2);
      blk->qp = syn.prev_qp;
      blk->cbf = 1;
      blk->level[15] = SCP_LEVEL_MIN_NEG;
      blk->level[0] = -1;
      blk->last_scan = scp_last_scan(blk);
      scp_encode_block(&syn, &enc, blk);
      mark = enc.bitpos - 1;
      break;
    case ORDER_TS_LEVEL:
      memset(blk, 0, sizeof(*blk));
      scp_block_shape(blk, 2, 2);
      blk->qp = syn.prev_qp;
      blk->cbf = 1;
      blk->ts = 1;
      blk->level[0] = SCP_LEVEL_MIN_NEG;
      blk->level[15] = 11;
      blk->last_scan = scp_last_scan(blk);
      scp_encode_block(&syn, &enc, blk);
      /* Pass 2 runs out at (3,3), whose whole level (11 - 2) >> 1 comes last */
      mark = enc.bitpos - (uint64_t)order_rice_bins(4, 1);
      break;
    case ORDER_LW:
      order_header(&syn, &enc, 5, 0, 0, &mark, kind);
      break;
    case ORDER_LH:
      order_header(&syn, &enc, 0, 6, 0, &mark, kind);
      break;
    case ORDER_SIZE:
      order_header(&syn, &enc, 1, 1, 0, &mark, kind);
      break;
    case ORDER_COMP:
      order_header(&syn, &enc, 0, 0, 3, &mark, kind);
      break;
    default:
      order_header(&syn, &enc, 4, 0, 0, &mark, kind);
      break;
  }

  /* Block 4 and the end of the tile */
  order_block(&syn, &enc, blk, order_pad_level(&syn, 2));
  scp_enc_term(&enc, 1);
  scp_enc_flush(&enc);
  bytes = enc.out.bytes;
  if (bytes + 64 > capacity) abort();
  memcpy(data, enc.out.data, bytes);
  memset(data + bytes, 0, 64);
  scp_bitbuf_free(&enc.out);
  free(blk);
  *decide = mark + 8;
  return bytes + 64;
}

static void order_put32(uint64_t addr, uint32_t value) {
  int i;
  for (i = 0; i < 4; i++) scp_mem_put8(addr + (uint64_t)i, (uint8_t)(value >> (8 * i)));
}

/* Tile status and blocks of tile 0 of desc with the substream data */
static void order_decode(const int desc[16], const uint8_t *data, size_t bytes, int64_t fault, uint32_t *status,
                         uint32_t *blocks) {
  scp_frame *frame = calloc(1, sizeof(scp_frame));
  uint64_t entry;
  uint64_t start;
  size_t i;
  if (!frame) abort();
  scp_frame_from_desc(frame, desc, 0);
  entry = frame->stream_base + 256;
  start = frame->stream_base + scp_mem_get32(entry) + 4;
  for (i = 0; i < bytes; i++) scp_mem_put8(start + i, data[i]);
  order_put32(start - 4, (uint32_t)bytes);
  order_put32(entry + 4, (uint32_t)bytes);
  if (fault >= 0) scp_model_add_fault(start + (uint64_t)fault, start + (uint64_t)fault + 7, 1, 0);
  scp_model_expect(desc, 0);
  scp_model_clear_faults();
  *status = (uint32_t)scp_model_tile_result(0, SCP_T_STATUS);
  *blocks = (uint32_t)scp_model_tile_result(0, SCP_T_BLOCKS);
  scp_frame_free(frame);
  free(frame);
}

static void test_decode_order(void) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  int kind;
  uint8_t data[512];

  printf("decode errors against read faults, at the deciding bin\n");
  for (kind = 0; kind < ORDER_KINDS; kind++) {
    int later;
    base_params(p, 61 + kind);
    p[SCP_P_TILE_COLS] = 1;
    p[SCP_P_TILE_ROWS] = 1;
    p[SCP_P_BLOCKS] = 5;
    p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
    p[SCP_P_LW] = 2;
    p[SCP_P_LH] = 2;
    p[SCP_P_QUANT] = 0;
    if (kind == ORDER_TS_LEVEL) p[SCP_P_TS] = 1;
    if (kind == ORDER_LL_LW) {
      p[SCP_P_QUANT] = 3;
      p[SCP_P_QP] = 0;
      p[SCP_P_RICE] = 3;
    }
    EXPECT(scp_model_make_decode(p, desc) == 0, "%s: frame refused", order_names[kind]);

    /* Without a fault, only the error of block 3 */
    {
      uint64_t decide;
      uint32_t status;
      uint32_t blocks;
      size_t bytes = order_craft(p, kind, 0, data, sizeof(data), &decide);
      order_decode(desc, data, bytes, -1, &status, &blocks);
      EXPECT(status == TS_DECODE_ERR && blocks == 3, "%s without a fault: status 0x%x, %u blocks",
             order_names[kind], status, blocks);
    }

    /* The deciding bin on the last bit before the fault, then on its first bit */
    for (later = 0; later < 2; later++) {
      uint64_t decide;
      uint64_t cut;
      uint32_t status;
      uint32_t blocks;
      uint32_t want = later ? TS_READ_ERR : TS_DECODE_ERR;
      size_t bytes;
      int pad;
      order_craft(p, kind, 0, data, sizeof(data), &decide);
      pad = (int)((later ? 8 : 7) + 8 - decide % 8) % 8;
      bytes = order_craft(p, kind, pad, data, sizeof(data), &decide);
      cut = later ? decide / 8 : (decide + 1) / 8;
      EXPECT(decide % 8 == (later ? 0u : 7u), "%s: deciding bit %llu after a pad of %d", order_names[kind],
             (unsigned long long)decide, pad);
      order_decode(desc, data, bytes, (int64_t)cut, &status, &blocks);
      EXPECT(status == want && blocks == 3, "%s, deciding bit %llu, read fault from byte %llu: status 0x%x, %u blocks",
             order_names[kind], (unsigned long long)decide, (unsigned long long)cut, status, blocks);

      /* The same substream ending at the fault */
      order_decode(desc, data, (size_t)cut, -1, &status, &blocks);
      EXPECT(status == TS_DECODE_ERR && blocks == 3, "%s, deciding bit %llu, %llu bytes: status 0x%x, %u blocks",
             order_names[kind], (unsigned long long)decide, (unsigned long long)cut, status, blocks);
    }
  }
}

/* Forward transform and pictures of the rate-distortion measurement */
static void test_transform(void) {
  static uint16_t samples[64 * 64];
  scp_plane plane;
  scp_plane picture[3];
  scp_plane again[3];
  scp_block *blk = calloc(1, sizeof(scp_block));
  int shape;
  int kind;
  int i;

  if (!blk) abort();
  printf("forward transform and camera-like pictures\n");
  plane.width = 64;
  plane.height = 64;
  plane.sample = samples;

  for (shape = 0; shape < 25; shape++) {
    int lw = 2 + shape / 5;
    int lh = 2 + shape % 5;
    int others = 0;
    double energy = 0;
    double coef_energy = 0;

    /* Take a flat block to its DC alone, at 2^(15 - B) a sample unit */
    for (i = 0; i < 64 * 64; i++) samples[i] = 512 + 100;
    scp_block_shape(blk, lw, lh);
    scp_forward_dct(&plane, 0, 0, 10, blk);
    for (i = 1; i < blk->stored; i++) others += blk->coef[i] != 0;
    EXPECT(blk->coef[0] == 3200 && others == 0, "flat %dx%d block: DC %d, %d others nonzero", 4 << (lw - 2),
           4 << (lh - 2), blk->coef[0], others);

    /* Keep the energy of a random block without zero-out, within rounding */
    if (lw > 5 || lh > 5) continue;
    for (i = 0; i < 64 * 64; i++) samples[i] = (uint16_t)draw(1024);
    scp_forward_dct(&plane, 0, 0, 10, blk);
    for (i = 0; i < blk->stored; i++) {
      double residual = (double)samples[(i >> lw) * 64 + (i & ((1 << lw) - 1))] - 512;
      energy += residual * residual * 1024.0 / (double)blk->stored;
      coef_energy += (double)blk->coef[i] * blk->coef[i];
    }
    EXPECT(fabs(coef_energy - energy) <= 0.5 * blk->stored + 2 * sqrt(energy * blk->stored),
           "random %dx%d block: coefficient energy %.0f against %.0f", 4 << (lw - 2), 4 << (lh - 2),
           coef_energy, energy);
  }

  /* Draw every picture twice from its seed, within the sample range */
  for (kind = 0; kind < SCP_PICTURE_KINDS; kind++) {
    int c;
    int same = 1;
    int inside = 1;
    scp_picture_make(kind, 7, 10, 128, 64, picture);
    scp_picture_make(kind, 7, 10, 128, 64, again);
    for (c = 0; c < 3; c++) {
      EXPECT(picture[c].width == (c ? 64 : 128) && picture[c].height == 64, "picture %s plane %d is %dx%d",
             scp_picture_name(kind), c, picture[c].width, picture[c].height);
      for (i = 0; i < picture[c].width * picture[c].height; i++) {
        same &= picture[c].sample[i] == again[c].sample[i];
        inside &= picture[c].sample[i] < 1024;
      }
    }
    EXPECT(same && inside, "picture %s: repeatable %d, inside the 10-bit range %d", scp_picture_name(kind), same,
           inside);
    EXPECT(scp_picture_kind(scp_picture_name(kind)) == kind, "picture %s: name not found", scp_picture_name(kind));
    scp_picture_free(picture);
    scp_picture_free(again);
  }
  free(blk);
}

/* Transform skip */

static const int ts_scale[6] = {40, 45, 51, 57, 64, 72};

/* Equation (5) written out again, with the QP floor */
static int ts_reconstruct(int qp, int32_t level) {
  int floor_qp = qp < 4 ? 4 : qp;
  int64_t t = (((int64_t)ts_scale[floor_qp % 6] << (floor_qp / 6 + 4)) * level + 512) >> 10;
  return t < -32768 ? -32768 : t > 32767 ? 32767 : (int)t;
}

/* Context sequence and bypass bins of one transform-skip block coded in a frame with the enable */
static int ts_trace_block(int lw, int lh, int comp, const int *raster, int count, int *trace,
                          int *bypass) {
  scp_block *blk = calloc(1, sizeof(scp_block));
  scp_syntax *syn = calloc(1, sizeof(scp_syntax));
  scp_encoder enc;
  int i;

  scp_ctx_init(syn->ctx, scp_tables[0]);
  syn->chroma = 2;
  syn->ts_on = 1;
  scp_block_shape(blk, lw, lh);
  blk->comp = comp;
  blk->ts = 1;
  for (i = 0; i < count; i += 2) blk->level[raster[i]] = raster[i + 1];
  blk->last_scan = scp_last_scan(blk);
  blk->cbf = 1;
  memset(&enc, 0, sizeof(enc));
  enc.trace = trace;
  enc.trace_capacity = 256;
  enc.trace_base = syn->ctx;
  scp_enc_start(&enc);
  scp_encode_block(syn, &enc, blk);
  scp_bitbuf_free(&enc.out);
  free(blk);
  free(syn);
  *bypass = (int)enc.bypass_bins;
  return enc.trace_count;
}

static void test_ts_hand_worked(void) {
  /* 1 at (0,0), -3 at (1,0) and 12 at (0,1): the budget runs out before the gt3 of -3 */
  static const int levels[6] = {0, 1, 1, -3, 4, 12};
  static const int luma[32] = {308, 309, 306, 310, 60,  384, 390, 61,  385, 391, 396,
                               61,  385, 391, 396, 61,  62,  61,  60,  60,  60,  60,
                               60,  60,  60,  60,  60,  60,  66,  398, 400, 402};
  /* 8x8 with groups 1 and 3 coded, and neighbours of both signs */
  static const int groups[12] = {32, -2, 40, -1, 33, 3, 41, 1, 36, 1};
  static const int groups_luma[54] = {308, 309, 306, 310, 224, 224, 60,  384, 390, 396, 61,
                                      386, 391, 61,  386, 391, 396, 61,  62,  384, 392, 61,
                                      60,  61,  61,  60,  60,  60,  60,  60,  60,  60,  66,
                                      66,  224, 225, 60,  384, 390, 61,  61,  60,  60,  60,
                                      60,  60,  60,  60,  60,  60,  60,  60,  60,  60};
  /* Sixteen levels of 5: seven positions in pass 1, nine in the bypass pass */
  static const int fives[32] = {0, 5, 1, 5, 2, 5, 3, 5, 4, 5, 5, 5, 6, 5, 7, 5,
                                8, 5, 9, 5, 10, 5, 11, 5, 12, 5, 13, 5, 14, 5, 15, 5};
  static const int fives_luma[32] = {308, 309, 306, 310, 60,  384, 390, 396, 61,  385, 391,
                                     396, 61,  385, 391, 396, 61,  385, 391, 396, 62,  385,
                                     392, 396, 61,  385, 391, 396, 61,  385, 391, 396};
  int chroma[32];
  int trace[256];
  int bypass;
  int cfg[8];
  int in[1024];
  int out[1024];
  int count;
  int i;

  printf("transform skip worked by hand\n");
  count = ts_trace_block(2, 2, 0, levels, 6, trace, &bypass);
  expect_trace("4x4 transform skip luma", trace, count, luma, 32);
  EXPECT(bypass == 8 + 2 + 2, "4x4 transform skip took %d bypass bins", bypass);
  count = ts_trace_block(3, 3, 0, groups, 10, trace, &bypass);
  expect_trace("8x8 transform skip groups", trace, count, groups_luma, 54);
  EXPECT(bypass == 8, "8x8 transform skip took %d bypass bins", bypass);
  count = ts_trace_block(2, 2, 0, fives, 32, trace, &bypass);
  expect_trace("4x4 transform skip bypass pass", trace, count, fives_luma, 32);
  EXPECT(bypass == 8 + 7 * 2 + 9 * 5, "4x4 transform skip bypass pass took %d bypass bins", bypass);

  /* Chroma moves every residual context by its chroma offset */
  for (i = 0; i < 32; i++) {
    int ctx = luma[i];
    if (ctx == 306 || ctx == 310 || ctx == 66 || ctx == 396 || ctx >= 398) ctx += 1;
    else if (ctx >= 60 && ctx < 66) ctx += 3;
    else if (ctx >= 384 && ctx < 396) ctx += 3;
    chroma[i] = ctx;
  }
  count = ts_trace_block(2, 2, 1, levels, 6, trace, &bypass);
  expect_trace("4x4 transform skip chroma", trace, count, chroma, 32);

  /* Step 1 up to QP 4, so levels equal samples and come back exactly */
  memset(cfg, 0, sizeof(cfg));
  cfg[SCP_U_LW] = 5;
  cfg[SCP_U_LH] = 2;
  for (i = 0; i < 128; i++) in[i] = (i & 1 ? -1 : 1) * (int)((i * 2654435761u) % 32768u);
  in[5] = -32768;
  for (cfg[SCP_U_QP] = 0; cfg[SCP_U_QP] <= 4; cfg[SCP_U_QP]++) {
    int same = 1;
    EXPECT(scp_model_ts_quantize(cfg, in, out) == 128, "ts quantize count");
    for (i = 0; i < 128; i++) same &= out[i] == in[i];
    EXPECT(same, "ts levels differ from samples at QP %d", cfg[SCP_U_QP]);
    scp_model_ts_dequantize(cfg, out, out);
    for (i = 0, same = 1; i < 128; i++) same &= out[i] == in[i];
    EXPECT(same, "ts reconstruction differs from samples at QP %d", cfg[SCP_U_QP]);
  }

  /* QP 10 halves: (3 * 2^26 + 171 * 2^18) >> 27 is 1, and 1 comes back as 2 */
  cfg[SCP_U_QP] = 10;
  in[0] = 3;
  in[1] = -4;
  in[2] = 32767;
  scp_model_ts_quantize(cfg, in, out);
  EXPECT(out[0] == 1 && out[1] == -2 && out[2] == 16383, "ts quantize at QP 10: %d %d %d", out[0],
         out[1], out[2]);
  scp_model_ts_dequantize(cfg, out, out);
  EXPECT(out[0] == 2 && out[1] == -4 && out[2] == 32766, "ts dequantize at QP 10: %d %d %d", out[0],
         out[1], out[2]);

  /* QP 63 against the formula, and the clip */
  cfg[SCP_U_QP] = 63;
  memset(in, 0, sizeof(in));
  in[0] = 1;
  in[1] = -40000;
  in[2] = 200;
  scp_model_ts_dequantize(cfg, in, out);
  EXPECT(out[0] == ts_reconstruct(63, 1) && out[0] == 912 && out[1] == -32768 && out[2] == 32767,
         "ts dequantize at QP 63: %d %d %d", out[0], out[1], out[2]);

  /* Bound of a 4x4 block: 7 (32 + 1 + 28) + 40, then byp of 1, -3, 12 and 13 zeros */
  memset(in, 0, sizeof(in));
  in[0] = 1;
  in[1] = -3;
  in[4] = 12;
  EXPECT(scp_model_ts_wbound(2, 2, in) == 7 * 61 + 40 + 14 + 16 + 20 + 13 * 6, "ts bound %d",
         scp_model_ts_wbound(2, 2, in));
  EXPECT(scp_model_ts_wbound(6, 2, in) == -1, "ts bound of a 64 dimension");

  /* 8x8 with one level of 1: four group flags, and 3 + 15 bins and byp of one coded group */
  memset(in, 0, sizeof(in));
  in[63] = -1;
  EXPECT(scp_model_ts_wbound(3, 3, in) == 7 * (32 + 4 + 18) + 40 + 14 + 15 * 6, "sparse ts bound %d",
         scp_model_ts_wbound(3, 3, in));

  /* 32x32 with one level: the bound over all groups was 19,408 bits */
  memset(in, 0, sizeof(in));
  in[500] = 1;
  EXPECT(scp_model_ts_wbound(5, 5, in) == 7 * (32 + 64 + 18) + 40 + 14 + 15 * 6, "32x32 ts bound %d",
         scp_model_ts_wbound(5, 5, in));
}

/* The lane session on a TCQ overlay tile, transform-skip blocks by their input flag */
static void test_ts_lane(void) {
  static int coefs[1024];
  static int levels[1024];
  static int got[1024];
  static const int weights[64] = {0};
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  int cfg[8];
  int info[8];
  int shadow[208];
  int expected_shadow[208];
  uint64_t data;
  int mismatches = 0;
  int ts_blocks = 0;
  int k;

  printf("lane session on a TCQ overlay tile\n");
  base_params(p, 45000);
  p[SCP_P_SHAPE] = SCP_SHAPE_OVERLAY;
  p[SCP_P_TS] = 1;
  p[SCP_P_QUANT] = QUANT_TCQ;
  p[SCP_P_QP] = 12;
  p[SCP_P_BLOCKS] = 24;
  scp_model_make_encode(p, desc);
  scp_model_expect(desc, 0);
  data = 0x0100000000ull + scp_mem_get32(0x0100000000ull);
  scp_model_lane_start(0, 2, 12);
  scp_model_lane_set_ts(1);
  for (k = 0; scp_model_block_info(0, k, info) > 0 && !info[SCP_B_ESCAPED]; k++) {
    int flagged = (scp_mem_get8(data + 3) >> 1) & 1;
    int n;
    int i;
    memset(cfg, 0, sizeof(cfg));
    cfg[SCP_U_LW] = info[SCP_B_LW];
    cfg[SCP_U_LH] = info[SCP_B_LH];
    cfg[SCP_U_QP] = info[SCP_B_QP];
    cfg[SCP_U_BIT_DEPTH] = 10;
    cfg[SCP_U_QUANT] = QUANT_TCQ;
    cfg[SCP_U_COMP] = info[SCP_B_COMP];
    cfg[SCP_U_ROW_START] = info[SCP_B_ROW_START];
    n = scp_model_block_input(0, k, coefs);
    scp_model_block_levels(0, k, levels);
    scp_model_block_shadow(0, k, expected_shadow);
    if (flagged) {
      scp_model_lane_ts_block(cfg, coefs, got, shadow);
    } else {
      scp_model_lane_block(cfg, weights, coefs, got, shadow);
    }
    for (i = 0; i < n; i++) mismatches += got[i] != levels[i];
    for (i = 0; i < 208; i++) mismatches += shadow[i] != expected_shadow[i];
    ts_blocks += flagged;
    data += 8 + 2 * (uint64_t)n;
  }
  EXPECT(ts_blocks > 4 && mismatches == 0, "lane session differs from the frame in %d values, %d ts blocks",
         mismatches, ts_blocks);
  scp_model_lane_set_ts(0);
  memset(cfg, 0, sizeof(cfg));
  cfg[SCP_U_LW] = 2;
  cfg[SCP_U_LH] = 2;
  cfg[SCP_U_BIT_DEPTH] = 10;
  EXPECT(scp_model_lane_ts_block(cfg, coefs, got, shadow) == -2, "ts lane block without the enable");
}

/* Transform-skip and transform blocks in one tile, through syntax, coder and parser */
static void test_ts_blocks(void) {
  int round;
  long blocks = 0;
  long bypass_blocks = 0;
  long limit_levels = 0;
  printf("transform-skip block round trip, every shape, random levels and tables\n");

  for (round = 0; round < 3000; round++) {
    int count = 1 + (int)draw(6);
    scp_block *blk = calloc((size_t)count, sizeof(scp_block));
    scp_block *got = calloc(1, sizeof(scp_block));
    scp_syntax *syn_enc = calloc(1, sizeof(scp_syntax));
    scp_syntax *syn_dec = calloc(1, sizeof(scp_syntax));
    uint32_t table[SCP_TABLE_ENTRIES];
    scp_qparams qp;
    scp_encoder enc;
    scp_decoder dec;
    int chroma = (int)draw(4);
    int k;
    int i;

    for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
      table[i] = (round & 1) ? (1 + draw(32766)) | draw(8) << 16 | (4 + draw(4)) << 20 : 0x00744000u;
    }
    scp_ctx_init(syn_enc->ctx, table);
    scp_ctx_init(syn_dec->ctx, table);
    memset(&qp, 0, sizeof(qp));
    qp.bit_depth = 10;
    qp.quant = (int)draw(3);
    syn_enc->quant = syn_dec->quant = qp.quant;
    syn_enc->chroma = syn_dec->chroma = chroma;
    syn_enc->ts_on = syn_dec->ts_on = 1;

    memset(&enc, 0, sizeof(enc));
    scp_bitbuf_init(&enc.out);
    scp_enc_start(&enc);
    for (k = 0; k < count; k++) {
      int shape = (round * 5 + k) % 16;
      int kind = (int)draw(4);
      uint64_t start_bits = enc.bitpos;
      uint64_t start_ctx = enc.ctx_bins;
      uint64_t start_bins = enc.bins;
      uint64_t start_bypass = enc.bypass_bins;
      scp_block_shape(&blk[k], 2 + shape / 4, 2 + shape % 4);
      blk[k].comp = chroma ? (int)draw(3) : 0;
      blk[k].qp = (int)draw(64);
      blk[k].ts = draw(4) != 0;

      /* Zero groups, small levels, large levels and the 16-bit limits */
      for (i = 0; i < blk[k].stored; i++) {
        int32_t magnitude = kind == 0 ? (int32_t)draw(3) : kind == 1 ? (int32_t)draw(12)
                            : kind == 2 ? (int32_t)draw(40000) : (draw(3) ? 0 : (int32_t)draw(20));
        if (magnitude > 32768) magnitude = 32768;
        blk[k].level[i] = draw(2) ? -magnitude : (magnitude == 32768 ? 32767 : magnitude);
        if (kind == 3 && draw(8) == 0) blk[k].level[i] = 0;
        limit_levels += blk[k].level[i] == -32768 || blk[k].level[i] == 32767;
      }
      if (kind == 3 && blk[k].stored > 16) {
        int g = (int)draw((uint32_t)(blk[k].stored >> 4));
        for (i = 0; i < blk[k].stored; i++) {
          scp_pos p = scp_scan_pos(blk[k].lws, blk[k].lhs, i);
          if (i >> 4 != g) blk[k].level[(p.y << blk[k].lws) + p.x] = 0;
        }
      }
      blk[k].last_scan = scp_last_scan(&blk[k]);
      blk[k].cbf = blk[k].last_scan >= 0;

      /* Transform blocks take their levels from the frame's quantizer, which sign hiding needs */
      if (!blk[k].ts) {
        random_coefs(&blk[k]);
        if (qp.quant == QUANT_TCQ) {
          scp_trellis_block(&qp, &blk[k], syn_enc->ctx, 0, NULL);
        } else {
          scp_quantize(&qp, &blk[k]);
        }
      }
      if (!blk[k].cbf) blk[k].ts = 0;
      blk[k].wbound = scp_wbound(&blk[k]);
      scp_encode_block(syn_enc, &enc, &blk[k]);

      EXPECT(enc.bitpos - start_bits <= blk[k].wbound, "ts block used %llu bits, bound %u",
             (unsigned long long)(enc.bitpos - start_bits), blk[k].wbound);
      EXPECT(blk[k].ctx_bins <= (7 * blk[k].stored) >> 2, "ts block took %d budget bins of %d",
             blk[k].ctx_bins, (7 * blk[k].stored) >> 2);
      EXPECT(enc.bins - start_bins == enc.ctx_bins - start_ctx + enc.bypass_bins - start_bypass + 1,
             "bins of a block are not its context, bypass and tail bins");
      bypass_blocks += blk[k].ts && blk[k].pass3_scan >= 0;
      blocks += blk[k].ts;
    }
    scp_enc_term(&enc, 1);
    scp_enc_flush(&enc);
    EXPECT(!enc.range_fault, "encoder range fault, round %d", round);

    scp_dec_start(&dec, enc.out.data, enc.out.bytes);
    for (k = 0; k < count; k++) {
      int result = scp_decode_block(syn_dec, &dec, got, 1u << 20);
      int same = result == 0 && got->lw == blk[k].lw && got->lh == blk[k].lh &&
                 got->comp == blk[k].comp && got->ts == blk[k].ts && got->ctx_bins == blk[k].ctx_bins;
      for (i = 0; same && i < blk[k].stored; i++) same = got->level[i] == blk[k].level[i];
      EXPECT(same, "round %d block %d (%dx%d, ts %d) decoded differently", round, k, 1 << blk[k].lw,
             1 << blk[k].lh, blk[k].ts);
      if (!same) break;
    }
    EXPECT(scp_dec_term(&dec) == 1 && !dec.error && !dec.range_fault, "end of tile, round %d", round);
    EXPECT(dec.ctx_bins == enc.ctx_bins && dec.bypass_bins == enc.bypass_bins && dec.bins == enc.bins,
           "decoder counted other bins than the encoder, round %d", round);

    scp_bitbuf_free(&enc.out);
    free(blk);
    free(got);
    free(syn_enc);
    free(syn_dec);
  }
  printf("  %ld transform-skip blocks, %ld reaching the bypass pass, %ld levels at the limits\n", blocks,
         bypass_blocks, limit_levels);
  EXPECT(bypass_blocks > 0 && limit_levels > 0, "bypass pass or level limits not reached");
}

/* Levels of a synthetic overlay block: empty, a few samples, text strokes or full-scale samples */
static void overlay_levels(scp_block *blk, int style, int32_t peak) {
  int ws = 1 << blk->lws;
  int hs = 1 << blk->lhs;
  int i;

  memset(blk->level, 0, sizeof(blk->level));
  if (style == 1) {
    int count = 1 + (int)draw(3);
    for (i = 0; i < count; i++) blk->level[draw((uint32_t)blk->stored)] = draw(2) ? peak : -peak;
  } else if (style == 2) {
    int strokes = 1 + (int)draw(4);
    for (i = 0; i < strokes; i++) {
      int vertical = (int)draw(2);
      int at = (int)draw((uint32_t)(vertical ? ws : hs));
      int thick = 1 + (int)draw(3);
      int from = (int)draw((uint32_t)(vertical ? hs : ws));
      int to = from + 1 + (int)draw((uint32_t)(vertical ? hs : ws));
      int32_t value = draw(2) ? peak : -peak;
      int a;
      int b;
      for (a = at; a < at + thick && a < (vertical ? ws : hs); a++) {
        for (b = from; b < to && b < (vertical ? hs : ws); b++) {
          int x = vertical ? a : b;
          int y = vertical ? b : a;
          blk->level[y * ws + x] = value;
          /* Soften one side of the stroke as an anti-aliased edge */
          if (a == at && a > 0 && draw(2)) blk->level[y * ws + x - (vertical ? 1 : ws)] = value / 2;
        }
      }
    }
  } else if (style == 3) {
    for (i = 0; i < blk->stored; i++) {
      uint32_t r = draw(8);
      int32_t magnitude = r == 0 ? 32767 : r == 1 ? 0 : (int32_t)draw(32768);
      blk->level[i] = draw(2) ? -magnitude : magnitude;
      if (r == 0 && draw(2)) blk->level[i] = -32768;
    }
  }
}

/* Bits of every transform-skip block of synthetic overlay tiles against its bound W, with
   hostile tables whose every bin that disagrees with the table costs close to 7 bits */
static void test_ts_bound(void) {
  static const int shapes[][2] = {{5, 5}, {5, 5}, {4, 4}, {3, 3}, {2, 2}, {5, 3}, {2, 5}, {4, 2}};
  long blocks = 0;
  long saturated = 0;
  long violations = 0;
  double worst = 0.0;
  double bits_all = 0.0;
  double bound_all = 0.0;
  double earlier_all = 0.0;
  int tile;

  printf("transform-skip bound against coded bits, synthetic overlay tiles and 15-bit blocks\n");
  for (tile = 0; tile < 1200; tile++) {
    int count = 8 + (int)draw(24);
    scp_block *blk = calloc(1, sizeof(scp_block));
    scp_syntax *syn = calloc(1, sizeof(scp_syntax));
    uint32_t table[SCP_TABLE_ENTRIES];
    int32_t peak;
    scp_encoder enc;
    int k;
    int i;

    /* Default, random and hostile tables */
    for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
      uint32_t hostile = (draw(2) ? 0x7FFFu : 0u) | 15u << 16 | 15u << 20;
      table[i] = tile % 3 == 0 ? scp_tables[0][i]
                 : tile % 3 == 1 ? (1 + draw(32766)) | draw(16) << 16 | draw(16) << 20
                                 : hostile;
    }
    scp_ctx_init(syn->ctx, table);
    syn->chroma = (int)draw(4);
    syn->ts_on = 1;
    syn->prev_qp = 4;
    peak = tile % 4 == 0 ? 32767 : tile % 4 == 1 ? 1 + (int32_t)draw(255) : 1 + (int32_t)draw(32767);

    memset(&enc, 0, sizeof(enc));
    scp_bitbuf_init(&enc.out);
    scp_enc_start(&enc);
    for (k = 0; k < count; k++) {
      const int *shape = shapes[draw(8)];
      uint32_t r = draw(16);
      int style = r < 8 ? 0 : r < 11 ? 1 : r < 15 ? 2 : 3;
      uint64_t start = enc.bitpos;
      uint64_t bits;

      memset(blk, 0, sizeof(*blk));
      scp_block_shape(blk, shape[0], shape[1]);
      blk->comp = syn->chroma ? (int)draw(3) : 0;
      blk->row_start = k == 0;
      blk->qp = 4 + (int)draw(2);
      overlay_levels(blk, style, peak);
      blk->last_scan = scp_last_scan(blk);
      blk->cbf = blk->last_scan >= 0;
      blk->ts = blk->cbf;
      blk->wbound = scp_wbound(blk);
      scp_encode_block(syn, &enc, blk);
      bits = enc.bitpos - start;
      if (!blk->ts) continue;

      blocks++;
      saturated += blk->ctx_bins + 4 > (7 * blk->stored) >> 2;
      violations += bits > blk->wbound;
      EXPECT(bits <= blk->wbound, "tile %d block %d (%dx%d, style %d) used %llu bits, bound %u", tile, k,
             1 << blk->lw, 1 << blk->lh, style, (unsigned long long)bits, blk->wbound);
      EXPECT(blk->wbound <= scp_wbound_all_groups(blk), "bound %u above the bound over all groups %u",
             blk->wbound, scp_wbound_all_groups(blk));
      if ((double)bits / blk->wbound > worst) worst = (double)bits / blk->wbound;
      bits_all += (double)bits;
      bound_all += blk->wbound;
      earlier_all += scp_wbound_all_groups(blk);
    }
    scp_enc_term(&enc, 1);
    scp_enc_flush(&enc);
    EXPECT(!enc.range_fault, "encoder range fault, tile %d", tile);
    scp_bitbuf_free(&enc.out);
    free(blk);
    free(syn);
  }
  printf("  %ld transform-skip blocks (%ld at the budget), %ld above the bound, largest bits/W %.3f\n",
         blocks, saturated, violations, worst);
  printf("  coded bits %.0f, bound over coded groups %.0f, bound over all groups %.0f\n", bits_all, bound_all,
         earlier_all);
  EXPECT(blocks > 10000 && saturated > 100, "too few blocks or none at the budget");
}

/* Encode, decode and compare an overlay frame, block by block */
static long ts_shapes[4][4];
static double ts_worst_ratio;

static int ts_round_trip(const int p[SCP_PARAM_SLOTS], long *ts_blocks, long *bins) {
  int desc[16];
  int dec_desc[16];
  scp_frame *enc = calloc(1, sizeof(scp_frame));
  scp_frame *dec = calloc(1, sizeof(scp_frame));
  scp_image image;
  scp_image out;
  uint64_t coef_size;
  int t;
  int ok = 1;

  if (scp_model_make_encode(p, desc)) {
    free(enc);
    free(dec);
    return 0;
  }
  scp_frame_from_desc(enc, desc, 0);
  scp_image_init(&image);
  scp_encode_frame(enc, &image);
  if (enc->frame_status & 0xFF) {
    printf("  frame refused with status 0x%x\n", enc->frame_status);
    ok = 0;
    goto done;
  }
  scp_image_store(&image);
  EXPECT(scp_get_le(image.span[0].data + 4, 2) == (uint64_t)(1 + enc->ts_on) &&
             image.span[0].data[36] == enc->ts_on,
         "header version %u and byte 36 %u with transform skip %d",
         (unsigned)scp_get_le(image.span[0].data + 4, 2), image.span[0].data[36], enc->ts_on);

  coef_size = 16 * (uint64_t)enc->tiles;
  for (t = 0; t < enc->tiles; t++) coef_size += enc->tile[t].decoded_bytes;
  memset(dec_desc, 0, sizeof(dec_desc));
  dec_desc[0] = 1 | (desc[0] & 2);
  dec_desc[4] = 0x40000000;
  dec_desc[6] = desc[6];
  dec_desc[7] = desc[7];
  dec_desc[10] = desc[10] + 0x2000;
  dec_desc[11] = desc[11];
  dec_desc[12] = (int)(SCP_HEADER_BYTES + enc->tiles * enc->cap);
  dec_desc[13] = (int)coef_size;
  scp_frame_from_desc(dec, dec_desc, 0);
  scp_image_init(&out);
  scp_decode_frame(dec, &out);

  EXPECT(dec->frame_status == enc->frame_status && dec->ts_on == enc->ts_on,
         "decode status 0x%x, encode status 0x%x", dec->frame_status, enc->frame_status);
  EXPECT(dec->bins == enc->bins && dec->ctx_bins == enc->ctx_bins && dec->bypass_bins == enc->bypass_bins,
         "decoder counted %llu bins, encoder %llu", (unsigned long long)dec->bins,
         (unsigned long long)enc->bins);
  EXPECT(dec->ts_blocks == enc->ts_blocks, "%u ts blocks decoded, %u coded", dec->ts_blocks, enc->ts_blocks);
  *ts_blocks += enc->ts_blocks;
  *bins += (long)enc->bins;
  for (t = 0; t < enc->tiles; t++) {
    const scp_tile *a = &enc->tile[t];
    const scp_tile *b = &dec->tile[t];
    const uint8_t *written = NULL;
    uint64_t block_bins = 0;
    uint64_t offset = 0;
    int i;
    int k;
    EXPECT(!a->range_fault && !b->range_fault, "range fault in tile %d", t);
    EXPECT(a->blocks == b->blocks && a->decoded_bytes == b->decoded_bytes,
           "tile %d: %u blocks %u bytes coded, %u blocks %u bytes decoded", t, a->blocks,
           a->decoded_bytes, b->blocks, b->decoded_bytes);
    if (a->blocks != b->blocks) {
      ok = 0;
      continue;
    }
    for (i = 0; i < out.count; i++) {
      char label[32];
      snprintf(label, sizeof(label), "tile %d blocks", t);
      if (!strcmp(out.span[i].label, label)) written = out.span[i].data;
    }
    for (k = 0; k < b->block_count; k++) {
      const scp_block *x = &a->blocks_data[k];
      const scp_block *y = &b->blocks_data[k];
      uint64_t bits = x->bitpos - (k ? a->blocks_data[k - 1].bitpos : 0);
      int same = x->lw == y->lw && x->lh == y->lh && x->comp == y->comp && x->escaped == y->escaped;
      for (i = 0; same && !x->escaped && i < x->stored; i++) same = x->level[i] == y->level[i];
      if (!same) ok = 0;
      EXPECT(same, "tile %d block %d differs after decode", t, k);
      if (x->escaped) {
        EXPECT(!y->ts && (!written || !(written[offset + 3] & 2)), "escaped block %d written as ts", k);
        offset += 8 + 2 * (uint64_t)y->stored;
        continue;
      }
      EXPECT(x->ts == y->ts && (!written || ((written[offset + 3] >> 1) & 1) == y->ts),
             "tile %d block %d: ts %d coded, %d decoded, flag written %d", t, k, x->ts, y->ts,
             written ? (written[offset + 3] >> 1) & 1 : -1);
      EXPECT(!x->ts || x->cbf, "ts block with cbf 0");
      EXPECT(bits <= x->wbound, "tile %d block %d used %llu bits, bound %u", t, k,
             (unsigned long long)bits, x->wbound);
      if (x->ts && (double)bits / x->wbound > ts_worst_ratio) ts_worst_ratio = (double)bits / x->wbound;
      EXPECT(x->bins == y->bins && x->coded_ctx_bins == y->coded_ctx_bins &&
                 x->coded_bypass_bins == y->coded_bypass_bins &&
                 x->bins == x->coded_ctx_bins + x->coded_bypass_bins + 1,
             "tile %d block %d bins %u ctx %u bypass %u, decoded %u %u %u", t, k, x->bins, x->coded_ctx_bins,
             x->coded_bypass_bins, y->bins, y->coded_ctx_bins, y->coded_bypass_bins);
      block_bins += x->bins;
      if (x->ts) {
        int cfg[8];
        int levels[1024];
        int in[1024];
        int rebuilt = 1;
        memset(cfg, 0, sizeof(cfg));
        cfg[SCP_U_LW] = x->lw;
        cfg[SCP_U_LH] = x->lh;
        cfg[SCP_U_QP] = x->qp;
        cfg[SCP_U_COMP] = x->comp;
        for (i = 0; i < x->stored; i++) in[i] = x->coef[i];
        scp_model_ts_quantize(cfg, in, levels);
        for (i = 0; i < x->stored; i++) {
          rebuilt &= levels[i] == x->level[i];
          rebuilt &= y->out[i] == ts_reconstruct(y->qp, y->level[i]);
          if (written) rebuilt &= (int16_t)scp_get_le(written + offset + 8 + 2 * i, 2) == y->out[i];
        }
        EXPECT(rebuilt, "tile %d block %d: ts levels or equation (5) differ", t, k);
        EXPECT(x->ctx_bins <= (7 * x->stored) >> 2, "ts block took %d budget bins", x->ctx_bins);
        ts_shapes[x->lw - 2][x->lh - 2]++;
      }
      offset += 8 + 2 * (uint64_t)y->stored;
    }
    if (!a->escaped && !(a->status & ~(uint32_t)TS_ESCAPED)) {
      EXPECT(a->bins == block_bins + 1, "tile %d counts %llu bins, its blocks %llu and the end bin", t,
             (unsigned long long)a->bins, (unsigned long long)block_bins);
    }
  }

  scp_image_free(&out);
done:
  scp_image_free(&image);
  scp_frame_free(enc);
  scp_frame_free(dec);
  free(enc);
  free(dec);
  return ok;
}

static void test_ts_frames(void) {
  int p[SCP_PARAM_SLOTS];
  long ts_blocks = 0;
  long bins = 0;
  int missing = 0;
  int round;
  int x;
  int y;

  printf("overlay frames, transform skip in every quantizer and chroma format\n");
  memset(ts_shapes, 0, sizeof(ts_shapes));
  for (round = 0; round < 240; round++) {
    base_params(p, 40000 + round);
    p[SCP_P_SHAPE] = SCP_SHAPE_OVERLAY;
    p[SCP_P_TS] = 1;
    p[SCP_P_QUANT] = round % 3;
    p[SCP_P_CHROMA] = (round / 3) % 4;
    p[SCP_P_BIT_DEPTH] = 8 + (int)draw(8);
    p[SCP_P_QP] = (int)draw(64);
    p[SCP_P_SCALING] = (int)draw(2);
    p[SCP_P_BANK] = (int)draw(2);
    p[SCP_P_BLOCKS] = 4 + (int)draw(16);
    p[SCP_P_ROW_EVERY] = (int)draw(5);
    p[SCP_P_TS_SHARE] = draw(3) ? 0 : 1 + (int)draw(100);
    p[SCP_P_TS_CONTENT] = (int)draw(5);
    p[SCP_P_AMPLITUDE] = draw(2) ? 0 : 1 + (int)draw(32767);
    if (round % 12 == 11) p[SCP_P_CASE] = SCP_CASE_ESCAPE;
    if (round % 12 == 7) p[SCP_P_BUDGET] = (int)(8 * (SCP_HEADER_BYTES + 4 * (1500 + draw(6000))));
    EXPECT(ts_round_trip(p, &ts_blocks, &bins), "overlay round trip, seed %d", p[SCP_P_SEED]);
  }
  for (x = 0; x < 4; x++) {
    for (y = 0; y < 4; y++) missing += !ts_shapes[x][y];
  }
  printf("  %ld transform-skip blocks, %d of 16 shapes missing, %ld bins, largest bits/W %.3f\n", ts_blocks,
         missing, bins, ts_worst_ratio);
  EXPECT(missing == 0, "%d transform-skip shapes never coded", missing);
  EXPECT(ts_shapes[3][0] && ts_shapes[0][3], "32x4 or 4x32 missing");

  printf("pinned transform-skip shapes, and overlay frames without the enable\n");
  for (round = 0; round < 32; round++) {
    long before = ts_blocks;
    base_params(p, 41000 + round);
    p[SCP_P_SHAPE] = SCP_SHAPE_OVERLAY;
    p[SCP_P_TS] = round < 16;
    p[SCP_P_TS_LW] = 2 + (round & 15) / 4;
    p[SCP_P_TS_LH] = 2 + (round & 3);
    p[SCP_P_QUANT] = round % 3;
    p[SCP_P_CHROMA] = round % 4;
    EXPECT(ts_round_trip(p, &ts_blocks, &bins), "pinned shape round trip, seed %d", p[SCP_P_SEED]);
    EXPECT(p[SCP_P_TS] ? ts_blocks > before : ts_blocks == before, "ts blocks %ld with enable %d",
           ts_blocks - before, p[SCP_P_TS]);
  }

  printf("random frames with the enable and no flagged block\n");
  for (round = 0; round < 60; round++) {
    long before = ts_blocks;
    random_params(p, 41200 + round);
    p[SCP_P_TS] = 1;
    if (p[SCP_P_BIT_DEPTH] == 16) p[SCP_P_BIT_DEPTH] = 15;
    if (round % 4 == 3) p[SCP_P_SHAPE] = SCP_SHAPE_RUNS;
    EXPECT(ts_round_trip(p, &ts_blocks, &bins), "random frame with the enable, seed %d", p[SCP_P_SEED]);
    EXPECT(ts_blocks == before, "unflagged frame coded %ld ts blocks", ts_blocks - before);
  }

  printf("full-scale edges at bit depth 15\n");
  for (round = 0; round < 12; round++) {
    long before = ts_blocks;
    base_params(p, 41500 + round);
    p[SCP_P_CASE] = SCP_CASE_TS_FULL;
    p[SCP_P_QUANT] = round % 3;
    p[SCP_P_QP] = round < 10 ? round % 5 : 63;
    p[SCP_P_BLOCKS] = 12;
    scp_model_set_option(SCP_OPT_RATE_CONTROL, 0);
    EXPECT(ts_round_trip(p, &ts_blocks, &bins), "full-scale round trip, seed %d", p[SCP_P_SEED]);
    EXPECT(ts_blocks - before == 4 * 12, "%ld full-scale ts blocks", ts_blocks - before);
    scp_model_set_option(SCP_OPT_RATE_CONTROL, 1);
  }
  printf("  largest bits/W of a transform-skip block so far %.3f\n", ts_worst_ratio);

  printf("title cards, against the bound over all groups\n");
  for (round = 0; round < 24; round++) {
    int desc[16];
    long long escaped;
    long long earlier;
    base_params(p, 43000 + round);
    p[SCP_P_CASE] = SCP_CASE_TITLE_CARD;
    p[SCP_P_QUANT] = round % 3;
    p[SCP_P_CHROMA] = round % 4;
    p[SCP_P_TILE_COLS] = 2;
    p[SCP_P_TILE_ROWS] = 1;
    p[SCP_P_BLOCKS] = 64;
    p[SCP_P_ROW_EVERY] = 8;
    EXPECT(ts_round_trip(p, &ts_blocks, &bins), "title card round trip, seed %d", p[SCP_P_SEED]);
    scp_model_make_encode(p, desc);
    scp_model_expect(desc, 0);
    escaped = scp_model_result(SCP_R_ESCAPED);
    scp_model_set_option(SCP_OPT_TS_BOUND_ALL, 1);
    scp_model_expect(desc, 0);
    earlier = scp_model_result(SCP_R_ESCAPED);
    scp_model_set_option(SCP_OPT_TS_BOUND_ALL, 0);
    EXPECT(escaped == 0 && earlier > 0, "title card seed %d: %lld blocks escaped, %lld with the earlier bound",
           p[SCP_P_SEED], escaped, earlier);
  }
  printf("  largest bits/W of a transform-skip block so far %.3f\n", ts_worst_ratio);

  printf("dense transform-skip frames\n");
  for (round = 0; round < 4; round++) {
    long frame_bins = 0;
    long frame_ts = 0;
    long context;
    base_params(p, 42000 + round);
    p[SCP_P_SHAPE] = SCP_SHAPE_TS_DENSE;
    p[SCP_P_BLOCKS] = 40;
    EXPECT(ts_round_trip(p, &frame_ts, &frame_bins), "dense ts frame, seed %d", p[SCP_P_SEED]);
    {
      int desc[16];
      scp_model_make_encode(p, desc);
      scp_model_expect(desc, 0);
      context = (long)scp_model_result(SCP_R_CTX_BINS);
      EXPECT(scp_model_result(SCP_R_TS_BLOCKS) == 160 && scp_model_result(SCP_R_FRAME_STATUS) == 0,
             "dense ts frame coded %lld ts blocks, status 0x%llx", scp_model_result(SCP_R_TS_BLOCKS),
             scp_model_result(SCP_R_FRAME_STATUS));
      EXPECT(scp_model_result(SCP_R_BINS) == context + scp_model_result(SCP_R_BYPASS_BINS) + 160 + 4,
             "dense ts frame bins are not context, bypass and terminate bins");
    }
    printf("  seed %d: %ld bins, %ld context-coded\n", p[SCP_P_SEED], frame_bins, context);
  }
}

/* Enable, header and setup rules of transform skip */
static void test_ts_setup(void) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  long long status;

  printf("transform-skip descriptor, header and setup checks\n");
  base_params(p, 43000);
  p[SCP_P_SHAPE] = SCP_SHAPE_OVERLAY;
  p[SCP_P_TS] = 1;
  scp_model_make_encode(p, desc);
  EXPECT(desc[0] & 0x80, "CTRL[7] not set");
  EXPECT(scp_model_expect(desc, 0) == 0, "ts frame refused, status 0x%llx", scp_model_result(SCP_R_FRAME_STATUS));

  /* Bit depth 16 */
  desc[0] = (desc[0] & ~(31 << 8)) | 16 << 8;
  EXPECT(scp_model_expect(desc, 0) == FS_DESC_ERR && scp_model_result(SCP_R_RECORD) == 0,
         "ts at bit depth 16 gave status 0x%llx", scp_model_result(SCP_R_FRAME_STATUS));
  desc[0] &= ~0x80;
  EXPECT(!(scp_model_expect(desc, 0) & FS_DESC_ERR), "bit depth 16 without ts refused");

  /* Content version 0 and 2 of the bank */
  scp_model_make_encode(p, desc);
  scp_model_set_table_id(0, 0x7AB1C003u);
  EXPECT(scp_model_expect(desc, 0) == FS_DESC_ERR, "ts on a version 0 bank gave status 0x%llx",
         scp_model_result(SCP_R_FRAME_STATUS));
  desc[0] &= ~0x80;
  EXPECT(scp_model_expect(desc, 0) != FS_DESC_ERR, "version 0 bank without ts refused");
  desc[0] |= 0x80;
  scp_model_set_table_id(0, 0x12345200u);
  EXPECT(scp_model_expect(desc, 0) == 0, "ts on a version 2 bank refused");
  scp_model_reset_tables();
  EXPECT(scp_model_table_id(0) == 0x7AB10100u && scp_model_table_id(1) == 0x7AB10101u,
         "default identifiers 0x%x 0x%x", scp_model_table_id(0), scp_model_table_id(1));

  /* Class tables of version 1, whose trained transform-skip entries beat flat ones on overlay tiles */
  {
    long bytes[2];
    int c;
    int i;
    for (c = 0; c < 4; c++) {
      EXPECT(scp_model_class_table_id(c) == 0x7AB1C100u + (unsigned)c, "class %d identifier 0x%x", c,
             scp_model_class_table_id(c));
    }
    for (i = 0; i < 2; i++) {
      int index;
      base_params(p, 43050);
      p[SCP_P_SHAPE] = SCP_SHAPE_OVERLAY;
      p[SCP_P_TS] = 1;
      p[SCP_P_TS_SHARE] = 100;
      p[SCP_P_QP] = 20;
      p[SCP_P_BANK] = 1;
      p[SCP_P_BLOCKS] = 40;
      for (index = 0; index < SCP_TABLE_ENTRIES; index++) {
        unsigned word = scp_model_class_table_word(1, index);
        scp_model_set_table_word(1, index, i && scp_ts_context(index) ? 0x00744000u : word);
      }
      scp_model_set_table_id(1, scp_model_class_table_id(1));
      scp_model_set_option(SCP_OPT_RATE_CONTROL, 0);
      scp_model_make_encode(p, desc);
      EXPECT(scp_model_expect(desc, 0) == 0, "overlay frame on class table refused");
      bytes[i] = (long)scp_model_result(SCP_R_BYTES);
      scp_model_set_option(SCP_OPT_RATE_CONTROL, 1);
    }
    printf("  overlay frame at QP 20: %ld bytes with the class table, %ld with flat ts entries\n",
           bytes[0], bytes[1]);
    EXPECT(bytes[0] < bytes[1], "trained ts entries give %ld bytes, flat ones %ld", bytes[0], bytes[1]);
    scp_model_reset_tables();
  }

  /* A flagged block with a 64 dimension, and one without the enable */
  for (status = 0; status < 2; status++) {
    int kind = status ? SCP_CASE_TS_OFF : SCP_CASE_TS_64;
    base_params(p, 43100 + (int)status);
    p[SCP_P_BLOCKS] = 9;
    p[SCP_P_CASE] = kind;
    scp_model_make_encode(p, desc);
    scp_model_expect(desc, 0);
    EXPECT(((desc[0] >> 7) & 1) == !status, "case %d enable %d", kind, (desc[0] >> 7) & 1);
    EXPECT(scp_model_tile_result(0, SCP_T_STATUS) == TS_BAD_HEADER &&
               scp_model_tile_result(0, SCP_T_BLOCKS) == 4 && scp_model_tile_result(1, SCP_T_STATUS) == 0,
           "case %d: tile 0 status 0x%llx after %lld blocks", kind, scp_model_tile_result(0, SCP_T_STATUS),
           scp_model_tile_result(0, SCP_T_BLOCKS));
  }

  /* Decode setup: version, byte 36, bit depth and content version */
  {
    static const int kinds[4] = {SCP_CORRUPT_TS_BYTE, SCP_CORRUPT_TS_VERSION, SCP_CORRUPT_TS_DEPTH,
                                 SCP_CORRUPT_TS_TABLE};
    static const int codes[4] = {2, 1, 2, 3};
    int i;
    for (i = 0; i < 8; i++) {
      base_params(p, 43200 + i);
      p[SCP_P_SHAPE] = SCP_SHAPE_OVERLAY;
      p[SCP_P_TS] = i < 4;
      p[SCP_P_BANK] = i & 1;
      p[SCP_P_CORRUPT] = kinds[i & 3];
      EXPECT(scp_model_make_decode(p, desc) == 0, "make_decode refused");
      scp_model_expect(desc, 0);
      if (p[SCP_P_TS] || (i & 3) < 2) {
        EXPECT(scp_model_result(SCP_R_CHECK_CODE) == codes[i & 3] &&
                   scp_model_result(SCP_R_FRAME_STATUS) == FS_SETUP_CHECK_ERR,
               "corruption %d, ts %d: check code %lld", kinds[i & 3], p[SCP_P_TS],
               scp_model_result(SCP_R_CHECK_CODE));
      } else {
        EXPECT(scp_model_result(SCP_R_CHECK_CODE) == 0, "corruption %d without ts: check code %lld",
               kinds[i & 3], scp_model_result(SCP_R_CHECK_CODE));
      }
      scp_model_reset_tables();
    }
  }
}

/* Corrupt and truncated transform-skip substreams stop inside their tiles */
static void test_ts_corruption(void) {
  long errors = 0;
  long silent = 0;
  long decodes = 0;
  int round;

  printf("corrupted transform-skip streams\n");
  for (round = 0; round < 300; round++) {
    int p[SCP_PARAM_SLOTS];
    int desc[16];
    int clean[16];
    scp_frame *frame = calloc(1, sizeof(scp_frame));
    scp_frame *reference = calloc(1, sizeof(scp_frame));
    scp_image image;
    scp_image ref_image;
    int t;

    base_params(p, 44000 + round);
    p[SCP_P_SHAPE] = round & 1 ? SCP_SHAPE_OVERLAY : SCP_SHAPE_TS_DENSE;
    p[SCP_P_TS] = 1;
    p[SCP_P_QUANT] = (int)draw(3);
    p[SCP_P_CHROMA] = (int)draw(4);
    p[SCP_P_QP] = (int)draw(40);
    p[SCP_P_BLOCKS] = 2 + (int)draw(6);
    p[SCP_P_QP_MODE] = (int)draw(2);
    p[SCP_P_CORRUPT_SEED] = round + 1;
    if (scp_model_make_decode(p, clean)) {
      EXPECT(0, "make_decode refused seed %d", p[SCP_P_SEED]);
      continue;
    }
    scp_frame_from_desc(reference, clean, 0);
    scp_image_init(&ref_image);
    scp_decode_frame(reference, &ref_image);

    p[SCP_P_CORRUPT] = round % 3 ? SCP_CORRUPT_FLIP : SCP_CORRUPT_TRUNCATE;
    scp_model_make_decode(p, desc);
    scp_frame_from_desc(frame, desc, 0);
    scp_image_init(&image);
    scp_decode_frame(frame, &image);

    for (t = 0; t < frame->tiles; t++) {
      const scp_tile *a = &frame->tile[t];
      const scp_tile *b = &reference->tile[t];
      decodes++;
      EXPECT(a->decoded_bytes <= b->decoded_bytes, "tile %d wrote past its decoded bytes", t);
      if (a->status & TS_DECODE_ERR) {
        errors++;
      } else if (a->blocks != b->blocks || a->decoded_bytes != b->decoded_bytes) {
        silent++;
      }
    }
    if (p[SCP_P_CORRUPT] == SCP_CORRUPT_TRUNCATE) {
      int any = 0;
      for (t = 0; t < frame->tiles; t++) any |= (frame->tile[t].status & TS_DECODE_ERR) != 0;
      EXPECT(any, "truncated ts tile decoded without an error, seed %d", p[SCP_P_SEED]);
    }
    scp_image_free(&image);
    scp_image_free(&ref_image);
    scp_frame_free(frame);
    scp_frame_free(reference);
    free(frame);
    free(reference);
  }
  printf("  %ld tile decodes, %ld decode errors, %ld flipped tiles of another length without error\n",
         decodes, errors, silent);
}


/* Lossless frames */

static void ll_params(int p[SCP_PARAM_SLOTS], int seed, int content) {
  base_params(p, seed);
  p[SCP_P_QUANT] = QUANT_LOSSLESS;
  p[SCP_P_QP] = 0;
  p[SCP_P_LL_CONTENT] = content;
  p[SCP_P_ROW_EVERY] = 4;
  p[SCP_P_BLOCKS] = 16;
}

/* Run the model on a descriptor and leave its writes in memory, as the design would */
static uint32_t ll_run(const int desc[16]) {
  scp_image image;
  scp_image_init(&image);
  scp_frame_from_desc(&scp_last, desc, 0);
  if (desc[0] & 1) {
    scp_decode_frame(&scp_last, &image);
  } else {
    scp_encode_frame(&scp_last, &image);
  }
  scp_image_store(&image);
  scp_image_free(&image);
  return scp_last.frame_status;
}

static uint64_t ll_addr(const int desc[16], int word) {
  return (uint64_t)(uint32_t)desc[word] | ((uint64_t)(desc[word + 1] & 0xFF) << 32);
}

static void test_ll_levels(void) {
  int cfg[8];
  int samples[1024];
  int levels[1024];
  int back[1024];
  int bad = 0;
  int depth;

  printf("lossless levels equal samples at QP 4, bit depths 8 to 15\n");
  for (depth = 8; depth <= 15; depth++) {
    int limit = (1 << depth) - 1;
    int round;
    for (round = 0; round < 16; round++) {
      int n;
      int i;
      memset(cfg, 0, sizeof(cfg));
      cfg[SCP_U_LW] = 2 + round % 4;
      cfg[SCP_U_LH] = 2 + (round / 4) % 4;
      cfg[SCP_U_QP] = 4;
      cfg[SCP_U_BIT_DEPTH] = depth;
      cfg[SCP_U_QUANT] = QUANT_LOSSLESS;
      cfg[SCP_U_COMP] = round % 3;
      n = 1 << (cfg[SCP_U_LW] + cfg[SCP_U_LH]);
      for (i = 0; i < n; i++) {
        int pick = (int)draw(4);
        samples[i] = pick == 0 ? limit : pick == 1 ? -limit : (int)draw(2 * (uint32_t)limit + 1) - limit;
      }
      samples[0] = limit;
      samples[1] = -limit;
      EXPECT(scp_model_ts_quantize(cfg, samples, levels) == n, "ts_quantize refused %dx%d", 1 << cfg[SCP_U_LW],
             1 << cfg[SCP_U_LH]);
      scp_model_ts_dequantize(cfg, levels, back);
      for (i = 0; i < n; i++) bad += levels[i] != samples[i] || back[i] != samples[i];
    }
  }
  EXPECT(bad == 0, "%d samples differ from their level or reconstruction at QP 4", bad);
}

/* Encode, decode over a fresh buffer and compare; returns the lossy tiles */
static int ll_round_trip(const int p[SCP_PARAM_SLOTS], long *blocks, long *exact, long *floor_breaks) {
  int zero[SCP_PARAM_SLOTS];
  int enc_desc[16];
  int dec_desc[16];
  uint32_t enc_status[SCP_MAX_TILES];
  uint8_t header[64];
  uint64_t out;
  int tiles;
  int lossy = 0;
  int t;

  memset(zero, 0, sizeof(zero));
  if (scp_model_make_encode(p, enc_desc)) {
    EXPECT(0, "make_encode refused seed %d", p[SCP_P_SEED]);
    return 0;
  }
  EXPECT((ll_run(enc_desc) & 0xFF) == 0, "lossless encode status 0x%x, seed %d", scp_last.frame_status,
         p[SCP_P_SEED]);
  tiles = scp_last.tiles;
  scp_mem_get(scp_last.stream_base, header, sizeof(header));
  EXPECT(scp_get_le(header + 4, 2) == 3 && header[14] == 3 && header[36] == 1 && header[37] == scp_last.rice &&
             header[16] == 4,
         "lossless header version %u, quantizer %u, bytes 36 and 37 %u %u", (unsigned)scp_get_le(header + 4, 2),
         header[14], header[36], header[37]);
  for (t = 0; t < tiles; t++) {
    const scp_tile *tile = &scp_last.tile[t];
    int k;
    enc_status[t] = tile->status;
    lossy += (tile->status & TS_LOSSY) != 0;
    for (k = 0; k < tile->block_count; k++) {
      const scp_block *blk = &tile->blocks_data[k];
      *blocks += 1;
      if (!blk->escaped && blk->qp < SCP_LL_QP) *floor_breaks += 1;
      if (!blk->escaped && blk->cbf) {
        EXPECT(blk->ts && blk->mt == scp_ll_rice(scp_last.rice, blk->qp), "tile %d block %d ts %d mt %d at QP %d",
               t, k, blk->ts, blk->mt, blk->qp);
      }
    }
    EXPECT(!(tile->status & TS_ESCAPED) || (tile->status & TS_LOSSY), "escaped tile %d not lossy", t);
  }

  EXPECT(scp_model_make_decode_of(enc_desc, zero, dec_desc) == 0, "make_decode_of refused");
  ll_run(dec_desc);
  for (t = 0; t < tiles; t++) {
    EXPECT(scp_last.tile[t].status == enc_status[t], "seed %d tile %d: decode status 0x%x, encode 0x%x",
           p[SCP_P_SEED], t, scp_last.tile[t].status, enc_status[t]);
  }

  /* Every block the decoder wrote carries the transform-skip flag, zero and escaped ones too */
  out = ll_addr(dec_desc, 4);
  for (t = 0; t < tiles; t++) {
    uint64_t at = out + scp_mem_get32(out + 16 * (uint64_t)t);
    uint32_t count = scp_mem_get32(out + 16 * (uint64_t)t + 8);
    uint32_t k;
    int unflagged = 0;
    for (k = 0; k < count; k++) {
      unflagged += !(scp_mem_get8(at + 3) & 2);
      at += 8 + 2 * (uint64_t)scp_mem_get8(at + 4) + 512 * (uint64_t)scp_mem_get8(at + 5);
    }
    EXPECT(unflagged == 0, "seed %d tile %d: %d decoded blocks without flags bit 1", p[SCP_P_SEED], t, unflagged);
  }

  EXPECT(scp_model_check_lossless(enc_desc, dec_desc) == 0, "lossless mismatch, seed %d", p[SCP_P_SEED]);
  EXPECT(scp_model_result(SCP_R_EXACT_TILES) == tiles - lossy && scp_model_result(SCP_R_LOSSY_TILES) == lossy,
         "seed %d: %lld exact and %lld lossy tiles of %d, %d lossy", p[SCP_P_SEED],
         scp_model_result(SCP_R_EXACT_TILES), scp_model_result(SCP_R_LOSSY_TILES), tiles, lossy);
  *exact += scp_model_result(SCP_R_EXACT_TILES);
  return lossy;
}

static void test_ll_frames(void) {
  int p[SCP_PARAM_SLOTS];
  long blocks = 0;
  long exact = 0;
  long floor_breaks = 0;
  long lossy = 0;
  int content;
  int round;

  printf("lossless frames of every content, bit depth, k and shape mix, encoded and decoded\n");
  for (content = SCP_LL_RESIDUAL; content <= SCP_LL_MIXED; content++) {
    for (round = 0; round < 24; round++) {
      ll_params(p, 50000 + 100 * content + round, content);
      p[SCP_P_BIT_DEPTH] = 8 + round % 8;
      p[SCP_P_CHROMA] = (int)draw(4);
      p[SCP_P_RICE] = draw(3) ? 0 : 1 + (int)draw(8);
      p[SCP_P_SCALING] = (int)draw(2);
      p[SCP_P_BANK] = (int)draw(2);
      p[SCP_P_TILE_COLS] = 1 + (int)draw(3);
      p[SCP_P_TILE_ROWS] = 1 + (int)draw(2);
      p[SCP_P_BLOCKS] = 4 + (int)draw(20);
      p[SCP_P_ROW_EVERY] = (int)draw(5);
      p[SCP_P_SHAPE] = (int[]){SCP_SHAPE_RANDOM, SCP_SHAPE_FIXED, SCP_SHAPE_RUNS, SCP_SHAPE_LAG,
                               SCP_SHAPE_TS_DENSE, SCP_SHAPE_DENSE}[round % 6];
      p[SCP_P_LW] = 2 + (int)draw(5);
      p[SCP_P_LH] = 2 + (int)draw(5);
      if (round % 4 == 3) p[SCP_P_BUDGET_SHARE] = 100 + (int)draw(100);
      if (round % 8 == 5) p[SCP_P_CAP_MODE] = SCP_CAP_RANDOM;
      lossy += ll_round_trip(p, &blocks, &exact, &floor_breaks);
    }
  }
  printf("  %ld blocks, %ld tiles compared exactly, %ld lossy tiles\n", blocks, exact, lossy);
  EXPECT(exact > 0 && lossy > 0, "%ld exact and %ld lossy tiles", exact, lossy);
  EXPECT(floor_breaks == 0, "%ld lossless blocks coded below QP 4", floor_breaks);
}

/* Coded bits of every block of the last encode against its bound W */
static double ll_worst_ratio(long *over) {
  double worst = 0;
  int t;
  for (t = 0; t < scp_last.tiles; t++) {
    const scp_tile *tile = &scp_last.tile[t];
    uint64_t before = 0;
    int k;
    for (k = 0; k < tile->block_count && !tile->blocks_data[k].escaped; k++) {
      const scp_block *blk = &tile->blocks_data[k];
      double ratio = (double)(blk->bitpos - before) / blk->wbound;
      if (blk->bitpos - before > blk->wbound) *over += 1;
      if (ratio > worst) worst = ratio;
      before = blk->bitpos;
    }
  }
  return worst;
}

static void test_ll_bound(void) {
  static const int contents[3] = {SCP_LL_FULL, SCP_LL_NEAR512, SCP_LL_RESIDUAL};
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  double worst = 0;
  long over = 0;
  int depth;
  int k;
  int c;

  printf("lossless bound against coded bits, k 1 to 8, full-scale and large levels\n");
  for (depth = 8; depth <= 15; depth++) {
    for (k = 1; k <= 8; k++) {
      for (c = 0; c < 3; c++) {
        double ratio;
        ll_params(p, 51000 + 64 * depth + 8 * k + c, contents[c]);
        p[SCP_P_BIT_DEPTH] = depth;
        p[SCP_P_RICE] = k;
        p[SCP_P_TILE_COLS] = 1;
        p[SCP_P_TILE_ROWS] = 1;
        p[SCP_P_BLOCKS] = 12;
        if (c == 2) p[SCP_P_BUDGET_SHARE] = 70;
        EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
        scp_model_expect(desc, 0);
        ratio = ll_worst_ratio(&over);
        if (ratio > worst) worst = ratio;
      }
    }
  }
  printf("  largest bits/W of a lossless block %.3f\n", worst);
  EXPECT(over == 0, "%ld lossless blocks above their bound", over);
}

/* A decoded lossless frame encoded again gives the same stream */
static void test_ll_reencode(void) {
  int p[SCP_PARAM_SLOTS];
  int zero[SCP_PARAM_SLOTS];
  int round;
  long same = 0;

  printf("decoded lossless frames encoded again\n");
  memset(zero, 0, sizeof(zero));
  for (round = 0; round < 28; round++) {
    int enc_desc[16];
    int dec_desc[16];
    int again[16];
    uint64_t first;
    uint64_t second;
    uint64_t bytes;
    uint64_t i;
    long differ = 0;

    ll_params(p, 52000 + round, round % 7);
    p[SCP_P_BIT_DEPTH] = 8 + (int)draw(8);
    p[SCP_P_CHROMA] = (int)draw(4);
    p[SCP_P_BLOCKS] = 6 + (int)draw(12);
    if (round & 1) p[SCP_P_CAP_MODE] = SCP_CAP_SIZED;
    EXPECT(scp_model_make_encode(p, enc_desc) == 0, "make_encode refused");
    ll_run(enc_desc);
    if (scp_model_result(SCP_R_LOSSY_TILES)) {
      EXPECT(0, "seed %d went lossy", p[SCP_P_SEED]);
      continue;
    }
    bytes = scp_last.bytes_written;
    first = scp_last.stream_base;
    EXPECT(scp_model_make_decode_of(enc_desc, zero, dec_desc) == 0, "make_decode_of refused");
    ll_run(dec_desc);
    EXPECT(scp_model_make_reencode(dec_desc, zero, again) == 0, "make_reencode refused");
    ll_run(again);
    second = scp_last.stream_base;
    EXPECT(scp_last.bytes_written == bytes && scp_model_result(SCP_R_LOSSY_TILES) == 0,
           "seed %d: %u bytes again, %llu first", p[SCP_P_SEED], scp_last.bytes_written, (unsigned long long)bytes);

    /* Compare the header, then every slot up to its tile's length */
    for (i = 0; i < SCP_HEADER_BYTES; i++) differ += scp_mem_get8(first + i) != scp_mem_get8(second + i);
    for (i = 0; i < (uint64_t)scp_last.tiles; i++) {
      uint64_t slot = scp_last.tile[i].slot_offset;
      uint64_t j;
      for (j = 0; j < 4 + (uint64_t)scp_last.tile[i].bytes; j++) {
        differ += scp_mem_get8(first + slot + j) != scp_mem_get8(second + slot + j);
      }
    }
    EXPECT(differ == 0, "seed %d: %ld stream bytes differ after a second encode", p[SCP_P_SEED], differ);
    same += differ == 0;
  }
  printf("  %ld of 28 streams the same\n", same);
}

static void test_ll_caps(void) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  int plain[16];
  int mode;
  int t;

  printf("cap tables: sized, random, equal and refused\n");
  for (mode = SCP_CAP_SIZED; mode <= SCP_CAP_EQUAL; mode++) {
    int quant;
    for (quant = 0; quant <= 3; quant++) {
      uint64_t table;
      uint64_t slot = SCP_HEADER_BYTES;
      uint64_t sum = 0;
      uint32_t status;
      ll_params(p, 53000 + 4 * mode + quant, SCP_LL_RESIDUAL);
      p[SCP_P_QUANT] = quant;
      p[SCP_P_QP] = quant == 3 ? 0 : 20;
      p[SCP_P_TILE_COLS] = 3;
      p[SCP_P_TILE_ROWS] = 2;
      p[SCP_P_CAP_MODE] = mode;
      EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused, cap mode %d", mode);
      table = ll_addr(desc, 14);
      status = (uint32_t)scp_model_expect(desc, 0);
      EXPECT(table && !(table & 31) && scp_model_result(SCP_R_CAP_TABLE) == 1, "cap table at 0x%llx",
             (unsigned long long)table);
      if (mode == SCP_CAP_BAD_ALIGN || mode == SCP_CAP_BAD_SUM || mode == SCP_CAP_BAD_SMALL) {
        EXPECT(status == FS_BUDGET_ERR && scp_model_result(SCP_R_RECORD) == 1, "cap mode %d: status 0x%x", mode,
               status);
        continue;
      }
      EXPECT((status & 0xFF) == 0, "cap mode %d quantizer %d: status 0x%x", mode, quant, status);
      for (t = 0; t < 6; t++) {
        uint32_t cap = scp_mem_get32(table + 4 * (uint64_t)t);
        EXPECT(scp_model_tile_result(t, SCP_T_CAP) == cap && scp_model_tile_result(t, SCP_T_SLOT) == (long long)slot &&
                   !(cap & 31) && cap >= 64,
               "cap mode %d tile %d: cap %lld slot %lld, table %u at %llu", mode, t,
               scp_model_tile_result(t, SCP_T_CAP), scp_model_tile_result(t, SCP_T_SLOT), cap,
               (unsigned long long)slot);
        slot += cap;
        sum += cap;
      }
      EXPECT(SCP_HEADER_BYTES + sum <= (uint32_t)desc[3] / 8, "cap mode %d: caps sum to %llu", mode,
             (unsigned long long)sum);
      EXPECT(scp_model_result(SCP_R_CAP) == 0, "header cap %lld with a table", scp_model_result(SCP_R_CAP));
    }
  }

  /* Equal caps from a table give the stream without one, but for header byte 28 */
  {
    uint64_t a;
    uint64_t b;
    uint64_t i;
    long differ = 0;
    ll_params(p, 53100, SCP_LL_OVERLAY);
    EXPECT(scp_model_make_encode(p, plain) == 0, "make_encode refused");
    ll_run(plain);
    a = scp_last.stream_base;
    p[SCP_P_CAP_MODE] = SCP_CAP_EQUAL;
    p[SCP_P_STREAM_LO] = 0x40000000;
    p[SCP_P_STREAM_HI] = 4;
    EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
    ll_run(desc);
    b = scp_last.stream_base;
    for (i = 0; i < SCP_HEADER_BYTES; i++) {
      if (i < 28 || i >= 32) differ += scp_mem_get8(a + i) != scp_mem_get8(b + i);
    }
    for (t = 0; t < scp_last.tiles; t++) {
      uint64_t slot = scp_last.tile[t].slot_offset;
      for (i = 0; i < 4 + (uint64_t)scp_last.tile[t].bytes; i++) {
        differ += scp_mem_get8(a + slot + i) != scp_mem_get8(b + slot + i);
      }
    }
    EXPECT(differ == 0 && scp_mem_get32(b + 28) == 0 && scp_mem_get32(a + 28) != 0,
           "equal table: %ld bytes differ, header caps %u and %u", differ, scp_mem_get32(a + 28),
           scp_mem_get32(b + 28));
  }

  /* An unaligned table address is a descriptor error, a read error on it a setup read error */
  ll_params(p, 53200, SCP_LL_RESIDUAL);
  p[SCP_P_CAP_MODE] = SCP_CAP_RANDOM;
  p[SCP_P_CAP_LO] = 0x00100010;
  p[SCP_P_CAP_HI] = 3;
  EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
  EXPECT(scp_model_expect(desc, 0) == FS_DESC_ERR && scp_model_result(SCP_R_RECORD) == 0,
         "unaligned cap table: status 0x%llx", scp_model_result(SCP_R_FRAME_STATUS));
  p[SCP_P_CAP_LO] = 0x00100000;
  EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
  scp_model_add_fault(ll_addr(desc, 14) + 4, ll_addr(desc, 14) + 7, 1, 0);
  EXPECT(scp_model_expect(desc, 0) == FS_SETUP_READ_ERR && scp_model_result(SCP_R_IRQ) == 3,
         "cap table read error: status 0x%llx", scp_model_result(SCP_R_FRAME_STATUS));
  scp_model_clear_faults();
  EXPECT(scp_model_expect(desc, 0) == 0, "cap table after the fault: status 0x%llx",
         scp_model_result(SCP_R_FRAME_STATUS));
}

static void test_ll_refusals(void) {
  static const int corrupts[4] = {SCP_CORRUPT_LL_RICE, SCP_CORRUPT_LL_QP, SCP_CORRUPT_LL_VERSION,
                                  SCP_CORRUPT_TS_VERSION};
  static const int codes[4] = {2, 2, 2, 1};
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  uint32_t id;
  int i;

  printf("lossless descriptors, headers, block headers and corrupt streams\n");

  /* Refused descriptors: bit depth 16, QP 5, k 0 and 9, a table of content version 0 */
  for (i = 0; i < 5; i++) {
    ll_params(p, 54000 + i, SCP_LL_RESIDUAL);
    if (i == 0) p[SCP_P_BIT_DEPTH] = 16;
    if (i == 1) p[SCP_P_QP] = 5;
    if (i == 2) p[SCP_P_RICE] = -1;
    if (i == 3) p[SCP_P_RICE] = 9;
    EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
    id = scp_model_table_id(0);
    if (i == 4) scp_model_set_table_id(0, id & ~0xF00u);
    EXPECT(scp_model_expect(desc, 0) == FS_DESC_ERR && scp_model_result(SCP_R_IRQ) == 4,
           "refusal %d: status 0x%llx", i, scp_model_result(SCP_R_FRAME_STATUS));
    scp_model_set_table_id(0, id);
  }

  /* The recommended k goes into the descriptor */
  ll_params(p, 54010, SCP_LL_RESIDUAL);
  p[SCP_P_BIT_DEPTH] = 12;
  EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
  EXPECT(((desc[0] >> 24) & 15) == scp_model_recommended_rice(12) && ((desc[0] >> 16) & 63) == 4 &&
             ((desc[0] >> 4) & 3) == 3,
         "descriptor 0x%08x", (unsigned)desc[0]);
  scp_model_expect(desc, 0);
  EXPECT(scp_model_result(SCP_R_RICE) == scp_model_recommended_rice(12), "k %lld", scp_model_result(SCP_R_RICE));

  /* Unflagged and 64-dimension blocks in the middle of tile 0 */
  for (i = SCP_CASE_LL_UNFLAGGED; i <= SCP_CASE_LL_64_UNFLAGGED; i++) {
    ll_params(p, 54020 + i, SCP_LL_RESIDUAL);
    p[SCP_P_CASE] = i;
    p[SCP_P_BLOCKS] = 9;
    EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
    scp_model_expect(desc, 0);
    EXPECT(scp_model_tile_result(0, SCP_T_STATUS) == TS_BAD_HEADER && scp_model_tile_result(0, SCP_T_BLOCKS) == 4 &&
               scp_model_tile_result(1, SCP_T_STATUS) == 0 &&
               scp_model_result(SCP_R_FRAME_STATUS) == (FS_TILE_ERR | TS_BAD_HEADER << 8),
           "case %d: tile 0 status 0x%llx after %lld blocks", i, scp_model_tile_result(0, SCP_T_STATUS),
           scp_model_tile_result(0, SCP_T_BLOCKS));
  }

  /* Version 3 header checks, and a coded 64 dimension */
  for (i = 0; i < 8; i++) {
    ll_params(p, 54040 + i, SCP_LL_OVERLAY);
    p[SCP_P_BANK] = i & 1;
    p[SCP_P_CORRUPT] = corrupts[i & 3];
    p[SCP_P_CORRUPT_SEED] = i;
    EXPECT(scp_model_make_decode(p, desc) == 0, "make_decode refused");
    scp_model_expect(desc, 0);
    EXPECT(scp_model_result(SCP_R_CHECK_CODE) == codes[i & 3] &&
               scp_model_result(SCP_R_FRAME_STATUS) == FS_SETUP_CHECK_ERR,
           "corruption %d: check code %lld", corrupts[i & 3], scp_model_result(SCP_R_CHECK_CODE));
  }
  for (i = 0; i < 4; i++) {
    ll_params(p, 54060 + i, SCP_LL_RESIDUAL);
    p[SCP_P_CORRUPT] = SCP_CORRUPT_LL_64;
    p[SCP_P_BLOCKS] = 5 + i;
    EXPECT(scp_model_make_decode(p, desc) == 0, "make_decode refused");
    scp_model_expect(desc, 0);
    EXPECT(scp_model_tile_result(0, SCP_T_STATUS) == TS_DECODE_ERR &&
               scp_model_tile_result(0, SCP_T_BLOCKS) == p[SCP_P_BLOCKS] / 2 &&
               scp_model_tile_result(1, SCP_T_STATUS) == 0,
           "coded 64 dimension: tile 0 status 0x%llx after %lld blocks", scp_model_tile_result(0, SCP_T_STATUS),
           scp_model_tile_result(0, SCP_T_BLOCKS));
  }
}

/* Write the model's output as the design would, marking every byte */
static void ll_write_marked(const int desc[16], int ring_index) {
  scp_image image;
  int i;
  size_t b;
  scp_image_init(&image);
  scp_frame_from_desc(&scp_last, desc, ring_index);
  if (desc[0] & 1) {
    scp_decode_frame(&scp_last, &image);
  } else {
    scp_encode_frame(&scp_last, &image);
  }
  for (i = 0; i < image.count; i++) {
    for (b = 0; b < image.span[i].bytes; b++) {
      uint64_t addr = image.span[i].addr + b;
      scp_mem_write64(addr, (unsigned long long)image.span[i].data[b] << (8 * (addr & 7)),
                      (unsigned char)(1u << (addr & 7)));
    }
  }
  scp_image_free(&image);
}

static void test_ll_checks(void) {
  int p[SCP_PARAM_SLOTS];
  int zero[SCP_PARAM_SLOTS];
  int enc_desc[16];
  int dec_desc[16];
  int info[8];
  int levels[1024];
  int input[1024];
  int same = 1;
  int n;
  int i;
  uint64_t last_slot;

  printf("encode, decode and lossless checks of a lossless frame with a cap table\n");
  memset(zero, 0, sizeof(zero));
  ll_params(p, 56000, SCP_LL_MIXED);
  p[SCP_P_TILE_COLS] = 3;
  p[SCP_P_CAP_MODE] = SCP_CAP_SIZED;
  EXPECT(scp_model_make_encode(p, enc_desc) == 0, "make_encode refused");
  ll_write_marked(enc_desc, 2);
  last_slot = scp_last.stream_base + scp_last.tile[5].slot_offset + 4 + scp_last.tile[5].bytes;
  EXPECT(scp_model_check_encode(enc_desc, 2) == 0, "clean lossless encode check failed");

  /* The block monitor gives the input samples as levels */
  n = scp_model_block_info(1, 3, info);
  scp_model_block_levels(1, 3, levels);
  scp_model_block_input(1, 3, input);
  for (i = 0; i < n; i++) same &= levels[i] == input[i];
  EXPECT(n > 0 && same && info[SCP_B_QP] == 4 && scp_model_block_ts(1, 3) == 1, "block monitor: %d levels, QP %d",
         n, info[SCP_B_QP]);

  EXPECT(scp_model_make_decode_of(enc_desc, zero, dec_desc) == 0, "make_decode_of refused");
  ll_write_marked(dec_desc, 3);
  EXPECT(scp_model_check_decode(dec_desc, 3) == 0, "clean lossless decode check failed");
  EXPECT(scp_model_check_lossless(enc_desc, dec_desc) == 0 && scp_model_result(SCP_R_EXACT_TILES) == 6,
         "lossless check over %lld tiles", scp_model_result(SCP_R_EXACT_TILES));

  /* A changed sample and a stray write into the last slot are caught */
  {
    uint64_t out = ll_addr(dec_desc, 4);
    uint64_t at = out + scp_mem_get32(out + 16) + 8;
    scp_mem_write64(at & ~7ull, scp_mem_read64(at & ~7ull) ^ (1ull << (8 * (at & 7))), (unsigned char)(1u << (at & 7)));
    EXPECT(scp_model_check_lossless(enc_desc, dec_desc) == 1, "changed sample not caught");
  }
  scp_mem_write64(last_slot & ~7ull, 0, (unsigned char)(0x80u));
  EXPECT(scp_model_check_encode(enc_desc, 2) == 1, "stray write in the last slot not caught");
}

static void test_ll_rate(void) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  long sized_lossy = 0;
  long equal_lossy = 0;
  int round;

  printf("lossless rate control: floor, uneven tiles, burst and per-block Rice parameter\n");
  EXPECT(scp_rate_step_floor(4, 1, 0, 0, 100000, 100, 10000, 4) == 4, "fall below the floor");
  EXPECT(scp_rate_step_floor(5, 1, 0, 0, 100000, 100, 10000, 4) == 4, "no fall to the floor");
  EXPECT(scp_rate_step_floor(4, 0, 0, 100001, 100000, 100, 10000, 4) == 5, "no rise from the floor");
  /* T D = 100000 * 100, T (16 D + Ctile) / 16 = 100000 * 725: 725 bits a coefficient is the edge */
  EXPECT(scp_rate_step_floor(4, 1, 1, 7250, 100000, 100, 10000, 4) == 4, "rise from QP 4 inside the margin");
  EXPECT(scp_rate_step_floor(4, 1, 1, 7251, 100000, 100, 10000, 4) == 5, "no rise from QP 4 past the margin");
  EXPECT(scp_rate_step_floor(5, 1, 1, 1001, 100000, 100, 10000, 4) == 6, "no rise from QP 5 above the trajectory");
  EXPECT(scp_rate_step_floor(4, 1, 1, 7250, 100000, 100, 10000, 0) == 4, "rise from QP 4 of a lossy frame");
  EXPECT(scp_rate_step_floor(3, 1, 1, 7251, 100000, 100, 10000, 0) == 4, "no rise from QP 3 past the margin");

  /* Uneven tiles at 106% of the content, with and without sized caps */
  for (round = 0; round < 4; round++) {
    ll_params(p, 55000 + round, SCP_LL_UNEVEN);
    p[SCP_P_BIT_DEPTH] = 10 + round;
    p[SCP_P_TILE_COLS] = 2;
    p[SCP_P_TILE_ROWS] = 2;
    p[SCP_P_BLOCKS] = 480;
    p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
    p[SCP_P_LW] = 3;
    p[SCP_P_LH] = 3;
    p[SCP_P_BUDGET_SHARE] = 106;
    p[SCP_P_CAP_MODE] = SCP_CAP_SIZED;
    EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
    scp_model_expect(desc, 0);
    sized_lossy += scp_model_result(SCP_R_LOSSY_TILES);
    p[SCP_P_CAP_MODE] = SCP_CAP_NONE;
    EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
    scp_model_expect(desc, 0);
    equal_lossy += scp_model_result(SCP_R_LOSSY_TILES);
  }
  printf("  uneven tiles at 106%%: %ld lossy of 16 with sized caps, %ld with equal caps\n", sized_lossy,
         equal_lossy);
  EXPECT(sized_lossy == 0 && equal_lossy >= 8, "uneven tiles: %ld lossy sized, %ld equal", sized_lossy,
         equal_lossy);

  /*
   * One early burst at 150%: under the earlier rule it raises the QP and later row starts bring
   * it back to 4, and the sixteenth of the target that a rise from QP 4 now waits for holds it
   */
  {
    int rose = 0;
    int back = 0;
    int held = 0;
    int earlier;
    for (earlier = 1; earlier >= 0; earlier--) {
      scp_model_set_option(SCP_OPT_CAP_RULE_EARLIER, earlier);
      for (round = 0; round < 4; round++) {
        ll_params(p, 55100 + round, SCP_LL_BURST);
        p[SCP_P_TILE_COLS] = 1;
        p[SCP_P_TILE_ROWS] = 1;
        p[SCP_P_BLOCKS] = 63;
        p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
        p[SCP_P_LW] = 4;
        p[SCP_P_LH] = 4;
        p[SCP_P_ROW_EVERY] = 4;
        p[SCP_P_BUDGET_SHARE] = 150;
        EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
        scp_model_expect(desc, 0);
        if (earlier) {
          rose += scp_model_tile_result(0, SCP_T_MAX_QP) > 4;
          back += scp_model_tile_result(0, SCP_T_MAX_QP) > 4 && scp_model_tile_result(0, SCP_T_FINAL_QP) == 4 &&
                  scp_model_result(SCP_R_ESCAPED) == 0;
        } else {
          held += scp_model_tile_result(0, SCP_T_MAX_QP) == 4 && scp_model_result(SCP_R_ESCAPED) == 0;
        }
        printf("  burst seed %d, %s rule: QP up to %lld, final QP %lld, %lld escaped\n", p[SCP_P_SEED],
               earlier ? "earlier" : "present", scp_model_tile_result(0, SCP_T_MAX_QP),
               scp_model_tile_result(0, SCP_T_FINAL_QP), scp_model_result(SCP_R_ESCAPED));
      }
    }
    EXPECT(rose == 4 && back == 4, "burst, earlier rule: %d tiles rose, %d came back to QP 4", rose, back);
    EXPECT(held == 4, "burst, present rule: %d tiles held at QP 4", held);
  }

  /* Levels near 512 at k = 8 under a tight budget: raised blocks take shorter Rice codes */
  {
    uint64_t bits_mt = 0;
    uint64_t bits_k = 0;
    int raised = 0;
    int t;
    ll_params(p, 55200, SCP_LL_NEAR512);
    p[SCP_P_BIT_DEPTH] = 15;
    p[SCP_P_RICE] = 8;
    p[SCP_P_TILE_COLS] = 2;
    p[SCP_P_TILE_ROWS] = 1;
    p[SCP_P_BLOCKS] = 120;
    p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
    p[SCP_P_LW] = 3;
    p[SCP_P_LH] = 3;
    p[SCP_P_BUDGET_SHARE] = 60;
    EXPECT(scp_model_make_encode(p, desc) == 0, "make_encode refused");
    scp_model_expect(desc, 0);
    for (t = 0; t < scp_last.tiles; t++) {
      const scp_tile *tile = &scp_last.tile[t];
      int k;
      for (k = 0; k < tile->block_count; k++) {
        scp_block blk = tile->blocks_data[k];
        scp_syntax syn;
        scp_encoder enc;
        int pass;
        if (blk.escaped || !blk.cbf || blk.mt >= 8) continue;
        raised++;

        /* Code the block's levels with its own mt, then with k, from the same start */
        for (pass = 0; pass < 2; pass++) {
          memset(&syn, 0, sizeof(syn));
          memset(&enc, 0, sizeof(enc));
          scp_ctx_init(syn.ctx, scp_tables[0]);
          syn.chroma = scp_last.chroma;
          syn.rice = 8;
          blk.qp = pass ? 4 : tile->blocks_data[k].qp;
          syn.prev_qp = blk.qp;
          scp_enc_start(&enc);
          scp_encode_block(&syn, &enc, &blk);
          *(pass ? &bits_k : &bits_mt) += enc.bitpos;
          scp_bitbuf_free(&enc.out);
        }
      }
    }
    printf("  levels near 512 at k = 8: %d raised blocks, %llu bits with their own mt, %llu with k\n", raised,
           (unsigned long long)bits_mt, (unsigned long long)bits_k);
    EXPECT(raised > 0 && bits_mt < bits_k, "per-block Rice parameter: %d blocks, %llu and %llu bits", raised,
           (unsigned long long)bits_mt, (unsigned long long)bits_k);
  }
}

int main(int argc, char **argv) {
  uint32_t seed = argc > 1 ? (uint32_t)strtoul(argv[1], NULL, 0) : 1;
  setvbuf(stdout, NULL, _IOLBF, 0);
  scp_rng_seed(&test_rng, seed);
  scp_model_reset_tables();
  printf("scp_model self-test, seed %u\n", seed);

  /* A second argument of lossless runs only the lossless tests */
  if (argc > 2 && !strcmp(argv[2], "lossless")) goto lossless;
  test_fixed_values();
  test_hand_worked();
  test_trellis();
  test_coder();
  test_blocks();
  test_frames();
  test_rate_rule();
  test_cases();
  test_corruption();
  test_unit_calls();
  test_unit_trellis();
  test_checks();
  test_faults();
  test_decode_order();
  test_transform();
  test_ts_hand_worked();
  test_ts_blocks();
  test_ts_lane();
  test_ts_bound();
  test_ts_frames();
  test_ts_setup();
  test_ts_corruption();
lossless:
  test_ll_levels();
  test_ll_frames();
  test_ll_bound();
  test_ll_reencode();
  test_ll_caps();
  test_ll_refusals();
  test_ll_checks();
  test_ll_rate();

  printf("%ld checks, %ld failures\n", checks, failures);
  printf(failures ? "FAIL\n" : "PASS\n");
  return failures ? 1 : 0;
}
