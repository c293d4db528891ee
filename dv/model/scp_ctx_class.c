/* Context tables per QP class */

#include "../../sw/scp_ctx_tables.h"
#include "scp_internal.h"
#include "scp_model.h"

int scp_model_qp_class(int qp) {
  if (qp < 0) qp = 0;
  if (qp > 63) qp = 63;
  return (int)SCP_CTX_CLASS((unsigned)qp);
}

unsigned int scp_model_class_table_word(int qp_class, int index) {
  return scp_ctx_tables[(unsigned)qp_class % SCP_CTX_CLASSES][(unsigned)index % SCP_TABLE_ENTRIES];
}

unsigned int scp_model_class_table_id(int qp_class) {
  return SCP_CTX_CLASS_ID((unsigned)qp_class % SCP_CTX_CLASSES);
}
