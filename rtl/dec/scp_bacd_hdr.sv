// Decoder header parser

module scp_bacd_hdr
  import scp_pkg::*;
  import scp_bacd_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  frame_cfg_t                                 cfg_i,
    input  logic                                       ts_on_i,
    input  logic                                       lossless_i,
    input  logic                                       job_valid_i,
    input  tile_job_t                                  job_i,
    input  logic                                       init_done_i,
    input  logic                                       deq_tile_done_i,
    input  logic                                       bw_idle_i,
    input  logic                                       rpt_ready_i,
    input  bacd_state_e                                state_i,
    input  logic         [   RANGE_W-1:0]              range_i,
    input  logic         [   RANGE_W-1:0]              offset_i,
    input  logic         [           2:0]              bitpos_i,
    input  field_t                                     field_i,
    input  logic         [          31:0]              block_i,
    input  logic         [          31:0]              blocks_written_i,
    input  logic         [          31:0]              bytes_written_i,
    input  logic         [          31:0]              coefs_written_i,
    input  logic         [          31:0]              escaped_i,
    input  logic         [      QP_W-1:0]              final_qp_i,
    input  tile_status_t                               status_i,
    input  logic                                       hdr_sent_i,
    input  logic                                       deq_done_i,
    input  logic         [          15:0]              peek_i,
    input  logic         [           7:0]              bit_count_i,
    input  logic                                       bits_done_i,
    input  logic                                       bits_open_i,
    input  logic                                       req_done_i,
    input  logic                                       entry_ok_i,
    input  logic                                       out_free_i,
    input  logic         [          10:0]              stored_i,
    input  logic         [           3:0]              cmax_x_i,
    input  logic         [           3:0]              cmax_y_i,
    input  logic                                       ctx_bin_i,
    input  logic         [   RANGE_W-1:0]              ctx_range_i,
    input  logic         [   RANGE_W-1:0]              ctx_offset_i,
    input  logic         [           3:0]              ctx_bits_i,
    input  logic         [BYPASS_MAX-1:0]              byp_bins_i,
    input  logic         [BYPASS_MAX-1:0][RANGE_W-1:0] byp_offset_i,
    input  logic                                       term_bin_i,
    input  logic         [   RANGE_W-1:0]              term_range_i,
    input  logic         [   RANGE_W-1:0]              term_offset_i,
    input  logic         [           3:0]              term_bits_i,
    input  field_t                                     field_next_i,
    input  logic                                       field_done_i,
    input  logic                                       field_error_i,
    input  logic         [           2:0]              field_bins_i,
    input  logic         [    FieldW-1:0]              field_result_i,
    output bacd_state_e                                state_o,
    output logic         [   RANGE_W-1:0]              range_o,
    output logic         [   RANGE_W-1:0]              offset_o,
    output logic         [           2:0]              bitpos_o,
    output field_t                                     field_o,
    output logic         [          31:0]              block_o,
    output logic         [          31:0]              blocks_written_o,
    output logic         [          31:0]              bytes_written_o,
    output logic         [          31:0]              coefs_written_o,
    output logic         [          31:0]              escaped_o,
    output logic         [      QP_W-1:0]              final_qp_o,
    output tile_status_t                               status_o,
    output logic                                       hdr_sent_o,
    output logic                                       deq_done_o,
    output logic                                       fire_o,
    output logic                                       error_o,
    output logic                                       bits_missing_o,
    output logic         [           2:0]              bin_count_o,
    output logic         [           3:0]              consume_o,
    output logic                                       bits_ok_o,
    output logic                                       bits_start_o,
    output logic                                       bits_stop_o,
    output logic                                       init_start_o,
    output logic                                       deq_tile_valid_o,
    output logic                                       tmpl_clear_o,
    output logic                                       walk_start_o,
    output logic                                       beat_o,
    output logic                                       beat_hdr_en_o,
    output dec_block_t                                 beat_hdr_o,
    output logic                                       beat_commit_o,
    output logic                                       beat_drop_o,
    output logic                                       beat_tile_end_o,
    output logic         [          31:0]              block_bytes_o,
    output tile_job_t                                  job_o,
    output logic         [      QP_W-1:0]              qp_next_o,
    output logic         [      QP_W-1:0]              qp_o,
    output logic         [           2:0]              lw_o,
    output logic         [           2:0]              lh_o,
    output comp_e                                      comp_o,
    output logic         [           3:0]              prefix_o,
    output logic         [           3:0]              prefix_x_o,
    output logic         [     POS_W-1:0]              last_x_next_o,
    output logic         [     POS_W-1:0]              last_y_next_o
);

  `include "scp_assert.svh"

  // Largest coded lw - 2 or lh - 2 of a lossless frame
  localparam logic [2:0] TsCodeMax = 3'(TS_MAX_LOG2 - 2);

  // Tile job and QP
  tile_job_t job_q, job_d;
  logic [QP_W-1:0] qp_q, qp_d;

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

  // Transform-skip flag present after a cbf of 1, never in a lossless frame
  logic ts_shape_on;

  assign ts_shape_on = ts_on_i && !lossless_i && ts_shape_ok(lw_q, lh_q);

  // Shape errors that a window of fewer than four bits already decides. The third bin of
  // lw - 2 decides its error, and the third bin of lh - 2 decides its own and the room check.
  function automatic logic shape_code_bad(input logic [2:0] code, input logic lossless);
    return (code > 3'd4) || (lossless && code > TsCodeMax);
  endfunction

  logic width_bad_high;
  logic width_bad_low;
  logic height_bad;
  logic room_bad;
  logic shape_decided;

  always_comb begin
    logic [2:0] width;
    logic [2:0] height;
    width = shape_q[3:1] + 3'd2;
    height = {shape_q[0], byp_bins_i[0], byp_bins_i[1]} + 3'd2;
    width_bad_high = shape_code_bad({byp_bins_i[0], byp_bins_i[1], byp_bins_i[2]}, lossless_i);
    width_bad_low = shape_code_bad(shape_q[3:1], lossless_i);
    height_bad = shape_code_bad({shape_q[0], byp_bins_i[0], byp_bins_i[1]}, lossless_i);
    room_bad = 32'd8 + {20'd0, stored_levels(width, height), 1'b0} >
        job_q.dst_bytes - bytes_written_i;
    if (state_i == StShapeHigh) begin
      shape_decided = (bit_count_i == 8'd3) && width_bad_high;
    end else begin
      shape_decided = width_bad_low || (bit_count_i >= 8'd2 && (height_bad || room_bad));
    end
  end

  // Decide the header syntax, before the walk and the error checks
  always_comb begin
    logic [31:0] room;
    logic [ 5:0] shape;
    logic [ 7:0] raw;
    logic [ 7:0] qp_wide;
    logic [ 3:0] skip;
    logic        raw_wide;

    state_o = state_i;
    job_d = job_q;
    range_o = range_i;
    offset_o = offset_i;
    bitpos_o = bitpos_i;
    block_o = block_i;
    blocks_written_o = blocks_written_i;
    bytes_written_o = bytes_written_i;
    coefs_written_o = coefs_written_i;
    escaped_o = escaped_i;
    status_o = status_i;
    qp_d = qp_q;
    final_qp_o = final_qp_i;
    hdr_sent_o = hdr_sent_i;
    deq_done_o = deq_done_i || deq_tile_done_i;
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
    field_o = field_i;

    init_start_o = 1'b0;
    deq_tile_valid_o = 1'b0;
    bits_start_o = 1'b0;
    bits_stop_o = 1'b0;
    consume_o = '0;
    fire_o = 1'b0;
    error_o = 1'b0;
    bits_missing_o = 1'b0;
    bin_count_o = '0;

    tmpl_clear_o = 1'b0;

    beat_o = 1'b0;
    beat_hdr_en_o = 1'b0;
    beat_hdr_o = '0;
    beat_hdr_o.hdr.log2w = lw_q;
    beat_hdr_o.hdr.log2h = lh_q;
    beat_hdr_o.hdr.comp = comp_q;
    beat_hdr_o.hdr.row_start = row_q;
    beat_hdr_o.hdr.stored = stored_i;
    beat_hdr_o.qp = qp_q;
    beat_commit_o = 1'b0;
    beat_drop_o = 1'b0;
    beat_tile_end_o = 1'b0;

    bits_ok_o = (bit_count_i >= 8'd9) || bits_done_i;
    block_bytes_o = 32'd8 + {20'd0, stored_i, 1'b0};
    room = job_q.dst_bytes - bytes_written_i;
    shape = '0;
    raw = peek_i[15:8];
    qp_wide = '0;
    skip = '0;
    raw_wide = 1'b0;

    case (state_i)
      StIdle: begin
        if (job_valid_i) begin
          job_d   = job_i;
          state_o = StStart;
        end
      end

      StStart: begin
        init_start_o = 1'b1;
        bits_start_o = 1'b1;
        deq_tile_valid_o = 1'b1;
        block_o = '0;
        blocks_written_o = '0;
        bytes_written_o = '0;
        coefs_written_o = '0;
        escaped_o = '0;
        status_o = '0;
        qp_d = job_q.qp;
        final_qp_o = job_q.qp;
        hdr_sent_o = 1'b0;
        deq_done_o = 1'b0;
        bitpos_o = '0;
        state_o = StInit;
      end

      StInit: begin
        if (req_done_i && init_done_i && bits_ok_o) begin
          fire_o = 1'b1;
          if (bit_count_i < 8'd9) begin
            error_o = 1'b1;
            bits_missing_o = 1'b1;
          end else begin
            consume_o = 4'd9;
            bitpos_o  = bitpos_i + 3'd1;
            range_o   = RangeInit;
            offset_o  = peek_i[15-:RANGE_W];
            state_o   = (job_q.block_count == '0) ? StEnd : StTail;
          end
        end
      end

      StTail, StEnd: begin
        if (bits_ok_o) begin
          fire_o = 1'b1;
          bin_count_o = 3'd1;
          if (8'(term_bits_i) > bit_count_i) begin
            error_o = 1'b1;
            bits_missing_o = 1'b1;
          end else if (state_i == StEnd) begin
            if (!term_bin_i || (bytes_written_i != job_q.dst_bytes)) begin
              error_o = 1'b1;
            end else begin
              state_o = StFinish;
            end
          end else if (term_bin_i) begin
            status_o[TS_ESCAPED] = 1'b1;
            status_o[TS_LOSSY] = lossless_i;
            state_o = StAlign;
          end else begin
            range_o   = term_range_i;
            offset_o  = term_offset_i;
            consume_o = term_bits_i;
            bitpos_o  = bitpos_i + 3'(term_bits_i);
            state_o   = StRow;
          end
        end
      end

      StRow, StQpFlag, StCbf, StLastX, StLastY, StGroupFlag, StSig, StGt1, StPar, StGt3,
      StTsFlag, StTsGroupFlag, StTsSig, StTsSign, StTsGt1, StTsPar, StTsGtx: begin
        if (entry_ok_i && bits_ok_o && (!(state_i inside {StCbf, [StTsFlag : StTsGtx]}) || out_free_i)) begin
          fire_o = 1'b1;
          bin_count_o = 3'd1;
          if (8'(ctx_bits_i) > bit_count_i) begin
            error_o = 1'b1;
            bits_missing_o = 1'b1;
          end else begin
            range_o   = ctx_range_i;
            offset_o  = ctx_offset_i;
            consume_o = ctx_bits_i;
            bitpos_o  = bitpos_i + 3'(ctx_bits_i);
            case (state_i)
              StRow: begin
                row_d   = ctx_bin_i;
                state_o = StShapeHigh;
              end
              StQpFlag: begin
                qp_neg_d = 1'b0;
                state_o  = ctx_bin_i ? StQpSign : StCbf;
              end
              StCbf: begin
                // A block that can carry the transform-skip flag sends its header after it.
                // In a lossless frame the flag is not coded and equals cbf.
                beat_o = !(ctx_bin_i && ts_shape_on);
                beat_hdr_en_o = 1'b1;
                beat_hdr_o.zero = !ctx_bin_i;
                beat_hdr_o.hdr.ts = ctx_bin_i && lossless_i;
                if (ctx_bin_i) begin
                  if (!ts_shape_on) begin
                    hdr_sent_o = 1'b1;
                  end
                  prefix_d = '0;
                  tmpl_clear_o = 1'b1;
                  if (lossless_i) begin
                    state_o = (stored_i == 11'd16) ? StTsSig : StTsGroupFlag;
                  end else begin
                    state_o = ts_shape_on ? StTsFlag : StLastX;
                  end
                end else begin
                  beat_commit_o = 1'b1;
                end
              end
              StTsFlag: begin
                beat_o = 1'b1;
                beat_hdr_en_o = 1'b1;
                beat_hdr_o.hdr.ts = ctx_bin_i;
                hdr_sent_o = 1'b1;
              end
              StLastX: begin
                if (ctx_bin_i && (prefix_q + 4'd1 < cmax_x_i)) begin
                  prefix_d = prefix_q + 4'd1;
                end else begin
                  prefix_x_d = prefix_q + 4'(ctx_bin_i);
                  prefix_d = '0;
                  state_o = StLastY;
                end
              end
              StLastY: begin
                if (ctx_bin_i && (prefix_q + 4'd1 < cmax_y_i)) begin
                  prefix_d = prefix_q + 4'd1;
                end else begin
                  prefix_d = prefix_q + 4'(ctx_bin_i);
                  last_x_d = POS_W'(prefix_x_q);
                  last_y_d = POS_W'(prefix_d);
                  if (prefix_x_q > 4'd3) begin
                    field_o = field_start(FieldSuffix, 5'(prefix_x_q[3:1]) - 5'd1);
                    state_o = StLastXSuffix;
                  end else if (prefix_d > 4'd3) begin
                    field_o = field_start(FieldSuffix, 5'(prefix_d[3:1]) - 5'd1);
                    state_o = StLastYSuffix;
                  end else begin
                    state_o = StGt1;
                  end
                end
              end
              default: ;
            endcase
          end
        end
      end

      StShapeHigh, StShapeLow: begin
        if (bits_ok_o) begin
          fire_o = 1'b1;
          bin_count_o = 3'd4;
          if (bit_count_i < 8'd4) begin
            error_o = 1'b1;
            bits_missing_o = !shape_decided;
          end else begin
            offset_o  = byp_offset_i[3];
            consume_o = 4'd4;
            bitpos_o  = bitpos_i + 3'd4;
            if (state_i == StShapeHigh) begin
              shape_d = {byp_bins_i[0], byp_bins_i[1], byp_bins_i[2], byp_bins_i[3]};
              state_o = StShapeLow;
            end else begin
              lw_d   = shape_q[3:1];
              lh_d   = {shape_q[0], byp_bins_i[0], byp_bins_i[1]};
              comp_d = comp_e'({byp_bins_i[2], byp_bins_i[3]});
              if (lw_d > 3'd4 || lh_d > 3'd4 || !comp_legal(
                      cfg_i.chroma, {6'd0, byp_bins_i[2], byp_bins_i[3]}
                  ) || (lossless_i && (lw_d > TsCodeMax || lh_d > TsCodeMax))) begin
                error_o = 1'b1;
              end else begin
                lw_d = lw_d + 3'd2;
                lh_d = lh_d + 3'd2;
                block_bytes_o = 32'd8 + {20'd0, stored_levels(lw_d, lh_d), 1'b0};
                if (block_bytes_o > room) begin
                  error_o = 1'b1;
                end else begin
                  state_o = StQpFlag;
                end
              end
            end
          end
        end
      end

      StQpSign, StTsAbsSign: begin
        if (bits_ok_o && (state_i == StQpSign || out_free_i)) begin
          fire_o = 1'b1;
          bin_count_o = 3'd1;
          if (bit_count_i < 8'd1) begin
            error_o = 1'b1;
            bits_missing_o = 1'b1;
          end else begin
            offset_o  = byp_offset_i[0];
            consume_o = 4'd1;
            bitpos_o  = bitpos_i + 3'd1;
            if (state_i == StQpSign) begin
              qp_neg_d = byp_bins_i[0];
              field_o  = field_start(FieldPrefix, '0);
              state_o  = StQpValue;
            end
          end
        end
      end

      StQpValue, StLastXSuffix, StLastYSuffix, StRemainder, StAbs, StTsRem, StTsAbs: begin
        if (bits_ok_o && (!(state_i inside {StTsRem, StTsAbs}) || out_free_i)) begin
          fire_o = 1'b1;
          bin_count_o = field_bins_i;
          if (8'(field_bins_i) > bit_count_i || field_error_i) begin
            error_o = 1'b1;
            bits_missing_o = 8'(field_bins_i) > bit_count_i;
          end else begin
            offset_o  = byp_offset_i[2'(field_bins_i-3'd1)];
            consume_o = 4'(field_bins_i);
            bitpos_o  = bitpos_i + field_bins_i;
            field_o   = field_next_i;
            if (field_done_i) begin
              case (state_i)
                StQpValue: begin
                  qp_wide = qp_neg_q ? 8'(qp_q) - 8'(field_result_i) - 8'd1 :
                      8'(qp_q) + 8'(field_result_i) + 8'd1;
                  if (field_result_i > FieldW'(QP_MAX) || qp_wide > 8'(QP_MAX)) begin
                    error_o = 1'b1;
                  end else begin
                    qp_d = QP_W'(qp_wide);
                    state_o = StCbf;
                  end
                end
                StLastXSuffix: begin
                  last_x_d = group_min(prefix_x_q) + POS_W'(field_result_i);
                  if (prefix_q > 4'd3) begin
                    field_o = field_start(FieldSuffix, 5'(prefix_q[3:1]) - 5'd1);
                    state_o = StLastYSuffix;
                  end else begin
                    last_y_d = POS_W'(prefix_q);
                    state_o  = StGt1;
                  end
                end
                StLastYSuffix: begin
                  last_y_d = group_min(prefix_q) + POS_W'(field_result_i);
                  state_o  = StGt1;
                end
                default: ;
              endcase
            end
          end
        end
      end

      StPass, StSign, StHidden: ;

      StCommit: begin
        if (out_free_i) begin
          beat_o = 1'b1;
          beat_commit_o = 1'b1;
        end
      end

      StAlign: begin
        skip = {1'b0, ~bitpos_i + 3'd1};
        if (bit_count_i >= 8'(skip)) begin
          consume_o = skip;
          bitpos_o  = '0;
          state_o   = StRaw;
        end else if (bits_done_i) begin
          error_o = 1'b1;
          bits_missing_o = 1'b1;
        end
      end

      StRaw: begin
        if (bits_ok_o && out_free_i) begin
          shape = raw_shape(raw[4:0]);
          lw_d = shape[5:3] + 3'd2;
          lh_d = shape[2:0] + 3'd2;
          comp_d = comp_e'(raw[6:5]);
          row_d = raw[7];
          block_bytes_o = 32'd8 + {20'd0, stored_levels(lw_d, lh_d), 1'b0};
          raw_wide = lossless_i && !ts_shape_ok(lw_d, lh_d);
          if (bit_count_i < 8'd8 || raw[4:0] > 5'd24 || !comp_legal(
                  cfg_i.chroma, {6'd0, raw[6:5]}
              ) || raw_wide || block_bytes_o > room) begin
            error_o = 1'b1;
            bits_missing_o = bit_count_i < 8'd8;
          end else begin
            consume_o = 4'd8;
            beat_o = 1'b1;
            beat_hdr_en_o = 1'b1;
            beat_hdr_o.hdr.log2w = lw_d;
            beat_hdr_o.hdr.log2h = lh_d;
            beat_hdr_o.hdr.comp = comp_d;
            beat_hdr_o.hdr.row_start = row_d;
            beat_hdr_o.hdr.stored = stored_levels(lw_d, lh_d);
            beat_hdr_o.zero = 1'b1;
            beat_commit_o = 1'b1;
            escaped_o = escaped_i + 32'd1;
          end
        end
      end

      StDrop: begin
        if (out_free_i) begin
          beat_o = 1'b1;
          beat_drop_o = 1'b1;
          hdr_sent_o = 1'b0;
          state_o = StFinish;
        end
      end

      StFinish: begin
        bits_stop_o = bits_open_i;
        if (out_free_i) begin
          beat_o = 1'b1;
          beat_tile_end_o = 1'b1;
          state_o = StWait;
        end
      end

      StWait: begin
        if (deq_done_i && bw_idle_i) begin
          state_o = StReport;
        end
      end

      StReport: begin
        if (rpt_ready_i) begin
          state_o = StIdle;
        end
      end

      default: state_o = StIdle;
    endcase

    walk_start_o = fire_o && !error_o && state_o == StGt1 &&
        (state_i inside {StLastY, StLastXSuffix, StLastYSuffix});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
      qp_q <= '0;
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
    end else begin
      job_q <= job_d;
      qp_q <= qp_d;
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
    end
  end

  assign job_o = job_q;
  assign qp_next_o = qp_d;
  assign qp_o = qp_q;
  assign lw_o = lw_q;
  assign lh_o = lh_q;
  assign comp_o = comp_q;
  assign prefix_o = prefix_q;
  assign prefix_x_o = prefix_x_q;
  assign last_x_next_o = last_x_d;
  assign last_y_next_o = last_y_d;

  // Only the chroma format is used
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.dir, cfg_i.ts_en, cfg_i.bank, cfg_i.quant, cfg_i.scaling_en, cfg_i.bit_depth,
                           cfg_i.init_qp, cfg_i.width, cfg_i.height, cfg_i.tile_cols,
                           cfg_i.tile_rows, cfg_i.tile_count, cfg_i.budget_bits, cfg_i.coef_base,
                           cfg_i.stream_base, cfg_i.scaling_base, cfg_i.record_base,
                           cfg_i.stream_size, cfg_i.coef_size, cfg_i.table_id, cfg_i.desc_index, cfg_i.rice, cfg_i.cap_table,
                           peek_i[15-RANGE_W:0]};

  `SCP_ASSERT(shape_legal, state_i == StQpFlag |-> lw_q <= 3'd6 && lh_q <= 3'd6)
  `SCP_ASSERT(prefix_bound, state_i == StLastX |-> prefix_q < cmax_x_i)

  // Shape errors against the window
  logic shape_step;
  assign shape_step = (state_i inside {StShapeHigh, StShapeLow}) && fire_o;

  `SCP_ASSERT(shape_missing_past_window, shape_step && bits_missing_o |-> bit_count_i < 8'd4)
  `SCP_ASSERT(shape_error_decided, shape_step && shape_decided |-> error_o && !bits_missing_o)
  `SCP_ASSERT(shape_low_width_error,
              shape_step && state_i == StShapeLow && width_bad_low |-> error_o)
  `SCP_COVER(shape_high_error_rest_missing,
             shape_step && state_i == StShapeHigh && bit_count_i == 8'd3 && width_bad_high)
  `SCP_COVER(shape_low_width_error_missing,
             shape_step && state_i == StShapeLow && bit_count_i < 8'd4 && width_bad_low)
  `SCP_COVER(
      shape_low_height_error_rest_missing,
      shape_step && state_i == StShapeLow && bit_count_i inside {8'd2, 8'd3} && !width_bad_low && height_bad)
  `SCP_COVER(
      shape_low_room_error_rest_missing,
      shape_step && state_i == StShapeLow && bit_count_i inside {8'd2, 8'd3} && !width_bad_low && !height_bad && room_bad)

endmodule
