/* Cap share of lossless tiles and title-card QP */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_model.h"

#define SEEDS 8
#define SHARE_LOW 100
#define SHARE_HIGH 300
#define SHARE_STEP 2
#define TITLE_FRAMES 20

/* Uneven 4:2:2 10-bit lossless tiles of one block shape, caps sized from their lossless bits */
static void lossless_params(int p[SCP_PARAM_SLOTS], int seed, int log2_size, int blocks, int share) {
  memset(p, 0, SCP_PARAM_SLOTS * sizeof(int));
  p[SCP_P_SEED] = seed;
  p[SCP_P_CHROMA] = 2;
  p[SCP_P_BIT_DEPTH] = 10;
  p[SCP_P_QUANT] = 3;
  p[SCP_P_LL_CONTENT] = SCP_LL_UNEVEN;
  p[SCP_P_ROW_EVERY] = 4;
  p[SCP_P_TILE_COLS] = 2;
  p[SCP_P_TILE_ROWS] = 2;
  p[SCP_P_BLOCKS] = blocks;
  p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
  p[SCP_P_LW] = log2_size;
  p[SCP_P_LH] = log2_size;
  p[SCP_P_BUDGET_SHARE] = share;
  p[SCP_P_CAP_MODE] = SCP_CAP_SIZED;
}

/* Lossy tiles over every seed at one share */
static long lossy_tiles(int log2_size, int blocks, int share, long *waits) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  long lossy = 0;
  int seed;
  for (seed = 0; seed < SEEDS; seed++) {
    lossless_params(p, 55000 + seed, log2_size, blocks, share);
    if (scp_model_make_encode(p, desc)) {
      fprintf(stderr, "cap-share: frame refused at share %d\n", share);
      exit(1);
    }
    scp_model_expect(desc, 0);
    lossy += scp_model_result(SCP_R_LOSSY_TILES);
    *waits += scp_model_result(SCP_R_CAP_WAITS);
  }
  return lossy;
}

/* Smallest share in steps at which no tile goes lossy, and every share above it up to 150% */
static int least_share(int log2_size, int blocks, long *waits) {
  int share;
  int found = -1;
  for (share = SHARE_LOW; share <= SHARE_HIGH; share += SHARE_STEP) {
    long lossy = lossy_tiles(log2_size, blocks, share, waits);
    if (lossy == 0 && found < 0) found = share;
    if (lossy != 0) found = -1;
    if (found >= 0 && share >= found + 50) break;
  }
  return found;
}

/* Title cards of the transform-skip tests: largest QP and largest share of the cap used */
static void title_cards(int *max_qp, double *used, long *escaped) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  int frame;
  int t;
  *max_qp = 0;
  *used = 0.0;
  *escaped = 0;
  for (frame = 0; frame < TITLE_FRAMES; frame++) {
    memset(p, 0, sizeof(p));
    p[SCP_P_SEED] = 43000 + frame;
    p[SCP_P_CHROMA] = frame % 4;
    p[SCP_P_BIT_DEPTH] = 10;
    p[SCP_P_QP] = 24;
    p[SCP_P_QUANT] = frame % 3;
    p[SCP_P_CASE] = SCP_CASE_TITLE_CARD;
    p[SCP_P_TILE_COLS] = 2;
    p[SCP_P_TILE_ROWS] = 1;
    p[SCP_P_BLOCKS] = 64;
    p[SCP_P_ROW_EVERY] = 8;
    if (scp_model_make_encode(p, desc)) {
      fprintf(stderr, "cap-share: title card refused\n");
      exit(1);
    }
    scp_model_expect(desc, 0);
    *escaped += scp_model_result(SCP_R_ESCAPED);
    for (t = 0; t < 2; t++) {
      double share = (double)(4 + scp_model_tile_result(t, SCP_T_BYTES)) / (double)scp_model_result(SCP_R_CAP);
      if (scp_model_tile_result(t, SCP_T_MAX_QP) > *max_qp) *max_qp = (int)scp_model_tile_result(t, SCP_T_MAX_QP);
      if (share > *used) *used = share;
    }
  }
}

/* Blocks escaped in tight lossy tiles that start at QP 4 or 24, overlay and 4x4 content */
static long tight_escapes(int qp, long *blocks) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  long escaped = 0;
  int share;
  int quant;
  int seed;
  for (share = 70; share <= 110; share += 20) {
    for (quant = 0; quant < 3; quant++) {
      for (seed = 0; seed < 4; seed++) {
        memset(p, 0, sizeof(p));
        p[SCP_P_SEED] = 950 + seed;
        p[SCP_P_CHROMA] = 2;
        p[SCP_P_BIT_DEPTH] = 10;
        p[SCP_P_QUANT] = quant;
        p[SCP_P_QP] = qp;
        p[SCP_P_TILE_COLS] = 2;
        p[SCP_P_TILE_ROWS] = 1;
        p[SCP_P_ROW_EVERY] = 8;
        p[SCP_P_BUDGET_SHARE] = share;
        p[SCP_P_BLOCKS] = 48;
        p[SCP_P_SHAPE] = SCP_SHAPE_OVERLAY;
        p[SCP_P_TS] = 1;
        if (scp_model_make_encode(p, desc) == 0) {
          scp_model_expect(desc, 0);
          escaped += scp_model_result(SCP_R_ESCAPED);
          *blocks += 2 * p[SCP_P_BLOCKS];
        }
        p[SCP_P_TS] = 0;
        p[SCP_P_BLOCKS] = 256;
        p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
        p[SCP_P_LW] = 2;
        p[SCP_P_LH] = 2;
        p[SCP_P_AMPLITUDE] = 60;
        if (scp_model_make_encode(p, desc) == 0) {
          scp_model_expect(desc, 0);
          escaped += scp_model_result(SCP_R_ESCAPED);
          *blocks += 2 * p[SCP_P_BLOCKS];
        }
      }
    }
  }
  return escaped;
}

int main(void) {
  int earlier;
  for (earlier = 1; earlier >= 0; earlier--) {
    long waits = 0;
    int max_qp;
    double used;
    long escaped;
    int small;
    int large;
    scp_model_set_option(SCP_OPT_CAP_RULE_EARLIER, earlier);
    printf("%s rule\n", earlier ? "earlier" : "present");
    small = least_share(2, 400, &waits);
    printf("  uneven lossless tiles of 400 4x4 blocks: lossless from %d%% of their lossless bits\n", small);
    large = least_share(3, 40, &waits);
    printf("  uneven lossless tiles of 40 8x8 blocks: lossless from %d%% of their lossless bits\n", large);
    printf("  lossless blocks checked again at block k - 1: %ld\n", waits);
    title_cards(&max_qp, &used, &escaped);
    printf("  title cards, %d frames: QP up to %d, at most %.3f of a cap used, %ld blocks escaped\n",
           TITLE_FRAMES, max_qp, used, escaped);
    {
      long blocks_low = 0;
      long blocks_high = 0;
      long low = tight_escapes(4, &blocks_low);
      long high = tight_escapes(24, &blocks_high);
      printf("  tight lossy tiles at 70%% to 110%% of their bits: %ld of %ld blocks escaped from QP 4, %ld of %ld "
             "from QP 24\n", low, blocks_low, high, blocks_high);
    }
    if (small < 0 || large < 0) {
      printf("cap-share: no share up to %d%% keeps every tile lossless\n", SHARE_HIGH);
      return 1;
    }
  }
  return 0;
}
