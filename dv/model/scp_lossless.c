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

int scp_model_recommended_rice(int bit_depth) {
  (void)bit_depth;
  return -1;
}

int scp_model_make_decode_of(const int enc_desc[16], const int params[SCP_PARAM_SLOTS], int desc[16]) {
  (void)enc_desc;
  (void)params;
  (void)desc;
  return -1;
}

int scp_model_make_reencode(const int dec_desc[16], const int params[SCP_PARAM_SLOTS], int desc[16]) {
  (void)dec_desc;
  (void)params;
  (void)desc;
  return -1;
}

int scp_model_check_lossless(const int enc_desc[16], const int dec_desc[16]) {
  (void)enc_desc;
  (void)dec_desc;
  return -1;
}
