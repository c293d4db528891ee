// Scorpius-CABAC shared definitions

// Constants here serve many units, so a build that leaves one unused is normal
/* verilator lint_off UNUSEDPARAM */
package scp_pkg;

  // Build and bus geometry
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_BURST_BEATS = 16;
  localparam int unsigned APB_ADDR_W = 13;
  localparam int unsigned APB_DATA_W = 32;

  localparam int unsigned MAX_TILES = 64;
  localparam int unsigned TILE_IDX_W = 6;
  localparam int unsigned TILE_CNT_W = 7;
  localparam int unsigned RING_DEPTH = 4;
  localparam int unsigned RING_IDX_W = 3;
  localparam int unsigned DESC_WORDS = 16;
  localparam int unsigned READ_SLOTS = 16;

  // Coefficients and levels
  localparam int unsigned COEF_W = 16;
  localparam int unsigned LEVEL_W = 16;
  localparam int unsigned QP_W = 6;
  localparam int unsigned QP_MAX = 63;
  localparam int unsigned BIT_DEPTH_W = 5;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned GROUP_COEFS = 16;
  localparam int unsigned GROUP_WORD_W = GROUP_COEFS * COEF_W;
  localparam int unsigned ROW_WORD_W = 4 * COEF_W;
  localparam int unsigned MAX_GROUPS = 64;
  localparam int unsigned GROUP_IDX_W = 6;
  localparam int unsigned POS_W = 5;
  localparam int unsigned SCAN_W = 10;
  localparam int unsigned POOL_WORDS = 128;
  localparam int unsigned POOL_ADDR_W = 7;
  // The quantizer's group map holds twice the pool, see scp_tcq_ingest
  localparam int unsigned MAP_ADDR_W = POOL_ADDR_W + 1;
  localparam int unsigned POOL_BLOCKS = 4;
  // Retirement lag of block k: its decisions use the state at the retirement of block k - d(k),
  // with d(k) from LAG_MIN to LAG_MAX by the window of LAG_COEFS stored coefficients (scp_lag)
  localparam int unsigned LAG_MIN = 4;
  localparam int unsigned LAG_MAX = 8;
  localparam int unsigned LAG_W = 4;
  localparam int unsigned LAG_SLOT_W = 3;
  localparam int unsigned LAG_COEFS = 128;
  // The cap check of block k reads the retirement of block k - CAP_LAG whatever d(k)
  localparam int unsigned CAP_LAG = 4;
  localparam int unsigned WBOUND_W = 24;

  // Stream and memory formats (byte offsets and sizes)
  localparam int unsigned DIR_ENTRY_BYTES = 16;
  localparam int unsigned BLOCK_HDR_BYTES = 8;
  localparam int unsigned STREAM_HDR_FIXED_BYTES = 64;
  localparam int unsigned SCALING_BYTES = 192;
  localparam int unsigned INDEX_ENTRY_BYTES = 32;
  localparam int unsigned STREAM_HDR_BYTES = 2304;
  localparam int unsigned SLOT_PREFIX_BYTES = 4;
  localparam int unsigned CAP_ALIGN_BYTES = 32;
  localparam int unsigned RECORD_HDR_BYTES = 32;
  localparam int unsigned RECORD_TILE_BYTES = 8;
  localparam int unsigned RECORD_BYTES = 544;
  localparam logic [31:0] STREAM_MAGIC = 32'h4350_4353;
  localparam logic [15:0] STREAM_VERSION = 16'h0001;
  localparam logic [15:0] STREAM_VERSION_TS = 16'h0002;
  localparam logic [15:0] STREAM_VERSION_LOSSLESS = 16'h0003;
  localparam int unsigned HDR_TS_BYTE = 36;
  localparam int unsigned HDR_RICE_BYTE = 37;
  localparam int unsigned CAP_TABLE_ENTRY_BYTES = 4;
  localparam logic [31:0] BLOCK_ID = 32'h5343_0100;

  // Tail escape and reserve, in bits
  localparam int unsigned ESCAPE_BITS = 32;
  localparam int unsigned RAW_HEADER_BITS = 8;

  // Contexts
  localparam int unsigned CTX_BANKS = 4;
  localparam int unsigned CTX_PER_BANK = 128;
  localparam int unsigned CTX_IDX_W = 9;
  localparam int unsigned CTX_BANK_IDX_W = 7;
  localparam int unsigned PROB_W = 15;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned TABLE_ENTRIES = 512;
  localparam int unsigned TABLE_BANKS = 2;
  localparam int unsigned TABLE_COPY_ENTRIES = 4;

  // Rate shadow
  localparam int unsigned SHADOW_ENTRIES = 208;
  localparam int unsigned SHADOW_IDX_W = 8;
  localparam int unsigned PQ_W = 6;
  typedef logic [SHADOW_ENTRIES-1:0][PQ_W-1:0] shadow_t;

  // Arithmetic coder
  localparam int unsigned RANGE_W = 9;
  localparam int unsigned BYPASS_MAX = 4;
  localparam int unsigned BITPOS_W = 32;

  // Bank 0: sig
  localparam int unsigned CTX_SIG_LUMA = 0;
  localparam int unsigned CTX_SIG_CHROMA = 36;
  // Bank 1: gt1, par, gt3 (21 luma then 11 chroma each)
  localparam int unsigned CTX_GT1 = 128 + 0;
  localparam int unsigned CTX_PAR = 128 + 32;
  localparam int unsigned CTX_GT3 = 128 + 64;
  localparam int unsigned CTX_GTX_CHROMA = 21;
  // Bank 2: last position, coded group, coded block, header
  localparam int unsigned CTX_LAST_X = 256 + 0;
  localparam int unsigned CTX_LAST_Y = 256 + 23;
  localparam int unsigned CTX_LAST_CHROMA = 20;
  localparam int unsigned CTX_CGF = 256 + 46;
  localparam int unsigned CTX_CBF = 256 + 50;
  localparam int unsigned CTX_ROW_START = 256 + 52;
  localparam int unsigned CTX_QP_DELTA = 256 + 53;

  // Transform-skip contexts, in spare entries of every bank, so that the two
  // candidates of each branching bin lie in different banks
  localparam int unsigned CTX_TS_SIG = 0 + 60;
  localparam int unsigned CTX_TS_GT3 = 0 + 66;
  localparam int unsigned CTX_TS_CGF = 128 + 96;
  localparam int unsigned CTX_TS_FLAG = 256 + 54;
  localparam int unsigned CTX_TS_SIGN = 384 + 0;
  localparam int unsigned CTX_TS_GT1 = 384 + 6;
  localparam int unsigned CTX_TS_PAR = 384 + 12;
  localparam int unsigned CTX_TS_GT5 = 384 + 14;
  localparam int unsigned CTX_TS_GT7 = 384 + 16;
  localparam int unsigned CTX_TS_GT9 = 384 + 18;
  localparam int unsigned CTX_TS_CHROMA3 = 3;

  // Table identifier content version, bits [11:8]; 0 has no transform-skip entries
  localparam int unsigned TABLE_VERSION_LSB = 8;
  localparam int unsigned TABLE_VERSION_W = 4;
  localparam int unsigned TS_MAX_LOG2 = 5;
  localparam int unsigned TS_QP_FLOOR = 4;

  // Lossless frames: QP floor and start, and the range of the Rice parameter k
  localparam int unsigned LOSSLESS_QP = 4;
  localparam int unsigned RICE_W = 4;
  localparam int unsigned RICE_MIN = 1;
  localparam int unsigned RICE_MAX = 8;

  typedef enum logic [1:0] {
    CHROMA_400 = 2'd0,
    CHROMA_420 = 2'd1,
    CHROMA_422 = 2'd2,
    CHROMA_444 = 2'd3
  } chroma_e;

  typedef enum logic [1:0] {
    QUANT_UNIFORM = 2'd0,
    QUANT_SDH     = 2'd1,
    QUANT_TCQ     = 2'd2,
    QUANT_LOSSLESS = 2'd3
  } quant_e;

  typedef enum logic [1:0] {
    COMP_Y  = 2'd0,
    COMP_CB = 2'd1,
    COMP_CR = 2'd2,
    COMP_XX = 2'd3
  } comp_e;

  typedef enum logic {
    DIR_ENCODE = 1'b0,
    DIR_DECODE = 1'b1
  } dir_e;

  // Tile status bits (index entry, record, tile report)
  localparam int unsigned TS_READ_ERR = 0;
  localparam int unsigned TS_BAD_HEADER = 1;
  localparam int unsigned TS_DIR_ERR = 2;
  localparam int unsigned TS_DECODE_ERR = 3;
  localparam int unsigned TS_CAP_OVERFLOW = 4;
  localparam int unsigned TS_ESCAPED = 5;
  localparam int unsigned TS_WRITE_ERR = 6;
  localparam int unsigned TS_LOSSY = 7;
  typedef logic [7:0] tile_status_t;

  // Frame status bits (low byte); the high byte is the OR of tile status
  localparam int unsigned FS_DESC_ERR = 0;
  localparam int unsigned FS_BUDGET_ERR = 1;
  localparam int unsigned FS_SETUP_READ_ERR = 2;
  localparam int unsigned FS_SETUP_CHECK_ERR = 3;
  localparam int unsigned FS_WRITE_ERR = 4;
  localparam int unsigned FS_TILE_ERR = 5;
  typedef logic [15:0] frame_status_t;

  // Interrupt status bits
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_FRAME_ERR = 1;
  localparam int unsigned IRQ_DESC_ERR = 2;
  localparam int unsigned IRQ_WIDTH = 3;

  // Decode setup check codes, reported in STATUS.check_code
  typedef enum logic [3:0] {
    CHK_NONE        = 4'd0,
    CHK_MAGIC       = 4'd1,
    CHK_FIELD_RANGE = 4'd2,
    CHK_TABLE_ID    = 4'd3,
    CHK_SLOT_RANGE  = 4'd4,
    CHK_COEF_SIZE   = 4'd5,
    CHK_WEIGHT      = 4'd6,
    CHK_BUDGET      = 4'd8
  } check_e;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [QP_W-1:0] qp_t;
  typedef logic [TILE_IDX_W-1:0] tile_idx_t;

  // Descriptor word 0
  typedef struct packed {
    logic [3:0]       rsvd31;
    logic [RICE_W-1:0] rice;
    logic [1:0]       rsvd23;
    logic [QP_W-1:0]  init_qp;
    logic [2:0]       rsvd15;
    logic [4:0]       bit_depth;
    logic             ts_en;
    logic             scaling_en;
    quant_e           quant;
    chroma_e          chroma;
    logic             bank;
    dir_e             dir;
  } desc_ctrl_t;

  // Frame parameters latched from the descriptor and, on decode, the frame header
  typedef struct packed {
    dir_e                  dir;
    logic                  bank;
    chroma_e               chroma;
    quant_e                quant;
    logic                  scaling_en;
    logic                  ts_en;
    logic [4:0]            bit_depth;
    logic [QP_W-1:0]       init_qp;
    logic [RICE_W-1:0]     rice;
    addr_t                 cap_table;
    logic [15:0]           width;
    logic [15:0]           height;
    logic [7:0]            tile_cols;
    logic [7:0]            tile_rows;
    logic [TILE_CNT_W-1:0] tile_count;
    logic [31:0]           budget_bits;
    addr_t                 coef_base;
    addr_t                 stream_base;
    addr_t                 scaling_base;
    addr_t                 record_base;
    logic [31:0]           stream_size;
    logic [31:0]           coef_size;
    logic [31:0]           table_id;
    logic [RING_IDX_W-1:0] desc_index;
  } frame_cfg_t;

  // Scaling matrix row broadcast to every lane at setup
  typedef struct packed {
    comp_e                      comp;
    logic [2:0]                 row;
    logic [8*WEIGHT_W-1:0]      weights;
  } scale_wr_t;

  // Tile job from scp_sched to a lane
  typedef struct packed {
    logic [TILE_IDX_W-1:0] tile;
    addr_t                 src_addr;
    logic [31:0]           src_bytes;
    logic [31:0]           block_count;
    logic [31:0]           coef_count;
    addr_t                 dst_addr;
    logic [31:0]           dst_bytes;
    logic [QP_W-1:0]       qp;
  } tile_job_t;

  // Tile report from a lane to scp_sched
  typedef struct packed {
    logic [TILE_IDX_W-1:0] tile;
    tile_status_t          status;
    logic [31:0]           bytes;
    logic [31:0]           blocks;
    logic [31:0]           decoded_bytes;
    logic [31:0]           coef_count;
    logic [31:0]           escaped;
    logic [QP_W-1:0]       first_qp;
    logic [QP_W-1:0]       final_qp;
  } tile_report_t;

  // Block header as stored in the coefficient buffer
  typedef struct packed {
    logic [15:0] rsvd;
    logic [15:0] stored;
    logic [7:0]  flags;
    logic [7:0]  comp;
    logic [7:0]  log2h;
    logic [7:0]  log2w;
  } block_hdr_raw_t;

  // Block header as carried inside a lane
  localparam int unsigned HDR_FLAG_ROW_START = 0;
  localparam int unsigned HDR_FLAG_TS = 1;

  typedef struct packed {
    logic [2:0]  log2w;
    logic [2:0]  log2h;
    comp_e       comp;
    logic        ts;
    logic        row_start;
    logic [10:0] stored;
  } block_hdr_t;

  // DMA read client request
  typedef enum logic [1:0] {
    RD_MODE_RAW   = 2'd0,
    RD_MODE_BLOCK = 2'd1
  } rd_mode_e;

  typedef struct packed {
    addr_t       addr;
    logic [31:0] bytes;
    rd_mode_e    mode;
    logic [31:0] block_count;
  } rd_req_t;

  // DMA read delivery, one 8-byte word per item
  typedef enum logic [2:0] {
    RD_ITEM_DATA   = 3'd0,
    RD_ITEM_HEADER = 3'd1,
    RD_ITEM_END    = 3'd2,
    RD_ITEM_RERR   = 3'd3,
    RD_ITEM_BADHDR = 3'd4,
    RD_ITEM_DIRERR = 3'd5
  } rd_item_e;

  typedef struct packed {
    rd_item_e    kind;
    logic [63:0] data;
  } rd_item_t;

  // DMA write client burst command: beat-aligned, at most 16 beats, never
  // across a 16-beat boundary
  typedef struct packed {
    addr_t      addr;
    logic [3:0] beats_m1;
  } wr_cmd_t;

  // Decoder block writer item
  typedef enum logic [1:0] {
    BW_ITEM_HEADER = 2'd0,
    BW_ITEM_DATA   = 2'd1,
    BW_ITEM_END    = 2'd2
  } bw_item_e;

  typedef struct packed {
    bw_item_e    kind;
    logic [63:0] data;
  } bw_item_t;

  // Substream bytes from an encoder lane to scp_pack
  typedef struct packed {
    logic [31:0] data;
    logic [2:0]  count;
    logic        tile_end;
  } sub_bytes_t;

  // Context entry and table entry
  typedef struct packed {
    logic [SHIFT_W-1:0] shift1;
    logic [SHIFT_W-1:0] shift0;
    logic [PROB_W-1:0]  prob1;
    logic [PROB_W-1:0]  prob0;
  } ctx_entry_t;

  typedef struct packed {
    logic [7:0]         rsvd;
    logic [SHIFT_W-1:0] shift1;
    logic [SHIFT_W-1:0] shift0;
    logic               rsvd15;
    logic [PROB_W-1:0]  prob;
  } table_entry_t;

  // Table copy beat broadcast from scp_regs
  typedef struct packed {
    logic [CTX_BANK_IDX_W-1:0]   row;
    logic [4*32-1:0]             entries;
  } table_beat_t;

  // Coder packet: one optional context bin, then up to four bypass bins,
  // or one terminate bin
  typedef struct packed {
    logic                 ctx_valid;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic                 ctx_bin;
    logic [2:0]           byp_count;
    logic [3:0]           byp_bins;
    logic                 term_valid;
    logic                 term_bin;
    logic                 block_end;
    logic                 flush;
  } bin_pkt_t;

  // Context-coded bin with its probability, scp_ctx to scp_bace
  typedef struct packed {
    logic                 ctx_valid;
    logic [PROB_W-1:0]    prob;
    logic                 ctx_bin;
    logic [2:0]           byp_count;
    logic [3:0]           byp_bins;
    logic                 term_valid;
    logic                 term_bin;
    logic                 block_end;
    logic                 flush;
  } coder_pkt_t;

  // Block metadata handed from the quantizer to scp_bin
  typedef struct packed {
    block_hdr_t              hdr;
    logic [QP_W-1:0]         qp;
    logic                    cbf;
    logic [POS_W-1:0]        last_x;
    logic [POS_W-1:0]        last_y;
    logic [MAX_GROUPS-1:0]   cg_flags;
    logic [WBOUND_W-1:0]     wbound;
    logic [POOL_ADDR_W-1:0]  base;
    logic [GROUP_IDX_W-1:0]  last_group;
    logic [3:0]              last_n;
    logic                    no_block;
    logic                    tile_last;
    tile_status_t            status;
  } block_meta_t;

  // Quantized group from scp_tcq to scp_sdh, in coding order from the group
  // holding the last position down to group 0, then one block-end item
  typedef enum logic {
    TQ_ITEM_GROUP = 1'b0,
    TQ_ITEM_BLOCK = 1'b1
  } tq_item_e;

  typedef struct packed {
    tq_item_e                 kind;
    logic [GROUP_IDX_W-1:0]   group;
    logic [GROUP_WORD_W-1:0]  levels;
    logic [16*10-1:0]         residuals;
    logic [15:0]              coef_neg;
    block_meta_t              meta;
  } tq_item_t;

  // Quantizer issue token, from the issue stage through the scaling lanes to
  // group assembly
  typedef enum logic [1:0] {
    TOKEN_PAIR = 2'd0,
    TOKEN_ZERO = 2'd1,
    TOKEN_SOLO = 2'd2
  } tq_token_kind_e;

  typedef struct packed {
    tq_token_kind_e          kind;
    logic                    group_end;
    logic                    block_end;
    logic                    last_group;
    logic                    walk_flag;
    logic                    final_item;
    logic [GROUP_IDX_W-1:0]  group;
    logic [2:0]              x;
    logic [2:0]              y;
  } tq_mark_t;

  typedef struct packed {
    tq_mark_t     mark;
    logic [2:0]   pair;
    logic [2:0]   log2w;
    logic [2:0]   log2h;
    logic [1:0]   comp;
    logic [14:0]  qs;
    logic [5:0]   shift9;
  } tq_token_t;

  // Block facts that the trellis needs with each step
  typedef struct packed {
    logic [QP_W-1:0]         qp;
    logic [GROUP_IDX_W-1:0]  start_group;
    logic [2:0]              log2w;
    logic [2:0]              log2h;
    logic [1:0]              comp;
    logic [10:0]             stored;
  } tq_blk_info_t;

  typedef struct packed {
    logic        neg;
    logic [3:0]  raster;
    logic [3:0]  scan;
  } tq_lane_tag_t;

  // Two scaled and rounded coefficients with their token
  typedef struct packed {
    tq_mark_t                mark;
    tq_lane_tag_t [1:0]      tag;
    logic [1:0][15:0]        level_abs;
    logic [1:0][9:0]         residual;
  } tq_scaled_t;

  // Level pool write: one group of 16 levels in raster order inside the group
  typedef struct packed {
    logic [POOL_ADDR_W-1:0]  addr;
    logic [GROUP_WORD_W-1:0] levels;
  } pool_wr_t;

  // Decoded level from scp_bacd to scp_deq
  typedef struct packed {
    logic [POS_W-1:0]   x;
    logic [POS_W-1:0]   y;
    logic [LEVEL_W-1:0] level;
    logic [1:0]         state;
  } dec_level_t;

  // Decoded block header from scp_bacd to scp_deq
  typedef struct packed {
    block_hdr_t       hdr;
    logic [QP_W-1:0]  qp;
    logic             zero;
  } dec_block_t;

  // Dequantizer lanes, group slots and block events, carried along its stages
  typedef struct packed {
    logic [2:0]  gx;
    logic [2:0]  gy;
    logic [3:0]  pos;
  } deq_slot_t;

  typedef struct packed {
    logic [1:0]       en;
    deq_slot_t [1:0]  slot;
    logic             commit;
    logic             drop;
    logic             tile_end;
    logic             half;
  } deq_tag_t;

  // Retire event from scp_bace
  typedef struct packed {
    logic [BITPOS_W-1:0] bitpos;
  } retire_t;


  // Frame summary handed to scp_pack when every tile has reported
  typedef struct packed {
    frame_status_t         status;
    logic [31:0]           cap_bytes;
    logic                  setup_failed;
  } pack_finish_t;

  // Helper functions take whole fields and use only some of their bits
  /* verilator lint_off UNUSEDSIGNAL */

  // Context probability of a 1
  function automatic logic [PROB_W-1:0] ctx_prob(input logic [PROB_W-1:0] prob0,
                                                  input logic [PROB_W-1:0] prob1);
    logic [PROB_W:0] sum;
    sum = {1'b0, prob0} + {1'b0, prob1};
    return sum[PROB_W:1];
  endfunction

  // LPS range from the coder range and the context probability
  function automatic logic [7:0] ctx_rlps(input logic [RANGE_W-1:0] range,
                                          input logic [PROB_W-1:0] prob);
    logic [PROB_W-2:0] q;
    logic [8:0] product;
    q = prob[PROB_W-1] ? ~prob[PROB_W-2:0] : prob[PROB_W-2:0];
    product = range[8:5] * q[13:9];
    return 8'(product[8:1]) + 8'd4;
  endfunction

  // Estimate update after a coded bin
  function automatic logic [PROB_W-1:0] prob_step(input logic [PROB_W-1:0] p,
                                                  input logic [SHIFT_W-1:0] s,
                                                  input logic bin);
    logic [PROB_W-1:0] up;
    up = bin ? (15'h7fff >> s) : '0;
    return p - (p >> s) + up;
  endfunction

  function automatic ctx_entry_t ctx_update(input ctx_entry_t entry, input logic bin);
    ctx_entry_t next;
    next = entry;
    next.prob0 = prob_step(entry.prob0, entry.shift0, bin);
    next.prob1 = prob_step(entry.prob1, entry.shift1, bin);
    return next;
  endfunction

  function automatic ctx_entry_t ctx_from_table(input logic [31:0] word);
    table_entry_t t;
    ctx_entry_t e;
    t = table_entry_t'(word);
    e.prob0 = t.prob;
    e.prob1 = t.prob;
    e.shift0 = t.shift0;
    e.shift1 = t.shift1;
    return e;
  endfunction

  // Shape helpers
  function automatic logic [10:0] stored_count(input logic [2:0] log2w, input logic [2:0] log2h);
    logic [3:0] sw;
    logic [3:0] sh;
    sw = (log2w > 3'd5) ? 4'd5 : {1'b0, log2w};
    sh = (log2h > 3'd5) ? 4'd5 : {1'b0, log2h};
    return 11'(1) << (sw + sh);
  endfunction

  // Transform skip allowed for the shape: both dimensions 4 to 32
  function automatic logic ts_shape_ok(input logic [2:0] log2w, input logic [2:0] log2h);
    return (log2w <= 3'(TS_MAX_LOG2)) && (log2h <= 3'(TS_MAX_LOG2));
  endfunction

  // Rice parameter of transform-skip passes 3 and bypass: 1 in lossy frames, and in a
  // lossless frame max(1, k - (max(qp, 4) - 4) div 6)
  function automatic logic [RICE_W-1:0] ts_rice(input logic lossless,
                                                input logic [RICE_W-1:0] rice,
                                                input logic [QP_W-1:0] qp);
    logic [3:0] steps;
    if (!lossless) begin
      return RICE_W'(1);
    end
    if (qp < QP_W'(LOSSLESS_QP + 6)) steps = 4'd0;
    else if (qp < QP_W'(LOSSLESS_QP + 12)) steps = 4'd1;
    else if (qp < QP_W'(LOSSLESS_QP + 18)) steps = 4'd2;
    else if (qp < QP_W'(LOSSLESS_QP + 24)) steps = 4'd3;
    else if (qp < QP_W'(LOSSLESS_QP + 30)) steps = 4'd4;
    else if (qp < QP_W'(LOSSLESS_QP + 36)) steps = 4'd5;
    else if (qp < QP_W'(LOSSLESS_QP + 42)) steps = 4'd6;
    else if (qp < QP_W'(LOSSLESS_QP + 48)) steps = 4'd7;
    else if (qp < QP_W'(LOSSLESS_QP + 54)) steps = 4'd8;
    else steps = 4'd9;
    return (rice > RICE_W'(steps + 4'd1)) ? RICE_W'(rice - RICE_W'(steps)) : RICE_W'(1);
  endfunction

  function automatic logic comp_legal(input chroma_e chroma, input logic [7:0] comp);
    return (chroma == CHROMA_400) ? (comp == 8'd0) : (comp <= 8'd2);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on UNUSEDPARAM */
