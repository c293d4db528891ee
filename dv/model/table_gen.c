/* Default context table generator */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

#define UNIFORM_WORD 0x00744000u
#define ESTIMATE_MIN 1024
#define ESTIMATE_MAX 31743
#define SHIFTS ((4u << 16) | (7u << 20))

static uint64_t counts[SCP_TABLE_ENTRIES][2];
static uint64_t ts_counts[SCP_TABLE_ENTRIES][2];

static void run(int seed, int shape, int qp, int chroma, int quant) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];

  memset(p, 0, sizeof(p));
  p[SCP_P_SEED] = seed;
  p[SCP_P_CHROMA] = chroma;
  p[SCP_P_BIT_DEPTH] = 10;
  p[SCP_P_QUANT] = quant;
  p[SCP_P_QP] = qp;
  p[SCP_P_TILE_COLS] = 2;
  p[SCP_P_TILE_ROWS] = 2;
  p[SCP_P_BLOCKS] = 24;
  p[SCP_P_SHAPE] = shape;
  p[SCP_P_TS] = shape == SCP_SHAPE_OVERLAY;
  if (scp_model_make_encode(p, desc)) return;
  scp_model_expect(desc, 0);
}

int main(void) {
  int seed;
  int i;

  /* Train from the flat table on dense frames and on random shapes over the QP range */
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    scp_model_set_table_word(0, i, UNIFORM_WORD);
    scp_model_set_table_word(1, i, UNIFORM_WORD);
  }
  scp_ctx_stats = counts;
  for (seed = 1; seed <= 8; seed++) run(seed, SCP_SHAPE_DENSE, 4, 2, 0);
  for (seed = 1; seed <= 64; seed++) run(100 + seed, SCP_SHAPE_RANDOM, seed - 1, seed & 3, seed & 1);

  /* Train the transform-skip entries alone on overlay tiles, leaving every other entry as it was */
  scp_ctx_stats = ts_counts;
  for (seed = 1; seed <= 64; seed++) run(300 + seed, SCP_SHAPE_OVERLAY, seed - 1, seed & 3, seed % 3);
  scp_ctx_stats = NULL;
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    if (!scp_ts_context(i)) continue;
    counts[i][0] = ts_counts[i][0];
    counts[i][1] = ts_counts[i][1];
  }

  /* Print the table */
  printf("/* Default context-init table, written by table_gen */\n\n");
  printf("#include \"scp_internal.h\"\n\n");
  printf("const uint32_t scp_default_table[SCP_TABLE_ENTRIES] = {\n");
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    uint64_t total = counts[i][0] + counts[i][1];
    uint64_t estimate = total ? (2 * 32768 * counts[i][1] + total) / (2 * total) : 16384;
    if (estimate < ESTIMATE_MIN) estimate = ESTIMATE_MIN;
    if (estimate > ESTIMATE_MAX) estimate = ESTIMATE_MAX;
    if (!total) estimate = 16384;
    printf("%s0x%08x,%s", i % 6 ? " " : "    ", (unsigned)(estimate | SHIFTS), i % 6 == 5 || i == SCP_TABLE_ENTRIES - 1 ? "\n" : "");
  }
  printf("};\n");
  return 0;
}
