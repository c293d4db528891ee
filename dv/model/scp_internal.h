/* Model internals */

#ifndef SCP_INTERNAL_H
#define SCP_INTERNAL_H

#include <stddef.h>
#include <stdint.h>

#define SCP_MAX_TILES 64
#define SCP_TABLE_ENTRIES 512
#define SCP_HEADER_BYTES 2304
#define SCP_RECORD_BYTES 544
#define SCP_MAX_STORED 1024
#define SCP_LEVEL_MAX 32767
#define SCP_LEVEL_MIN_NEG 32768
#define SCP_SHADOW_ENTRIES 208

/* Context map */
#define CTX_SIG 0
#define CTX_GT1 128
#define CTX_PAR 160
#define CTX_GT3 192
#define CTX_LAST_X 256
#define CTX_LAST_Y 279
#define CTX_CGF 302
#define CTX_CBF 306
#define CTX_ROW_START 308
#define CTX_QP_DELTA 309
#define CTX_TS_SIG 60
#define CTX_TS_GT3 66
#define CTX_TS_CGF 224
#define CTX_TS_FLAG 310
#define CTX_TS_SIGN 384
#define CTX_TS_GT1 390
#define CTX_TS_PAR 396
#define CTX_TS_GT5 398
#define CTX_TS_GT7 400
#define CTX_TS_GT9 402

/* Transform skip */
#define SCP_TS_MAX_LOG2 5
#define SCP_TS_QP_FLOOR 4
#define SCP_TABLE_VERSION(id) (((id) >> 8) & 15u)

/* Context-coded bins by syntax element, for the throughput figures */
enum scp_syntax_kind {
  SCP_KIND_HEADER,
  SCP_KIND_CBF,
  SCP_KIND_LAST,
  SCP_KIND_CGF,
  SCP_KIND_SIG,
  SCP_KIND_GT1,
  SCP_KIND_PAR,
  SCP_KIND_GT3,
  SCP_KIND_TS,
  SCP_KINDS
};
int scp_syntax_kind(int ctx);

/* Tile status bits */
#define TS_READ_ERR 0x01
#define TS_BAD_HEADER 0x02
#define TS_DIR_ERR 0x04
#define TS_DECODE_ERR 0x08
#define TS_CAP_OVERFLOW 0x10
#define TS_ESCAPED 0x20
#define TS_WRITE_ERR 0x40
#define TS_LOSSY 0x80

/* Frame status bits */
#define FS_DESC_ERR 0x01
#define FS_BUDGET_ERR 0x02
#define FS_SETUP_READ_ERR 0x04
#define FS_SETUP_CHECK_ERR 0x08
#define FS_WRITE_ERR 0x10
#define FS_TILE_ERR 0x20

/* Signed integer for the rate controller's products, which need 72 bits */
__extension__ typedef __int128 scp_wide;

enum { QUANT_UNIFORM = 0, QUANT_SDH = 1, QUANT_TCQ = 2, QUANT_LOSSLESS = 3 };

/* Lossless frames */
#define SCP_LL_QP 4
#define SCP_RICE_MIN 1
#define SCP_RICE_MAX 8
/* Rice parameter of a lossless block at QP qp, or 1 with k 0 (outside lossless frames) */
int scp_ll_rice(int k, int qp);

/* Memory, without marking bytes as written by the design */
uint8_t scp_mem_get8(uint64_t addr);
void scp_mem_put8(uint64_t addr, uint8_t value);
void scp_mem_get(uint64_t addr, uint8_t *data, size_t bytes);
void scp_mem_put(uint64_t addr, const uint8_t *data, size_t bytes);
uint32_t scp_mem_get32(uint64_t addr);
int scp_mem_marked(uint64_t addr);
typedef void (*scp_mark_visitor)(uint64_t addr, void *user);
void scp_mem_visit_marks(uint64_t base, uint64_t bytes, scp_mark_visitor visit, void *user);
/* Bus faults that overlap a range of bytes, reads or writes */
int scp_fault_hits(uint64_t addr, uint64_t bytes, int on_write);
/* Offset of the first faulted byte of a range, or bytes when none is */
uint64_t scp_fault_first(uint64_t addr, uint64_t bytes, int on_write);

/* Little-endian helpers */
void scp_put_le(uint8_t *p, uint64_t value, int bytes);
uint64_t scp_get_le(const uint8_t *p, int bytes);

/* Pseudo-random generator of the synthetic frames */
typedef struct {
  uint32_t x;
} scp_rng;
void scp_rng_seed(scp_rng *rng, uint32_t seed);
uint32_t scp_rng_next(scp_rng *rng);

/* Scans */
typedef struct {
  uint8_t x;
  uint8_t y;
} scp_pos;
/* Position of block scan index s for stored size 2^lws x 2^lhs */
scp_pos scp_scan_pos(int lws, int lhs, int s);
/* Group scan index of group (gx, gy), -1 outside */
int scp_group_index(int lws, int lhs, int gx, int gy);

/* Contexts and arithmetic coder */
typedef struct {
  uint16_t p0;
  uint16_t p1;
  uint8_t s0;
  uint8_t s1;
} scp_context;

void scp_ctx_init(scp_context *ctx, const uint32_t *table);
void scp_ctx_update(scp_context *ctx, int bin);
int scp_rlps(unsigned range, const scp_context *ctx, int *mps);

typedef struct {
  uint8_t *data;
  size_t bytes;
  size_t capacity;
  uint32_t acc;
  int acc_bits;
} scp_bitbuf;

void scp_bitbuf_init(scp_bitbuf *buf);
void scp_bitbuf_free(scp_bitbuf *buf);
void scp_bitbuf_put(scp_bitbuf *buf, uint32_t value, int bits);
void scp_bitbuf_align(scp_bitbuf *buf);

typedef struct {
  uint64_t low;
  unsigned range;
  int bits_left;
  uint32_t buffered;
  unsigned buffered_byte;
  uint64_t bitpos;
  uint64_t bins;
  uint64_t ctx_bins;
  uint64_t bypass_bins;
  uint64_t term_bins;
  uint64_t kind_bins[SCP_KINDS];
  uint32_t longest_carry_run;
  int range_fault;
  int steer;
  int steer_tracking;
  int64_t steer_margin;
  int *trace;
  int trace_count;
  int trace_capacity;
  const scp_context *trace_base;
  uint64_t (*stats)[2];
  scp_bitbuf out;
} scp_encoder;

void scp_enc_start(scp_encoder *enc);
void scp_enc_ctx(scp_encoder *enc, scp_context *ctx, int bin);
/* Context bin with a given probability of a 1, as scp_bace receives it */
void scp_enc_prob(scp_encoder *enc, unsigned prob, int bin);
void scp_enc_bypass(scp_encoder *enc, int bin);
void scp_enc_bypass_bits(scp_encoder *enc, uint32_t value, int bits);
void scp_enc_term(scp_encoder *enc, int bin);
void scp_enc_flush(scp_encoder *enc);
/* Bypass bit that keeps a byte boundary inside the coder interval */
int scp_enc_steer_bit(const scp_encoder *enc);

typedef struct {
  const uint8_t *data;
  uint64_t mem_base;
  uint64_t cached_index;
  unsigned cached_byte;
  uint64_t bytes;
  uint64_t bit;
  unsigned range;
  unsigned offset;
  int error;
  uint64_t bins;
  uint64_t ctx_bins;
  uint64_t bypass_bins;
  int range_fault;
} scp_decoder;

void scp_dec_start(scp_decoder *dec, const uint8_t *data, uint64_t bytes);
/* Decode straight from the sparse memory, for substreams of any claimed length */
void scp_dec_start_mem(scp_decoder *dec, uint64_t addr, uint64_t bytes);
unsigned scp_dec_byte(scp_decoder *dec, uint64_t index);
int scp_dec_ctx(scp_decoder *dec, scp_context *ctx);
int scp_dec_bypass(scp_decoder *dec);
uint32_t scp_dec_bypass_bits(scp_decoder *dec, int bits);
int scp_dec_term(scp_decoder *dec);
/* Byte position after the stop bit, for raw headers */
uint64_t scp_dec_byte_after_stop(const scp_decoder *dec);

/* Retirement lag, in blocks, and the stored coefficients it spans (coding specification,
   Retirement lag and rate shadow) */
#define SCP_LAG_MIN 4
#define SCP_LAG_MAX 8
#define SCP_LAG_COEFS 128
#define SCP_CAP_LAG 4

/* Blocks */
typedef struct {
  int lw;
  int lh;
  int comp;
  int row_start;
  int lws;
  int lhs;
  int stored;
  int qp;
  int escaped;
  int cbf;
  int ts;
  int last_scan;
  int lag;
  uint32_t wbound;
  uint64_t bitpos;
  int ctx_bins;
  uint32_t bins;
  uint32_t coded_ctx_bins;
  uint32_t coded_bypass_bins;
  int pass3_scan;
  int pass3_mid_group;
  /* Rice parameter of pass 3 and the bypass pass of a transform-skip block, 0 taken as 1 */
  int mt;
  uint8_t shadow[SCP_SHADOW_ENTRIES];
  int16_t coef[SCP_MAX_STORED];
  int32_t level[SCP_MAX_STORED];
  int16_t out[SCP_MAX_STORED];
} scp_block;

typedef struct {
  int bit_depth;
  int quant;
  int scaling;
  uint8_t weight[3][64];
} scp_qparams;

void scp_block_shape(scp_block *blk, int lw, int lh);
void scp_quantize(const scp_qparams *qp, scp_block *blk);
/* Levels before sign hiding, with their rounding residuals */
void scp_quantize_residuals(const scp_qparams *qp, scp_block *blk, int *residual);
uint32_t scp_wbound(const scp_block *blk);
/* The transform-skip bound over all groups and positions, for checks against the bound */
uint32_t scp_wbound_all_groups(const scp_block *blk);

/* Retirement lag d(k) of block k of a tile, from the stored counts of blocks 0 to k and d(k - 1) */
int scp_retire_lag(const scp_block *blocks, int k, int prev_lag);
void scp_dequantize(const scp_qparams *qp, scp_block *blk);
int scp_hiding_holds(const int32_t *group_levels);

/* Trellis quantizer */
typedef struct {
  double metric;
  double lambda;
  int64_t lambda_int;
  int start_group;
  int pass3_scan;
  uint64_t zero_groups;
} scp_trellis_stats;

/*
 * Levels of a TCQ block from the rate shadow (the contexts after block k - d(k)).
 * exact selects the floating-point reference, which reads the full estimates;
 * the integer trellis reads only their quantized probabilities. stats may be
 * NULL.
 */
void scp_trellis_block(const scp_qparams *qp, scp_block *blk, const scp_context *shadow, int exact,
                       scp_trellis_stats *stats);
/* Integer trellis from quantized probabilities, indexed by context number */
void scp_trellis_block_pq(const scp_qparams *qp, scp_block *blk, const uint8_t *pq,
                          scp_trellis_stats *stats);
void scp_shadow_pq(const scp_context *ctx, uint8_t *pq);
/* Shadow entry of a context number, -1 for none */
int scp_shadow_entry(int ctx);

/* Camera-like pictures and their forward transform, for the rate-distortion measurement */
enum {
  SCP_PICTURE_GRADIENT = 0,
  SCP_PICTURE_EDGES = 1,
  SCP_PICTURE_TEXTURE = 2,
  SCP_PICTURE_FALLOFF = 3,
  SCP_PICTURE_SENSOR = 4,
  SCP_PICTURE_KINDS = 5
};

typedef struct {
  int width;
  int height;
  uint16_t *sample;
} scp_plane;

/* Kind of a generator name, -1 for none */
int scp_picture_kind(const char *name);
const char *scp_picture_name(int kind);
/* Y, Cb and Cr planes, 4:2:2 */
void scp_picture_make(int kind, uint32_t seed, int bit_depth, int luma_width, int luma_height,
                      scp_plane plane[3]);
void scp_picture_free(scp_plane plane[3]);
/* Stored coefficients of the block at (x0, y0), whose shape is already set */
void scp_forward_dct(const scp_plane *plane, int x0, int y0, int bit_depth, scp_block *blk);

/* Residual syntax */
typedef struct {
  scp_context ctx[SCP_TABLE_ENTRIES];
  int quant;
  int chroma;
  int prev_qp;
  int steer;
  int ts_on;
  /* Lossless Rice parameter k, 0 outside lossless frames */
  int rice;
} scp_syntax;

void scp_encode_block(scp_syntax *syn, scp_encoder *enc, scp_block *blk);
/* 1 for a context of the transform-skip rows of the context map */
int scp_ts_context(int ctx);

/* Returns 0 for a block, 1 for the tail flag set, -1 on a decode error */
int scp_decode_block(scp_syntax *syn, scp_decoder *dec, scp_block *blk, uint64_t remaining);
/* Largest scan index with a nonzero level, -1 for none */
int scp_last_scan(const scp_block *blk);

/* Frames */
typedef struct {
  uint32_t status;
  uint32_t bytes;
  uint32_t blocks;
  uint32_t decoded_bytes;
  uint32_t coef_count;
  uint32_t escaped;
  int first_qp;
  int final_qp;
  uint64_t slot_offset;
  uint8_t *sub;
  size_t sub_bytes;
  int block_count;
  int block_capacity;
  int range_fault;
  uint64_t bins;
  uint64_t ctx_bins;
  uint64_t bypass_bins;
  uint32_t ts_blocks;
  uint64_t term_bins;
  uint64_t kind_bins[SCP_KINDS];
  uint32_t coded_coefs;
  uint32_t cap;
  int max_qp;
  uint32_t cap_waits;
  scp_block *blocks_data;
} scp_tile;

typedef struct {
  int dir;
  int bank;
  int chroma;
  int quant;
  int scaling;
  int ts_on;
  int bit_depth;
  int init_qp;
  int width;
  int height;
  int tile_cols;
  int tile_rows;
  int tiles;
  uint32_t budget;
  uint32_t cap;
  uint64_t coef_base;
  uint64_t stream_base;
  uint64_t scaling_base;
  uint64_t record_base;
  uint32_t stream_size;
  uint32_t coef_size;
  uint32_t table_id;
  int ring_index;
  uint8_t weight[3][64];
  uint32_t frame_status;
  uint32_t bytes_written;
  uint32_t escaped;
  int check_code;
  int irq;
  int record_written;
  uint64_t bins;
  uint64_t ctx_bins;
  uint64_t bypass_bins;
  uint32_t ts_blocks;
  uint32_t longest_carry_run;
  uint32_t qp_seed;
  int rice;
  uint64_t cap_table;
  int lossless;
  int exact_tiles;
  /* Tile 0 block coded with a 64 dimension in its header, for a corrupt lossless stream */
  int force_64_block;
  scp_tile tile[SCP_MAX_TILES];
} scp_frame;

/* Expected writes */
typedef struct {
  uint64_t addr;
  size_t bytes;
  uint8_t *data;
  char label[32];
} scp_span;

typedef struct {
  scp_span *span;
  int count;
  int capacity;
} scp_image;

void scp_image_init(scp_image *image);
void scp_image_free(scp_image *image);
void scp_image_add(scp_image *image, const char *label, uint64_t addr, const uint8_t *data,
                   size_t bytes);
void scp_image_store(const scp_image *image);

void scp_frame_free(scp_frame *frame);
void scp_frame_from_desc(scp_frame *frame, const int desc[16], int ring_index);
int scp_encode_frame(scp_frame *frame, scp_image *image);
int scp_rate_step(int qp, int row_start, int recent, int64_t bits, int64_t target, int64_t done,
                  int64_t coef_count);
int scp_rate_step_floor(int qp, int row_start, int recent, int64_t bits, int64_t target, int64_t done,
                        int64_t coef_count, int floor);
int scp_decode_frame(scp_frame *frame, scp_image *image);
/* Stream bytes of an encode frame's header and slots */
uint64_t scp_frame_stream_bytes(const scp_frame *frame);

/* Model state */
extern uint32_t scp_tables[2][SCP_TABLE_ENTRIES];
void scp_tables_ensure(void);
extern uint32_t scp_table_ids[2];
extern int scp_opt_rate_control;
extern int scp_opt_cap_check;
extern int scp_opt_max_print;
extern int scp_opt_verbose;
/* Transform-skip bounds over all groups and positions, to show what the earlier bound refused */
extern int scp_opt_ts_bound_all;
extern int scp_opt_cap_rule_earlier;
/* Encode TCQ blocks with the floating-point reference, for the rate-distortion measurement */
extern int scp_opt_exact_trellis;
/* Both trellises' lambda in 1/256 of the specification's, for design attempts in the rate-distortion measurement */
extern int scp_opt_trellis_lambda;
extern scp_frame scp_last;
extern uint64_t (*scp_ctx_stats)[2];
extern const uint32_t scp_default_table[SCP_TABLE_ENTRIES];

#endif
