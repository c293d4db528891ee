// Cover points of lossless frames and per-tile caps

module scp_tb_cover_lossless
  import scp_pkg::*;
  import scp_tb_pkg::mem_read8;
  import scp_tb_pkg::mem_read32;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic                         clk_i,
    input logic                         rst_n_i,
    input logic                         frame_start_i,
    input frame_cfg_t                   frame_cfg_i,
    input logic                         frame_done_i,
    input frame_status_t                frame_status_i,
    input check_e                       check_code_i,
    input frame_cfg_t                   lane_cfg_i,
    input logic         [NUM_LANES-1:0] dec_job_valid_i,
    input logic         [NUM_LANES-1:0] dec_job_ready_i,
    input logic         [NUM_LANES-1:0] enc_rpt_valid_i,
    input logic         [NUM_LANES-1:0] enc_rpt_ready_i,
    input tile_report_t [NUM_LANES-1:0] enc_rpt_i,
    input logic         [NUM_LANES-1:0] dec_rpt_valid_i,
    input logic         [NUM_LANES-1:0] dec_rpt_ready_i,
    input tile_report_t [NUM_LANES-1:0] dec_rpt_i
);

  localparam int unsigned DirEntryBytes = 16;
  localparam int unsigned BlockHeaderBytes = 8;
  localparam int unsigned MaxLog2 = 6;

  typedef enum int {
    CapAlign,
    CapSmall,
    CapTileCheck,
    CapSum
  } cap_error_e;

  typedef enum int {
    HeaderUnflagged,
    HeaderDim64,
    HeaderDim64Unflagged,
    HeaderOther
  } header_kind_e;

  typedef enum int {
    LossyRaise,
    LossyEscape
  } lossy_cause_e;

  // Frames as they complete
  dir_e direction;
  int rice;
  quant_e quant;
  cap_error_e cap_error;
  header_kind_e header_kind;
  lossy_cause_e lossy_cause;
  bit all_flagged;

  covergroup ll_frame_cg;
    done: coverpoint direction {bins encoded = {DIR_ENCODE}; bins decoded = {DIR_DECODE};}
  endgroup

  covergroup ll_rice_cg;
    k: coverpoint rice {
      bins k1 = {1};
      bins k2 = {2};
      bins k3 = {3};
      bins k4 = {4};
      bins k5 = {5};
      bins k6 = {6};
      bins k7 = {7};
      bins k8 = {8};
    }
  endgroup

  // Encode frames that ran with a cap table, by quantizer
  covergroup ll_cap_table_cg;
    quantizer: coverpoint quant {
      bins uniform = {QUANT_UNIFORM};
      bins sign_hiding = {QUANT_SDH};
      bins tcq = {QUANT_TCQ};
      bins lossless = {QUANT_LOSSLESS};
    }
  endgroup

  // Budget errors from the cap table, by the rule the table breaks
  covergroup ll_cap_error_cg;
    kind: coverpoint cap_error {
      bins not_multiple_of_32 = {CapAlign};
      bins below_64 = {CapSmall};
      bins per_tile_check = {CapTileCheck};
      bins sum_past_budget = {CapSum};
    }
  endgroup

  // Encoder tiles of a lossless frame ended by a bad block header, by the first bad header
  covergroup ll_bad_header_cg;
    kind: coverpoint header_kind {
      bins unflagged = {HeaderUnflagged};
      bins dimension_64 = {HeaderDim64};
      bins dimension_64_unflagged = {HeaderDim64Unflagged};
    }
  endgroup

  // Lossy tiles in the reports, by cause, and the decoder's lossy tiles
  covergroup ll_lossy_cg;
    encode_cause: coverpoint lossy_cause iff (direction == DIR_ENCODE) {
      bins qp_raise = {LossyRaise}; bins tail_escape = {LossyEscape};
    }
    decode_cause: coverpoint lossy_cause iff (direction == DIR_DECODE) {
      bins qp_raise = {LossyRaise}; bins tail_escape = {LossyEscape};
    }
  endgroup

  // Decoded lossless frames: header version 3 taken, a decode error, every written header flagged
  covergroup ll_decode_cg;
    version3: coverpoint direction {bins taken = {DIR_DECODE};}
  endgroup

  covergroup ll_decode_error_cg;
    decode_error: coverpoint direction {bins lossless = {DIR_DECODE};}
  endgroup

  covergroup ll_decode_flags_cg;
    every_block_flagged: coverpoint all_flagged {bins flagged = {1};}
  endgroup

  ll_frame_cg ll_frames = new;
  ll_rice_cg ll_rices = new;
  ll_cap_table_cg ll_cap_tables = new;
  ll_cap_error_cg ll_cap_errors = new;
  ll_bad_header_cg ll_bad_headers = new;
  ll_lossy_cg ll_lossies = new;
  ll_decode_cg ll_decodes = new;
  ll_decode_error_cg ll_decode_errors = new;
  ll_decode_flags_cg ll_decode_flags = new;

  // Kind of the first bad block header of an encoder tile, walked in the coefficient buffer
  function automatic header_kind_e first_bad_header(longint unsigned coef, int tile);
    longint unsigned address;
    longint unsigned data_end;
    int unsigned blocks;
    byte unsigned log2w;
    byte unsigned log2h;
    byte unsigned flags;
    bit dim64;
    address = coef + longint'(mem_read32(coef + DirEntryBytes * tile));
    data_end = address + longint'(mem_read32(coef + DirEntryBytes * tile + 4));
    blocks = mem_read32(coef + DirEntryBytes * tile + 8);
    for (int unsigned b = 0; b < blocks && address + BlockHeaderBytes <= data_end; b++) begin
      log2w = mem_read8(address);
      log2h = mem_read8(address + 1);
      flags = mem_read8(address + 3);
      dim64 = (log2w == MaxLog2) || (log2h == MaxLog2);
      if (dim64 && !flags[HDR_FLAG_TS]) return HeaderDim64Unflagged;
      if (dim64) return HeaderDim64;
      if (!flags[HDR_FLAG_TS]) return HeaderUnflagged;
      address += BlockHeaderBytes + 2 * longint'(mem_read32(address + 4) & 32'hFFFF);
    end
    return HeaderOther;
  endfunction

  // Whether every block header the decoder wrote carries flags bit 1, and at least one was written
  function automatic bit decoded_all_flagged(longint unsigned coef, int tiles);
    longint unsigned address;
    longint unsigned data_end;
    int unsigned blocks;
    int unsigned seen;
    byte unsigned flags;
    seen = 0;
    for (int t = 0; t < tiles; t++) begin
      address = coef + longint'(mem_read32(coef + DirEntryBytes * t));
      data_end = address + longint'(mem_read32(coef + DirEntryBytes * t + 4));
      blocks = mem_read32(coef + DirEntryBytes * t + 8);
      for (int unsigned b = 0; b < blocks && address + BlockHeaderBytes <= data_end; b++) begin
        flags = mem_read8(address + 3);
        if (!flags[HDR_FLAG_TS]) return 1'b0;
        seen++;
        address += BlockHeaderBytes + 2 * longint'(mem_read32(address + 4) & 32'hFFFF);
      end
    end
    return seen != 0;
  endfunction

  // Rules of the cap table that the table in memory breaks
  function automatic void sample_cap_errors(frame_cfg_t cfg);
    longint unsigned sum;
    int unsigned cap;
    int unsigned blocks;
    bit broken[4];
    sum = 0;
    broken = '{default: 1'b0};
    for (int t = 0; t < int'(cfg.tile_count); t++) begin
      cap = mem_read32(cfg.cap_table + 4 * t);
      blocks = mem_read32(cfg.coef_base + DirEntryBytes * t + 8);
      sum += longint'(cap);
      if (cap % 32 != 0) broken[CapAlign] = 1'b1;
      if (cap < 64) broken[CapSmall] = 1'b1;
      else if (8 * (longint'(cap) - 4) < 32 + 8 * longint'(blocks)) broken[CapTileCheck] = 1'b1;
    end
    if (longint'(cfg.budget_bits) / 8 < longint'(STREAM_HDR_BYTES) + sum) broken[CapSum] = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (!broken[k]) continue;
      cap_error = cap_error_e'(k);
      ll_cap_errors.sample();
    end
  endfunction

  frame_cfg_t cfg_q;
  logic lossless_q;
  logic decode_first_tile_q;
  logic decode_lossless_q;
  int decode_tiles_q;

  always @(posedge clk_i) begin
    if (rst_n_i) begin
      // Decode settings come from the stream header, so they are taken at the first tile
      if (decode_first_tile_q && |(dec_job_valid_i & dec_job_ready_i)) begin
        decode_first_tile_q <= 1'b0;
        decode_tiles_q <= int'(lane_cfg_i.tile_count);
        if (lane_cfg_i.quant == QUANT_LOSSLESS) begin
          decode_lossless_q <= 1'b1;
          direction = DIR_DECODE;
          ll_decodes.sample();
        end
      end

      // Tile reports
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lossless_q && enc_rpt_valid_i[lane] && enc_rpt_ready_i[lane]) begin
          direction = DIR_ENCODE;
          if (enc_rpt_i[lane].status[TS_LOSSY]) begin
            lossy_cause = enc_rpt_i[lane].status[TS_ESCAPED] ? LossyEscape : LossyRaise;
            ll_lossies.sample();
          end
          if (enc_rpt_i[lane].status[TS_BAD_HEADER]) begin
            header_kind = first_bad_header(cfg_q.coef_base, int'(enc_rpt_i[lane].tile));
            if (header_kind != HeaderOther) ll_bad_headers.sample();
          end
        end
        if (decode_lossless_q && dec_rpt_valid_i[lane] && dec_rpt_ready_i[lane]) begin
          direction = DIR_DECODE;
          if (dec_rpt_i[lane].status[TS_LOSSY]) begin
            lossy_cause = dec_rpt_i[lane].status[TS_ESCAPED] ? LossyEscape : LossyRaise;
            ll_lossies.sample();
          end
          if (dec_rpt_i[lane].status[TS_DECODE_ERR]) ll_decode_errors.sample();
        end
      end

      // Completed frames
      if (frame_done_i) begin
        if (cfg_q.dir == DIR_ENCODE && cfg_q.cap_table != '0) begin
          if (frame_status_i[FS_BUDGET_ERR]) begin
            sample_cap_errors(cfg_q);
          end else if (frame_status_i[3:0] == '0) begin
            quant = cfg_q.quant;
            ll_cap_tables.sample();
          end
        end
        if (lossless_q && frame_status_i[3:0] == '0) begin
          direction = DIR_ENCODE;
          ll_frames.sample();
          rice = int'(cfg_q.rice);
          ll_rices.sample();
        end
        if (decode_lossless_q && check_code_i == CHK_NONE) begin
          direction = DIR_DECODE;
          ll_frames.sample();
          all_flagged = decoded_all_flagged(cfg_q.coef_base, decode_tiles_q);
          if (all_flagged) ll_decode_flags.sample();
        end
        lossless_q <= 1'b0;
        decode_lossless_q <= 1'b0;
      end

      // Frames as they start, after a completion in the same cycle
      if (frame_start_i) begin
        cfg_q <= frame_cfg_i;
        lossless_q <= (frame_cfg_i.dir == DIR_ENCODE) && (frame_cfg_i.quant == QUANT_LOSSLESS);
        decode_first_tile_q <= (frame_cfg_i.dir == DIR_DECODE);
        decode_lossless_q <= 1'b0;
      end
    end else begin
      lossless_q <= 1'b0;
      decode_first_tile_q <= 1'b0;
      decode_lossless_q <= 1'b0;
    end
  end

endmodule
