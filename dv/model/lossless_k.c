/* Recommended lossless Rice parameter per bit depth */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

#define DEPTH_LOW 8
#define DEPTH_HIGH 15
#define SEEDS 4
#define FIRST_SEED 700

/* Bits of every tile of one synthetic lossless frame for each k from 1 to 8 */
static int measure(int depth, int content, uint32_t seed, uint64_t bits[SCP_RICE_MAX + 1]) {
  int p[SCP_PARAM_SLOTS];
  int desc[16];
  int k;
  int t;

  memset(p, 0, sizeof(p));
  p[SCP_P_SEED] = (int)seed;
  p[SCP_P_CHROMA] = 2;
  p[SCP_P_BIT_DEPTH] = depth;
  p[SCP_P_QUANT] = 3;
  p[SCP_P_RICE] = 1;
  p[SCP_P_TILE_COLS] = 2;
  p[SCP_P_TILE_ROWS] = 2;
  p[SCP_P_BLOCKS] = 32;
  p[SCP_P_ROW_EVERY] = 4;
  p[SCP_P_LL_CONTENT] = content;
  if (scp_model_make_encode(p, desc)) return -1;

  /* The content does not depend on k, so only the descriptor changes */
  for (k = SCP_RICE_MIN; k <= SCP_RICE_MAX; k++) {
    desc[0] = (desc[0] & ~(15 << 24)) | k << 24;
    if (scp_model_expect(desc, 0) & 0xFF) return -1;
    for (t = 0; t < scp_model_result(SCP_R_TILES); t++) {
      if (scp_model_tile_result(t, SCP_T_STATUS) & 0x80) {
        fprintf(stderr, "lossless_k: bit depth %d seed %u tile %d went lossy\n", depth, seed, t);
        return -1;
      }
      bits[k] += 8 * (uint64_t)scp_model_tile_result(t, SCP_T_BYTES);
    }
  }
  return 0;
}

int main(void) {
  int depth;
  int differ = 0;

  setvbuf(stdout, NULL, _IOLBF, 0);
  scp_model_reset_tables();
  printf("lossless_k: bits over %d residual and %d overlay frames of 4 tiles per bit depth\n", SEEDS, SEEDS);
  printf("depth  best k  committed  bits per sample for k = 1 to 8\n");
  for (depth = DEPTH_LOW; depth <= DEPTH_HIGH; depth++) {
    uint64_t bits[SCP_RICE_MAX + 1];
    uint64_t samples = 0;
    int best = SCP_RICE_MIN;
    int content;
    int k;
    uint32_t seed;

    memset(bits, 0, sizeof(bits));
    for (content = SCP_LL_RESIDUAL; content <= SCP_LL_OVERLAY; content++) {
      for (seed = FIRST_SEED; seed < FIRST_SEED + SEEDS; seed++) {
        if (measure(depth, content, seed + 100u * (uint32_t)depth, bits)) {
          printf("lossless_k: bit depth %d, frame %u could not be coded\n", depth, seed);
          return 1;
        }
        for (k = 0; k < scp_model_result(SCP_R_TILES); k++) samples += (uint64_t)scp_model_tile_result(k, SCP_T_COEFS);
      }
    }

    /* Take the smallest k on a tie */
    for (k = SCP_RICE_MIN + 1; k <= SCP_RICE_MAX; k++) {
      if (bits[k] < bits[best]) best = k;
    }
    differ |= best != scp_model_recommended_rice(depth);
    printf("%5d  %6d  %9d ", depth, best, scp_model_recommended_rice(depth));
    for (k = SCP_RICE_MIN; k <= SCP_RICE_MAX; k++) printf(" %6.2f", (double)bits[k] / (double)samples);
    printf("\n");
  }
  printf(differ ? "lossless_k: the committed table differs from the measurement\n"
                : "lossless_k: the committed table agrees\n");
  return differ;
}
