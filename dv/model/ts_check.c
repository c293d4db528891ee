/* Transform-skip tiles for the independent check */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

/* Level of one position in one of five styles, the 16-bit limits included */
static int32_t draw_level(scp_rng *rng, int style) {
  uint32_t r = scp_rng_next(rng);
  int32_t magnitude;
  switch (style) {
    case 0:
      magnitude = (int32_t)(r % 3);
      break;
    case 1:
      magnitude = r % 4 ? 0 : (int32_t)(scp_rng_next(rng) % 14);
      break;
    case 2:
      magnitude = (int32_t)(r % 4096);
      break;
    case 3:
      magnitude = r % 8 ? (int32_t)(scp_rng_next(rng) % 12) : 32767;
      break;
    default:
      magnitude = r % 2 ? 0 : (int32_t)(scp_rng_next(rng) % 40);
      break;
  }
  if (scp_rng_next(rng) & 1) return magnitude == 32767 ? -32768 : -magnitude;
  return magnitude;
}

/*
 * Prints the table, then per tile a line with its chroma format, start QP and
 * block count (and the Rice parameter k of a lossless tile), a line per block (log2 width and height, component, row start,
 * QP and the levels in raster order) and a line with the substream in hex.
 * Every block is a transform-skip block, or has cbf 0. Odd seeds use a random
 * table, even ones the default table. A third argument of lossless codes
 * every tile as in a lossless frame, with k drawn from 1 to 8.
 */
int main(int argc, char **argv) {
  int count = argc > 1 ? atoi(argv[1]) : 300;
  uint32_t seed = argc > 2 ? (uint32_t)strtoul(argv[2], NULL, 0) : 1;
  int lossless = argc > 3 && !strcmp(argv[3], "lossless");
  uint32_t table[SCP_TABLE_ENTRIES];
  scp_block *blk = calloc(1, sizeof(scp_block));
  scp_rng rng;
  int t;
  int i;

  if (!blk) abort();
  scp_rng_seed(&rng, seed);
  scp_model_reset_tables();
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    table[i] = (seed & 1) ? (scp_rng_next(&rng) & 0x7FFF) | (scp_rng_next(&rng) % 16) << 16 |
                                (scp_rng_next(&rng) % 16) << 20
                          : scp_tables[0][i];
  }
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) printf("%u%c", table[i], i == SCP_TABLE_ENTRIES - 1 ? '\n' : ' ');

  for (t = 0; t < count; t++) {
    scp_syntax syn;
    scp_encoder enc;
    int chroma = (int)(scp_rng_next(&rng) % 4);
    int start_qp = (int)(scp_rng_next(&rng) % 64);
    int blocks = 1 + (int)(scp_rng_next(&rng) % 6);
    int k;

    memset(&syn, 0, sizeof(syn));
    scp_ctx_init(syn.ctx, table);
    syn.quant = (int)(scp_rng_next(&rng) % 3);
    syn.chroma = chroma;
    syn.prev_qp = start_qp;
    syn.ts_on = 1;
    memset(&enc, 0, sizeof(enc));
    scp_enc_start(&enc);
    if (lossless) {
      syn.rice = 1 + (int)(scp_rng_next(&rng) % 8);
      printf("%d %d %d %d\n", chroma, start_qp, blocks, syn.rice);
    } else {
      printf("%d %d %d\n", chroma, start_qp, blocks);
    }

    for (k = 0; k < blocks; k++) {
      int style = (int)(scp_rng_next(&rng) % 5);
      int empty = (int)(scp_rng_next(&rng) % 3);
      memset(blk, 0, sizeof(*blk));
      scp_block_shape(blk, 2 + (int)(scp_rng_next(&rng) % 4), 2 + (int)(scp_rng_next(&rng) % 4));
      blk->comp = chroma ? (int)(scp_rng_next(&rng) % 3) : 0;
      blk->row_start = (int)(scp_rng_next(&rng) & 1);
      blk->qp = scp_rng_next(&rng) % 2 ? syn.prev_qp : (int)(scp_rng_next(&rng) % 64);
      for (i = 0; i < blk->stored; i++) {
        scp_pos p = scp_scan_pos(blk->lws, blk->lhs, i);
        int32_t level = draw_level(&rng, style);
        if ((empty == 1 && (i >> 4) % 3 == 0) || (empty == 2 && (i >> 4) != (blk->stored >> 4) - 1)) level = 0;
        blk->level[(p.y << blk->lws) + p.x] = level;
      }
      blk->last_scan = scp_last_scan(blk);
      blk->cbf = blk->last_scan >= 0;
      blk->ts = blk->cbf;
      scp_encode_block(&syn, &enc, blk);
      printf("%d %d %d %d %d", blk->lw, blk->lh, blk->comp, blk->row_start, blk->qp);
      for (i = 0; i < blk->stored; i++) printf(" %d", blk->level[i]);
      printf("\n");
    }
    scp_enc_term(&enc, 1);
    scp_enc_flush(&enc);
    for (i = 0; i < (int)enc.out.bytes; i++) printf("%02x", enc.out.data[i]);
    printf("\n");
    scp_bitbuf_free(&enc.out);
  }
  free(blk);
  return 0;
}
