/* Trellis blocks for the independent check */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

/*
 * Prints a line of shadow probabilities, then one line a block: bit depth,
 * QP, 16 coefficients and the model's 16 levels, all 4x4 luma with flat
 * weights. Half the rounds use the default table's shadow, half random ones.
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
    scp_block_shape(blk, 2, 2);
    blk->qp = (int)(scp_rng_next(&rng) % 64);
    for (i = 0; i < 16; i++) {
      int c = 0;
      if (dense || scp_rng_next(&rng) % 4 == 0) {
        c = (int)(scp_rng_next(&rng) % (uint32_t)(2 * amplitude + 1)) - amplitude;
      }
      blk->coef[i] = (int16_t)(c < -32768 ? -32768 : c > 32767 ? 32767 : c);
    }
    scp_trellis_block_pq(&qp, blk, pq, NULL);
    printf("%d %d", qp.bit_depth, blk->qp);
    for (i = 0; i < 16; i++) printf(" %d", blk->coef[i]);
    for (i = 0; i < 16; i++) printf(" %d", blk->level[i]);
    printf("\n");
  }
  free(blk);
  return 0;
}
