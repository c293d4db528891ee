/* Trellis blocks for the independent check */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

/*
 * Prints a line of shadow probabilities, then one line a block: log2 width and
 * height, chroma, bit depth, QP, the stored coefficients and the model's levels
 * in raster order, with flat weights. Odd seeds use a random shadow, even ones
 * the default table's.
 */
int main(int argc, char **argv) {
  int count = argc > 1 ? atoi(argv[1]) : 2000;
  uint32_t seed = argc > 2 ? (uint32_t)strtoul(argv[2], NULL, 0) : 1;
  scp_context initial[SCP_TABLE_ENTRIES];
  uint8_t pq[SCP_TABLE_ENTRIES];
  scp_block *blk = calloc(1, sizeof(scp_block));
  scp_rng rng;
  int k;
  int i;

  if (!blk) abort();
  scp_rng_seed(&rng, seed);
  scp_model_reset_tables();
  scp_ctx_init(initial, scp_tables[0]);
  scp_shadow_pq(initial, pq);
  if (seed & 1) {
    for (i = 0; i < SCP_TABLE_ENTRIES; i++) pq[i] = (uint8_t)(scp_rng_next(&rng) % 64);
  }
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) printf("%d%c", pq[i], i == SCP_TABLE_ENTRIES - 1 ? '\n' : ' ');

  for (k = 0; k < count; k++) {
    scp_qparams qp;
    int dense = scp_rng_next(&rng) % 3 == 0;
    int amplitude = 1 << (4 + scp_rng_next(&rng) % 11);

    memset(&qp, 0, sizeof(qp));
    qp.quant = QUANT_TCQ;
    qp.bit_depth = 8 + (int)(scp_rng_next(&rng) % 9);
    memset(blk, 0, sizeof(*blk));
    scp_block_shape(blk, 2 + (int)(scp_rng_next(&rng) % 5), 2 + (int)(scp_rng_next(&rng) % 5));
    if (k % 3) scp_block_shape(blk, 2 + (int)(scp_rng_next(&rng) % 2), 2 + (int)(scp_rng_next(&rng) % 2));
    blk->comp = (int)(scp_rng_next(&rng) % 3);
    blk->qp = (int)(scp_rng_next(&rng) % 64);
    for (i = 0; i < blk->stored; i++) {
      int x = i & ((1 << blk->lws) - 1);
      int y = i >> blk->lws;
      int limit = amplitude >> ((x + y) >> 2 > 8 ? 8 : (x + y) >> 2);
      int c = 0;
      if (dense || scp_rng_next(&rng) % 4 == 0) {
        c = (int)(scp_rng_next(&rng) % (uint32_t)(2 * limit + 1)) - limit;
      }
      blk->coef[i] = (int16_t)(c < -32768 ? -32768 : c > 32767 ? 32767 : c);
    }
    scp_trellis_block_pq(&qp, blk, pq, NULL);
    printf("%d %d %d %d %d", blk->lw, blk->lh, blk->comp != 0, qp.bit_depth, blk->qp);
    for (i = 0; i < blk->stored; i++) printf(" %d", blk->coef[i]);
    for (i = 0; i < blk->stored; i++) printf(" %d", blk->level[i]);
    printf("\n");
  }
  free(blk);
  return 0;
}
