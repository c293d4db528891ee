/* Contexts, scans and arithmetic coder */

#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"

/* Scans */

static int scan_ready;
static scp_pos diag_scan[4][4][64];
static int group_of[4][4][8][8];

static void build_diag(int w, int h, scp_pos *out) {
  int count = 0;
  int d;
  for (d = 0; d <= w + h - 2; d++) {
    int x;
    for (x = 0; x < w; x++) {
      int y = d - x;
      if (y < 0 || y >= h) continue;
      out[count].x = (uint8_t)x;
      out[count].y = (uint8_t)y;
      count++;
    }
  }
}

static void build_scans(void) {
  int lgw;
  int lgh;

  for (lgw = 0; lgw < 4; lgw++) {
    for (lgh = 0; lgh < 4; lgh++) {
      int g;
      build_diag(1 << lgw, 1 << lgh, diag_scan[lgw][lgh]);
      memset(group_of[lgw][lgh], 0xFF, sizeof(group_of[lgw][lgh]));
      for (g = 0; g < (1 << (lgw + lgh)); g++) {
        scp_pos p = diag_scan[lgw][lgh][g];
        group_of[lgw][lgh][p.x][p.y] = g;
      }
    }
  }
  scan_ready = 1;
}

scp_pos scp_scan_pos(int lws, int lhs, int s) {
  scp_pos group;
  scp_pos inner;
  scp_pos pos;

  if (!scan_ready) build_scans();
  group = diag_scan[lws - 2][lhs - 2][s >> 4];
  inner = diag_scan[2][2][s & 15];
  pos.x = (uint8_t)(4 * group.x + inner.x);
  pos.y = (uint8_t)(4 * group.y + inner.y);
  return pos;
}

int scp_group_index(int lws, int lhs, int gx, int gy) {
  if (!scan_ready) build_scans();
  if (gx < 0 || gy < 0 || gx >= (1 << (lws - 2)) || gy >= (1 << (lhs - 2))) return -1;
  return group_of[lws - 2][lhs - 2][gx][gy];
}

/* Contexts */

void scp_ctx_init(scp_context *ctx, const uint32_t *table) {
  int i;
  for (i = 0; i < SCP_TABLE_ENTRIES; i++) {
    ctx[i].p0 = (uint16_t)(table[i] & 0x7FFF);
    ctx[i].p1 = ctx[i].p0;
    ctx[i].s0 = (uint8_t)((table[i] >> 16) & 15);
    ctx[i].s1 = (uint8_t)((table[i] >> 20) & 15);
  }
}

static uint16_t estimate_step(unsigned p, unsigned shift, int bin) {
  return (uint16_t)(p - (p >> shift) + (bin ? (32767u >> shift) : 0));
}

void scp_ctx_update(scp_context *ctx, int bin) {
  ctx->p0 = estimate_step(ctx->p0, ctx->s0, bin);
  ctx->p1 = estimate_step(ctx->p1, ctx->s1, bin);
}

int scp_rlps(unsigned range, const scp_context *ctx, int *mps) {
  unsigned p = ((unsigned)ctx->p0 + ctx->p1) >> 1;
  unsigned q;
  *mps = (int)(p >> 14);
  q = *mps ? 32767 - p : p;
  return (int)((((range >> 5) * (q >> 9)) >> 1) + 4);
}

/* Bit buffer */

void scp_bitbuf_init(scp_bitbuf *buf) {
  memset(buf, 0, sizeof(*buf));
}

void scp_bitbuf_free(scp_bitbuf *buf) {
  free(buf->data);
  memset(buf, 0, sizeof(*buf));
}

static void put_byte(scp_bitbuf *buf, unsigned value) {
  if (buf->bytes == buf->capacity) {
    buf->capacity = buf->capacity ? 2 * buf->capacity : 256;
    buf->data = realloc(buf->data, buf->capacity);
    if (!buf->data) abort();
  }
  buf->data[buf->bytes++] = (uint8_t)value;
}

void scp_bitbuf_put(scp_bitbuf *buf, uint32_t value, int bits) {
  int i;
  for (i = bits - 1; i >= 0; i--) {
    buf->acc = (buf->acc << 1) | ((value >> i) & 1);
    buf->acc_bits++;
    if (buf->acc_bits == 8) {
      put_byte(buf, buf->acc & 0xFF);
      buf->acc = 0;
      buf->acc_bits = 0;
    }
  }
}

void scp_bitbuf_align(scp_bitbuf *buf) {
  if (buf->acc_bits) scp_bitbuf_put(buf, 0, 8 - buf->acc_bits);
}

/* Encoder */

void scp_enc_start(scp_encoder *enc) {
  scp_encoder keep = *enc;
  memset(enc, 0, sizeof(*enc));
  enc->out = keep.out;
  enc->steer = keep.steer;
  enc->trace = keep.trace;
  enc->trace_capacity = keep.trace_capacity;
  enc->trace_base = keep.trace_base;
  enc->out.bytes = 0;
  enc->out.acc = 0;
  enc->out.acc_bits = 0;
  enc->range = 510;
  enc->bits_left = 23;
  enc->buffered_byte = 0xFF;
}

/* Steering for the carry test frames
 *
 * The margin is the distance from low up to a byte boundary that the interval
 * contains. While the boundary stays inside, every byte taken out is 0xFF, and
 * once low passes it the run resolves with a carry.
 */
#define STEER_CARRY_RUN 160

static void steer_keep(scp_encoder *enc, int inside) {
  if (!inside) enc->steer_tracking = 0;
}

static void steer_restart(scp_encoder *enc) {
  uint64_t unit;
  uint64_t point;
  if (!enc->steer || enc->steer_tracking) return;
  unit = 1ull << (24 - enc->bits_left);
  point = (enc->low / unit + 1) * unit;
  if (point < enc->low + enc->range) {
    enc->steer_tracking = 1;
    enc->steer_margin = (int64_t)(point - enc->low);
  }
}

int scp_enc_steer_bit(const scp_encoder *enc) {
  if (!enc->steer_tracking) return 0;
  if (enc->buffered >= STEER_CARRY_RUN) return 1;
  return 2 * enc->steer_margin >= (int64_t)enc->range;
}

static void check_range(scp_encoder *enc) {
  if (enc->range < 256 || enc->range > 510) enc->range_fault = 1;
  if (enc->low >> 32) enc->range_fault = 1;
}

static void put_out(scp_encoder *enc) {
  unsigned lead;

  if (enc->bits_left >= 12) return;
  lead = (unsigned)(enc->low >> (24 - enc->bits_left));
  enc->bits_left += 8;
  enc->low &= 0xFFFFFFFFull >> enc->bits_left;

  if (lead == 0xFF) {
    enc->buffered++;
  } else if (enc->buffered > 0) {
    unsigned carry = lead >> 8;
    uint32_t i;
    if (carry && enc->buffered > enc->longest_carry_run) enc->longest_carry_run = enc->buffered;
    scp_bitbuf_put(&enc->out, (enc->buffered_byte + carry) & 0xFF, 8);
    for (i = 1; i < enc->buffered; i++) scp_bitbuf_put(&enc->out, (0xFF + carry) & 0xFF, 8);
    enc->buffered = 1;
    enc->buffered_byte = lead & 0xFF;
  } else {
    enc->buffered = 1;
    enc->buffered_byte = lead;
  }
}

int scp_syntax_kind(int ctx) {
  if ((ctx >= CTX_TS_SIG && ctx < CTX_TS_GT3 + 2) || (ctx >= CTX_TS_CGF && ctx < CTX_TS_CGF + 6) ||
      ctx == CTX_TS_FLAG || ctx == CTX_TS_FLAG + 1 || ctx >= CTX_TS_SIGN)
    return SCP_KIND_TS;
  if (ctx < CTX_GT1) return SCP_KIND_SIG;
  if (ctx < CTX_PAR) return SCP_KIND_GT1;
  if (ctx < CTX_GT3) return SCP_KIND_PAR;
  if (ctx < CTX_LAST_X) return SCP_KIND_GT3;
  if (ctx < CTX_CGF) return SCP_KIND_LAST;
  if (ctx < CTX_CBF) return SCP_KIND_CGF;
  if (ctx < CTX_ROW_START) return SCP_KIND_CBF;
  return SCP_KIND_HEADER;
}

void scp_enc_ctx(scp_encoder *enc, scp_context *ctx, int bin) {
  if (enc->trace && enc->trace_count < enc->trace_capacity) {
    enc->trace[enc->trace_count++] = (int)(ctx - enc->trace_base);
  }
  if (enc->stats) enc->stats[ctx - enc->trace_base][bin]++;
  if (enc->trace_base) enc->kind_bins[scp_syntax_kind((int)(ctx - enc->trace_base))]++;
  scp_enc_prob(enc, ((unsigned)ctx->p0 + ctx->p1) >> 1, bin);
  scp_ctx_update(ctx, bin);
}

void scp_enc_prob(scp_encoder *enc, unsigned prob, int bin) {
  scp_context flat;
  int mps;
  unsigned rlps;

  flat.p0 = (uint16_t)prob;
  flat.p1 = (uint16_t)prob;
  rlps = (unsigned)scp_rlps(enc->range, &flat, &mps);
  enc->range -= rlps;
  if (enc->steer_tracking) {
    if (bin == mps) {
      steer_keep(enc, enc->steer_margin < (int64_t)enc->range);
    } else {
      enc->steer_margin -= enc->range;
      steer_keep(enc, enc->steer_margin >= 0);
    }
  }
  if (bin != mps) {
    int n = 0;
    while ((rlps << n) < 256) n++;
    enc->steer_margin *= (int64_t)1 << n;
    enc->low = (enc->low + enc->range) << n;
    enc->range = rlps << n;
    enc->bits_left -= n;
    enc->bitpos += (uint64_t)n;
  } else if (enc->range < 256) {
    enc->low <<= 1;
    enc->range <<= 1;
    enc->bits_left -= 1;
    enc->bitpos++;
    enc->steer_margin *= 2;
  }
  enc->bins++;
  enc->ctx_bins++;
  check_range(enc);
  put_out(enc);
  steer_restart(enc);
}

void scp_enc_bypass(scp_encoder *enc, int bin) {
  enc->low <<= 1;
  if (bin) enc->low += enc->range;
  enc->bits_left -= 1;
  enc->bitpos++;
  enc->bins++;
  enc->bypass_bins++;
  if (enc->steer_tracking) {
    enc->steer_margin = 2 * enc->steer_margin - (bin ? (int64_t)enc->range : 0);
    steer_keep(enc, enc->steer_margin >= 0 && enc->steer_margin < (int64_t)enc->range);
  }
  check_range(enc);
  put_out(enc);
  steer_restart(enc);
}

void scp_enc_bypass_bits(scp_encoder *enc, uint32_t value, int bits) {
  int i;
  for (i = bits - 1; i >= 0; i--) scp_enc_bypass(enc, (int)((value >> i) & 1));
}

void scp_enc_term(scp_encoder *enc, int bin) {
  enc->range -= 2;
  if (enc->steer_tracking) {
    if (bin) enc->steer_margin -= enc->range;
    steer_keep(enc, bin ? enc->steer_margin >= 0 && enc->steer_margin < 2
                        : enc->steer_margin < (int64_t)enc->range);
    enc->steer_margin *= bin ? 128 : (enc->range < 256 ? 2 : 1);
  }
  if (bin) {
    enc->low += enc->range;
    enc->low <<= 7;
    enc->range = 256;
    enc->bits_left -= 7;
    enc->bitpos += 7;
  } else if (enc->range < 256) {
    enc->low <<= 1;
    enc->range <<= 1;
    enc->bits_left -= 1;
    enc->bitpos++;
  }
  enc->bins++;
  enc->term_bins++;
  check_range(enc);
  put_out(enc);
  steer_restart(enc);
}

void scp_enc_flush(scp_encoder *enc) {
  uint32_t i;

  if (enc->low >> (32 - enc->bits_left)) {
    scp_bitbuf_put(&enc->out, (enc->buffered_byte + 1) & 0xFF, 8);
    for (i = 1; i < enc->buffered; i++) scp_bitbuf_put(&enc->out, 0x00, 8);
    if (enc->buffered > enc->longest_carry_run) enc->longest_carry_run = enc->buffered;
    enc->low -= 1ull << (32 - enc->bits_left);
  } else {
    if (enc->buffered > 0) scp_bitbuf_put(&enc->out, enc->buffered_byte, 8);
    for (i = 1; i < enc->buffered; i++) scp_bitbuf_put(&enc->out, 0xFF, 8);
  }
  scp_bitbuf_put(&enc->out, (uint32_t)((enc->low >> 8) & ((1u << (24 - enc->bits_left)) - 1)),
                 24 - enc->bits_left);
  scp_bitbuf_put(&enc->out, 1, 1);
  scp_bitbuf_align(&enc->out);
}

/* Decoder */

unsigned scp_dec_byte(scp_decoder *dec, uint64_t index) {
  if (dec->data) return dec->data[index];
  if (index != dec->cached_index) {
    dec->cached_index = index;
    dec->cached_byte = scp_mem_get8(dec->mem_base + index);
  }
  return dec->cached_byte;
}

static unsigned next_bit(scp_decoder *dec) {
  unsigned bit;
  if (dec->bit >= 8 * dec->bytes) {
    dec->error = 1;
    return 0;
  }
  bit = (scp_dec_byte(dec, dec->bit >> 3) >> (7 - (dec->bit & 7))) & 1;
  dec->bit++;
  return bit;
}

static void dec_fill(scp_decoder *dec) {
  int i;
  dec->range = 510;
  for (i = 0; i < 9; i++) dec->offset = (dec->offset << 1) | next_bit(dec);
}

void scp_dec_start(scp_decoder *dec, const uint8_t *data, uint64_t bytes) {
  memset(dec, 0, sizeof(*dec));
  dec->data = data;
  dec->bytes = bytes;
  dec_fill(dec);
}

void scp_dec_start_mem(scp_decoder *dec, uint64_t addr, uint64_t bytes) {
  memset(dec, 0, sizeof(*dec));
  dec->mem_base = addr;
  dec->cached_index = UINT64_MAX;
  dec->bytes = bytes;
  dec_fill(dec);
}

static void check_dec_range(scp_decoder *dec) {
  if (dec->range < 256 || dec->range > 510 || dec->offset >= dec->range) dec->range_fault = 1;
}

int scp_dec_ctx(scp_decoder *dec, scp_context *ctx) {
  int mps;
  unsigned rlps = (unsigned)scp_rlps(dec->range, ctx, &mps);
  int bin;

  dec->range -= rlps;
  if (dec->offset >= dec->range) {
    bin = !mps;
    dec->offset -= dec->range;
    dec->range = rlps;
  } else {
    bin = mps;
  }
  while (dec->range < 256) {
    dec->range <<= 1;
    dec->offset = (dec->offset << 1) | next_bit(dec);
  }
  scp_ctx_update(ctx, bin);
  dec->bins++;
  dec->ctx_bins++;
  if (!dec->error) check_dec_range(dec);
  return bin;
}

int scp_dec_bypass(scp_decoder *dec) {
  int bin = 0;
  dec->offset = (dec->offset << 1) | next_bit(dec);
  if (dec->offset >= dec->range) {
    bin = 1;
    dec->offset -= dec->range;
  }
  dec->bins++;
  dec->bypass_bins++;
  if (!dec->error) check_dec_range(dec);
  return bin;
}

uint32_t scp_dec_bypass_bits(scp_decoder *dec, int bits) {
  uint32_t value = 0;
  int i;
  for (i = 0; i < bits; i++) value = (value << 1) | (uint32_t)scp_dec_bypass(dec);
  return value;
}

int scp_dec_term(scp_decoder *dec) {
  dec->range -= 2;
  dec->bins++;
  if (dec->offset >= dec->range) return 1;
  while (dec->range < 256) {
    dec->range <<= 1;
    dec->offset = (dec->offset << 1) | next_bit(dec);
  }
  if (!dec->error) check_dec_range(dec);
  return 0;
}

uint64_t scp_dec_byte_after_stop(const scp_decoder *dec) {
  return (dec->bit + 7) >> 3;
}
