/* Scorpius-CABAC reference model */

#ifndef SCP_MODEL_H
#define SCP_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Every call takes DPI-compatible types, so scp_model_dpi.svh imports them
 * as they are. An address in params or a descriptor is two words, the low 32
 * bits and then the high 8.
 */

/* Sparse memory
 *
 * This store backs the testbench's AXI memory. Unwritten bytes read as zero.
 * scp_mem_write64 marks its bytes as written by the design, which the checks
 * use to find missing and stray writes. Bit i of strb enables byte i of the
 * 8-byte granule that holds addr.
 */
void scp_mem_reset(void);
unsigned long long scp_mem_read64(unsigned long long addr);
void scp_mem_write64(unsigned long long addr, unsigned long long data, unsigned char strb);
void scp_mem_clear_marks(unsigned long long addr, unsigned long long bytes);
/* Testbench stores that the checks must not count as written by the design */
void scp_mem_store64(unsigned long long addr, unsigned long long data, unsigned char strb);

/* Bus faults
 *
 * The testbench mirrors the error responses of its memory here, as inclusive
 * address ranges, so that the model's expectations include them. A read fault
 * on an encoder tile's data ends the tile before the first block with a byte
 * in the range, with the read error status. A read fault on a decoder tile's
 * substream cuts the tile's bytes at the first faulted byte. The tile decodes
 * as a tile of those bytes would, and a bit needed past them gives the read
 * error status in place of the decode error. A write fault drops the bytes of
 * the range, sets the write error of the frame and of the tile whose slot
 * (encode) or output region (decode) it overlaps, and the checks do not
 * expect its bytes. The testbench must lay a range on whole bursts, so that
 * every burst with an error response lies inside it. Faults stay until
 * cleared.
 */
void scp_model_add_fault(unsigned long long low, unsigned long long high, int on_read, int on_write);
void scp_model_clear_faults(void);

/* Context-init tables
 *
 * The model keeps its own copy of both banks and their identifiers, so the
 * testbench must mirror every table or identifier write that it makes over
 * APB. scp_model_reset_tables loads the default table (scp_table.c, made by
 * table_gen from the model's own frames, shift0 4 and shift1 7 everywhere)
 * into both banks, with identifiers 0x7AB10100 and 0x7AB10101. Bits [11:8]
 * of an identifier are the table's content version, and version 1 holds the
 * transform-skip contexts.
 */
void scp_model_reset_tables(void);
unsigned int scp_model_table_word(int bank, int index);
void scp_model_set_table_word(int bank, int index, unsigned int word);
unsigned int scp_model_table_id(int bank);
void scp_model_set_table_id(int bank, unsigned int id);

/* Default tables per QP class, from sw/scp_ctx_tables.h, for firmware to load */
int scp_model_qp_class(int qp);
unsigned int scp_model_class_table_word(int qp_class, int index);
unsigned int scp_model_class_table_id(int qp_class);

/* Frame parameter slots (params[SCP_PARAM_SLOTS]), unused slots zero */
#define SCP_PARAM_SLOTS 48

enum scp_param {
  SCP_P_SEED = 0,         /* xorshift seed, 0 is replaced by 1 */
  SCP_P_CHROMA = 1,       /* 0 4:0:0, 1 4:2:0, 2 4:2:2, 3 4:4:4 */
  SCP_P_BIT_DEPTH = 2,    /* 8 to 16 */
  SCP_P_QUANT = 3,        /* 0 uniform, 1 sign hiding, 2 TCQ, 3 lossless */
  SCP_P_SCALING = 4,      /* scaling lists on */
  SCP_P_QP = 5,           /* initial QP */
  SCP_P_TILE_COLS = 6,
  SCP_P_TILE_ROWS = 7,
  SCP_P_BLOCKS = 8,       /* blocks per tile */
  SCP_P_SHAPE = 9,        /* enum scp_shape */
  SCP_P_LW = 10,          /* log2 width for SCP_SHAPE_FIXED */
  SCP_P_LH = 11,          /* log2 height for SCP_SHAPE_FIXED */
  SCP_P_BUDGET = 12,      /* frame budget in bits, 0 picks a generous one */
  SCP_P_CASE = 13,        /* enum scp_case */
  SCP_P_BANK = 14,        /* table bank named by the descriptor */
  SCP_P_ROW_EVERY = 15,   /* row start every n blocks, 0 only at block 0 */
  SCP_P_COEF_LO = 16,     /* encode input and decode output, 0 picks a default */
  SCP_P_COEF_HI = 17,
  SCP_P_STREAM_LO = 18,
  SCP_P_STREAM_HI = 19,
  SCP_P_SCALING_LO = 20,
  SCP_P_SCALING_HI = 21,
  SCP_P_RECORD_LO = 22,
  SCP_P_RECORD_HI = 23,
  SCP_P_CORRUPT = 24,     /* enum scp_corrupt, decode only */
  SCP_P_CORRUPT_SEED = 25,
  SCP_P_WIDTH = 26,       /* descriptor width, 0 gives 64 per tile column */
  SCP_P_HEIGHT = 27,      /* descriptor height, 0 gives 64 per tile row */
  SCP_P_AMPLITUDE = 28,   /* coefficient amplitude, 0 gives the dense 4095 */
  SCP_P_QP_MODE = 29,     /* decode only: 0 rate control, 1 random QP per block */
  SCP_P_COEF_SIZE = 30,   /* decode only: output buffer size, 0 gives exact fit */
  SCP_P_WEIGHT = 31,      /* encode: every scaling weight, 0 draws them at random */
  SCP_P_TS = 32,          /* transform skip on (descriptor CTRL[7]) */
  SCP_P_TS_SHARE = 33,    /* overlay tiles: percent of transform-skip blocks, 0 gives 50 */
  SCP_P_TS_LW = 34,       /* overlay tiles: log2 width of every transform-skip block, 0 draws it */
  SCP_P_TS_LH = 35,       /* overlay tiles: log2 height of every transform-skip block, 0 draws it */
  SCP_P_TS_CONTENT = 36,  /* overlay tiles: enum scp_ts_content */
  SCP_P_RICE = 37,        /* lossless Rice parameter k, 0 picks the recommended one, -1 writes 0 */
  SCP_P_CAP_MODE = 38,    /* enum scp_cap_mode */
  SCP_P_CAP_LO = 39,      /* cap table address, 0 picks a default */
  SCP_P_CAP_HI = 40,
  SCP_P_LL_CONTENT = 41,  /* enum scp_ll_content, lossless frames */
  SCP_P_BUDGET_SHARE = 42 /* with SCP_P_BUDGET 0: budget in percent of the lossless bits */
};

/*
 * With SCP_P_QUANT 3 the descriptor carries CTRL[5:4] = 3, the initial QP is
 * 4 unless SCP_P_QP names another nonzero value (a refused descriptor), and
 * the Rice parameter is SCP_P_RICE, written as given for 9 to 15.
 */

/* Per-tile cap tables of an encode */
enum scp_cap_mode {
  SCP_CAP_NONE = 0,       /* no table, words 14-15 zero */
  SCP_CAP_SIZED = 1,      /* caps from each tile's bytes, scaled to the budget */
  SCP_CAP_RANDOM = 2,     /* random caps that pass every setup check */
  SCP_CAP_BAD_ALIGN = 3,  /* cap(T/2) raised by 4 bytes: budget error */
  SCP_CAP_BAD_SUM = 4,    /* sum 32 bytes past the budget: budget error */
  SCP_CAP_BAD_SMALL = 5,  /* one cap below the per-tile check or 64: budget error */
  SCP_CAP_EQUAL = 6       /* every tile the equal-share cap */
};

/* Content of lossless frames */
enum scp_ll_content {
  SCP_LL_RESIDUAL = 0,    /* residual-like samples spread over about 2^(B-5) */
  SCP_LL_OVERLAY = 1,     /* flat, edge, box and glyph blocks, every block flagged */
  SCP_LL_FULL = 2,        /* every sample +/-(2^B - 1), checkerboard signs */
  SCP_LL_UNEVEN = 3,      /* upper half of the tiles about 3 bits a sample, lower half about 9 */
  SCP_LL_BURST = 4,       /* blocks 0 to 5 of every tile ten times the spread of the rest */
  SCP_LL_NEAR512 = 5,     /* levels near 512 */
  SCP_LL_MIXED = 6        /* each tile draws residual, overlay or burst */
};

enum scp_shape {
  SCP_SHAPE_RANDOM = 0,   /* any lw, lh in 2..6, uniform */
  SCP_SHAPE_DENSE = 1,    /* dense test frame: also sets 10 bits, QP 4, 4:2:2, uniform */
  SCP_SHAPE_FIXED = 2,    /* every block SCP_P_LW x SCP_P_LH */
  SCP_SHAPE_RUNS = 3,     /* runs of 1 to 5 blocks of 64 groups and of 1 to 24 small blocks */
  SCP_SHAPE_OVERLAY = 4,  /* overlay tiles, transform-skip blocks flagged when SCP_P_TS is set */
  SCP_SHAPE_TS_DENSE = 5, /* dense transform-skip frame: also sets 10 bits, QP 4, 4:2:2, uniform, ts on */
  SCP_SHAPE_LAG = 6,      /* runs of 8 to 24 4x4 blocks, then of 1 to 4 4x8, 1 to 3 8x8, 1 to 2 32x32 */
  SCP_SHAPE_SMALL = 7     /* any lw, lh in 2..3, uniform */
};

/* Content of the transform-skip blocks of overlay tiles */
enum scp_ts_content {
  SCP_TS_CONTENT_MIXED = 0, /* each block draws one of the kinds below */
  SCP_TS_CONTENT_FLAT = 1,  /* one level over the block */
  SCP_TS_CONTENT_EDGE = 2,  /* two levels split by a vertical or horizontal edge */
  SCP_TS_CONTENT_BOX = 3,   /* a rectangle of one level on another */
  SCP_TS_CONTENT_GLYPH = 4  /* 2x2 cells, each a level of a palette of 2 to 4 */
};

/* A directed case overrides the parameters it depends on */
enum scp_case {
  SCP_CASE_NONE = 0,
  SCP_CASE_CARRY = 1,     /* long 0xFF run ended by a carry */
  SCP_CASE_BUDGET = 2,    /* context-bin budget runs out mid-group */
  SCP_CASE_SDH_DIST = 3,  /* sign-hiding groups at first-to-last distance 3 and 4 */
  SCP_CASE_SDH_MOVE = 4,  /* +1 at scan 0, -1 at 1, +1 at 6 */
  SCP_CASE_CLAMP = 5,     /* bit depth 16, QP 0, weight 1, level clamp */
  SCP_CASE_SDH_LIMIT = 6, /* hidden level at the 16-bit limit */
  SCP_CASE_ESCAPE = 7,    /* tight budget that forces the tail escape */
  SCP_CASE_BAD_HEADER = 8,/* a bad block header in the middle of tile 0 */
  SCP_CASE_DIR_SHORT = 9, /* tile 0 data bytes end inside a block */
  SCP_CASE_DEQ_CLIP = 10, /* bit depth 16, QP 63, weight 255, dequantizer clip */
  SCP_CASE_TS_64 = 11,    /* transform skip on, a flagged block with a 64 dimension in tile 0 */
  SCP_CASE_TS_OFF = 12,   /* transform skip off, a flagged block in tile 0 */
  SCP_CASE_TS_FULL = 13,  /* bit depth 15, overlay edges between 32767 and -32768 in every block */
  SCP_CASE_TITLE_CARD = 14, /* sparse transform-skip title card, budget of one bit a sample */
  SCP_CASE_LL_UNFLAGGED = 15,  /* lossless, an unflagged block in the middle of tile 0 */
  SCP_CASE_LL_64 = 16,         /* lossless, a flagged block with a 64 dimension in tile 0 */
  SCP_CASE_LL_64_UNFLAGGED = 17 /* lossless, the same block with the flag clear */
};

enum scp_corrupt {
  SCP_CORRUPT_NONE = 0,
  SCP_CORRUPT_FLIP = 1,       /* random byte flips in one tile's substream */
  SCP_CORRUPT_TRUNCATE = 2,   /* tile bytes in the index made shorter */
  SCP_CORRUPT_HEADER = 3,     /* a fixed header field out of range */
  SCP_CORRUPT_INDEX = 4,      /* block count or decoded bytes of one tile */
  SCP_CORRUPT_TABLE_ID = 5,   /* header identifier differs from the bank */
  SCP_CORRUPT_SLOT = 6,       /* a slot past the stream size */
  SCP_CORRUPT_COEF_SIZE = 7,  /* coefficient buffer one byte too small */
  SCP_CORRUPT_MAGIC = 8,
  SCP_CORRUPT_WEIGHT = 9,     /* a zero weight in the header with scaling on */
  SCP_CORRUPT_TS_BYTE = 10,   /* header byte 36 toggled, check code 2 */
  SCP_CORRUPT_TS_VERSION = 11,/* header version 4, check code 1 */
  SCP_CORRUPT_TS_DEPTH = 12,  /* bit depth 16 in a header with transform skip, check code 2 */
  SCP_CORRUPT_TS_TABLE = 13,  /* content version 0 in the header and in the model's bank identifier */
  SCP_CORRUPT_LL_RICE = 14,   /* Rice byte 0 or 9 in a version 3 header, check code 2 */
  SCP_CORRUPT_LL_QP = 15,     /* initial QP 5 in a version 3 header, check code 2 */
  SCP_CORRUPT_LL_VERSION = 16,/* quantizer 3 with version 2, check code 2 */
  SCP_CORRUPT_LL_64 = 17      /* tile 0 recoded with a 64 dimension in one coded header */
};

/* Frame generation
 *
 * scp_model_make_encode writes the tile directory, tile data and scaling
 * matrices for params and fills desc with an encode descriptor.
 * scp_model_make_decode also encodes that frame with the model, writes the
 * stream (header, index, slots) at the stream base, applies the corruption,
 * clears the coefficient buffer for the decoder's output and fills desc with
 * a decode descriptor. Both clear the written marks of the frame's buffers.
 * Both return 0, or -1 when params are out of range or the model cannot
 * encode the frame (a budget below the setup limit, for example).
 * SCP_CORRUPT_TS_TABLE also sets the model's identifier of the named bank, so
 * the testbench must write scp_model_table_id(bank) to the bank's identifier
 * register before it submits the frame.
 */
int scp_model_make_encode(const int params[SCP_PARAM_SLOTS], int desc[16]);
int scp_model_make_decode(const int params[SCP_PARAM_SLOTS], int desc[16]);

/* Checks
 *
 * ring_index is the producer index (0 to 7) at which the descriptor was
 * submitted, as it appears in the record. Each check runs the model on the
 * frame in memory, compares everything the design must have written (stream
 * header, index, slot prefixes and substreams, or directory and blocks, and the
 * record) with memory, and reports bytes written outside those ranges inside
 * the frame's buffers. It prints the first few differences with their offsets
 * and returns the number of mismatches (0 passes).
 */
int scp_model_check_encode(const int desc[16], int ring_index);
int scp_model_check_decode(const int desc[16], int ring_index);

/* Expected results
 *
 * scp_model_expect runs the model on a descriptor of either direction without
 * comparing, so the testbench can predict registers. The check functions
 * update the same results. Values refer to the last frame run.
 */
int scp_model_expect(const int desc[16], int ring_index);

enum scp_result {
  SCP_R_FRAME_STATUS = 0,  /* LAST_STATUS[15:0] */
  SCP_R_BYTES = 1,         /* LAST_BYTES */
  SCP_R_CHECK_CODE = 2,    /* STATUS[5:2], decode setup check code */
  SCP_R_IRQ = 3,           /* IRQ_STATUS bits raised by the frame */
  SCP_R_RECORD = 4,        /* 1 when a record is written */
  SCP_R_TILES = 5,         /* tile count */
  SCP_R_ESCAPED = 6,       /* blocks sent through the tail escape */
  SCP_R_CAP = 7,           /* tile cap in bytes (encode) */
  SCP_R_BINS = 8,          /* bins coded or decoded, all tiles */
  SCP_R_CTX_BINS = 9,      /* context-coded bins, all tiles */
  SCP_R_BYPASS_BINS = 10,  /* bypass bins, all tiles */
  SCP_R_TS_BLOCKS = 11,    /* blocks coded or decoded with ts_flag 1, all tiles */
  SCP_R_LOSSY_TILES = 12,  /* tiles with status bit 7 */
  SCP_R_EXACT_TILES = 13,  /* tiles the last scp_model_check_lossless compared */
  SCP_R_RICE = 14,         /* lossless Rice parameter of the last frame */
  SCP_R_CAP_TABLE = 15,    /* 1 when the last encode read a cap table */
  SCP_R_CAP_WAITS = 16     /* lossless blocks checked again at block k - 1, all tiles */
};
long long scp_model_result(int what);

enum scp_tile_result {
  SCP_T_STATUS = 0,
  SCP_T_BYTES = 1,         /* tile bytes (encode) or decoded bytes written */
  SCP_T_BLOCKS = 2,        /* blocks coded or written */
  SCP_T_FIRST_QP = 3,
  SCP_T_FINAL_QP = 4,
  SCP_T_ESCAPED = 5,
  SCP_T_BINS = 6,          /* every bin, terminate bins included */
  SCP_T_CTX_BINS = 7,      /* context-coded bins */
  SCP_T_BYPASS_BINS = 8,
  SCP_T_TS_BLOCKS = 9,
  SCP_T_COEFS = 10,        /* stored coefficients of the blocks read (encode) */
  SCP_T_CODED_COEFS = 11,  /* the same, less blocks of the tail escape */
  SCP_T_TERM_BINS = 12,    /* terminate bins */
  SCP_T_CAP = 14,          /* cap of the tile's slot in bytes */
  SCP_T_SLOT = 15,         /* slot offset */
  SCP_T_MAX_QP = 16,       /* largest block QP coded */
  SCP_T_CAP_WAITS = 17,    /* lossless blocks checked again at block k - 1 */
  SCP_T_KIND_BINS = 24     /* context-coded bins of 24 + kind: header flags, cbf, last prefix,
                              coded-group flag, sig, gt1, par, gt3, transform skip */
};
long long scp_model_tile_result(int tile, int what);

/* Block monitor
 *
 * Per block of the last frame run, in tile order: shape, component, QP and the
 * levels of the stored region in raster order (x fastest). For an encode the
 * levels are those after sign hiding, for a decode those decoded. The return
 * is the stored count N, or -1 when the block does not exist.
 */
int scp_model_block_info(int tile, int block, int info[8]);
int scp_model_block_levels(int tile, int block, int levels[1024]);
/* Dequantized coefficients of a decoded block, also raster order */
int scp_model_block_coefs(int tile, int block, int coefs[1024]);
/* Input coefficients of an encoded block, raster order */
int scp_model_block_input(int tile, int block, int coefs[1024]);
/*
 * Rate shadow that the trellis used for a block of a TCQ encode: the quantized
 * probability ((p0 + p1) >> 1) >> 9 of every shadowed context after block
 * k - d(k), by shadow index (contexts 0 to 59, then 128 to 223, then 256 to 307).
 * Returns 208, or -1 when the last frame run was not a TCQ encode.
 */
int scp_model_block_shadow(int tile, int block, int shadow[208]);
/*
 * Transform-skip flag of a block as the decoder writes it: coded with
 * ts_flag 1 and a nonzero level (0 for cbf 0 and escaped blocks), or -1 when
 * the block does not exist.
 */
int scp_model_block_ts(int tile, int block);
/*
 * Retirement lag d(k) of a block of an encode (coding specification,
 * Retirement lag and rate shadow), or -1 when the block does not exist or
 * the tail escape came before it.
 */
int scp_model_block_lag(int tile, int block);
/*
 * Bins of a block from its tail flag to its last residual bin, by kind
 * (enum scp_block_bins). Returns 4, or -1 when the block does not exist.
 */
int scp_model_block_bins(int tile, int block, int counts[4]);

enum scp_block_bins {
  SCP_BB_ALL = 0,          /* every bin, the tail flag included */
  SCP_BB_CTX = 1,          /* context-coded bins */
  SCP_BB_BYPASS = 2,       /* bypass bins */
  SCP_BB_BUDGET = 3        /* context-coded bins counted against the block's budget */
};

enum scp_block_info {
  SCP_B_LW = 0,
  SCP_B_LH = 1,
  SCP_B_COMP = 2,
  SCP_B_ROW_START = 3,
  SCP_B_QP = 4,
  SCP_B_ESCAPED = 5,
  SCP_B_BITPOS = 6,        /* bit position at retirement (encode) */
  SCP_B_WBOUND = 7
};

/* Unit-level calls
 *
 * One arithmetic encoder instance for coder tests. A context bin takes the
 * probability of a 1 as scp_ctx hands it over, (p0 + p1) >> 1. The bytes
 * are those emitted so far, and all of them after scp_model_coder_flush.
 */
void scp_model_coder_reset(void);
void scp_model_coder_ctx(int prob, int bin);
void scp_model_coder_bypass(int bin);
void scp_model_coder_term(int bin);
void scp_model_coder_flush(void);
long long scp_model_coder_bitpos(void);
int scp_model_coder_range(void);
int scp_model_coder_bytes(void);
int scp_model_coder_byte(int index);

/* Block settings (cfg[8]) of the quantizer and dequantizer calls */
enum scp_unit_cfg {
  SCP_U_LW = 0,
  SCP_U_LH = 1,
  SCP_U_QP = 2,
  SCP_U_BIT_DEPTH = 3,
  SCP_U_QUANT = 4,
  SCP_U_SCALING = 5,        /* weights[64] is the component's matrix when set */
  SCP_U_COMP = 6,           /* 0 luma, 1 or 2 chroma */
  SCP_U_ROW_START = 7       /* row start flag, for scp_model_lane_block */
};

/*
 * Arrays hold the stored region in raster order. scp_model_quantize returns
 * the last scan position (-1 for an empty block, -2 for bad settings), the
 * final levels and the residuals r of the levels before sign hiding.
 * scp_model_wbound returns W, and scp_model_dequantize the stored count.
 */
int scp_model_quantize(const int cfg[8], const int weights[64], const int coefs[1024],
                       int levels[1024], int residuals[1024]);
int scp_model_wbound(int lw, int lh, const int levels[1024]);
int scp_model_dequantize(const int cfg[8], const int weights[64], const int levels[1024],
                         int coefs[1024]);

/*
 * Transform-skip blocks (dimensions 4 to 32) with the settings of cfg that
 * apply to them (shape, QP, component), whatever cfg names as quantizer.
 * scp_model_ts_quantize returns the level count N (-2 for bad settings),
 * scp_model_ts_wbound W (-1 for a bad shape) and scp_model_ts_dequantize N.
 */
int scp_model_ts_quantize(const int cfg[8], const int samples[1024], int levels[1024]);
int scp_model_ts_wbound(int lw, int lh, const int levels[1024]);
int scp_model_ts_dequantize(const int cfg[8], const int levels[1024], int samples[1024]);

/*
 * The integer trellis of one block from a given rate shadow (208 entries as
 * for scp_model_block_shadow), whatever cfg names as quantizer. Returns the
 * last scan position as scp_model_quantize does. scp_model_quantize with TCQ
 * runs the same trellis on the initial shadow of bank 0.
 */
int scp_model_trellis(const int cfg[8], const int weights[64], const int coefs[1024],
                      const int shadow[208], int levels[1024]);
/* Shadow of a bank's initial table, the one every tile starts from */
void scp_model_initial_shadow(int bank, int shadow[208]);

/*
 * One encoder lane's tile, block by block, for the quantizer's own testbench.
 * scp_model_lane_start starts a tile from a table bank with the frame's
 * chroma format and start QP. scp_model_lane_block quantizes a block as the
 * lane does (the trellis with the contexts after block k - d(k) for TCQ), codes
 * it so that the contexts move on, and returns the last scan position, the
 * levels and the shadow of the block (the one the trellis uses with TCQ). Both quantizer and QP come from cfg for every block.
 */
void scp_model_lane_start(int bank, int chroma, int init_qp);
int scp_model_lane_block(const int cfg[8], const int weights[64], const int coefs[1024],
                         int levels[1024], int shadow[208]);
/*
 * scp_model_lane_set_ts turns the tile's transform-skip enable on or off after
 * scp_model_lane_start (off by default). With it on, every block codes its
 * ts_flag, and scp_model_lane_ts_block quantizes and codes a transform-skip
 * block in the same session, with the quantizer of cfg kept for the
 * block's syntax. It returns the last scan position, or -2 without the enable
 * or with a bad shape.
 */
void scp_model_lane_set_ts(int on);
int scp_model_lane_ts_block(const int cfg[8], const int samples[1024], int levels[1024],
                            int shadow[208]);

/* Lossless frames
 *
 * scp_model_recommended_rice gives the coding specification's recommended k
 * for a bit depth (8 to 15, else -1).
 *
 * scp_model_make_decode_of builds a decode descriptor over the stream that an
 * encode descriptor wrote, whoever wrote it: the stream at the encode's stream
 * base with the encode's budget as its size, the record and the output buffer
 * at fresh addresses (SCP_P_COEF_LO/HI override the output), the output
 * cleared and every mark of the frame cleared.
 *
 * scp_model_make_reencode builds an encode descriptor over the output of a
 * decode descriptor, with the decoded frame header's settings (quantizer,
 * Rice parameter, tiles and budget, which SCP_P_BUDGET overrides), a cap
 * table from SCP_P_CAP_MODE, and the stream and record at fresh addresses.
 *
 * scp_model_check_lossless compares the decoder output of dec_desc with the
 * encoder input of enc_desc, sample for sample and header for header (the
 * decoder's headers carry flags bit 1), in every tile that the model's run of
 * enc_desc marks neither lossy nor in error. It prints the first differences
 * and returns their count. All three return -1 when they cannot run.
 */
int scp_model_recommended_rice(int bit_depth);
int scp_model_make_decode_of(const int enc_desc[16], const int params[SCP_PARAM_SLOTS], int desc[16]);
int scp_model_make_reencode(const int dec_desc[16], const int params[SCP_PARAM_SLOTS], int desc[16]);
int scp_model_check_lossless(const int enc_desc[16], const int dec_desc[16]);

/* Options */
enum scp_option {
  SCP_OPT_RATE_CONTROL = 0, /* 1 (default) applies the rate controller */
  SCP_OPT_CAP_CHECK = 1,    /* 1 (default) applies the cap check and escape */
  SCP_OPT_MAX_PRINT = 2,    /* differences printed a check, default 8 */
  SCP_OPT_VERBOSE = 3,      /* 1 prints every tile result of a check */
  SCP_OPT_TS_BOUND_ALL = 4, /* 1 bounds transform-skip blocks over all groups, as coded before */
  SCP_OPT_CAP_RULE_EARLIER = 5 /* 1 takes the earlier reserve, row-start rise and lossless cap check */
};
void scp_model_set_option(int option, int value);

#ifdef __cplusplus
}
#endif

#endif
