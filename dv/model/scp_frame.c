/* Frame encode and decode */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"

#define ESCAPE_BITS 32
#define RAW_HEADER_BITS 8
#define MIN_CAP 64

static uint64_t desc_addr(const int desc[16], int word) {
  return ((uint64_t)(uint32_t)desc[word] | ((uint64_t)(desc[word + 1] & 0xFF) << 32));
}

void scp_frame_free(scp_frame *frame) {
  int t;
  for (t = 0; t < SCP_MAX_TILES; t++) {
    free(frame->tile[t].sub);
    free(frame->tile[t].blocks_data);
  }
  memset(frame, 0, sizeof(*frame));
}

void scp_frame_from_desc(scp_frame *frame, const int desc[16], int ring_index) {
  uint32_t ctrl = (uint32_t)desc[0];

  scp_frame_free(frame);
  frame->dir = (int)(ctrl & 1);
  frame->bank = (int)((ctrl >> 1) & 1);
  frame->chroma = (int)((ctrl >> 2) & 3);
  frame->quant = (int)((ctrl >> 4) & 3);
  frame->scaling = (int)((ctrl >> 6) & 1);
  frame->ts_on = (int)((ctrl >> 7) & 1);
  frame->bit_depth = (int)((ctrl >> 8) & 31);
  frame->init_qp = (int)((ctrl >> 16) & 63);
  frame->width = desc[1] & 0xFFFF;
  frame->height = (desc[1] >> 16) & 0xFFFF;
  frame->tile_cols = desc[2] & 0xFF;
  frame->tile_rows = (desc[2] >> 8) & 0xFF;
  frame->tiles = frame->tile_cols * frame->tile_rows;
  frame->budget = (uint32_t)desc[3];
  frame->coef_base = desc_addr(desc, 4);
  frame->stream_base = desc_addr(desc, 6);
  frame->scaling_base = desc_addr(desc, 8);
  frame->record_base = desc_addr(desc, 10);
  frame->stream_size = (uint32_t)desc[12];
  frame->coef_size = (uint32_t)desc[13];
  frame->rice = (int)((ctrl >> 24) & 15);
  frame->cap_table = desc_addr(desc, 14);
  frame->lossless = frame->quant == QUANT_LOSSLESS;
  frame->ring_index = ring_index & 7;
}

static void finish_status(scp_frame *frame) {
  int t;
  for (t = 0; t < frame->tiles && t < SCP_MAX_TILES; t++) {
    uint32_t status = frame->tile[t].status;
    frame->frame_status |= status << 8;
    if (status & ~(uint32_t)(TS_ESCAPED | TS_LOSSY)) frame->frame_status |= FS_TILE_ERR;
  }
  frame->irq = 1;
  if (frame->frame_status & ~(uint32_t)((TS_ESCAPED | TS_LOSSY) << 8)) frame->irq |= 2;
}

static void add_record(scp_frame *frame, scp_image *image, int tile_entries) {
  uint8_t record[SCP_RECORD_BYTES];
  int t;

  memset(record, 0, sizeof(record));
  scp_put_le(record + 0, frame->frame_status, 2);
  scp_put_le(record + 4, frame->bytes_written, 4);
  scp_put_le(record + 8, frame->escaped, 4);
  record[12] = (uint8_t)(tile_entries ? frame->tiles : 0);
  record[13] = (uint8_t)frame->ring_index;
  record[14] = (uint8_t)frame->dir;
  for (t = 0; tile_entries && t < frame->tiles; t++) {
    const scp_tile *tile = &frame->tile[t];
    uint8_t *entry = record + 32 + 8 * t;
    scp_put_le(entry, frame->dir ? tile->decoded_bytes : tile->bytes, 4);
    entry[4] = (uint8_t)tile->final_qp;
    entry[5] = (uint8_t)tile->status;
  }
  frame->record_written = 1;
  scp_image_add(image, "record", frame->record_base, record, sizeof(record));
}

/* Block k of a tile, growing the array on demand because a corrupt count can be huge */
static scp_block *tile_block(scp_tile *tile, int k) {
  if (k >= tile->block_capacity) {
    int capacity = tile->block_capacity ? 2 * tile->block_capacity : 16;
    while (capacity <= k) capacity *= 2;
    tile->blocks_data = realloc(tile->blocks_data, (size_t)capacity * sizeof(scp_block));
    if (!tile->blocks_data) abort();
    memset(tile->blocks_data + tile->block_capacity, 0,
           (size_t)(capacity - tile->block_capacity) * sizeof(scp_block));
    tile->block_capacity = capacity;
  }
  return &tile->blocks_data[k];
}

/* A frame that fails setup reports no tiles, so its record has a tile count of 0 */
static void setup_failed(scp_frame *frame, scp_image *image, uint32_t status) {
  frame->frame_status = status;
  frame->bytes_written = 0;
  frame->irq = 3;
  add_record(frame, image, 0);
}

/* Encoder tile */

static int header_bad(const uint8_t *raw, int chroma, int ts_on, int lossless) {
  int lw = raw[0];
  int lh = raw[1];
  int stored;
  if (lw < 2 || lw > 6 || lh < 2 || lh > 6) return 1;
  if (raw[2] > 2 || (chroma == 0 && raw[2] != 0)) return 1;
  if (raw[3] & 0xFC) return 1;
  if ((raw[3] & 2) && (!(ts_on || lossless) || lw > SCP_TS_MAX_LOG2 || lh > SCP_TS_MAX_LOG2)) return 1;
  if (lossless && !(raw[3] & 2)) return 1;
  stored = 1 << ((lw > 5 ? 5 : lw) + (lh > 5 ? 5 : lh));
  return (int)scp_get_le(raw + 4, 2) != stored;
}

static uint8_t raw_header(const scp_block *blk) {
  return (uint8_t)((5 * (blk->lw - 2) + (blk->lh - 2)) | (blk->comp << 5) | (blk->row_start << 7));
}

/*
 * Retirement lag: the smallest d from 4 to 8 whose blocks k - d + 1 to k hold 128 stored
 * coefficients or more, a position below 0 counting 128, or 8; and never below d(k - 1) - 1
 */
int scp_retire_lag(const scp_block *blocks, int k, int prev_lag) {
  int64_t sum = 0;
  int fit = SCP_LAG_MAX;
  int d;

  for (d = 1; d <= SCP_LAG_MAX; d++) {
    int i = k - d + 1;
    sum += i >= 0 ? blocks[i].stored : SCP_LAG_COEFS;
    if (d >= SCP_LAG_MIN && sum >= SCP_LAG_COEFS) {
      fit = d;
      break;
    }
  }
  return fit > prev_lag - 1 ? fit : prev_lag - 1;
}

/* QP of block k from the QP of block k - 1 and the state at the retirement of block j = k - d(k) */
int scp_rate_step(int qp, int row_start, int recent, int64_t bits, int64_t target, int64_t done,
                  int64_t coef_count) {
  return scp_rate_step_floor(qp, row_start, recent, bits, target, done, coef_count, 0);
}

int scp_rate_step_floor(int qp, int row_start, int recent, int64_t bits, int64_t target, int64_t done,
                        int64_t coef_count, int floor) {
  int up = 0;
  int down = 0;

  /*
   * Keep the products exact. P * Ctile * 8 reaches 67 bits and T * (9 D + Ctile) 72 bits with
   * its sign, because T is negative once the reserve passes the capacity.
   */
  scp_wide spent = (scp_wide)bits * coef_count;
  scp_wide planned = (scp_wide)target * done;
  scp_wide mark = (scp_wide)target * ((scp_wide)done * 9 + coef_count);

  /*
   * Step at row starts along the trajectory. From QP 4 or below a rise waits until the tile
   * runs a sixteenth of its target ahead, P * Ctile * 16 > T * (16 D + Ctile), because leaving
   * QP 4 makes transform-skip and lossless blocks lossy. The earlier rule has no such margin.
   */
  if (row_start) {
    int held = qp <= SCP_LL_QP && !scp_opt_cap_rule_earlier;
    if (held ? spent * 16 > (scp_wide)target * ((scp_wide)done * 16 + coef_count) : spent > planned) {
      up = 1;
    } else if (spent * 8 < planned * 7) {
      down = 1;
    }
  }

  /* Rise past the target, and above the high-water mark unless one of blocks j + 1 to k - 1 rose */
  if (bits > target || (!recent && spent * 8 > mark)) up = 1;
  if (up && qp < 63) return qp + 1;
  if (!up && down && qp > floor) return qp - 1;
  return qp;
}

/* Bins of one block, from the coder's counts before and after it */
static void count_block_start(scp_block *blk, const scp_encoder *enc) {
  blk->bins = (uint32_t)enc->bins;
  blk->coded_ctx_bins = (uint32_t)enc->ctx_bins;
  blk->coded_bypass_bins = (uint32_t)enc->bypass_bins;
}

static void count_block_end(scp_block *blk, const scp_encoder *enc) {
  blk->bins = (uint32_t)enc->bins - blk->bins;
  blk->coded_ctx_bins = (uint32_t)enc->ctx_bins - blk->coded_ctx_bins;
  blk->coded_bypass_bins = (uint32_t)enc->bypass_bins - blk->coded_bypass_bins;
}

/* The parser clears the block, so the decoder's counts before it are kept aside */
static void count_dec_block(scp_block *blk, const scp_decoder *dec, const scp_decoder *before) {
  blk->bins = (uint32_t)(dec->bins - before->bins);
  blk->coded_ctx_bins = (uint32_t)(dec->ctx_bins - before->ctx_bins);
  blk->coded_bypass_bins = (uint32_t)(dec->bypass_bins - before->bypass_bins);
}

/* A block header with a width of 64 and cbf 0, which a lossless stream must not hold */
static void encode_forced_64(scp_syntax *syn, scp_encoder *enc, scp_block *blk) {
  scp_block forced = *blk;
  forced.lw = 6;
  forced.cbf = 0;
  forced.ts = 0;
  scp_encode_block(syn, enc, &forced);
  blk->bitpos = forced.bitpos;
}

static void encode_tile(scp_frame *frame, int t, const scp_qparams *qparams) {
  scp_tile *tile = &frame->tile[t];
  uint64_t entry = frame->coef_base + 16 * (uint64_t)t;
  uint64_t data = frame->coef_base + scp_mem_get32(entry);
  uint64_t remain = scp_mem_get32(entry + 4);
  int64_t count = scp_mem_get32(entry + 8);
  uint64_t coef_count = scp_mem_get32(entry + 12);
  int64_t capacity = 8 * ((int64_t)tile->cap - 4);
  scp_encoder enc;
  scp_syntax syn;
  scp_block *blk;
  int good = 0;
  int qp = frame->init_qp;
  scp_rng qp_rng;
  scp_context (*shadow)[SCP_TABLE_ENTRIES] = calloc(SCP_LAG_MAX, sizeof(*shadow));
  int lag = SCP_LAG_MIN;
  int k;

  if (!shadow) abort();
  scp_rng_seed(&qp_rng, frame->qp_seed + 977u * (uint32_t)t);

  /* Read blocks */
  for (k = 0; k < count; k++) {
    uint8_t raw[8];
    uint8_t coefs[2 * SCP_MAX_STORED];
    int i;
    blk = tile_block(tile, k);

    /* Data that ends on a block boundary short of the block count is inconsistent too */
    if (remain < 8) {
      tile->status |= TS_DIR_ERR;
      break;
    }
    scp_mem_get(data, raw, 8);
    if (scp_fault_hits(data, 8, 0)) {
      tile->status |= TS_READ_ERR;
      break;
    }
    if (header_bad(raw, frame->chroma, frame->ts_on, frame->lossless)) {
      tile->status |= TS_BAD_HEADER;
      break;
    }
    scp_block_shape(blk, raw[0], raw[1]);
    blk->comp = raw[2];
    blk->row_start = raw[3] & 1;
    blk->ts = (raw[3] >> 1) & 1;
    if (8 + 2 * (uint64_t)blk->stored > remain) {
      tile->status |= TS_DIR_ERR;
      break;
    }
    if (scp_fault_hits(data + 8, 2 * (uint64_t)blk->stored, 0)) {
      tile->status |= TS_READ_ERR;
      break;
    }
    scp_mem_get(data + 8, coefs, 2 * (size_t)blk->stored);
    for (i = 0; i < blk->stored; i++) blk->coef[i] = (int16_t)scp_get_le(coefs + 2 * i, 2);
    data += 8 + 2 * (uint64_t)blk->stored;
    remain -= 8 + 2 * (uint64_t)blk->stored;
    good++;
  }
  if (good == count && remain > 0) tile->status |= TS_DIR_ERR;

  /* Code blocks */
  memset(&enc, 0, sizeof(enc));
  scp_enc_start(&enc);
  memset(&syn, 0, sizeof(syn));
  scp_ctx_init(syn.ctx, scp_tables[frame->bank]);
  syn.quant = frame->quant;
  syn.chroma = frame->chroma;
  syn.prev_qp = frame->init_qp;
  syn.ts_on = frame->ts_on;
  syn.rice = frame->lossless ? frame->rice : 0;
  for (k = 0; k < SCP_LAG_MAX; k++) memcpy(shadow[k], syn.ctx, sizeof(syn.ctx));
  enc.stats = scp_ctx_stats;
  enc.trace_base = syn.ctx;
  tile->first_qp = frame->init_qp;
  tile->final_qp = frame->init_qp;
  tile->max_qp = frame->init_qp;

  for (k = 0; k < good; k++) {
    int64_t before;
    int64_t need;
    int back;
    int j;
    blk = &tile->blocks_data[k];

    /*
     * Block k uses the state at the retirement of block back = k - d(k), or the tile's start
     * when back is below 0. The slot of back in the shadow ring still holds the start for
     * back < 0, because d(k) <= 8 blocks have been coded since.
     */
    lag = scp_retire_lag(tile->blocks_data, k, lag);
    blk->lag = lag;
    back = k - lag;
    before = back >= 0 ? (int64_t)tile->blocks_data[back].bitpos : 0;

    /* Step the QP from the bits at block back */
    if (scp_opt_rate_control && back >= 0) {
      int64_t done = 0;
      int64_t reserve = 0;
      int recent = 0;
      for (j = 0; j <= back; j++) done += tile->blocks_data[j].stored;

      /*
       * Hold back four times the largest bound of blocks back - 3 to back. Block back at QP 4
       * or below holds back only the bounds that its cap check added to the retirement it
       * read, the sum over blocks back - 3 to back, and a lossless frame the bound of block
       * back alone. The earlier rule took four times the largest in every frame.
       */
      for (j = back - 3; j <= back; j++) {
        int64_t bound = j >= 0 ? (int64_t)tile->blocks_data[j].wbound : 0;
        if (scp_opt_cap_rule_earlier || (!frame->lossless && tile->blocks_data[back].qp > SCP_LL_QP)) {
          if (4 * bound > reserve) reserve = 4 * bound;
        } else if (!frame->lossless || j == back) {
          reserve += bound;
        }
      }

      /* A rise is a QP above the block before, whatever its cause, so a decision held at 63 is none */
      for (j = back + 1; j < k; j++) {
        if (tile->blocks_data[j].qp > tile->blocks_data[j - 1].qp) recent = 1;
      }
      qp = scp_rate_step_floor(qp, blk->row_start, recent, before, capacity - ESCAPE_BITS - reserve, done,
                               (int64_t)coef_count, frame->lossless ? SCP_LL_QP : 0);
    }
    /* Random QP walk for decoder tests, which the encoder never makes */
    if (frame->qp_seed) qp = (int)(scp_rng_next(&qp_rng) % 64);
    blk->qp = qp;

    /* Record the shadow at the retirement of block back that the trellis reads */
    if (qparams->quant == QUANT_TCQ) {
      uint8_t pq[SCP_TABLE_ENTRIES];
      int i;
      scp_shadow_pq(shadow[back & (SCP_LAG_MAX - 1)], pq);
      for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
        if (scp_shadow_entry(i) >= 0) blk->shadow[scp_shadow_entry(i)] = pq[i];
      }
    }

    /* Quantize, transform-skip blocks uniformly in every mode */
    if (qparams->quant == QUANT_TCQ && !blk->ts) {
      scp_trellis_block(qparams, blk, shadow[back & (SCP_LAG_MAX - 1)], scp_opt_exact_trellis, NULL);
    } else {
      scp_quantize(qparams, blk);
    }
    if (!blk->cbf) blk->ts = 0;
    blk->mt = scp_ll_rice(syn.rice, blk->qp);
    blk->wbound = scp_opt_ts_bound_all ? scp_wbound_all_groups(blk) : scp_wbound(blk);

    /* Check the cap from the retirement of block k - 4, over the bounds of blocks k - 3 to k */
    need = (k >= SCP_CAP_LAG ? (int64_t)tile->blocks_data[k - SCP_CAP_LAG].bitpos : 0) + ESCAPE_BITS +
           RAW_HEADER_BITS * (int64_t)(count - 1 - k);
    for (j = k - SCP_CAP_LAG + 1; j <= k; j++) {
      if (j >= 0) need += tile->blocks_data[j].wbound;
    }

    /*
     * In a lossless frame a block that fails waits for the retirement of block k - 1 and is
     * checked again over its own bound. That check passes whenever the first does, so it
     * decides alone.
     */
    if (frame->lossless && need > capacity && !scp_opt_cap_rule_earlier) {
      need = (k >= 1 ? (int64_t)tile->blocks_data[k - 1].bitpos : 0) + ESCAPE_BITS +
             RAW_HEADER_BITS * (int64_t)(count - 1 - k) + blk->wbound;
      tile->cap_waits++;
    }
    if (scp_opt_cap_check && need > capacity) {
      scp_enc_term(&enc, 1);
      scp_enc_flush(&enc);

      /* Stop the raw headers at the last good block, because a bad header has no shape */
      for (j = k; j < good; j++) {
        tile->blocks_data[j].escaped = 1;
        scp_bitbuf_put(&enc.out, raw_header(&tile->blocks_data[j]), 8);
      }
      tile->escaped = (uint32_t)(good - k);
      tile->status |= TS_ESCAPED;
      if (frame->lossless) tile->status |= TS_LOSSY;
      break;
    }

    count_block_start(blk, &enc);
    if (frame->force_64_block && t == 0 && k == frame->force_64_block - 1) {
      encode_forced_64(&syn, &enc, blk);
    } else {
      scp_encode_block(&syn, &enc, blk);
    }
    count_block_end(blk, &enc);
    if (blk->qp > tile->max_qp) tile->max_qp = blk->qp;
    if (frame->lossless && blk->qp > SCP_LL_QP) tile->status |= TS_LOSSY;
    memcpy(shadow[k & (SCP_LAG_MAX - 1)], syn.ctx, sizeof(syn.ctx));
    tile->final_qp = blk->qp;
    tile->ts_blocks += (uint32_t)blk->ts;
  }
  free(shadow);
  if (!tile->escaped) {
    scp_enc_term(&enc, 1);
    scp_enc_flush(&enc);
  }

  /* Record tile results */
  tile->block_count = good;
  tile->blocks = (uint32_t)good;
  for (k = 0; k < good; k++) {
    tile->decoded_bytes += 8 + 2 * (uint32_t)tile->blocks_data[k].stored;
    tile->coef_count += (uint32_t)tile->blocks_data[k].stored;
  }
  tile->sub_bytes = enc.out.bytes;
  tile->sub = enc.out.data;
  /* Clip at the cap, which the cap check keeps out of reach */
  if (4 + (uint64_t)tile->sub_bytes > tile->cap) {
    tile->status |= TS_CAP_OVERFLOW;
    tile->sub_bytes = tile->cap - 4;
  }
  tile->bytes = (uint32_t)tile->sub_bytes;
  tile->bins = enc.bins;
  tile->ctx_bins = enc.ctx_bins;
  tile->bypass_bins = enc.bypass_bins;
  frame->bins += enc.bins;
  frame->ctx_bins += enc.ctx_bins;
  frame->bypass_bins += enc.bypass_bins;
  frame->ts_blocks += tile->ts_blocks;
  tile->term_bins = enc.term_bins;
  memcpy(tile->kind_bins, enc.kind_bins, sizeof(tile->kind_bins));
  for (k = 0; k < good; k++) {
    if (!tile->blocks_data[k].escaped) tile->coded_coefs += (uint32_t)tile->blocks_data[k].stored;
  }
  tile->range_fault = enc.range_fault;
  if (enc.longest_carry_run > frame->longest_carry_run) frame->longest_carry_run = enc.longest_carry_run;
}

static void add_stream_header(scp_frame *frame, scp_image *image) {
  uint8_t *header = calloc(1, SCP_HEADER_BYTES);
  int t;

  if (!header) abort();
  scp_put_le(header + 0, 0x43504353u, 4);
  scp_put_le(header + 4, frame->lossless ? 3 : frame->ts_on ? 2 : 1, 2);
  scp_put_le(header + 6, SCP_HEADER_BYTES, 2);
  scp_put_le(header + 8, (uint64_t)frame->width, 2);
  scp_put_le(header + 10, (uint64_t)frame->height, 2);
  header[12] = (uint8_t)frame->chroma;
  header[13] = (uint8_t)frame->bit_depth;
  header[14] = (uint8_t)frame->quant;
  header[15] = (uint8_t)frame->scaling;
  header[16] = (uint8_t)frame->init_qp;
  header[17] = (uint8_t)frame->tile_cols;
  header[18] = (uint8_t)frame->tile_rows;
  header[19] = (uint8_t)frame->tiles;
  scp_put_le(header + 20, frame->table_id, 4);
  scp_put_le(header + 24, frame->budget, 4);
  scp_put_le(header + 28, frame->cap_table ? 0 : frame->cap, 4);
  scp_put_le(header + 32, frame->bytes_written, 4);
  header[36] = (uint8_t)(frame->ts_on || frame->lossless);
  header[37] = (uint8_t)(frame->lossless ? frame->rice : 0);
  memcpy(header + 64, frame->weight, 192);
  for (t = 0; t < frame->tiles; t++) {
    const scp_tile *tile = &frame->tile[t];
    uint8_t *entry = header + 256 + 32 * t;
    scp_put_le(entry + 0, tile->slot_offset, 4);
    scp_put_le(entry + 4, tile->bytes, 4);
    scp_put_le(entry + 8, tile->blocks, 4);
    scp_put_le(entry + 12, tile->decoded_bytes, 4);
    entry[16] = (uint8_t)tile->first_qp;
    entry[17] = (uint8_t)tile->final_qp;
    entry[18] = (uint8_t)tile->status;
    scp_put_le(entry + 20, tile->escaped, 4);
  }
  scp_image_add(image, "stream header", frame->stream_base, header, SCP_HEADER_BYTES);
  free(header);
}

/*
 * Read the cap table and check every cap and their sum. The table's content is unknown after a
 * read error, so its checks are left out then.
 */
static uint32_t read_cap_table(scp_frame *frame) {
  uint64_t sum = SCP_HEADER_BYTES;
  int t;

  if (scp_fault_hits(frame->cap_table, 4 * (uint64_t)frame->tiles, 0)) return FS_SETUP_READ_ERR;
  for (t = 0; t < frame->tiles; t++) {
    uint32_t cap = scp_mem_get32(frame->cap_table + 4 * (uint64_t)t);
    frame->tile[t].cap = cap;
    sum += cap;
    if ((cap & 31) || cap < MIN_CAP) return FS_BUDGET_ERR;
  }
  return frame->budget / 8 < sum ? FS_BUDGET_ERR : 0;
}

uint64_t scp_frame_stream_bytes(const scp_frame *frame) {
  uint64_t bytes = SCP_HEADER_BYTES;
  int t;
  if (!frame->cap_table) return SCP_HEADER_BYTES + (uint64_t)(frame->tiles > 0 ? frame->tiles : 0) * frame->cap;
  for (t = 0; t < frame->tiles && t < SCP_MAX_TILES; t++) bytes += frame->tile[t].cap;
  return bytes;
}

int scp_encode_frame(scp_frame *frame, scp_image *image) {
  scp_qparams qparams;
  uint32_t status = 0;
  uint64_t bytes;
  int c;
  int i;
  int t;

  frame->check_code = 0;
  frame->table_id = scp_table_ids[frame->bank];

  /* Validate the descriptor */
  if (frame->bit_depth < 8 || frame->bit_depth > 16 || frame->width == 0 || frame->height == 0 ||
      frame->tiles == 0 || frame->tiles > SCP_MAX_TILES || (frame->coef_base & 31) ||
      (frame->stream_base & 31) || (frame->scaling_base & 31) || (frame->record_base & 31) ||
      (frame->cap_table & 31)) {
    frame->frame_status = FS_DESC_ERR;
    frame->irq = 4;
    return (int)frame->frame_status;
  }

  /* Refuse transform skip and lossless on 16-bit video and on a table without its contexts */
  if ((frame->ts_on || frame->lossless) &&
      (frame->bit_depth == 16 || SCP_TABLE_VERSION(frame->table_id) == 0)) {
    frame->frame_status = FS_DESC_ERR;
    frame->irq = 4;
    return (int)frame->frame_status;
  }
  if (frame->lossless &&
      (frame->init_qp != SCP_LL_QP || frame->rice < SCP_RICE_MIN || frame->rice > SCP_RICE_MAX)) {
    frame->frame_status = FS_DESC_ERR;
    frame->irq = 4;
    return (int)frame->frame_status;
  }

  /* Read the scaling matrices */
  for (c = 0; c < 3; c++) {
    for (i = 0; i < 64; i++) {
      frame->weight[c][i] =
          frame->scaling ? scp_mem_get8(frame->scaling_base + 64 * (uint64_t)c + (uint64_t)i) : 16;
    }
  }

  /* Check budget and weights, reporting both faults when both occur */
  bytes = frame->budget / 8;
  frame->cap = bytes < SCP_HEADER_BYTES
                   ? 0
                   : (uint32_t)(((bytes - SCP_HEADER_BYTES) / (uint64_t)frame->tiles) & ~31ull);
  if (frame->cap_table) {
    status |= read_cap_table(frame);
  } else {
    if (frame->cap < MIN_CAP) status |= FS_BUDGET_ERR;
    for (t = 0; t < frame->tiles; t++) frame->tile[t].cap = frame->cap;
  }
  for (t = 0; t < frame->tiles && !(status & (FS_BUDGET_ERR | FS_SETUP_READ_ERR)); t++) {
    uint64_t blocks = scp_mem_get32(frame->coef_base + 16 * (uint64_t)t + 8);
    if (8 * ((int64_t)frame->tile[t].cap - 4) < (int64_t)(ESCAPE_BITS + RAW_HEADER_BITS * blocks)) {
      status |= FS_BUDGET_ERR;
    }
  }
  if (frame->scaling) {
    for (c = 0; c < 3; c++) {
      for (i = 0; i < 64; i++) {
        if (!frame->weight[c][i]) status |= FS_SETUP_CHECK_ERR;
      }
    }
  }
  if (status) {
    setup_failed(frame, image, status);
    return (int)frame->frame_status;
  }

  /* Place the slots at the prefix sums of the caps */
  frame->tile[0].slot_offset = SCP_HEADER_BYTES;
  for (t = 1; t < frame->tiles; t++) {
    frame->tile[t].slot_offset = frame->tile[t - 1].slot_offset + frame->tile[t - 1].cap;
  }

  /* Code every tile */
  qparams.bit_depth = frame->bit_depth;
  qparams.quant = frame->quant;
  qparams.scaling = frame->scaling;
  memcpy(qparams.weight, frame->weight, sizeof(qparams.weight));
  frame->bytes_written = SCP_HEADER_BYTES;
  for (t = 0; t < frame->tiles; t++) {
    encode_tile(frame, t, &qparams);
    frame->bytes_written += 4 + frame->tile[t].bytes;
    frame->escaped += frame->tile[t].escaped;
  }

  /* Blame write faults on the tile whose slot they hit */
  for (t = 0; t < frame->tiles; t++) {
    scp_tile *tile = &frame->tile[t];
    if (scp_fault_hits(frame->stream_base + tile->slot_offset, 4 + (uint64_t)tile->sub_bytes, 1)) {
      tile->status |= TS_WRITE_ERR;
      frame->frame_status |= FS_WRITE_ERR;
    }
  }
  if (scp_fault_hits(frame->stream_base, SCP_HEADER_BYTES, 1)) frame->frame_status |= FS_WRITE_ERR;
  finish_status(frame);

  /* Write header, slots and record */
  add_stream_header(frame, image);
  for (t = 0; t < frame->tiles; t++) {
    const scp_tile *tile = &frame->tile[t];
    uint8_t prefix[4];
    char label[32];
    scp_put_le(prefix, tile->bytes, 4);
    snprintf(label, sizeof(label), "tile %d length", t);
    scp_image_add(image, label, frame->stream_base + tile->slot_offset, prefix, 4);
    snprintf(label, sizeof(label), "tile %d substream", t);
    scp_image_add(image, label, frame->stream_base + tile->slot_offset + 4, tile->sub,
                  tile->sub_bytes);
  }
  add_record(frame, image, 1);
  return (int)frame->frame_status;
}

/* Decoder */

static int header_check(scp_frame *frame, const uint8_t *header) {
  uint64_t total;
  int tiles = header[19];
  int t;
  int c;
  int i;

  uint64_t version = scp_get_le(header + 4, 2);

  if (scp_get_le(header, 4) != 0x43504353u || version < 1 || version > 3 ||
      scp_get_le(header + 6, 2) != SCP_HEADER_BYTES) {
    return 1;
  }

  if (header[12] > 3 || header[13] < 8 || header[13] > 16 || header[14] > 3 || header[16] > 63 ||
      tiles < 1 || tiles > SCP_MAX_TILES || tiles != header[17] * header[18]) {
    return 2;
  }
  for (t = 0; t < tiles; t++) {
    const uint8_t *entry = header + 256 + 32 * t;
    if (entry[16] > 63 || entry[17] > 63) return 2;
    if (scp_get_le(entry + 12, 4) & 7) return 2;
  }
  if (header[36] != (version >= 2) || (header[36] && header[13] == 16)) return 2;
  if ((header[14] == QUANT_LOSSLESS) != (version == 3)) return 2;
  if (version == 3 ? header[16] != SCP_LL_QP || header[37] < SCP_RICE_MIN || header[37] > SCP_RICE_MAX
                   : header[37] != 0) {
    return 2;
  }

  if ((uint32_t)scp_get_le(header + 20, 4) != scp_table_ids[frame->bank]) return 3;
  if (version >= 2 && SCP_TABLE_VERSION(scp_table_ids[frame->bank]) == 0) return 3;

  for (t = 0; t < tiles; t++) {
    const uint8_t *entry = header + 256 + 32 * t;
    uint64_t offset = scp_get_le(entry, 4);
    if (offset < SCP_HEADER_BYTES || offset + 4 + scp_get_le(entry + 4, 4) > frame->stream_size) {
      return 4;
    }
  }

  total = 16 * (uint64_t)tiles;
  for (t = 0; t < tiles; t++) total += scp_get_le(header + 256 + 32 * t + 12, 4);
  if ((total & 0xFFFFFFFFFFull) > frame->coef_size || total > 0xFFFFFFFFFFull) return 5;

  /* Take any nonzero scaling byte as on */
  if (header[15]) {
    for (c = 0; c < 3; c++) {
      for (i = 0; i < 64; i++) {
        if (!header[64 + 64 * c + i]) return 6;
      }
    }
  }
  return 0;
}

static void write_block(uint8_t *out, const scp_block *blk, int lossless) {
  int i;
  int nonzero = lossless;
  /* A transform-skip block without a nonzero level is written with the flag clear, except in a lossless frame */
  for (i = 0; i < blk->stored; i++) nonzero |= blk->level[i] != 0;
  memset(out, 0, 8);
  out[0] = (uint8_t)blk->lw;
  out[1] = (uint8_t)blk->lh;
  out[2] = (uint8_t)blk->comp;
  out[3] = (uint8_t)(blk->row_start | ((blk->ts || lossless) && nonzero) << 1);
  scp_put_le(out + 4, (uint64_t)blk->stored, 2);
  for (i = 0; i < blk->stored; i++) scp_put_le(out + 8 + 2 * i, (uint16_t)blk->out[i], 2);
}

static void decode_tile(scp_frame *frame, int t, const uint8_t *entry, uint64_t out_addr,
                        const scp_qparams *qparams, scp_image *image) {
  scp_tile *tile = &frame->tile[t];
  uint64_t slot = scp_get_le(entry, 4);
  uint64_t sub_bytes = scp_get_le(entry + 4, 4);
  int64_t count = (int64_t)scp_get_le(entry + 8, 4);
  uint64_t expected = scp_get_le(entry + 12, 4);
  uint8_t *out = NULL;
  size_t out_capacity = 0;
  scp_decoder dec;
  scp_syntax syn;
  uint64_t readable;
  int error = 0;
  int ended = 0;
  int past_end = 0;
  int k;

  tile->slot_offset = slot;
  tile->first_qp = frame->init_qp;
  tile->final_qp = frame->init_qp;

  memset(&syn, 0, sizeof(syn));
  scp_ctx_init(syn.ctx, scp_tables[frame->bank]);
  syn.quant = frame->quant;
  syn.chroma = frame->chroma;
  syn.prev_qp = frame->init_qp;
  syn.ts_on = frame->ts_on;
  syn.rice = frame->lossless ? frame->rice : 0;
  tile->max_qp = frame->init_qp;

  /* End the readable bytes at the first byte with a read error, which then acts as the tile's end */
  readable = scp_fault_first(frame->stream_base + slot + 4, sub_bytes, 0);
  scp_dec_start_mem(&dec, frame->stream_base + slot + 4, readable);
  if (dec.error) error = 1;

  for (k = 0; k < count && !error && !ended; k++) {
    scp_block *blk = tile_block(tile, tile->block_count);
    scp_decoder before = dec;
    int result = scp_decode_block(&syn, &dec, blk, expected - tile->decoded_bytes);
    uint64_t block_bytes;

    count_dec_block(blk, &dec, &before);

    if (result < 0) {
      error = 1;
      break;
    }

    if (result == 1) {
      /* Read raw headers after the escape, and flag the escape in the tile status */
      uint64_t position = scp_dec_byte_after_stop(&dec);
      int j;
      tile->status |= TS_ESCAPED;
      if (frame->lossless) tile->status |= TS_LOSSY;
      for (j = k; j < count; j++) {
        uint8_t raw;
        int shape;
        int comp;
        if (position >= readable) {
          error = 1;
          past_end = 1;
          break;
        }
        raw = (uint8_t)scp_dec_byte(&dec, position++);
        shape = raw & 31;
        comp = (raw >> 5) & 3;
        if (shape > 24 || comp == 3 || (frame->chroma == 0 && comp != 0) ||
            (frame->lossless && (shape / 5 == 4 || shape % 5 == 4))) {
          error = 1;
          break;
        }
        blk = tile_block(tile, tile->block_count);
        memset(blk, 0, sizeof(*blk));
        scp_block_shape(blk, shape / 5 + 2, shape % 5 + 2);
        blk->comp = comp;
        blk->row_start = raw >> 7;
        blk->qp = syn.prev_qp;
        blk->escaped = 1;
        blk->last_scan = -1;
        block_bytes = 8 + 2 * (uint64_t)blk->stored;
        if (block_bytes > expected - tile->decoded_bytes) {
          error = 1;
          break;
        }
        if (out_capacity < tile->decoded_bytes + block_bytes) {
          out_capacity = tile->decoded_bytes + block_bytes + 4096;
          out = realloc(out, out_capacity);
          if (!out) abort();
        }
        write_block(out + tile->decoded_bytes, blk, frame->lossless);
        tile->decoded_bytes += (uint32_t)block_bytes;
        tile->coef_count += (uint32_t)blk->stored;
        tile->block_count++;
        tile->escaped++;
      }
      ended = 1;
      break;
    }

    scp_dequantize(qparams, blk);
    block_bytes = 8 + 2 * (uint64_t)blk->stored;
    if (out_capacity < tile->decoded_bytes + block_bytes) {
      out_capacity = tile->decoded_bytes + block_bytes + 4096;
      out = realloc(out, out_capacity);
      if (!out) abort();
    }
    write_block(out + tile->decoded_bytes, blk, frame->lossless);
    tile->decoded_bytes += (uint32_t)block_bytes;
    tile->coef_count += (uint32_t)blk->stored;
    tile->final_qp = blk->qp;
    if (blk->qp > tile->max_qp) tile->max_qp = blk->qp;
    if (frame->lossless && blk->qp > SCP_LL_QP) tile->status |= TS_LOSSY;
    tile->ts_blocks += (uint32_t)blk->ts;
    tile->block_count++;
  }
  tile->range_fault = dec.range_fault;

  /* Check the end of the tile */
  if (!error && !ended && (!scp_dec_term(&dec) || dec.error)) error = 1;
  if (!error && tile->decoded_bytes != expected) error = 1;

  /* Report a bit needed past the first bad byte as the read error */
  if (error && (dec.error || past_end) && readable < sub_bytes) tile->status |= TS_READ_ERR;
  else if (error) tile->status |= TS_DECODE_ERR;

  tile->blocks = (uint32_t)tile->block_count;
  tile->bytes = (uint32_t)sub_bytes;
  tile->bins = dec.bins;
  tile->ctx_bins = dec.ctx_bins;
  tile->bypass_bins = dec.bypass_bins;
  frame->bins += dec.bins;
  frame->ctx_bins += dec.ctx_bins;
  frame->bypass_bins += dec.bypass_bins;
  frame->ts_blocks += tile->ts_blocks;
  if (tile->decoded_bytes) {
    char label[32];
    snprintf(label, sizeof(label), "tile %d blocks", t);
    scp_image_add(image, label, out_addr, out, tile->decoded_bytes);
  }
  free(out);
}

int scp_decode_frame(scp_frame *frame, scp_image *image) {
  uint8_t *header;
  scp_qparams qparams;
  uint64_t out_offset;
  uint8_t *directory;
  int code;
  int t;

  frame->check_code = 0;

  /* Descriptor validation */
  if ((frame->coef_base & 31) || (frame->stream_base & 31) || (frame->record_base & 31) ||
      frame->stream_size < SCP_HEADER_BYTES) {
    frame->frame_status = FS_DESC_ERR;
    frame->irq = 4;
    return (int)frame->frame_status;
  }

  /* Check the frame header */
  header = malloc(SCP_HEADER_BYTES);
  if (!header) abort();
  scp_mem_get(frame->stream_base, header, SCP_HEADER_BYTES);
  code = header_check(frame, header);
  if (code) {
    frame->check_code = code;
    frame->tiles = 0;
    setup_failed(frame, image, FS_SETUP_CHECK_ERR);
    free(header);
    return (int)frame->frame_status;
  }

  frame->width = (int)scp_get_le(header + 8, 2);
  frame->height = (int)scp_get_le(header + 10, 2);
  frame->chroma = header[12];
  frame->bit_depth = header[13];
  frame->quant = header[14];
  frame->scaling = header[15] != 0;
  frame->ts_on = header[36];
  frame->lossless = frame->quant == QUANT_LOSSLESS;
  frame->rice = header[37];
  frame->init_qp = header[16];
  frame->tile_cols = header[17];
  frame->tile_rows = header[18];
  frame->tiles = header[19];
  frame->table_id = (uint32_t)scp_get_le(header + 20, 4);
  frame->budget = (uint32_t)scp_get_le(header + 24, 4);
  frame->cap = (uint32_t)scp_get_le(header + 28, 4);
  memcpy(frame->weight, header + 64, 192);

  qparams.bit_depth = frame->bit_depth;
  qparams.quant = frame->quant;
  qparams.scaling = frame->scaling;
  memcpy(qparams.weight, frame->weight, sizeof(qparams.weight));

  /* Decode every tile */
  directory = calloc((size_t)frame->tiles, 16);
  if (!directory) abort();
  out_offset = 16 * (uint64_t)frame->tiles;
  frame->bytes_written = (uint32_t)out_offset;
  for (t = 0; t < frame->tiles; t++) {
    const uint8_t *entry = header + 256 + 32 * t;
    scp_tile *tile = &frame->tile[t];
    decode_tile(frame, t, entry, frame->coef_base + out_offset, &qparams, image);
    if (scp_fault_hits(frame->coef_base + out_offset, tile->decoded_bytes, 1)) {
      tile->status |= TS_WRITE_ERR;
      frame->frame_status |= FS_WRITE_ERR;
    }
    scp_put_le(directory + 16 * t + 0, out_offset, 4);
    scp_put_le(directory + 16 * t + 4, tile->decoded_bytes, 4);
    scp_put_le(directory + 16 * t + 8, tile->blocks, 4);
    scp_put_le(directory + 16 * t + 12, tile->coef_count, 4);
    out_offset += scp_get_le(entry + 12, 4);
    frame->bytes_written += tile->decoded_bytes;
    frame->escaped += tile->escaped;
  }
  if (scp_fault_hits(frame->coef_base, 16 * (uint64_t)frame->tiles, 1)) frame->frame_status |= FS_WRITE_ERR;
  scp_image_add(image, "directory", frame->coef_base, directory, 16 * (size_t)frame->tiles);
  free(directory);
  free(header);

  finish_status(frame);
  add_record(frame, image, 1);
  return (int)frame->frame_status;
}
