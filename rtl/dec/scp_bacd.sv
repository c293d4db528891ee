// Arithmetic decoder and residual parser

module scp_bacd
  import scp_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  frame_cfg_t                                  cfg_i,
    input  logic                                        job_valid_i,
    output logic                                        job_ready_o,
    input  tile_job_t                                   job_i,
    output logic                                        rpt_valid_o,
    input  logic                                        rpt_ready_i,
    output tile_report_t                                rpt_o,
    output logic                                        rd_req_valid_o,
    input  logic                                        rd_req_ready_i,
    output rd_req_t                                     rd_req_o,
    input  logic                                        rd_item_valid_i,
    output logic                                        rd_item_ready_o,
    input  rd_item_t                                    rd_item_i,
    output logic                                        rd_abort_o,
    output logic                                        init_start_o,
    input  logic                                        init_done_i,
    output logic         [          1:0]                ctx_rd_en_o,
    output logic         [          1:0][CTX_IDX_W-1:0] ctx_rd_idx_o,
    input  ctx_entry_t   [          1:0]                ctx_rd_entry_i,
    output logic                                        ctx_wr_en_o,
    output logic         [CTX_IDX_W-1:0]                ctx_wr_idx_o,
    output ctx_entry_t                                  ctx_wr_entry_o,
    output logic                                        deq_tile_valid_o,
    output addr_t                                       deq_tile_addr_o,
    output logic                                        deq_valid_o,
    input  logic                                        deq_ready_i,
    output logic                                        deq_hdr_en_o,
    output dec_block_t                                  deq_hdr_o,
    output logic         [          1:0]                deq_lvl_en_o,
    output dec_level_t   [          1:0]                deq_lvl_o,
    output logic                                        deq_commit_o,
    output logic                                        deq_drop_o,
    output logic                                        deq_tile_end_o,
    input  logic                                        deq_tile_done_i,
    input  logic                                        bw_idle_i,
    input  logic                                        bw_err_i,
    output logic         [          2:0]                perf_bins_o,
    output logic                                        perf_eligible_o
);

  `include "scp_assert.svh"

  localparam int unsigned GroupPos = 16;
  localparam int unsigned FieldW = 20;
  localparam int unsigned AbsSat = 127;
  localparam logic [RANGE_W-1:0] RangeInit = 9'd510;
  localparam logic [16:0] LevelMax = 17'd32768;

  typedef logic [CTX_IDX_W-1:0] ctx_idx_t;

  typedef enum logic [5:0] {
    StIdle,
    StStart,
    StInit,
    StTail,
    StRow,
    StShapeHigh,
    StShapeLow,
    StQpFlag,
    StQpSign,
    StQpValue,
    StCbf,
    StLastX,
    StLastY,
    StLastXSuffix,
    StLastYSuffix,
    StGroupFlag,
    StSig,
    StGt1,
    StPar,
    StGt3,
    StPass,
    StRemainder,
    StAbs,
    StSign,
    StHidden,
    StCommit,
    StEnd,
    StAlign,
    StRaw,
    StDrop,
    StFinish,
    StWait,
    StReport
  } state_e;

  typedef enum logic [1:0] {
    FieldPrefix,
    FieldSuffix,
    FieldEscape
  } field_phase_e;

  typedef enum logic [1:0] {
    FieldFixed,
    FieldExpGolomb,
    FieldRice
  } field_kind_e;

  typedef struct packed {
    field_phase_e      phase;
    logic [4:0]        ones;
    logic [4:0]        bits;
    logic [FieldW-1:0] value;
    logic [FieldW-1:0] base;
  } field_t;

  localparam int unsigned FieldStepW = $bits(field_t) + 2;

  // Position n of a group as {y, x}
  function automatic logic [3:0] scan_pos(input logic [3:0] n);
    logic [3:0] xy;
    case (n)
      4'd0: xy = {2'd0, 2'd0};
      4'd1: xy = {2'd1, 2'd0};
      4'd2: xy = {2'd0, 2'd1};
      4'd3: xy = {2'd2, 2'd0};
      4'd4: xy = {2'd1, 2'd1};
      4'd5: xy = {2'd0, 2'd2};
      4'd6: xy = {2'd3, 2'd0};
      4'd7: xy = {2'd2, 2'd1};
      4'd8: xy = {2'd1, 2'd2};
      4'd9: xy = {2'd0, 2'd3};
      4'd10: xy = {2'd3, 2'd1};
      4'd11: xy = {2'd2, 2'd2};
      4'd12: xy = {2'd1, 2'd3};
      4'd13: xy = {2'd3, 2'd2};
      4'd14: xy = {2'd2, 2'd3};
      default: xy = {2'd3, 2'd3};
    endcase
    return xy;
  endfunction

  function automatic logic [3:0] scan_index(input logic [1:0] x, input logic [1:0] y);
    logic [3:0] n;
    n = '0;
    for (int k = 0; k < GroupPos; k++) begin
      if (scan_pos(4'(k)) == {y, x}) begin
        n = 4'(k);
      end
    end
    return n;
  endfunction

  // Predecessor of a group in the diagonal scan, as {gy, gx}
  function automatic logic [5:0] group_prev(input logic [2:0] gx, input logic [2:0] gy,
                                            input logic [2:0] wg_last, input logic [2:0] hg_last);
    logic [3:0] diag;
    logic [2:0] x;
    if (gx != '0 && gy != hg_last) begin
      return {gy + 3'd1, gx - 3'd1};
    end
    diag = 4'(gx) + 4'(gy) - 4'd1;
    x = (diag > 4'(wg_last)) ? wg_last : diag[2:0];
    return {3'(diag - 4'(x)), x};
  endfunction

  function automatic logic [1:0] tcq_next(input logic [1:0] s, input logic parity);
    logic [1:0] next;
    case (s)
      2'd0: next = parity ? 2'd2 : 2'd0;
      2'd1: next = parity ? 2'd0 : 2'd2;
      2'd2: next = parity ? 2'd3 : 2'd1;
      default: next = parity ? 2'd1 : 2'd3;
    endcase
    return next;
  endfunction

  // Context indexes
  function automatic ctx_idx_t sig_index(input logic chroma, input logic [1:0] s,
                                         input logic [5:0] psum, input logic [5:0] diag);
    logic [5:0] fs;
    logic [5:0] t;
    fs = (psum + 6'd1) >> 1;
    fs = (fs > 6'd3) ? 6'd3 : fs;
    t  = (s == 2'd0) ? 6'd0 : 6'(s - 2'd1);
    if (!chroma) begin
      return ctx_idx_t'(CTX_SIG_LUMA) + ctx_idx_t'(12 * t) + ctx_idx_t'(fs) +
          ((diag < 6'd2) ? ctx_idx_t'(8) : (diag < 6'd5) ? ctx_idx_t'(4) : ctx_idx_t'(0));
    end
    return ctx_idx_t'(CTX_SIG_CHROMA) + ctx_idx_t'(8 * t) + ctx_idx_t'(fs) +
        ((diag < 6'd2) ? ctx_idx_t'(4) : ctx_idx_t'(0));
  endfunction

  function automatic ctx_idx_t gt_index(input ctx_idx_t base, input logic chroma, input logic last,
                                        input logic [5:0] excess, input logic [5:0] diag);
    logic [5:0] fg;
    logic [5:0] offset;
    fg = (excess > 6'd4) ? 6'd4 : excess;
    if (last) begin
      offset = '0;
    end else if (!chroma) begin
      offset = fg + ((diag == 6'd0) ? 6'd16 : (diag < 6'd3) ? 6'd11 : (diag < 6'd10) ? 6'd6 : 6'd1);
    end else begin
      offset = fg + ((diag == 6'd0) ? 6'd6 : 6'd1);
    end
    return base + (chroma ? ctx_idx_t'(CTX_GTX_CHROMA) : ctx_idx_t'(0)) + ctx_idx_t'(offset);
  endfunction

  function automatic ctx_idx_t last_index(input ctx_idx_t base, input logic chroma,
                                          input logic [2:0] dim_log, input logic [3:0] bin);
    logic [4:0] offset;
    logic [1:0] shift;
    if (chroma) begin
      offset = 5'(CTX_LAST_CHROMA);
      shift  = (dim_log > 3'd4) ? 2'd2 : 2'(dim_log - 3'd2);
    end else begin
      case (dim_log)
        3'd2: offset = 5'd0;
        3'd3: offset = 5'd3;
        3'd4: offset = 5'd6;
        3'd5: offset = 5'd10;
        default: offset = 5'd15;
      endcase
      shift = (dim_log == 3'd2) ? 2'd0 : 2'd1;
    end
    return base + ctx_idx_t'(offset) + (ctx_idx_t'(bin) >> shift);
  endfunction

  // Smallest coordinate of a last-position prefix above 3
  function automatic logic [POS_W-1:0] group_min(input logic [3:0] prefix);
    return POS_W'({1'b1, prefix[0]}) << (prefix[3:1] - 3'd1);
  endfunction

  function automatic logic [1:0] rice_param(input logic [9:0] sum);
    return (sum < 10'd7) ? 2'd0 : (sum < 10'd14) ? 2'd1 : (sum < 10'd28) ? 2'd2 : 2'd3;
  endfunction

  // One bypass bin of a field; returns the new state, done and error in the top bits
  function automatic logic [FieldStepW-1:0] field_step(input field_t f, input field_kind_e kind,
                                                       input logic [1:0] param, input logic bin);
    field_t next;
    logic   done;
    logic   error;
    next  = f;
    done  = 1'b0;
    error = 1'b0;
    case (f.phase)
      FieldPrefix: begin
        if (kind == FieldRice) begin
          if (bin) begin
            next.ones = f.ones + 5'd1;
            if (next.ones == 5'd6) begin
              next.phase = FieldEscape;
              next.ones  = '0;
              next.base  = FieldW'(6) << param;
            end
          end else begin
            next.base = FieldW'(f.ones) << param;
            next.bits = 5'(param);
            next.phase = FieldSuffix;
            done = (param == '0);
          end
        end else begin
          if (bin) begin
            next.base = f.base + (FieldW'(1) << f.ones);
            next.ones = f.ones + 5'd1;
            error = (next.ones == 5'd6);
          end else begin
            next.bits = f.ones;
            next.phase = FieldSuffix;
            done = (f.ones == '0);
          end
        end
      end
      FieldEscape: begin
        if (bin) begin
          next.base = f.base + (FieldW'(1) << (5'(param) + 5'd1 + f.ones));
          next.ones = f.ones + 5'd1;
          error = (next.ones == 5'd15);
        end else begin
          next.bits  = 5'(param) + 5'd1 + f.ones;
          next.phase = FieldSuffix;
        end
      end
      default: begin
        next.value = {f.value[FieldW-2:0], bin};
        next.bits = f.bits - 5'd1;
        done = (f.bits == 5'd1);
      end
    endcase
    return {error, done, next};
  endfunction

  function automatic field_t field_start(input field_phase_e phase, input logic [4:0] bits);
    field_t f;
    f = '0;
    f.phase = phase;
    f.bits = bits;
    return f;
  endfunction

  // Stored levels of a shape, computed here because the shift amount must not wrap
  function automatic logic [10:0] stored_levels(input logic [2:0] log2w, input logic [2:0] log2h);
    logic [3:0] width_log;
    logic [3:0] height_log;
    width_log  = (log2w > 3'd5) ? 4'd5 : 4'(log2w);
    height_log = (log2h > 3'd5) ? 4'd5 : 4'(log2h);
    return 11'(1) << (width_log + height_log);
  endfunction

  // Shape of a raw header byte, as {lw - 2, lh - 2}
  function automatic logic [5:0] raw_shape(input logic [4:0] code);
    logic [2:0] w;
    logic [2:0] rest;
    w = '0;
    for (int k = 1; k <= 4; k++) begin
      if (code >= 5'(5 * k)) begin
        w = 3'(k);
      end
    end
    rest = 3'(code - 5'(5 * w));
    return {w, rest};
  endfunction

  // State
  state_e state_q, state_d;
  tile_job_t job_q, job_d;
  logic [RANGE_W-1:0] range_q, range_d;
  logic [RANGE_W-1:0] offset_q, offset_d;
  logic [2:0] bitpos_q, bitpos_d;
  logic [31:0] block_q, block_d;
  logic [31:0] blocks_written_q, blocks_written_d;
  logic [31:0] bytes_written_q, bytes_written_d;
  logic [31:0] coefs_written_q, coefs_written_d;
  logic [31:0] escaped_q, escaped_d;
  tile_status_t status_q, status_d;
  logic [QP_W-1:0] qp_q, qp_d;
  logic [QP_W-1:0] final_qp_q, final_qp_d;
  logic hdr_sent_q, hdr_sent_d;
  logic deq_done_q, deq_done_d;

  // Block header
  logic [2:0] lw_q, lw_d;
  logic [2:0] lh_q, lh_d;
  comp_e comp_q, comp_d;
  logic row_q, row_d;
  logic [3:0] shape_q, shape_d;
  logic qp_neg_q, qp_neg_d;

  // Last position
  logic [3:0] prefix_q, prefix_d;
  logic [3:0] prefix_x_q, prefix_x_d;
  logic [POS_W-1:0] last_x_q, last_x_d;
  logic [POS_W-1:0] last_y_q, last_y_d;

  // Residual walk
  logic [2:0] gx_q, gx_d;
  logic [2:0] gy_q, gy_d;
  logic [3:0] n_q, n_d;
  logic first_group_q, first_group_d;
  logic is_last_q, is_last_d;
  logic [MAX_GROUPS-1:0] cg_q, cg_d;
  logic [10:0] budget_q, budget_d;
  logic pass1_done_q, pass1_done_d;
  logic [1:0] tcq_q, tcq_d;
  logic [2:0] partial_q, partial_d;
  logic sig_seen_q, sig_seen_d;
  logic [GroupPos-1:0][15:0] grp_abs_q, grp_abs_d;
  logic [GroupPos-1:0][1:0] grp_state_q, grp_state_d;
  logic [GroupPos-1:0] gt3_mask_q, gt3_mask_d;
  logic [GroupPos-1:0] nz_mask_q, nz_mask_d;
  logic [GroupPos-1:0] sign_mask_q, sign_mask_d;
  logic pass3_q, pass3_d;
  logic [3:0] pass3_start_q, pass3_start_d;
  logic hidden_q, hidden_d;
  logic [3:0] hidden_n_q, hidden_n_d;
  field_t field_q, field_d;

  // Context reads planned for the next bin, per hypothesis of this bin
  logic [1:0] plan_en_q, plan_en_d;
  ctx_idx_t [1:0] plan_idx_q, plan_idx_d;
  logic [1:0] plan_port_q, plan_port_d;
  logic bin_q, bin_d;
  logic upd_valid_q, upd_valid_d;
  ctx_idx_t upd_idx_q, upd_idx_d;
  ctx_entry_t upd_entry_q, upd_entry_d;

  // Output beat
  logic out_valid_q;
  logic out_hdr_en_q;
  dec_block_t out_hdr_q;
  logic [1:0] out_lvl_en_q;
  dec_level_t [1:0] out_lvl_q;
  logic out_commit_q;
  logic out_drop_q;
  logic out_tile_end_q;

  logic beat;
  logic beat_hdr_en;
  dec_block_t beat_hdr;
  logic [1:0] beat_lvl_en;
  dec_level_t [1:0] beat_lvl;
  logic beat_commit;
  logic beat_drop;
  logic beat_tile_end;
  logic out_free;

  // Bit window and engine
  logic bits_start;
  logic bits_stop;
  logic [3:0] consume;
  logic [15:0] peek;
  logic [7:0] bit_count;
  logic bits_done;
  logic bits_open;
  logic req_done;
  logic read_err;

  scp_bacd_bits u_bits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (bits_start),
      .addr_i         (job_q.src_addr),
      .bytes_i        (job_q.src_bytes),
      .stop_i         (bits_stop),
      .consume_i      (consume),
      .peek_o         (peek),
      .count_o        (bit_count),
      .done_o         (bits_done),
      .open_o         (bits_open),
      .req_done_o     (req_done),
      .rerr_o         (read_err),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_item_valid_i(rd_item_valid_i),
      .rd_item_ready_o(rd_item_ready_o),
      .rd_item_i      (rd_item_i),
      .rd_abort_o     (rd_abort_o)
  );

  ctx_entry_t entry;
  logic ctx_bin;
  logic [RANGE_W-1:0] ctx_range;
  logic [RANGE_W-1:0] ctx_offset;
  logic [3:0] ctx_bits;
  logic [BYPASS_MAX-1:0] byp_bins;
  logic [BYPASS_MAX-1:0][RANGE_W-1:0] byp_offset;
  logic term_bin;
  logic [RANGE_W-1:0] term_range;
  logic [RANGE_W-1:0] term_offset;
  logic [3:0] term_bits;

  scp_bacd_engine u_engine (
      .range_i      (range_q),
      .offset_i     (offset_q),
      .peek_i       (peek),
      .entry_i      (entry),
      .ctx_bin_o    (ctx_bin),
      .ctx_range_o  (ctx_range),
      .ctx_offset_o (ctx_offset),
      .ctx_bits_o   (ctx_bits),
      .byp_bins_o   (byp_bins),
      .byp_offset_o (byp_offset),
      .term_bin_o   (term_bin),
      .term_range_o (term_range),
      .term_offset_o(term_offset),
      .term_bits_o  (term_bits)
  );

  // Block geometry and positions
  logic chroma;
  logic tcq_on;
  logic sdh_on;
  logic [2:0] width_log;
  logic [2:0] height_log;
  logic [2:0] wg_last;
  logic [2:0] hg_last;
  logic [10:0] stored;
  logic [3:0] cur_yx;
  logic [3:0] next_n;
  logic [3:0] next_yx;
  logic [POS_W-1:0] cur_x, cur_y, next_x, next_y;
  logic [5:0] cur_diag, next_diag;
  logic group_origin;

  assign chroma = (comp_q != COMP_Y);
  assign tcq_on = (cfg_i.quant == QUANT_TCQ);
  assign sdh_on = (cfg_i.quant == QUANT_SDH);
  assign width_log = (lw_q > 3'd5) ? 3'd5 : lw_q;
  assign height_log = (lh_q > 3'd5) ? 3'd5 : lh_q;
  assign wg_last = 3'((4'd1 << (width_log - 3'd2)) - 4'd1);
  assign hg_last = 3'((4'd1 << (height_log - 3'd2)) - 4'd1);
  assign stored = stored_levels(lw_q, lh_q);
  assign cur_yx = scan_pos(n_q);
  assign next_n = (state_q == StGroupFlag) ? 4'd15 : n_q - 4'd1;
  assign next_yx = scan_pos(next_n);
  assign cur_x = {gx_q, cur_yx[1:0]};
  assign cur_y = {gy_q, cur_yx[3:2]};
  assign next_x = {gx_q, next_yx[1:0]};
  assign next_y = {gy_q, next_yx[3:2]};
  assign cur_diag = 6'(cur_x) + 6'(cur_y);
  assign next_diag = 6'(next_x) + 6'(next_y);
  assign group_origin = (gx_q == '0) && (gy_q == '0);

  // Template sums
  logic tmpl_clear;
  logic tmpl_enter;
  logic [2:0] enter_gx, enter_gy;
  logic tmpl_wr;
  logic [POS_W-1:0] tmpl_wr_x, tmpl_wr_y;
  logic [2:0] tmpl_wr_partial;
  logic [6:0] tmpl_wr_abs;
  logic [4:0] cur_psum, cur_excess, next_psum, next_excess;
  logic [9:0] cur_abs_sum;

  scp_bacd_tmpl u_tmpl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (tmpl_clear),
      .width_log_i       (width_log),
      .height_log_i      (height_log),
      .enter_i           (tmpl_enter),
      .enter_gx_i        (enter_gx),
      .enter_gy_i        (enter_gy),
      .wr_i              (tmpl_wr),
      .wr_x_i            (tmpl_wr_x),
      .wr_y_i            (tmpl_wr_y),
      .wr_partial_i      (tmpl_wr_partial),
      .wr_abs_i          (tmpl_wr_abs),
      .cur_x_i           (cur_x),
      .cur_y_i           (cur_y),
      .cur_partial_sum_o (cur_psum),
      .cur_excess_sum_o  (cur_excess),
      .cur_abs_sum_o     (cur_abs_sum),
      .next_x_i          (next_x),
      .next_y_i          (next_y),
      .next_partial_sum_o(next_psum),
      .next_excess_sum_o (next_excess)
  );

  // Neighbour group flags
  logic cg_right;
  logic cg_below;

  always_comb begin
    cg_right = (gx_q != wg_last) && cg_q[{gy_q, gx_q+3'd1}];
    cg_below = (gy_q != hg_last) && cg_q[{gy_q+3'd1, gx_q}];
  end

  // Context of this bin and candidates for the next
  ctx_idx_t cur_idx;
  logic cur_is_ctx;
  ctx_idx_t gt1_last_idx;
  logic [3:0] cmax_x, cmax_y;

  assign gt1_last_idx = gt_index(ctx_idx_t'(CTX_GT1), chroma, 1'b1, '0, '0);
  assign cmax_x = 4'({width_log, 1'b0} - 4'd1);
  assign cmax_y = 4'({height_log, 1'b0} - 4'd1);

  always_comb begin
    cur_is_ctx = 1'b1;
    case (state_q)
      StRow: cur_idx = ctx_idx_t'(CTX_ROW_START);
      StQpFlag: cur_idx = ctx_idx_t'(CTX_QP_DELTA);
      StCbf: cur_idx = ctx_idx_t'(CTX_CBF) + ctx_idx_t'(chroma);
      StLastX: cur_idx = last_index(ctx_idx_t'(CTX_LAST_X), chroma, lw_q, prefix_q);
      StLastY: cur_idx = last_index(ctx_idx_t'(CTX_LAST_Y), chroma, lh_q, prefix_q);
      StGroupFlag:
      cur_idx = ctx_idx_t'(CTX_CGF) + ctx_idx_t'({chroma, 1'b0}) + ctx_idx_t'({cg_right | cg_below});
      StSig: cur_idx = sig_index(chroma, tcq_q, 6'(cur_psum), cur_diag);
      StGt1: cur_idx = gt_index(ctx_idx_t'(CTX_GT1), chroma, is_last_q, 6'(cur_excess), cur_diag);
      StPar: cur_idx = gt_index(ctx_idx_t'(CTX_PAR), chroma, is_last_q, 6'(cur_excess), cur_diag);
      StGt3: cur_idx = gt_index(ctx_idx_t'(CTX_GT3), chroma, is_last_q, 6'(cur_excess), cur_diag);
      default: begin
        cur_idx = '0;
        cur_is_ctx = 1'b0;
      end
    endcase
  end

  // Context of the next pass-1 position, given the final partial level here
  function automatic logic [CTX_IDX_W:0] next_position(
      input logic [2:0] partial, input logic [3:0] n, input logic [10:0] budget,
      input logic first_group, input logic origin, input logic sig_seen, input logic tcq,
      input logic [1:0] s, input logic chroma_c, input logic [4:0] psum, input logic [4:0] excess,
      input logic [5:0] diag);
    logic [5:0] p;
    logic [5:0] e;
    logic [1:0] s_next;
    if (n == '0 || budget < 11'd5) begin
      return '0;
    end
    p = 6'(psum);
    e = 6'(excess);
    if (n == 4'd1) begin
      p = p + 6'(partial);
      e = e + ((partial > 3'd1) ? 6'(partial - 3'd1) : 6'd0);
    end
    s_next = tcq ? tcq_next(s, partial[0]) : 2'd0;
    if (n == 4'd1 && !first_group && !origin && !sig_seen && partial == '0) begin
      return {1'b1, gt_index(ctx_idx_t'(CTX_GT1), chroma_c, 1'b0, e, diag)};
    end
    return {1'b1, sig_index(chroma_c, s_next, p, diag)};
  endfunction

  logic [1:0] cand_en;
  ctx_idx_t [1:0] cand_idx;
  logic guess_en;
  ctx_idx_t guess_idx;

  always_comb begin
    logic [CTX_IDX_W:0] np0;
    logic [CTX_IDX_W:0] np1;
    logic [2:0] p0;
    logic [2:0] p1;
    cand_en = '0;
    cand_idx = '0;
    guess_en = 1'b0;
    guess_idx = '0;
    p0 = '0;
    p1 = '0;
    case (state_q)
      StSig: begin
        p0 = 3'd0;
      end
      StGt1: begin
        p0 = 3'd1;
      end
      default: begin
        p0 = partial_q;
        p1 = partial_q + 3'd2;
      end
    endcase
    np0 = next_position(
      p0,
      n_q,
      budget_q,
      first_group_q,
      group_origin,
      sig_seen_q,
      tcq_on,
      tcq_q,
      chroma,
      next_psum,
      next_excess,
      next_diag
    );
    np1 = next_position(
      p1,
      n_q,
      budget_q,
      first_group_q,
      group_origin,
      sig_seen_q,
      tcq_on,
      tcq_q,
      chroma,
      next_psum,
      next_excess,
      next_diag
    );
    case (state_q)
      StSig: begin
        {cand_en[0], cand_idx[0]} = np0;
        cand_en[1] = 1'b1;
        cand_idx[1] = gt_index(ctx_idx_t'(CTX_GT1), chroma, 1'b0, 6'(cur_excess), cur_diag);
      end
      StGt1: begin
        {cand_en[0], cand_idx[0]} = np0;
        cand_en[1] = 1'b1;
        cand_idx[1] = gt_index(ctx_idx_t'(CTX_PAR), chroma, is_last_q, 6'(cur_excess), cur_diag);
      end
      StPar: begin
        cand_en = 2'b11;
        cand_idx[0] = gt_index(ctx_idx_t'(CTX_GT3), chroma, is_last_q, 6'(cur_excess), cur_diag);
        cand_idx[1] = cand_idx[0];
      end
      StGt3: begin
        {cand_en[0], cand_idx[0]} = np0;
        {cand_en[1], cand_idx[1]} = np1;
      end
      StGroupFlag: begin
        cand_en[1]  = !pass1_done_q;
        cand_idx[1] = sig_index(chroma, tcq_q, 6'(next_psum), next_diag);
      end
      StCbf: begin
        cand_en[1]  = 1'b1;
        cand_idx[1] = last_index(ctx_idx_t'(CTX_LAST_X), chroma, lw_q, '0);
      end
      StQpFlag: begin
        cand_en[0]  = 1'b1;
        cand_idx[0] = ctx_idx_t'(CTX_CBF) + ctx_idx_t'(chroma);
      end
      StLastX: begin
        cand_en = 2'b11;
        cand_idx[0] = last_index(ctx_idx_t'(CTX_LAST_Y), chroma, lh_q, '0);
        cand_idx[1] = (prefix_q + 4'd1 < cmax_x) ?
            last_index(ctx_idx_t'(CTX_LAST_X), chroma, lw_q, prefix_q + 4'd1) : cand_idx[0];
      end
      StLastY: begin
        cand_en[0]  = (prefix_x_q <= 4'd3) && (prefix_q <= 4'd3);
        cand_idx[0] = gt1_last_idx;
        if (prefix_q + 4'd1 < cmax_y) begin
          cand_en[1]  = 1'b1;
          cand_idx[1] = last_index(ctx_idx_t'(CTX_LAST_Y), chroma, lh_q, prefix_q + 4'd1);
        end else begin
          cand_en[1]  = (prefix_x_q <= 4'd3) && (cmax_y <= 4'd3);
          cand_idx[1] = gt1_last_idx;
        end
      end
      StTail: begin
        guess_en  = 1'b1;
        guess_idx = ctx_idx_t'(CTX_ROW_START);
      end
      StShapeLow: begin
        guess_en  = 1'b1;
        guess_idx = ctx_idx_t'(CTX_QP_DELTA);
      end
      StQpValue: begin
        guess_en  = 1'b1;
        guess_idx = ctx_idx_t'(CTX_CBF) + ctx_idx_t'(chroma);
      end
      StLastXSuffix, StLastYSuffix: begin
        guess_en  = 1'b1;
        guess_idx = gt1_last_idx;
      end
      default: ;
    endcase
  end

  // Select the entry planned for the decoded hypothesis. The previous bin's update is written
  // one cycle late, so a read of that same context takes the update register instead.
  logic entry_ok;
  logic plan_hit;

  always_comb begin
    plan_hit = plan_en_q[bin_q] && (plan_idx_q[bin_q] == cur_idx);
    entry_ok = cur_is_ctx && plan_hit;
    if (upd_valid_q && (upd_idx_q == plan_idx_q[bin_q])) begin
      entry = upd_entry_q;
    end else begin
      entry = ctx_rd_entry_i[plan_port_q[bin_q]];
    end
  end

  // Parser
  logic bits_ok;
  logic fire;
  logic error;
  logic [2:0] bin_count;
  logic group_end;
  logic group_begin;
  logic end_mismatch;

  // Field decode over the bypass bins of this cycle
  field_kind_e field_kind;
  logic [1:0] field_param;
  field_t field_next;
  logic field_done;
  logic field_error;
  logic [2:0] field_bins;
  logic [FieldW-1:0] field_result;

  always_comb begin
    case (state_q)
      StQpValue: field_kind = FieldExpGolomb;
      StRemainder, StAbs: field_kind = FieldRice;
      default: field_kind = FieldFixed;
    endcase
    field_param = '0;
    if (state_q == StRemainder) begin
      field_param = (cur_abs_sum < 10'd20) ? 2'd0 : rice_param(cur_abs_sum - 10'd20);
    end else if (state_q == StAbs) begin
      field_param = rice_param(cur_abs_sum);
    end
  end

  always_comb begin
    logic [FieldStepW-1:0] step;
    field_t f;
    logic stop;
    f = field_q;
    stop = 1'b0;
    field_done = 1'b0;
    field_error = 1'b0;
    field_bins = '0;
    for (int k = 0; k < BYPASS_MAX; k++) begin
      if (!stop) begin
        step = field_step(f, field_kind, field_param, byp_bins[k]);
        f = step[$bits(field_t)-1:0];
        field_bins = 3'(k + 1);
        if (step[$bits(field_t)+1] || step[$bits(field_t)]) begin
          stop = 1'b1;
          field_error = step[$bits(field_t)+1];
          field_done = step[$bits(field_t)];
        end
      end
    end
    field_next   = f;
    field_result = f.base + f.value;
  end

  // Find the next levels and signs
  logic [FieldW:0] rem_level;
  logic [FieldW-1:0] pos0;
  logic [FieldW-1:0] abs_level;
  logic [3:0] sign_first;
  logic sign_two;
  logic group_parity;
  logic [3:0] nz_low, nz_high;
  logic [3:0] gt3_high;
  logic [GroupPos-1:0] gt3_rest;

  always_comb begin
    rem_level = FieldW'(grp_abs_q[n_q]) + {field_result, 1'b0};
    pos0 = ((tcq_q < 2'd2) ? FieldW'(1) : FieldW'(2)) << field_param;
    if (field_result == pos0) begin
      abs_level = '0;
    end else if (field_result < pos0) begin
      abs_level = field_result + FieldW'(1);
    end else begin
      abs_level = field_result;
    end

    sign_first = '0;
    sign_two   = 1'b0;
    for (int k = 0; k < GroupPos; k++) begin
      if (sign_mask_q[k]) begin
        sign_two   = (sign_mask_q & ((GroupPos'(1) << k) - GroupPos'(1))) != '0;
        sign_first = 4'(k);
      end
    end

    group_parity = 1'b0;
    nz_low = '0;
    nz_high = '0;
    for (int k = GroupPos - 1; k >= 0; k--) begin
      if (nz_mask_q[k]) begin
        group_parity ^= grp_abs_q[k][0];
        nz_low = 4'(k);
      end
    end
    for (int k = 0; k < GroupPos; k++) begin
      if (nz_mask_q[k]) begin
        nz_high = 4'(k);
      end
    end

    gt3_high = '0;
    for (int k = 0; k < GroupPos; k++) begin
      if (gt3_mask_q[k]) begin
        gt3_high = 4'(k);
      end
    end
    gt3_rest = gt3_mask_q & ~(GroupPos'(1) << gt3_high);
  end

  // Find the second sign position
  logic [3:0] sign_next;
  always_comb begin
    sign_next = '0;
    for (int k = 0; k < GroupPos; k++) begin
      if (sign_mask_q[k] && (4'(k) < sign_first)) begin
        sign_next = 4'(k);
      end
    end
  end

  function automatic dec_level_t make_level(input logic [3:0] n, input logic [2:0] gx,
                                            input logic [2:0] gy, input logic [15:0] magnitude,
                                            input logic negative, input logic [1:0] s);
    dec_level_t l;
    logic [3:0] yx;
    yx = scan_pos(n);
    l.x = {gx, yx[1:0]};
    l.y = {gy, yx[3:2]};
    l.level = negative ? 16'(-magnitude) : magnitude;
    l.state = s;
    return l;
  endfunction

  always_comb begin
    logic [5:0] prev;
    logic [31:0] block_bytes;
    logic [31:0] room;
    logic [5:0] shape;
    logic [7:0] raw;
    logic [7:0] qp_wide;
    logic [2:0] partial_new;
    logic [3:0] skip;
    logic [15:0] magnitude;
    logic negative;

    prev = '0;
    state_d = state_q;
    job_d = job_q;
    range_d = range_q;
    offset_d = offset_q;
    bitpos_d = bitpos_q;
    block_d = block_q;
    blocks_written_d = blocks_written_q;
    bytes_written_d = bytes_written_q;
    coefs_written_d = coefs_written_q;
    escaped_d = escaped_q;
    status_d = status_q;
    qp_d = qp_q;
    final_qp_d = final_qp_q;
    hdr_sent_d = hdr_sent_q;
    deq_done_d = deq_done_q || deq_tile_done_i;
    lw_d = lw_q;
    lh_d = lh_q;
    comp_d = comp_q;
    row_d = row_q;
    shape_d = shape_q;
    qp_neg_d = qp_neg_q;
    prefix_d = prefix_q;
    prefix_x_d = prefix_x_q;
    last_x_d = last_x_q;
    last_y_d = last_y_q;
    gx_d = gx_q;
    gy_d = gy_q;
    n_d = n_q;
    first_group_d = first_group_q;
    is_last_d = is_last_q;
    cg_d = cg_q;
    budget_d = budget_q;
    pass1_done_d = pass1_done_q;
    tcq_d = tcq_q;
    partial_d = partial_q;
    sig_seen_d = sig_seen_q;
    grp_abs_d = grp_abs_q;
    grp_state_d = grp_state_q;
    gt3_mask_d = gt3_mask_q;
    nz_mask_d = nz_mask_q;
    sign_mask_d = sign_mask_q;
    pass3_d = pass3_q;
    pass3_start_d = pass3_start_q;
    hidden_d = hidden_q;
    hidden_n_d = hidden_n_q;
    field_d = field_q;

    job_ready_o = 1'b0;
    rpt_valid_o = 1'b0;
    init_start_o = 1'b0;
    deq_tile_valid_o = 1'b0;
    bits_start = 1'b0;
    bits_stop = 1'b0;
    consume = '0;
    fire = 1'b0;
    error = 1'b0;
    bin_count = '0;

    tmpl_clear = 1'b0;
    tmpl_enter = 1'b0;
    enter_gx = gx_q;
    enter_gy = gy_q;
    tmpl_wr = 1'b0;
    tmpl_wr_x = cur_x;
    tmpl_wr_y = cur_y;
    tmpl_wr_partial = '0;
    tmpl_wr_abs = '0;

    beat = 1'b0;
    beat_hdr_en = 1'b0;
    beat_hdr = '0;
    beat_hdr.hdr.log2w = lw_q;
    beat_hdr.hdr.log2h = lh_q;
    beat_hdr.hdr.comp = comp_q;
    beat_hdr.hdr.row_start = row_q;
    beat_hdr.hdr.stored = stored;
    beat_hdr.qp = qp_q;
    beat_lvl_en = '0;
    beat_lvl = '0;
    beat_commit = 1'b0;
    beat_drop = 1'b0;
    beat_tile_end = 1'b0;

    end_mismatch = 1'b0;
    group_end = 1'b0;
    group_begin = 1'b0;
    bits_ok = (bit_count >= 8'd9) || bits_done;
    block_bytes = 32'd8 + {20'd0, stored, 1'b0};
    room = job_q.dst_bytes - bytes_written_q;
    shape = '0;
    raw = peek[15:8];
    qp_wide = '0;
    partial_new = '0;
    skip = '0;
    magnitude = '0;
    negative = 1'b0;

    case (state_q)
      StIdle: begin
        job_ready_o = 1'b1;
        if (job_valid_i) begin
          job_d   = job_i;
          state_d = StStart;
        end
      end

      StStart: begin
        init_start_o = 1'b1;
        bits_start = 1'b1;
        deq_tile_valid_o = 1'b1;
        block_d = '0;
        blocks_written_d = '0;
        bytes_written_d = '0;
        coefs_written_d = '0;
        escaped_d = '0;
        status_d = '0;
        qp_d = job_q.qp;
        final_qp_d = job_q.qp;
        hdr_sent_d = 1'b0;
        deq_done_d = 1'b0;
        bitpos_d = '0;
        state_d = StInit;
      end

      StInit: begin
        if (req_done && init_done_i && bits_ok) begin
          fire = 1'b1;
          if (bit_count < 8'd9) begin
            error = 1'b1;
          end else begin
            consume  = 4'd9;
            bitpos_d = bitpos_q + 3'd1;
            range_d  = RangeInit;
            offset_d = peek[15-:RANGE_W];
            state_d  = (job_q.block_count == '0) ? StEnd : StTail;
          end
        end
      end

      StTail, StEnd: begin
        if (bits_ok) begin
          fire = 1'b1;
          bin_count = 3'd1;
          if (8'(term_bits) > bit_count) begin
            error = 1'b1;
          end else if (state_q == StEnd) begin
            if (!term_bin || (bytes_written_q != job_q.dst_bytes)) begin
              error = 1'b1;
            end else begin
              state_d = StFinish;
            end
          end else if (term_bin) begin
            status_d[TS_ESCAPED] = 1'b1;
            state_d = StAlign;
          end else begin
            range_d  = term_range;
            offset_d = term_offset;
            consume  = term_bits;
            bitpos_d = bitpos_q + 3'(term_bits);
            state_d  = StRow;
          end
        end
      end

      StRow, StQpFlag, StCbf, StLastX, StLastY, StGroupFlag, StSig, StGt1, StPar, StGt3: begin
        if (entry_ok && bits_ok && ((state_q != StCbf) || out_free)) begin
          fire = 1'b1;
          bin_count = 3'd1;
          if (8'(ctx_bits) > bit_count) begin
            error = 1'b1;
          end else begin
            range_d  = ctx_range;
            offset_d = ctx_offset;
            consume  = ctx_bits;
            bitpos_d = bitpos_q + 3'(ctx_bits);
            if (state_q inside {StSig, StGt1, StPar, StGt3}) begin
              budget_d = budget_q - 11'd1;
            end
            case (state_q)
              StRow: begin
                row_d   = ctx_bin;
                state_d = StShapeHigh;
              end
              StQpFlag: begin
                qp_neg_d = 1'b0;
                state_d  = ctx_bin ? StQpSign : StCbf;
              end
              StCbf: begin
                beat = 1'b1;
                beat_hdr_en = 1'b1;
                beat_hdr.zero = !ctx_bin;
                if (ctx_bin) begin
                  hdr_sent_d = 1'b1;
                  prefix_d = '0;
                  tmpl_clear = 1'b1;
                  cg_d = '0;
                  state_d = StLastX;
                end else begin
                  beat_commit = 1'b1;
                end
              end
              StLastX: begin
                if (ctx_bin && (prefix_q + 4'd1 < cmax_x)) begin
                  prefix_d = prefix_q + 4'd1;
                end else begin
                  prefix_x_d = prefix_q + 4'(ctx_bin);
                  prefix_d = '0;
                  state_d = StLastY;
                end
              end
              StLastY: begin
                if (ctx_bin && (prefix_q + 4'd1 < cmax_y)) begin
                  prefix_d = prefix_q + 4'd1;
                end else begin
                  prefix_d = prefix_q + 4'(ctx_bin);
                  last_x_d = POS_W'(prefix_x_q);
                  last_y_d = POS_W'(prefix_d);
                  if (prefix_x_q > 4'd3) begin
                    field_d = field_start(FieldSuffix, 5'(prefix_x_q[3:1]) - 5'd1);
                    state_d = StLastXSuffix;
                  end else if (prefix_d > 4'd3) begin
                    field_d = field_start(FieldSuffix, 5'(prefix_d[3:1]) - 5'd1);
                    state_d = StLastYSuffix;
                  end else begin
                    state_d = StGt1;
                  end
                end
              end
              StGroupFlag: begin
                if (ctx_bin) begin
                  cg_d[{gy_q, gx_q}] = 1'b1;
                end
              end
              StSig: begin
                if (ctx_bin) begin
                  partial_d = 3'd1;
                  sig_seen_d = 1'b1;
                  state_d = StGt1;
                end
              end
              StGt1: begin
                if (ctx_bin) begin
                  partial_d = 3'd2;
                  state_d   = StPar;
                end
              end
              StPar: begin
                partial_d = partial_q + 3'(ctx_bin);
                state_d   = StGt3;
              end
              StGt3: begin
                if (ctx_bin) begin
                  gt3_mask_d[n_q] = 1'b1;
                end
              end
              default: ;
            endcase
          end
        end
      end

      StShapeHigh, StShapeLow: begin
        if (bits_ok) begin
          fire = 1'b1;
          bin_count = 3'd4;
          if (bit_count < 8'd4) begin
            error = 1'b1;
          end else begin
            offset_d = byp_offset[3];
            consume  = 4'd4;
            bitpos_d = bitpos_q + 3'd4;
            if (state_q == StShapeHigh) begin
              shape_d = {byp_bins[0], byp_bins[1], byp_bins[2], byp_bins[3]};
              state_d = StShapeLow;
            end else begin
              lw_d   = shape_q[3:1];
              lh_d   = {shape_q[0], byp_bins[0], byp_bins[1]};
              comp_d = comp_e'({byp_bins[2], byp_bins[3]});
              if (lw_d > 3'd4 || lh_d > 3'd4 || !comp_legal(
                      cfg_i.chroma, {6'd0, byp_bins[2], byp_bins[3]}
                  )) begin
                error = 1'b1;
              end else begin
                lw_d = lw_d + 3'd2;
                lh_d = lh_d + 3'd2;
                block_bytes = 32'd8 + {20'd0, stored_levels(lw_d, lh_d), 1'b0};
                if (block_bytes > room) begin
                  error = 1'b1;
                end else begin
                  state_d = StQpFlag;
                end
              end
            end
          end
        end
      end

      StQpSign: begin
        if (bits_ok) begin
          fire = 1'b1;
          bin_count = 3'd1;
          if (bit_count < 8'd1) begin
            error = 1'b1;
          end else begin
            offset_d = byp_offset[0];
            consume  = 4'd1;
            bitpos_d = bitpos_q + 3'd1;
            qp_neg_d = byp_bins[0];
            field_d  = field_start(FieldPrefix, '0);
            state_d  = StQpValue;
          end
        end
      end

      StQpValue, StLastXSuffix, StLastYSuffix, StRemainder, StAbs: begin
        if (bits_ok) begin
          fire = 1'b1;
          bin_count = field_bins;
          if (8'(field_bins) > bit_count || field_error) begin
            error = 1'b1;
          end else begin
            offset_d = byp_offset[field_bins-3'd1];
            consume  = 4'(field_bins);
            bitpos_d = bitpos_q + field_bins;
            field_d  = field_next;
            if (field_done) begin
              case (state_q)
                StQpValue: begin
                  qp_wide = qp_neg_q ? 8'(qp_q) - 8'(field_result) - 8'd1 :
                      8'(qp_q) + 8'(field_result) + 8'd1;
                  if (field_result > FieldW'(QP_MAX) || qp_wide > 8'(QP_MAX)) begin
                    error = 1'b1;
                  end else begin
                    qp_d = QP_W'(qp_wide);
                    state_d = StCbf;
                  end
                end
                StLastXSuffix: begin
                  last_x_d = group_min(prefix_x_q) + POS_W'(field_result);
                  if (prefix_q > 4'd3) begin
                    field_d = field_start(FieldSuffix, 5'(prefix_q[3:1]) - 5'd1);
                    state_d = StLastYSuffix;
                  end else begin
                    last_y_d = POS_W'(prefix_q);
                    state_d  = StGt1;
                  end
                end
                StLastYSuffix: begin
                  last_y_d = group_min(prefix_q) + POS_W'(field_result);
                  state_d  = StGt1;
                end
                StRemainder: begin
                  if (rem_level > (FieldW + 1)'(LevelMax)) begin
                    error = 1'b1;
                  end else begin
                    grp_abs_d[n_q] = 16'(rem_level);
                    tmpl_wr = 1'b1;
                    tmpl_wr_partial = 3'(grp_abs_q[n_q]);
                    tmpl_wr_abs = (rem_level > (FieldW + 1)'(AbsSat)) ? 7'(AbsSat) : 7'(rem_level);
                    gt3_mask_d = gt3_rest;
                    if (gt3_rest != '0) begin
                      n_d = '0;
                      for (int k = 0; k < GroupPos; k++) begin
                        if (gt3_rest[k]) begin
                          n_d = 4'(k);
                        end
                      end
                      field_d = field_start(FieldPrefix, '0);
                    end else begin
                      state_d = StPass;
                    end
                  end
                end
                default: begin
                  if (abs_level > FieldW'(LevelMax)) begin
                    error = 1'b1;
                  end else begin
                    grp_abs_d[n_q] = 16'(abs_level);
                    grp_state_d[n_q] = tcq_q;
                    nz_mask_d[n_q] = (abs_level != '0);
                    tcq_d = tcq_on ? tcq_next(tcq_q, abs_level[0]) : 2'd0;
                    tmpl_wr = 1'b1;
                    tmpl_wr_abs = (abs_level > FieldW'(AbsSat)) ? 7'(AbsSat) : 7'(abs_level);
                    if (n_q == '0) begin
                      state_d = StPass;
                    end else begin
                      n_d = n_q - 4'd1;
                      field_d = field_start(FieldPrefix, '0);
                    end
                  end
                end
              endcase
            end
          end
        end
      end

      StPass: begin
        if (gt3_mask_q != '0) begin
          n_d = gt3_high;
          field_d = field_start(FieldPrefix, '0);
          state_d = StRemainder;
        end else if (pass3_q) begin
          pass3_d = 1'b0;
          n_d = pass3_start_q;
          field_d = field_start(FieldPrefix, '0);
          state_d = StAbs;
        end else begin
          hidden_d = sdh_on && (nz_mask_q != '0) && (nz_high - nz_low > 4'd3);
          hidden_n_d = nz_low;
          sign_mask_d = nz_mask_q & ~((hidden_d ? GroupPos'(1) : GroupPos'(0)) << nz_low);
          if (sign_mask_d != '0) begin
            state_d = StSign;
          end else if (hidden_d) begin
            state_d = StHidden;
          end else begin
            state_d = StCommit;
            fire = 1'b1;
          end
        end
      end

      StSign: begin
        if (bits_ok && out_free) begin
          fire = 1'b1;
          bin_count = sign_two ? 3'd2 : 3'd1;
          if (8'(bin_count) > bit_count) begin
            error = 1'b1;
          end else if ((grp_abs_q[sign_first] == 16'h8000 && !byp_bins[0]) ||
                       (sign_two && grp_abs_q[sign_next] == 16'h8000 && !byp_bins[1])) begin
            error = 1'b1;
          end else begin
            offset_d = byp_offset[bin_count-3'd1];
            consume = 4'(bin_count);
            bitpos_d = bitpos_q + bin_count;
            beat = 1'b1;
            beat_lvl_en = {sign_two, 1'b1};
            beat_lvl[0] = make_level(sign_first, gx_q, gy_q, grp_abs_q[sign_first], byp_bins[0],
                                     grp_state_q[sign_first]);
            beat_lvl[1] = make_level(sign_next, gx_q, gy_q, grp_abs_q[sign_next], byp_bins[1],
                                     grp_state_q[sign_next]);
            sign_mask_d = sign_mask_q & ~(GroupPos'(1) << sign_first);
            if (sign_two) begin
              sign_mask_d = sign_mask_d & ~(GroupPos'(1) << sign_next);
            end
            if (sign_mask_d == '0) begin
              state_d = hidden_q ? StHidden : StCommit;
              fire = !hidden_q;
            end
          end
        end
      end

      StHidden: begin
        if (out_free) begin
          magnitude = grp_abs_q[hidden_n_q];
          negative  = group_parity;
          if (magnitude == 16'h8000 && !negative) begin
            error = 1'b1;
          end else begin
            beat = 1'b1;
            beat_lvl_en = 2'b01;
            beat_lvl[0] =
                make_level(hidden_n_q, gx_q, gy_q, magnitude, negative, grp_state_q[hidden_n_q]);
            state_d = StCommit;
            fire = 1'b1;
          end
        end
      end

      StCommit: begin
        if (out_free) begin
          beat = 1'b1;
          beat_commit = 1'b1;
        end
      end

      StAlign: begin
        skip = {1'b0, ~bitpos_q + 3'd1};
        if (bit_count >= 8'(skip)) begin
          consume  = skip;
          bitpos_d = '0;
          state_d  = StRaw;
        end else if (bits_done) begin
          error = 1'b1;
        end
      end

      StRaw: begin
        if (bits_ok && out_free) begin
          shape = raw_shape(raw[4:0]);
          lw_d = shape[5:3] + 3'd2;
          lh_d = shape[2:0] + 3'd2;
          comp_d = comp_e'(raw[6:5]);
          row_d = raw[7];
          block_bytes = 32'd8 + {20'd0, stored_levels(lw_d, lh_d), 1'b0};
          if (bit_count < 8'd8 || raw[4:0] > 5'd24 || !comp_legal(
                  cfg_i.chroma, {6'd0, raw[6:5]}
              ) || block_bytes > room) begin
            error = 1'b1;
          end else begin
            consume = 4'd8;
            beat = 1'b1;
            beat_hdr_en = 1'b1;
            beat_hdr.hdr.log2w = lw_d;
            beat_hdr.hdr.log2h = lh_d;
            beat_hdr.hdr.comp = comp_d;
            beat_hdr.hdr.row_start = row_d;
            beat_hdr.hdr.stored = stored_levels(lw_d, lh_d);
            beat_hdr.zero = 1'b1;
            beat_commit = 1'b1;
            escaped_d = escaped_q + 32'd1;
          end
        end
      end

      StDrop: begin
        if (out_free) begin
          beat = 1'b1;
          beat_drop = 1'b1;
          hdr_sent_d = 1'b0;
          state_d = StFinish;
        end
      end

      StFinish: begin
        bits_stop = bits_open;
        if (out_free) begin
          beat = 1'b1;
          beat_tile_end = 1'b1;
          state_d = StWait;
        end
      end

      StWait: begin
        if (deq_done_q && bw_idle_i) begin
          state_d = StReport;
        end
      end

      StReport: begin
        rpt_valid_o = 1'b1;
        if (rpt_ready_i) begin
          state_d = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase

    // Close a pass-1 position
    if (fire && !error && ((state_q == StSig && !ctx_bin) || (state_q == StGt1 && !ctx_bin) ||
                           state_q == StGt3)) begin
      partial_new = (state_q == StGt3) ? partial_q + {ctx_bin, 1'b0} : (state_q == StGt1) ?
          3'd1 : 3'd0;
      tmpl_wr = 1'b1;
      tmpl_wr_partial = partial_new;
      tmpl_wr_abs = 7'(partial_new);
      grp_abs_d[n_q] = 16'(partial_new);
      grp_state_d[n_q] = tcq_q;
      nz_mask_d[n_q] = (partial_new != '0);
      tcq_d = tcq_on ? tcq_next(tcq_q, partial_new[0]) : 2'd0;
      is_last_d = 1'b0;
      if (n_q == '0) begin
        pass1_done_d = (budget_d < 11'd4);
        state_d = StPass;
      end else if (budget_d < 11'd4) begin
        pass1_done_d = 1'b1;
        pass3_d = 1'b1;
        pass3_start_d = n_q - 4'd1;
        state_d = StPass;
      end else begin
        n_d = n_q - 4'd1;
        if (n_q == 4'd1 && !first_group_q && !group_origin && !sig_seen_d) begin
          partial_d = 3'd1;
          sig_seen_d = 1'b1;
          state_d = StGt1;
        end else begin
          partial_d = '0;
          state_d   = StSig;
        end
      end
    end

    // Enter the last group at the last position
    if (fire && !error && state_d == StGt1 &&
        (state_q inside {StLastY, StLastXSuffix, StLastYSuffix})) begin
      gx_d = last_x_d[4:2];
      gy_d = last_y_d[4:2];
      n_d = scan_index(last_x_d[1:0], last_y_d[1:0]);
      enter_gx = gx_d;
      enter_gy = gy_d;
      tmpl_enter = 1'b1;
      cg_d[{gy_d, gx_d}] = 1'b1;
      budget_d = 11'((14'(stored) * 14'd7) >> 2);
      pass1_done_d = 1'b0;
      tcq_d = '0;
      first_group_d = 1'b1;
      is_last_d = 1'b1;
      partial_d = 3'd1;
      sig_seen_d = 1'b1;
      gt3_mask_d = '0;
      nz_mask_d = '0;
      pass3_d = 1'b0;
    end

    // Move to the previous group or finish the block. An uncoded group steps the TCQ state
    // sixteen times with parity 0, which leaves it unchanged.
    group_end = fire && !error && ((state_q == StGroupFlag && !ctx_bin) ||
                                   (state_d == StCommit && state_q != StCommit));
    group_begin = fire && !error && (state_q == StGroupFlag) && ctx_bin;
    if (group_end) begin
      if (group_origin) begin
        state_d = StCommit;
      end else begin
        prev = group_prev(gx_q, gy_q, wg_last, hg_last);
        gx_d = prev[2:0];
        gy_d = prev[5:3];
        enter_gx = gx_d;
        enter_gy = gy_d;
        tmpl_enter = 1'b1;
        first_group_d = 1'b0;
        sig_seen_d = 1'b0;
        gt3_mask_d = '0;
        nz_mask_d = '0;
        pass3_d = 1'b0;
        n_d = 4'd15;
        state_d = StGroupFlag;

        // Group 0 is always coded, so its flag is inferred
        if (prev == '0) begin
          cg_d[0] = 1'b1;
          group_begin = 1'b1;
        end
      end
    end

    // Start the group in pass 1, or in pass 3 once the budget is spent
    if (group_begin) begin
      n_d = 4'd15;
      partial_d = '0;
      if (!pass1_done_q) begin
        state_d = StSig;
      end else begin
        pass3_d = 1'b1;
        pass3_start_d = 4'd15;
        state_d = StPass;
      end
    end

    // Count a written block
    if (beat_commit && !error) begin
      blocks_written_d = blocks_written_q + 32'd1;
      bytes_written_d = bytes_written_q + block_bytes;
      coefs_written_d = coefs_written_q + 32'(beat_hdr.hdr.stored);
      final_qp_d = qp_d;
      hdr_sent_d = 1'b0;
      block_d = block_q + 32'd1;
      if (block_d == job_q.block_count) begin
        if (state_q == StRaw) begin
          end_mismatch = (bytes_written_d != job_q.dst_bytes);
          state_d = StFinish;
        end else begin
          state_d = StEnd;
        end
      end else if (state_q != StRaw) begin
        state_d = StTail;
      end
    end

    // Stop the tile on any error, writing nothing more
    if (read_err && (state_q inside {[StInit : StRaw]})) begin
      error = 1'b1;
      status_d[TS_READ_ERR] = 1'b1;
    end else if (error || end_mismatch) begin
      status_d[TS_DECODE_ERR] = 1'b1;
    end
    if (error) begin
      beat = 1'b0;
      consume = '0;
      tmpl_wr = 1'b0;
      tmpl_enter = 1'b0;
      range_d = range_q;
      offset_d = offset_q;
      blocks_written_d = blocks_written_q;
      bytes_written_d = bytes_written_q;
      coefs_written_d = coefs_written_q;
      escaped_d = escaped_q;
      final_qp_d = final_qp_q;
      state_d = hdr_sent_q ? StDrop : StFinish;
    end
    if (bw_err_i && state_q != StIdle) begin
      status_d[TS_WRITE_ERR] = 1'b1;
    end
    if (!beat) begin
      beat_hdr_en = 1'b0;
      beat_lvl_en = '0;
      beat_commit = 1'b0;
      beat_drop = 1'b0;
      beat_tile_end = 1'b0;
    end else if (beat_hdr_en && !beat_commit) begin
      hdr_sent_d = 1'b1;
    end
  end

  assign out_free = !out_valid_q || deq_ready_i;

  // Plan the context reads
  logic reads_allowed;
  assign reads_allowed = (state_q inside {[StTail : StRaw]});

  always_comb begin
    ctx_rd_en_o = '0;
    ctx_rd_idx_o = '0;
    plan_en_d = '0;
    plan_idx_d = plan_idx_q;
    plan_port_d = '0;
    bin_d = 1'b0;
    upd_valid_d = 1'b0;
    upd_idx_d = upd_idx_q;
    upd_entry_d = upd_entry_q;

    if (reads_allowed && !error) begin
      if (cur_is_ctx && fire) begin
        bin_d = ctx_bin;
        upd_valid_d = 1'b1;
        upd_idx_d = cur_idx;
        upd_entry_d = ctx_update(entry, ctx_bin);
        plan_idx_d = cand_idx;
        if (cand_en == 2'b11 && cand_idx[0] == cand_idx[1]) begin
          ctx_rd_en_o = 2'b01;
          ctx_rd_idx_o[0] = cand_idx[0];
          plan_en_d = 2'b11;
          plan_port_d = 2'b00;
        end else if (cand_en == 2'b11 &&
                     cand_idx[0][CTX_IDX_W-1-:2] == cand_idx[1][CTX_IDX_W-1-:2]) begin
          // Two candidates in one bank cannot both be read. Read the one for a bin of 1 and
          // let the other take a fetch cycle.
          ctx_rd_en_o = 2'b10;
          ctx_rd_idx_o[1] = cand_idx[1];
          plan_en_d = 2'b10;
          plan_port_d = 2'b10;
        end else begin
          ctx_rd_en_o = cand_en;
          ctx_rd_idx_o = cand_idx;
          plan_en_d = cand_en;
          plan_port_d = 2'b10;
        end
      end else if (cur_is_ctx) begin
        ctx_rd_en_o = 2'b01;
        ctx_rd_idx_o[0] = cur_idx;
        plan_en_d = 2'b11;
        plan_idx_d = {cur_idx, cur_idx};
      end else if (guess_en) begin
        ctx_rd_en_o = 2'b01;
        ctx_rd_idx_o[0] = guess_idx;
        plan_en_d = 2'b11;
        plan_idx_d = {guess_idx, guess_idx};
      end
    end
  end

  assign ctx_wr_en_o = upd_valid_q;
  assign ctx_wr_idx_o = upd_idx_q;
  assign ctx_wr_entry_o = upd_entry_q;

  // Parser registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      job_q <= '0;
      range_q <= RangeInit;
      offset_q <= '0;
      bitpos_q <= '0;
      block_q <= '0;
      blocks_written_q <= '0;
      bytes_written_q <= '0;
      coefs_written_q <= '0;
      escaped_q <= '0;
      status_q <= '0;
      qp_q <= '0;
      final_qp_q <= '0;
      hdr_sent_q <= 1'b0;
      deq_done_q <= 1'b0;
      lw_q <= 3'd2;
      lh_q <= 3'd2;
      comp_q <= COMP_Y;
      row_q <= 1'b0;
      shape_q <= '0;
      qp_neg_q <= 1'b0;
      prefix_q <= '0;
      prefix_x_q <= '0;
      last_x_q <= '0;
      last_y_q <= '0;
      gx_q <= '0;
      gy_q <= '0;
      n_q <= '0;
      first_group_q <= 1'b0;
      is_last_q <= 1'b0;
      cg_q <= '0;
      budget_q <= '0;
      pass1_done_q <= 1'b0;
      tcq_q <= '0;
      partial_q <= '0;
      sig_seen_q <= 1'b0;
      grp_abs_q <= '0;
      grp_state_q <= '0;
      gt3_mask_q <= '0;
      nz_mask_q <= '0;
      sign_mask_q <= '0;
      pass3_q <= 1'b0;
      pass3_start_q <= '0;
      hidden_q <= 1'b0;
      hidden_n_q <= '0;
      field_q <= '0;
      plan_en_q <= '0;
      plan_idx_q <= '0;
      plan_port_q <= '0;
      bin_q <= 1'b0;
      upd_valid_q <= 1'b0;
      upd_idx_q <= '0;
      upd_entry_q <= '0;
    end else begin
      state_q <= state_d;
      job_q <= job_d;
      range_q <= range_d;
      offset_q <= offset_d;
      bitpos_q <= bitpos_d;
      block_q <= block_d;
      blocks_written_q <= blocks_written_d;
      bytes_written_q <= bytes_written_d;
      coefs_written_q <= coefs_written_d;
      escaped_q <= escaped_d;
      status_q <= status_d;
      qp_q <= qp_d;
      final_qp_q <= final_qp_d;
      hdr_sent_q <= hdr_sent_d;
      deq_done_q <= deq_done_d;
      lw_q <= lw_d;
      lh_q <= lh_d;
      comp_q <= comp_d;
      row_q <= row_d;
      shape_q <= shape_d;
      qp_neg_q <= qp_neg_d;
      prefix_q <= prefix_d;
      prefix_x_q <= prefix_x_d;
      last_x_q <= last_x_d;
      last_y_q <= last_y_d;
      gx_q <= gx_d;
      gy_q <= gy_d;
      n_q <= n_d;
      first_group_q <= first_group_d;
      is_last_q <= is_last_d;
      cg_q <= cg_d;
      budget_q <= budget_d;
      pass1_done_q <= pass1_done_d;
      tcq_q <= tcq_d;
      partial_q <= partial_d;
      sig_seen_q <= sig_seen_d;
      grp_abs_q <= grp_abs_d;
      grp_state_q <= grp_state_d;
      gt3_mask_q <= gt3_mask_d;
      nz_mask_q <= nz_mask_d;
      sign_mask_q <= sign_mask_d;
      pass3_q <= pass3_d;
      pass3_start_q <= pass3_start_d;
      hidden_q <= hidden_d;
      hidden_n_q <= hidden_n_d;
      field_q <= field_d;
      plan_en_q <= plan_en_d;
      plan_idx_q <= plan_idx_d;
      plan_port_q <= plan_port_d;
      bin_q <= bin_d;
      upd_valid_q <= upd_valid_d;
      upd_idx_q <= upd_idx_d;
      upd_entry_q <= upd_entry_d;
    end
  end

  // Output beat register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_hdr_en_q <= 1'b0;
      out_hdr_q <= '0;
      out_lvl_en_q <= '0;
      out_lvl_q <= '0;
      out_commit_q <= 1'b0;
      out_drop_q <= 1'b0;
      out_tile_end_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= beat;
      out_hdr_en_q <= beat_hdr_en;
      out_hdr_q <= beat_hdr;
      out_lvl_en_q <= beat_lvl_en;
      out_lvl_q <= beat_lvl;
      out_commit_q <= beat_commit;
      out_drop_q <= beat_drop;
      out_tile_end_q <= beat_tile_end;
    end
  end

  assign deq_valid_o = out_valid_q;
  assign deq_hdr_en_o = out_hdr_en_q;
  assign deq_hdr_o = out_hdr_q;
  assign deq_lvl_en_o = out_lvl_en_q;
  assign deq_lvl_o = out_lvl_q;
  assign deq_commit_o = out_commit_q;
  assign deq_drop_o = out_drop_q;
  assign deq_tile_end_o = out_tile_end_q;
  assign deq_tile_addr_o = job_q.dst_addr;

  // Tile report
  always_comb begin
    rpt_o = '0;
    rpt_o.tile = job_q.tile;
    rpt_o.status = status_q;
    rpt_o.bytes = job_q.src_bytes;
    rpt_o.blocks = blocks_written_q;
    rpt_o.decoded_bytes = bytes_written_q;
    rpt_o.coef_count = coefs_written_q;
    rpt_o.escaped = escaped_q;
    rpt_o.first_qp = job_q.qp;
    rpt_o.final_qp = final_qp_q;
  end

  // Only the quantizer and chroma format are used
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.dir, cfg_i.bank, cfg_i.scaling_en, cfg_i.bit_depth, cfg_i.init_qp,
                        cfg_i.width, cfg_i.height, cfg_i.tile_cols, cfg_i.tile_rows,
                        cfg_i.tile_count, cfg_i.budget_bits, cfg_i.coef_base, cfg_i.stream_base,
                        cfg_i.scaling_base, cfg_i.record_base, cfg_i.stream_size, cfg_i.coef_size,
                        cfg_i.table_id, cfg_i.desc_index};

  assign perf_bins_o = (fire && !error) ? bin_count : '0;
  assign perf_eligible_o = (state_q inside {[StTail : StRaw]}) && bits_ok && out_free;

  `SCP_ASSERT_HANDSHAKE(rpt_hs, rpt_valid_o, rpt_ready_i, rpt_o)
  `SCP_ASSERT_HANDSHAKE(deq_hs, deq_valid_o, deq_ready_i, {deq_hdr_en_o, deq_hdr_o, deq_lvl_en_o,
                                                           deq_lvl_o, deq_commit_o, deq_drop_o,
                                                           deq_tile_end_o})
  `SCP_ASSERT(range_normalized, (state_q inside {[StTail : StRaw]}) |-> range_q[RANGE_W-1])
  `SCP_ASSERT(
      offset_below_range,
      (state_q inside {[StTail : StRaw]}) && state_q != StAlign && state_q != StRaw |-> offset_q < range_q)
  `SCP_ASSERT(writes_in_tile,
              (state_q inside {[StInit : StReport]}) |-> bytes_written_q <= job_q.dst_bytes)
  `SCP_ASSERT(
      ctx_rd_banks,
      ctx_rd_en_o == 2'b11 |-> (ctx_rd_idx_o[0][CTX_IDX_W-1-:2] != ctx_rd_idx_o[1][CTX_IDX_W-1-:2]) || (ctx_rd_idx_o[0] == ctx_rd_idx_o[1]))
  `SCP_ASSERT(budget_kept, (state_q inside {StSig, StGt1, StPar, StGt3}) |-> budget_q != '0)
  `SCP_ASSERT_KNOWN(state_known, state_q)
  `SCP_COVER(escape_taken, state_q == StAlign)
  `SCP_COVER(hidden_sign, state_q == StHidden && out_free)
  `SCP_COVER(fetch_cycle, cur_is_ctx && !plan_hit)
  `SCP_COVER(two_reads, ctx_rd_en_o == 2'b11)

endmodule
