/* Tile encoding by the reference model for the scp_bacd testbench */

#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"

static scp_syntax syntax;
static scp_encoder encoder;
static int encoder_open;

/* Start a tile from the testbench's context table */
void tb_model_tile_start(const int table[512], int ts_on, int quant, int chroma, int tile_qp) {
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
  scp_enc_start(&encoder);
  encoder_open = 1;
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
  scp_encode_block(&syntax, &encoder, blk);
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
