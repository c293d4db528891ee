/* Reference model calls of the scp_bin unit testbench */

#include <stdint.h>
#include <string.h>

#include "scp_internal.h"

static scp_syntax syn;
static scp_encoder enc;
static scp_block blk;

/* Start a tile with the testbench's table and the frame's modes */
void bin_model_start(int quant, int ts_on, int start_qp, const unsigned int *table) {
  uint32_t words[SCP_TABLE_ENTRIES];
  int i;

  for (i = 0; i < SCP_TABLE_ENTRIES; i++) words[i] = table[i];
  scp_bitbuf_free(&enc.out);
  memset(&enc, 0, sizeof(enc));
  scp_enc_start(&enc);
  memset(&syn, 0, sizeof(syn));
  scp_ctx_init(syn.ctx, words);
  syn.quant = quant;
  syn.ts_on = ts_on;
  syn.prev_qp = start_qp;
}

/* Code one block from its levels, given as level[y * 32 + x] */
void bin_model_block(int lw, int lh, int comp, int row_start, int qp, int ts, const int *level) {
  int ws;
  int hs;
  int x;
  int y;

  memset(&blk, 0, sizeof(blk));
  blk.lw = lw;
  blk.lh = lh;
  blk.lws = lw > 5 ? 5 : lw;
  blk.lhs = lh > 5 ? 5 : lh;
  blk.stored = 1 << (blk.lws + blk.lhs);
  blk.comp = comp;
  blk.row_start = row_start;
  blk.qp = qp;
  blk.ts = ts;
  ws = 1 << blk.lws;
  hs = 1 << blk.lhs;
  for (y = 0; y < hs; y++) {
    for (x = 0; x < ws; x++) blk.level[y * ws + x] = level[y * 32 + x];
  }
  blk.last_scan = scp_last_scan(&blk);
  blk.cbf = blk.last_scan >= 0;
  scp_encode_block(&syn, &enc, &blk);
}

/* End the tile and return its length in bytes */
int bin_model_finish(void) {
  scp_enc_term(&enc, 1);
  scp_enc_flush(&enc);
  return (int)enc.out.bytes;
}

int bin_model_byte(int index) {
  if (index < 0 || (size_t)index >= enc.out.bytes) return -1;
  return enc.out.data[index];
}
