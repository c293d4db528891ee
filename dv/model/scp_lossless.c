/* Lossless frames */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

int scp_ll_rice(int k, int qp) {
  int mt;
  if (k <= 0) return 1;
  mt = k - ((qp > SCP_LL_QP ? qp : SCP_LL_QP) - SCP_LL_QP) / 6;
  return mt > 1 ? mt : 1;
}

/* Measured by make lossless-k */
static const int recommended_rice[8] = {2, 3, 4, 5, 6, 7, 8, 8};

int scp_model_recommended_rice(int bit_depth) {
  if (bit_depth < 8 || bit_depth > 15) return -1;
  return recommended_rice[bit_depth - 8];
}

static uint64_t address_of(const int desc[16], int word) {
  return (uint64_t)(uint32_t)desc[word] | ((uint64_t)(desc[word + 1] & 0xFF) << 32);
}

static int report(int *printed, const char *format, int tile, int block, int index, int got, int want) {
  if (*printed < scp_opt_max_print) {
    (*printed)++;
    printf("scp_model: lossless tile %d block %d %s %d: decoded %d, input %d\n", tile, block, format, index,
           got, want);
  }
  return 1;
}

int scp_model_check_lossless(const int enc_desc[16], const int dec_desc[16]) {
  uint64_t input = address_of(enc_desc, 4);
  uint64_t output = address_of(dec_desc, 4);
  long mismatches = 0;
  int printed = 0;
  int exact = 0;
  int lossy = 0;
  int t;

  if ((enc_desc[0] & 1) || !(dec_desc[0] & 1)) return -1;
  scp_model_expect(enc_desc, 0);
  if (scp_last.frame_status & (FS_DESC_ERR | FS_BUDGET_ERR | FS_SETUP_READ_ERR | FS_SETUP_CHECK_ERR)) {
    scp_last.exact_tiles = 0;
    printf("scp_model: lossless check, encode status 0x%04x, no tile compared\n", scp_last.frame_status);
    return 0;
  }

  for (t = 0; t < scp_last.tiles; t++) {
    const scp_tile *tile = &scp_last.tile[t];
    uint64_t in = input + scp_mem_get32(input + 16 * (uint64_t)t);
    uint64_t out = output + scp_mem_get32(output + 16 * (uint64_t)t);
    uint64_t out_end = out + scp_mem_get32(output + 16 * (uint64_t)t + 4);
    uint32_t blocks = scp_mem_get32(input + 16 * (uint64_t)t + 8);
    uint32_t k;

    if (tile->status & TS_LOSSY) lossy++;
    if (tile->status & (TS_LOSSY | TS_READ_ERR | TS_BAD_HEADER | TS_DIR_ERR | TS_DECODE_ERR | TS_CAP_OVERFLOW |
                        TS_WRITE_ERR)) {
      continue;
    }
    exact++;

    /* Compare every block header, with the flag the decoder sets, and every sample */
    for (k = 0; k < blocks; k++) {
      uint8_t want[8];
      uint8_t got[8];
      int stored;
      int i;
      scp_mem_get(in, want, 8);
      stored = (int)scp_get_le(want + 4, 2);
      if (out + 8 + 2 * (uint64_t)stored > out_end) {
        mismatches += 1 + stored;
        report(&printed, "missing, samples", t, (int)k, stored, 0, 0);
        in += 8 + 2 * (uint64_t)stored;
        continue;
      }
      scp_mem_get(out, got, 8);
      want[3] |= 2;
      for (i = 0; i < 8; i++) {
        if (got[i] != want[i]) {
          mismatches++;
          report(&printed, "header byte", t, (int)k, i, got[i], want[i]);
          break;
        }
      }
      for (i = 0; i < stored; i++) {
        int16_t a = (int16_t)(scp_mem_get8(out + 8 + 2 * (uint64_t)i) | scp_mem_get8(out + 9 + 2 * (uint64_t)i) << 8);
        int16_t b = (int16_t)(scp_mem_get8(in + 8 + 2 * (uint64_t)i) | scp_mem_get8(in + 9 + 2 * (uint64_t)i) << 8);
        if (a != b) mismatches += report(&printed, "sample", t, (int)k, i, a, b);
      }
      in += 8 + 2 * (uint64_t)stored;
      out += 8 + 2 * (uint64_t)stored;
    }
  }
  scp_last.exact_tiles = exact;
  if (mismatches || scp_opt_verbose) {
    printf("scp_model: lossless check, %d tiles compared, %d lossy, %ld mismatches\n", exact, lossy, mismatches);
  }
  return mismatches > 0x7FFFFFFF ? 0x7FFFFFFF : (int)mismatches;
}
