/* Model state, checks and results */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

#define DEFAULT_TABLE_ID0 0x7AB10100u

uint32_t scp_tables[2][SCP_TABLE_ENTRIES];
uint32_t scp_table_ids[2];
int scp_opt_rate_control = 1;
int scp_opt_cap_check = 1;
int scp_opt_max_print = 8;
int scp_opt_verbose = 0;
int scp_opt_ts_bound_all = 0;
int scp_opt_cap_rule_earlier = 0;
int scp_opt_exact_trellis = 0;
int scp_opt_trellis_lambda = 256;
scp_frame scp_last;
uint64_t (*scp_ctx_stats)[2];

static int tables_ready;

void scp_tables_ensure(void) {
  if (!tables_ready) scp_model_reset_tables();
}

/* Tables */

void scp_model_reset_tables(void) {
  int b;
  int i;
  for (b = 0; b < 2; b++) {
    for (i = 0; i < SCP_TABLE_ENTRIES; i++) scp_tables[b][i] = scp_default_table[i];
    scp_table_ids[b] = DEFAULT_TABLE_ID0 + (uint32_t)b;
  }
  tables_ready = 1;
}

unsigned int scp_model_table_word(int bank, int index) {
  scp_tables_ensure();
  return scp_tables[bank & 1][index & (SCP_TABLE_ENTRIES - 1)];
}

void scp_model_set_table_word(int bank, int index, unsigned int word) {
  scp_tables_ensure();
  scp_tables[bank & 1][index & (SCP_TABLE_ENTRIES - 1)] = word;
}

unsigned int scp_model_table_id(int bank) {
  scp_tables_ensure();
  return scp_table_ids[bank & 1];
}

void scp_model_set_table_id(int bank, unsigned int id) {
  scp_tables_ensure();
  scp_table_ids[bank & 1] = id;
}

void scp_model_set_option(int option, int value) {
  switch (option) {
    case SCP_OPT_RATE_CONTROL:
      scp_opt_rate_control = value;
      break;
    case SCP_OPT_CAP_CHECK:
      scp_opt_cap_check = value;
      break;
    case SCP_OPT_MAX_PRINT:
      scp_opt_max_print = value;
      break;
    case SCP_OPT_VERBOSE:
      scp_opt_verbose = value;
      break;
    case SCP_OPT_TS_BOUND_ALL:
      scp_opt_ts_bound_all = value;
      break;
    case SCP_OPT_CAP_RULE_EARLIER:
      scp_opt_cap_rule_earlier = value;
      break;
    default:
      break;
  }
}

/* Running a frame */

static void run_frame(const int desc[16], int ring_index, scp_image *image) {
  scp_tables_ensure();
  scp_frame_from_desc(&scp_last, desc, ring_index);
  if (scp_last.dir) {
    scp_decode_frame(&scp_last, image);
  } else {
    scp_encode_frame(&scp_last, image);
  }
}

int scp_model_expect(const int desc[16], int ring_index) {
  scp_image image;
  scp_image_init(&image);
  run_frame(desc, ring_index, &image);
  scp_image_free(&image);
  return (int)scp_last.frame_status;
}

/* Comparison */

typedef struct {
  const scp_image *image;
  int *order;
  long strays;
  uint64_t first_stray;
} stray_search;

static const scp_image *sort_image;

static int by_address(const void *a, const void *b) {
  uint64_t x = sort_image->span[*(const int *)a].addr;
  uint64_t y = sort_image->span[*(const int *)b].addr;
  return x < y ? -1 : x > y;
}

static int covered(const stray_search *search, uint64_t addr) {
  int low = 0;
  int high = search->image->count - 1;
  while (low <= high) {
    int mid = (low + high) / 2;
    const scp_span *span = &search->image->span[search->order[mid]];
    if (addr < span->addr) {
      high = mid - 1;
    } else if (addr >= span->addr + span->bytes) {
      low = mid + 1;
    } else {
      return 1;
    }
  }
  return 0;
}

static void visit_stray(uint64_t addr, void *user) {
  stray_search *search = user;
  if (covered(search, addr)) return;
  if (!search->strays || addr < search->first_stray) search->first_stray = addr;
  search->strays++;
}

static long compare_image(const char *what, const scp_image *image, const uint64_t *region,
                          int regions) {
  stray_search search;
  long mismatches = 0;
  int printed = 0;
  int i;
  size_t b;

  /* Compare every expected byte */
  for (i = 0; i < image->count; i++) {
    const scp_span *span = &image->span[i];
    for (b = 0; b < span->bytes; b++) {
      uint64_t addr = span->addr + b;
      uint8_t got = scp_mem_get8(addr);
      int written = scp_mem_marked(addr);
      if (written && got == span->data[b]) continue;

      /* Take a faulted byte as dropped by the memory */
      if (scp_fault_hits(addr, 1, 1)) continue;
      mismatches++;
      if (printed < scp_opt_max_print) {
        printed++;
        if (written) {
          printf("scp_model: %s %s +0x%zx (0x%010llx): got 0x%02x, expected 0x%02x\n", what,
                 span->label, b, (unsigned long long)addr, got, span->data[b]);
        } else {
          printf("scp_model: %s %s +0x%zx (0x%010llx): not written, expected 0x%02x\n", what,
                 span->label, b, (unsigned long long)addr, span->data[b]);
        }
      }
    }
  }

  /* Look for writes outside the expected bytes */
  memset(&search, 0, sizeof(search));
  search.image = image;
  search.order = malloc(sizeof(int) * (size_t)(image->count ? image->count : 1));
  if (!search.order) abort();
  for (i = 0; i < image->count; i++) search.order[i] = i;
  sort_image = image;
  qsort(search.order, (size_t)image->count, sizeof(int), by_address);
  for (i = 0; i < regions; i++) scp_mem_visit_marks(region[2 * i], region[2 * i + 1], visit_stray, &search);
  if (search.strays) {
    printf("scp_model: %s: %ld bytes written outside the expected ranges, first at 0x%010llx\n",
           what, search.strays, (unsigned long long)search.first_stray);
  }
  free(search.order);
  return mismatches + search.strays;
}

static int check_frame(const int desc[16], int ring_index, int dir) {
  scp_image image;
  uint64_t region[4];
  long mismatches;
  const char *what = dir ? "decode" : "encode";

  scp_image_init(&image);
  run_frame(desc, ring_index, &image);
  if (scp_last.dir != dir) printf("scp_model: %s check given a descriptor of the other direction\n", what);

  region[2] = scp_last.record_base;
  region[3] = SCP_RECORD_BYTES;
  if (scp_last.dir) {
    region[0] = scp_last.coef_base;
    region[1] = scp_last.coef_size;
  } else {
    region[0] = scp_last.stream_base;
    region[1] = scp_frame_stream_bytes(&scp_last);
  }
  mismatches = compare_image(what, &image, region, 2);
  if (scp_opt_verbose) {
    int t;
    for (t = 0; t < scp_last.tiles; t++) {
      const scp_tile *tile = &scp_last.tile[t];
      printf("scp_model: %s tile %d, status 0x%02x, %u blocks, %u bytes, QP %d to %d\n", what, t,
             tile->status, tile->blocks, scp_last.dir ? tile->decoded_bytes : tile->bytes,
             tile->first_qp, tile->final_qp);
    }
  }
  printf("scp_model: %s check, status 0x%04x, %u bytes, %d tiles, %ld mismatches\n", what,
         scp_last.frame_status, scp_last.bytes_written, scp_last.tiles, mismatches);
  scp_image_free(&image);
  return mismatches > 0x7FFFFFFF ? 0x7FFFFFFF : (int)mismatches;
}

int scp_model_check_encode(const int desc[16], int ring_index) {
  return check_frame(desc, ring_index, 0);
}

int scp_model_check_decode(const int desc[16], int ring_index) {
  return check_frame(desc, ring_index, 1);
}

/* Results */

long long scp_model_result(int what) {
  switch (what) {
    case SCP_R_FRAME_STATUS:
      return scp_last.frame_status;
    case SCP_R_BYTES:
      return scp_last.bytes_written;
    case SCP_R_CHECK_CODE:
      return scp_last.check_code;
    case SCP_R_IRQ:
      return scp_last.irq;
    case SCP_R_RECORD:
      return scp_last.record_written;
    case SCP_R_TILES:
      return scp_last.tiles;
    case SCP_R_ESCAPED:
      return scp_last.escaped;
    case SCP_R_CAP:
      return scp_last.cap_table ? 0 : scp_last.cap;
    case SCP_R_BINS:
      return (long long)scp_last.bins;
    case SCP_R_CTX_BINS:
      return (long long)scp_last.ctx_bins;
    case SCP_R_BYPASS_BINS:
      return (long long)scp_last.bypass_bins;
    case SCP_R_TS_BLOCKS:
      return scp_last.ts_blocks;
    case SCP_R_LOSSY_TILES: {
      int t;
      int lossy = 0;
      for (t = 0; t < scp_last.tiles && t < SCP_MAX_TILES; t++) lossy += (scp_last.tile[t].status & TS_LOSSY) != 0;
      return lossy;
    }
    case SCP_R_EXACT_TILES:
      return scp_last.exact_tiles;
    case SCP_R_RICE:
      return scp_last.rice;
    case SCP_R_CAP_TABLE:
      return !scp_last.dir && scp_last.cap_table != 0;
    case SCP_R_CAP_WAITS: {
      int t;
      long long waits = 0;
      for (t = 0; t < scp_last.tiles && t < SCP_MAX_TILES; t++) waits += scp_last.tile[t].cap_waits;
      return waits;
    }
    default:
      return -1;
  }
}

long long scp_model_tile_result(int tile, int what) {
  const scp_tile *t;
  if (tile < 0 || tile >= SCP_MAX_TILES) return -1;
  t = &scp_last.tile[tile];
  switch (what) {
    case SCP_T_STATUS:
      return t->status;
    case SCP_T_BYTES:
      return scp_last.dir ? t->decoded_bytes : t->bytes;
    case SCP_T_BLOCKS:
      return t->blocks;
    case SCP_T_FIRST_QP:
      return t->first_qp;
    case SCP_T_FINAL_QP:
      return t->final_qp;
    case SCP_T_ESCAPED:
      return t->escaped;
    case SCP_T_BINS:
      return (long long)t->bins;
    case SCP_T_CTX_BINS:
      return (long long)t->ctx_bins;
    case SCP_T_BYPASS_BINS:
      return (long long)t->bypass_bins;
    case SCP_T_TS_BLOCKS:
      return t->ts_blocks;
    case SCP_T_COEFS:
      return t->coef_count;
    case SCP_T_CODED_COEFS:
      return t->coded_coefs;
    case SCP_T_TERM_BINS:
      return (long long)t->term_bins;
    case SCP_T_CAP:
      return t->cap;
    case SCP_T_SLOT:
      return (long long)t->slot_offset;
    case SCP_T_MAX_QP:
      return t->max_qp;
    case SCP_T_CAP_WAITS:
      return t->cap_waits;
    default:
      if (what >= SCP_T_KIND_BINS && what < SCP_T_KIND_BINS + SCP_KINDS) {
        return (long long)t->kind_bins[what - SCP_T_KIND_BINS];
      }
      return -1;
  }
}

static const scp_block *find_block(int tile, int block) {
  if (tile < 0 || tile >= SCP_MAX_TILES || block < 0) return NULL;
  if (block >= scp_last.tile[tile].block_count || !scp_last.tile[tile].blocks_data) return NULL;
  return &scp_last.tile[tile].blocks_data[block];
}

int scp_model_block_info(int tile, int block, int info[8]) {
  const scp_block *blk = find_block(tile, block);
  if (!blk) return -1;
  info[SCP_B_LW] = blk->lw;
  info[SCP_B_LH] = blk->lh;
  info[SCP_B_COMP] = blk->comp;
  info[SCP_B_ROW_START] = blk->row_start;
  info[SCP_B_QP] = blk->qp;
  info[SCP_B_ESCAPED] = blk->escaped;
  info[SCP_B_BITPOS] = (int)blk->bitpos;
  info[SCP_B_WBOUND] = (int)blk->wbound;
  return blk->stored;
}

int scp_model_block_coefs(int tile, int block, int coefs[1024]) {
  const scp_block *blk = find_block(tile, block);
  int i;
  if (!blk) return -1;
  for (i = 0; i < blk->stored; i++) coefs[i] = scp_last.dir ? blk->out[i] : 0;
  return blk->stored;
}

int scp_model_block_input(int tile, int block, int coefs[1024]) {
  const scp_block *blk = find_block(tile, block);
  int i;
  if (!blk) return -1;
  for (i = 0; i < blk->stored; i++) coefs[i] = scp_last.dir ? 0 : blk->coef[i];
  return blk->stored;
}

int scp_model_block_shadow(int tile, int block, int shadow[208]) {
  const scp_block *blk = find_block(tile, block);
  int i;
  if (!blk || scp_last.dir || scp_last.quant != QUANT_TCQ) return -1;
  for (i = 0; i < SCP_SHADOW_ENTRIES; i++) shadow[i] = blk->shadow[i];
  return SCP_SHADOW_ENTRIES;
}

int scp_model_block_levels(int tile, int block, int levels[1024]) {
  const scp_block *blk = find_block(tile, block);
  int i;
  if (!blk) return -1;
  for (i = 0; i < blk->stored; i++) levels[i] = blk->escaped ? 0 : blk->level[i];
  return blk->stored;
}

int scp_model_block_ts(int tile, int block) {
  const scp_block *blk = find_block(tile, block);
  int i;
  int nonzero = 0;
  if (!blk) return -1;
  if (blk->escaped || !blk->ts) return 0;
  /* Written with the flag only when a level is nonzero */
  for (i = 0; i < blk->stored; i++) nonzero |= blk->level[i] != 0;
  return nonzero;
}

int scp_model_block_lag(int tile, int block) {
  const scp_block *blk = find_block(tile, block);
  if (!blk || scp_last.dir || blk->lag == 0) return -1;
  return blk->lag;
}

int scp_model_block_bins(int tile, int block, int counts[4]) {
  const scp_block *blk = find_block(tile, block);
  if (!blk) return -1;
  counts[SCP_BB_ALL] = blk->escaped ? 0 : (int)blk->bins;
  counts[SCP_BB_CTX] = blk->escaped ? 0 : (int)blk->coded_ctx_bins;
  counts[SCP_BB_BYPASS] = blk->escaped ? 0 : (int)blk->coded_bypass_bins;
  counts[SCP_BB_BUDGET] = blk->escaped ? 0 : blk->ctx_bins;
  return 4;
}
