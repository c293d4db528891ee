// Frame setup reads and checks

module scp_sched_setup
  import scp_pkg::*;
#(
    localparam int unsigned EntryW   = 4 * 32 + QP_W,
    localparam int unsigned CapAddrW = TILE_IDX_W - 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  frame_cfg_t                  cfg_i,
    output logic                        done_o,
    output frame_cfg_t                  lane_cfg_o,
    output logic       [TILE_CNT_W-1:0] tile_count_o,
    output logic       [          31:0] cap_o,
    output logic                        cap_table_o,
    output logic                        read_err_o,
    output logic                        check_err_o,
    output logic                        budget_err_o,
    output check_e                      check_code_o,
    output logic                        scale_wr_valid_o,
    output scale_wr_t                   scale_wr_o,
    output logic                        tbl_we_o,
    output logic       [TILE_IDX_W-1:0] tbl_waddr_o,
    output logic       [    EntryW-1:0] tbl_wdata_o,
    output logic                        tbl_re_o,
    output logic       [TILE_IDX_W-1:0] tbl_raddr_o,
    // The cap scan reads only the block count of an entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [    EntryW-1:0] tbl_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        cap_we_o,
    output logic       [  CapAddrW-1:0] cap_waddr_o,
    output logic       [          63:0] cap_wdata_o,
    input  logic       [          63:0] cap_rdata_i,
    output logic                        rd_req_valid_o,
    input  logic                        rd_req_ready_i,
    output rd_req_t                     rd_req_o,
    input  logic                        rd_item_valid_i,
    output logic                        rd_item_ready_o,
    input  rd_item_t                    rd_item_i,
    output logic                        rd_abort_o,
    input  logic                        rd_busy_i
);

  `include "scp_assert.svh"

  localparam int unsigned ScaleBeats = 3 * 8;
  localparam int unsigned HeaderWords = STREAM_HDR_BYTES / 8;
  localparam int unsigned WordW = $clog2(HeaderWords + 1);
  localparam int unsigned HdrScaleFirst = STREAM_HDR_FIXED_BYTES / 8;
  localparam int unsigned HdrIndexFirst = HdrScaleFirst + SCALING_BYTES / 8;
  localparam int unsigned DivW = 32;
  localparam int unsigned SumW = 40;
  localparam logic [63:0] DefaultWeights = {8{8'd16}};

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_FILL,
    ST_REQUEST,
    ST_READ,
    ST_SETTLE,
    ST_ABORT,
    ST_DRAIN,
    ST_CAP_SCAN,
    ST_CAP_FLUSH,
    ST_CHECK_SUM,
    ST_CHECK_COMPARE,
    ST_DONE
  } state_e;

  typedef enum logic [1:0] {
    PH_SCALING,
    PH_DIRECTORY,
    PH_HEADER,
    PH_CAPS
  } phase_e;

  state_e state_q, state_d;
  phase_e phase_q, phase_d;
  logic decode;

  // Item pipeline
  logic item_take;
  logic item_valid_q;
  logic [63:0] item_data_q;
  logic [WordW-1:0] item_word_q;
  logic [WordW-1:0] word_count_q;
  logic pipe_busy;

  // Scaling beats
  logic [4:0] beat_q, beat_d;
  logic scale_valid_q, scale_valid_d;
  scale_wr_t scale_q, scale_d;
  logic weight_zero_q;

  // Directory and index words
  logic [63:0] entry_low_q;
  logic [63:0] entry_mid_q;
  logic [5:0] entry_index;
  logic [1:0] entry_word;
  logic entry_used;
  logic in_index;
  logic [31:0] max_blocks_q;

  // Frame header fields
  logic [63:0] hdr_word0_q;
  logic [63:0] hdr_word1_q;
  logic [63:0] hdr_word2_q;
  logic [31:0] hdr_budget_q;
  logic [7:0] hdr_ts_q;
  logic [7:0] hdr_rice_q;
  logic hdr_version_ts;
  logic hdr_version_lossless;
  logic hdr_ts_syntax;
  logic [7:0] hdr_chroma, hdr_depth, hdr_quant, hdr_qp;
  logic hdr_scaling_on;
  logic [7:0] hdr_cols, hdr_rows, hdr_count;
  logic [31:0] hdr_table_id;

  // Check state
  logic slot_stage_q;
  logic [33:0] slot_end_q;
  logic slot_low_q;
  logic slot_used_q;
  logic slot_fail_q;
  logic qp_fail_q;
  logic align_fail_q;
  logic [SumW-1:0] decoded_sum_q;
  logic [SumW-1:0] coef_need_q;
  logic [15:0] grid_q;
  logic [32:0] blocks_need_q;

  // Results
  logic read_err_q;
  logic check_err_q;
  logic budget_err_q;
  check_e check_code_q;
  frame_cfg_t lane_cfg_q;
  logic [31:0] cap_q;

  // Cap table scan
  logic caps_used;
  logic [TILE_CNT_W-1:0] scan_tile_q, scan_tile_d;
  logic scan_s1_valid_q;
  logic scan_s1_half_q;
  logic scan_s2_valid_q;
  logic [31:0] scan_cap_q;
  logic [31:0] scan_blocks_q;
  logic scan_s3_valid_q;
  logic [31:0] scan_cap_s3_q;
  logic [32:0] scan_need_q;
  logic [SumW-1:0] cap_sum_q;
  logic cap_bad_q;
  logic cap_over_q;
  logic caps_checked_q;
  logic [DivW-1:0] budget_room_q;

  // Cap divider
  logic [DivW-1:0] budget_bytes;
  logic budget_short_q;
  logic div_start;
  logic div_busy;
  logic [DivW-1:0] div_quotient;

  assign decode = (cfg_i.dir == DIR_DECODE);

  // Byte fields of the frame header
  assign hdr_chroma = hdr_word1_q[39:32];
  assign hdr_depth = hdr_word1_q[47:40];
  assign hdr_quant = hdr_word1_q[55:48];
  assign hdr_scaling_on = (hdr_word1_q[63:56] != 8'd0);
  assign hdr_qp = hdr_word2_q[7:0];
  assign hdr_cols = hdr_word2_q[15:8];
  assign hdr_rows = hdr_word2_q[23:16];
  assign hdr_count = hdr_word2_q[31:24];
  assign hdr_table_id = hdr_word2_q[63:32];
  assign hdr_version_ts = (hdr_word0_q[47:32] == STREAM_VERSION_TS);
  assign hdr_version_lossless = (hdr_word0_q[47:32] == STREAM_VERSION_LOSSLESS);
  assign hdr_ts_syntax = hdr_version_ts || hdr_version_lossless;

  // Read a cap table on encode only
  assign caps_used = !decode && (cfg_i.cap_table != '0);

  // Start the cap division with the frame
  assign budget_bytes = {3'b000, cfg_i.budget_bits[31:3]};
  assign div_start = start_i && !decode;

  scp_divider #(
      .DIVIDEND_W(DivW),
      .DIVISOR_W (TILE_CNT_W)
  ) u_divider (
      .clk_i,
      .rst_ni,
      .start_i   (div_start),
      .dividend_i(budget_bytes - DivW'(STREAM_HDR_BYTES)),
      .divisor_i (cfg_i.tile_count),
      .busy_o    (div_busy),
      .quotient_o(div_quotient)
  );

  // Sequence the reads
  assign pipe_busy = item_valid_q || slot_stage_q;

  always_comb begin
    state_d = state_q;
    phase_d = phase_q;
    beat_d = beat_q;
    scan_tile_d = scan_tile_q;
    rd_req_valid_o = 1'b0;
    rd_item_ready_o = 1'b0;
    rd_abort_o = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          beat_d = '0;
          if (decode) begin
            phase_d = PH_HEADER;
            state_d = ST_REQUEST;
          end else if (cfg_i.scaling_en) begin
            phase_d = PH_SCALING;
            state_d = ST_REQUEST;
          end else begin
            state_d = ST_FILL;
          end
        end
      end

      ST_FILL: begin
        beat_d = beat_q + 1'b1;
        if (beat_q == 5'(ScaleBeats - 1)) begin
          phase_d = PH_DIRECTORY;
          state_d = ST_REQUEST;
        end
      end

      ST_REQUEST: begin
        rd_req_valid_o = 1'b1;
        if (rd_req_ready_i) begin
          state_d = ST_READ;
        end
      end

      ST_READ: begin
        rd_item_ready_o = 1'b1;
        if (rd_item_valid_i) begin
          if (rd_item_i.kind == RD_ITEM_END) begin
            state_d = ST_SETTLE;
          end else if (rd_item_i.kind != RD_ITEM_DATA) begin
            state_d = ST_ABORT;
          end
        end
      end

      ST_SETTLE: begin
        if (!rd_busy_i && !pipe_busy) begin
          if (phase_q == PH_SCALING) begin
            phase_d = PH_DIRECTORY;
            state_d = ST_REQUEST;
          end else if ((phase_q == PH_DIRECTORY) && caps_used) begin
            phase_d = PH_CAPS;
            state_d = ST_REQUEST;
          end else if (phase_q == PH_CAPS) begin
            scan_tile_d = '0;
            state_d = ST_CAP_SCAN;
          end else begin
            state_d = ST_CHECK_SUM;
          end
        end
      end

      // Discard what is left of a failed range before the frame moves on
      ST_ABORT: begin
        rd_abort_o = 1'b1;
        rd_item_ready_o = 1'b1;
        state_d = ST_DRAIN;
      end

      ST_DRAIN: begin
        rd_item_ready_o = 1'b1;
        if (!rd_busy_i && !rd_item_valid_i && !pipe_busy) begin
          state_d = ST_DONE;
        end
      end

      // Read one tile's cap and block count a cycle
      ST_CAP_SCAN: begin
        scan_tile_d = scan_tile_q + 1'b1;
        if (scan_tile_d == cfg_i.tile_count) begin
          state_d = ST_CAP_FLUSH;
        end
      end

      ST_CAP_FLUSH: begin
        if (!scan_s1_valid_q && !scan_s2_valid_q && !scan_s3_valid_q) begin
          state_d = ST_CHECK_SUM;
        end
      end

      ST_CHECK_SUM: begin
        if (decode || (!div_busy && !div_start)) begin
          state_d = ST_CHECK_COMPARE;
        end
      end

      ST_CHECK_COMPARE: begin
        state_d = ST_DONE;
      end

      ST_DONE: begin
        state_d = ST_IDLE;
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      phase_q <= PH_SCALING;
      beat_q <= '0;
      scan_tile_q <= '0;
    end else begin
      state_q <= state_d;
      phase_q <= phase_d;
      beat_q <= beat_d;
      scan_tile_q <= scan_tile_d;
    end
  end

  // Build the range request
  always_comb begin
    rd_req_o = '0;
    rd_req_o.mode = RD_MODE_RAW;
    unique case (phase_q)
      PH_SCALING: begin
        rd_req_o.addr  = cfg_i.scaling_base;
        rd_req_o.bytes = 32'(SCALING_BYTES);
      end
      PH_DIRECTORY: begin
        rd_req_o.addr  = cfg_i.coef_base;
        rd_req_o.bytes = {21'b0, cfg_i.tile_count, 4'b0};
      end
      PH_CAPS: begin
        rd_req_o.addr  = cfg_i.cap_table;
        rd_req_o.bytes = {23'b0, cfg_i.tile_count, 2'b0};
      end
      default: begin
        rd_req_o.addr  = cfg_i.stream_base;
        rd_req_o.bytes = 32'(STREAM_HDR_BYTES);
      end
    endcase
  end

  // Register each data item with its word number
  assign item_take = (state_q == ST_READ) && rd_item_valid_i && (rd_item_i.kind == RD_ITEM_DATA);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
      item_data_q  <= '0;
      item_word_q  <= '0;
      word_count_q <= '0;
    end else begin
      item_valid_q <= item_take;
      if (state_q == ST_REQUEST) begin
        word_count_q <= '0;
      end else if (item_take) begin
        word_count_q <= word_count_q + 1'b1;
      end
      if (item_take) begin
        item_data_q <= rd_item_i.data;
        item_word_q <= word_count_q;
      end
    end
  end

  // Locate index entries
  assign in_index = (phase_q == PH_HEADER) && (item_word_q >= WordW'(HdrIndexFirst));
  assign entry_index = (phase_q == PH_DIRECTORY) ? item_word_q[6:1] :
      6'((item_word_q - WordW'(HdrIndexFirst)) >> 2);
  assign entry_word = (phase_q == PH_DIRECTORY) ? {1'b0, item_word_q[0]} : item_word_q[1:0];
  assign entry_used = ({2'b00, entry_index} < hdr_count);

  // Broadcast scaling rows, from memory or the frame header
  logic [4:0] scale_index;

  assign scale_index = 5'(item_word_q - WordW'(HdrScaleFirst));

  always_comb begin
    scale_valid_d = 1'b0;
    scale_d = scale_q;
    if (state_q == ST_FILL) begin
      scale_valid_d = 1'b1;
      scale_d.comp = comp_e'(beat_q[4:3]);
      scale_d.row = beat_q[2:0];
      scale_d.weights = DefaultWeights;
    end else if (item_valid_q && (phase_q == PH_SCALING) && (item_word_q < WordW'(ScaleBeats))) begin
      scale_valid_d = 1'b1;
      scale_d.comp = comp_e'(item_word_q[4:3]);
      scale_d.row = item_word_q[2:0];
      scale_d.weights = item_data_q;
    end else if (item_valid_q && (phase_q == PH_HEADER) &&
                 (item_word_q >= WordW'(HdrScaleFirst)) && !in_index) begin
      scale_valid_d = 1'b1;
      scale_d.comp = comp_e'(scale_index[4:3]);
      scale_d.row = scale_index[2:0];
      scale_d.weights = hdr_scaling_on ? item_data_q : DefaultWeights;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
      scale_q <= '0;
    end else begin
      scale_valid_q <= scale_valid_d;
      scale_q <= scale_d;
    end
  end

  assign scale_wr_valid_o = scale_valid_q;
  assign scale_wr_o = scale_q;

  // Write tile table entries
  always_comb begin
    tbl_we_o = 1'b0;
    tbl_waddr_o = entry_index;
    tbl_wdata_o = '0;
    if (item_valid_q && (phase_q == PH_DIRECTORY) && (entry_word == 2'd1)) begin
      tbl_we_o = 1'b1;
      tbl_wdata_o = {QP_W'(0), item_data_q, entry_low_q};
    end else if (item_valid_q && in_index && (entry_word == 2'd2)) begin
      tbl_we_o = 1'b1;
      tbl_wdata_o = {item_data_q[QP_W-1:0], entry_mid_q, entry_low_q};
    end
  end

  // Store cap pairs as they arrive
  assign cap_we_o = item_valid_q && (phase_q == PH_CAPS);
  assign cap_waddr_o = item_word_q[CapAddrW-1:0];
  assign cap_wdata_o = item_data_q;

  // Check every cap against its tile and sum the caps
  assign tbl_re_o = (state_q == ST_CAP_SCAN);
  assign tbl_raddr_o = scan_tile_q[TILE_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_s1_valid_q <= 1'b0;
      scan_s1_half_q <= 1'b0;
      scan_s2_valid_q <= 1'b0;
      scan_cap_q <= '0;
      scan_blocks_q <= '0;
      scan_s3_valid_q <= 1'b0;
      scan_cap_s3_q <= '0;
      scan_need_q <= '0;
      cap_sum_q <= '0;
      cap_bad_q <= 1'b0;
      cap_over_q <= 1'b0;
      caps_checked_q <= 1'b0;
      budget_room_q <= '0;
    end else begin
      scan_s1_valid_q <= tbl_re_o;
      scan_s1_half_q  <= scan_tile_q[0];
      scan_s2_valid_q <= scan_s1_valid_q;
      scan_s3_valid_q <= scan_s2_valid_q;

      if (scan_s1_valid_q) begin
        scan_cap_q <= scan_s1_half_q ? cap_rdata_i[63:32] : cap_rdata_i[31:0];
        scan_blocks_q <= tbl_rdata_i[95:64];
      end

      if (scan_s2_valid_q) begin
        scan_cap_s3_q <= scan_cap_q;
        scan_need_q <= {1'b0, scan_blocks_q} + 33'd8;
        cap_sum_q <= cap_sum_q + SumW'(scan_cap_q);
        if ((scan_cap_q[4:0] != '0) || (scan_cap_q < 32'd64)) begin
          cap_bad_q <= 1'b1;
        end
      end

      // The slot must hold the escape cost and a raw header per block
      if (scan_s3_valid_q && ({1'b0, scan_cap_s3_q} < scan_need_q)) begin
        cap_bad_q <= 1'b1;
      end

      if ((state_q == ST_CHECK_SUM) && caps_used) begin
        cap_over_q <= (cap_sum_q > SumW'(budget_room_q));
        caps_checked_q <= 1'b1;
      end

      if (start_i) begin
        cap_sum_q <= '0;
        cap_bad_q <= 1'b0;
        cap_over_q <= 1'b0;
        caps_checked_q <= 1'b0;
        budget_room_q <= budget_bytes - DivW'(STREAM_HDR_BYTES);
      end
    end
  end

  // Collect header fields, sums and check flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_low_q <= '0;
      entry_mid_q <= '0;
      max_blocks_q <= '0;
      hdr_word0_q <= '0;
      hdr_word1_q <= '0;
      hdr_word2_q <= '0;
      hdr_ts_q <= '0;
      hdr_rice_q <= '0;
      hdr_budget_q <= '0;
      weight_zero_q <= 1'b0;
      slot_stage_q <= 1'b0;
      slot_end_q <= '0;
      slot_low_q <= 1'b0;
      slot_used_q <= 1'b0;
      slot_fail_q <= 1'b0;
      qp_fail_q <= 1'b0;
      align_fail_q <= 1'b0;
      decoded_sum_q <= '0;
    end else if (start_i) begin
      max_blocks_q <= '0;
      hdr_word0_q <= '0;
      hdr_word1_q <= '0;
      hdr_word2_q <= '0;
      hdr_ts_q <= '0;
      hdr_rice_q <= '0;
      weight_zero_q <= 1'b0;
      slot_stage_q <= 1'b0;
      slot_fail_q <= 1'b0;
      qp_fail_q <= 1'b0;
      align_fail_q <= 1'b0;
      decoded_sum_q <= '0;
    end else begin
      slot_stage_q <= 1'b0;

      // Compare the slot end one cycle after its sum
      if (slot_stage_q && slot_used_q) begin
        if (slot_low_q || (slot_end_q > {2'b00, cfg_i.stream_size})) begin
          slot_fail_q <= 1'b1;
        end
      end

      if (item_valid_q) begin
        unique case (phase_q)
          PH_SCALING: begin
            for (int b = 0; b < 8; b++) begin
              if (item_data_q[8*b+:8] == 8'd0) begin
                weight_zero_q <= 1'b1;
              end
            end
          end

          PH_CAPS: ;

          PH_DIRECTORY: begin
            if (entry_word == 2'd0) begin
              entry_low_q <= item_data_q;
            end else if (item_data_q[31:0] > max_blocks_q) begin
              max_blocks_q <= item_data_q[31:0];
            end
          end

          default: begin
            if (in_index) begin
              unique case (entry_word)
                2'd0: begin
                  entry_low_q <= item_data_q;
                  slot_stage_q <= 1'b1;
                  slot_used_q <= entry_used;
                  slot_end_q <= 34'(item_data_q[31:0]) + 34'(item_data_q[63:32]) +
                      34'(SLOT_PREFIX_BYTES);
                  slot_low_q <= (item_data_q[31:0] < 32'(STREAM_HDR_BYTES));
                end
                2'd1: begin
                  entry_mid_q <= item_data_q;
                  if (entry_used) begin
                    decoded_sum_q <= decoded_sum_q + SumW'(item_data_q[63:32]);
                  end
                  if (entry_used && (item_data_q[34:32] != 3'd0)) begin
                    align_fail_q <= 1'b1;
                  end
                end
                2'd2: begin
                  if (entry_used && ((item_data_q[7:0] > 8'(QP_MAX)) ||
                                     (item_data_q[15:8] > 8'(QP_MAX)))) begin
                    qp_fail_q <= 1'b1;
                  end
                end
                default: ;
              endcase
            end else begin
              unique case (item_word_q)
                WordW'(0): hdr_word0_q <= item_data_q;
                WordW'(1): hdr_word1_q <= item_data_q;
                WordW'(2): hdr_word2_q <= item_data_q;
                WordW'(3): hdr_budget_q <= item_data_q[31:0];
                WordW'(HDR_TS_BYTE / 8): begin
                  hdr_ts_q   <= item_data_q[8*(HDR_TS_BYTE%8)+:8];
                  hdr_rice_q <= item_data_q[8*(HDR_RICE_BYTE%8)+:8];
                end
                default: begin
                  if ((item_word_q >= WordW'(HdrScaleFirst)) && hdr_scaling_on) begin
                    for (int b = 0; b < 8; b++) begin
                      if (item_data_q[8*b+:8] == 8'd0) begin
                        weight_zero_q <= 1'b1;
                      end
                    end
                  end
                end
              endcase
            end
          end
        endcase
      end
    end
  end

  // Form the sums that the final compares need
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_need_q <= '0;
      grid_q <= '0;
      blocks_need_q <= '0;
      cap_q <= '0;
      budget_short_q <= 1'b0;
    end else begin
      // Clear the cap with the frame, since a read error skips its sum
      if (start_i) begin
        budget_short_q <= (budget_bytes < DivW'(STREAM_HDR_BYTES));
        cap_q <= '0;
      end
      if (state_q == ST_CHECK_SUM) begin
        coef_need_q <= decoded_sum_q + SumW'({hdr_count, 4'b0});
        grid_q <= 16'(hdr_cols) * 16'(hdr_rows);
        blocks_need_q <= {1'b0, max_blocks_q} + 33'd8;
        cap_q <= (decode || caps_used) ? 32'd0 : (div_quotient & ~32'(CAP_ALIGN_BYTES - 1));
      end
    end
  end

  // Decide the outcome, decode checks in their fixed order
  logic magic_fail;
  logic range_fail;
  logic table_fail;
  logic coef_fail;
  logic weight_fail;
  logic budget_fail;
  logic lossless_fail;

  assign magic_fail = (hdr_word0_q[31:0] != STREAM_MAGIC) ||
      ((hdr_word0_q[47:32] != STREAM_VERSION) && !hdr_ts_syntax) ||
      (hdr_word0_q[63:48] != 16'(STREAM_HDR_BYTES));
  assign range_fail = (hdr_chroma > 8'd3) || (hdr_depth < 8'd8) || (hdr_depth > 8'd16) ||
      (hdr_quant > 8'd3) || (hdr_qp > 8'(QP_MAX)) || (hdr_count == 8'd0) ||
      (hdr_count > 8'(MAX_TILES)) || (grid_q != {8'd0, hdr_count}) || qp_fail_q || align_fail_q ||
      (hdr_ts_q != {7'd0, hdr_ts_syntax}) || (hdr_ts_syntax && (hdr_depth == 8'd16)) ||
      lossless_fail;
  assign table_fail = (hdr_table_id != cfg_i.table_id) ||
      (hdr_ts_syntax && (cfg_i.table_id[TABLE_VERSION_LSB+:TABLE_VERSION_W] == '0));
  assign coef_fail = (coef_need_q > SumW'(cfg_i.coef_size));
  assign weight_fail = weight_zero_q && (decode ? hdr_scaling_on : cfg_i.scaling_en);
  assign budget_fail = caps_used ? (budget_short_q || cap_bad_q || cap_over_q) :
      (budget_short_q || (cap_q < 32'd64) || (blocks_need_q > {1'b0, cap_q}));

  // Quantizer 3 goes with version 3 alone, which also fixes the start QP and the Rice range
  always_comb begin
    lossless_fail = (hdr_quant == 8'(QUANT_LOSSLESS)) != hdr_version_lossless;
    if (hdr_version_lossless) begin
      lossless_fail = lossless_fail || (hdr_qp != 8'(LOSSLESS_QP)) ||
          (hdr_rice_q < 8'(RICE_MIN)) || (hdr_rice_q > 8'(RICE_MAX));
    end else if (hdr_rice_q != 8'd0) begin
      lossless_fail = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_err_q   <= 1'b0;
      check_err_q  <= 1'b0;
      budget_err_q <= 1'b0;
      check_code_q <= CHK_NONE;
      lane_cfg_q   <= '0;
    end else begin
      if (start_i) begin
        read_err_q   <= 1'b0;
        check_err_q  <= 1'b0;
        budget_err_q <= 1'b0;
        check_code_q <= CHK_NONE;
        lane_cfg_q   <= cfg_i;
        // Lossless frames take the transform-skip syntax whatever CTRL[7] says
        if (!decode && (cfg_i.quant == QUANT_LOSSLESS)) begin
          lane_cfg_q.ts_en <= 1'b1;
        end
      end

      if ((state_q == ST_READ) && rd_item_valid_i &&
          (rd_item_i.kind != RD_ITEM_DATA) && (rd_item_i.kind != RD_ITEM_END)) begin
        read_err_q <= 1'b1;
      end

      if (state_q == ST_CHECK_COMPARE) begin
        if (decode) begin
          check_err_q <= 1'b1;
          if (magic_fail) begin
            check_code_q <= CHK_MAGIC;
          end else if (range_fail) begin
            check_code_q <= CHK_FIELD_RANGE;
          end else if (table_fail) begin
            check_code_q <= CHK_TABLE_ID;
          end else if (slot_fail_q) begin
            check_code_q <= CHK_SLOT_RANGE;
          end else if (coef_fail) begin
            check_code_q <= CHK_COEF_SIZE;
          end else if (weight_fail) begin
            check_code_q <= CHK_WEIGHT;
          end else begin
            check_err_q <= 1'b0;
          end

          lane_cfg_q.chroma <= chroma_e'(hdr_chroma[1:0]);
          lane_cfg_q.bit_depth <= hdr_depth[4:0];
          lane_cfg_q.quant <= quant_e'(hdr_quant[1:0]);
          lane_cfg_q.scaling_en <= hdr_scaling_on;
          lane_cfg_q.ts_en <= hdr_ts_syntax;
          lane_cfg_q.rice <= hdr_rice_q[RICE_W-1:0];
          lane_cfg_q.cap_table <= '0;
          lane_cfg_q.init_qp <= hdr_qp[QP_W-1:0];
          lane_cfg_q.width <= hdr_word1_q[15:0];
          lane_cfg_q.height <= hdr_word1_q[31:16];
          lane_cfg_q.tile_cols <= hdr_cols;
          lane_cfg_q.tile_rows <= hdr_rows;
          lane_cfg_q.tile_count <= hdr_count[TILE_CNT_W-1:0];
          lane_cfg_q.budget_bits <= hdr_budget_q;
        end else begin
          check_err_q  <= weight_fail;
          budget_err_q <= budget_fail;
          if (weight_fail) begin
            check_code_q <= CHK_WEIGHT;
          end else if (budget_fail) begin
            check_code_q <= CHK_BUDGET;
          end
        end
      end
    end
  end

  assign done_o = (state_q == ST_DONE);
  assign lane_cfg_o = lane_cfg_q;
  assign tile_count_o = lane_cfg_q.tile_count;
  assign cap_o = cap_q;
  assign cap_table_o = caps_used;
  assign read_err_o = read_err_q;
  assign check_err_o = check_err_q;
  assign budget_err_o = budget_err_q;
  assign check_code_o = check_code_q;

  `SCP_ASSERT_HANDSHAKE(rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `SCP_ASSERT(start_when_idle, start_i |-> (state_q == ST_IDLE))
  `SCP_ASSERT(one_table_write, tbl_we_o |-> item_valid_q)
  `SCP_ASSERT(no_abort_in_read, rd_abort_o |-> (state_q == ST_ABORT))
  `SCP_ASSERT(scan_read_port, tbl_re_o |-> caps_used && (scan_tile_q < cfg_i.tile_count))
  `SCP_ASSERT(cap_write_in_range, cap_we_o |-> ({1'b0, cap_waddr_o, 1'b0} < cfg_i.tile_count))
  `SCP_ASSERT(caps_before_done,
              done_o && caps_used && !read_err_q |-> caps_checked_q && !scan_s3_valid_q)
  `SCP_ASSERT(
      caps_inside_budget,
      done_o && caps_used && !read_err_q && !budget_err_q |-> cap_sum_q <= SumW'(budget_room_q))
  `SCP_ASSERT(no_table_cap, done_o && caps_used |-> (cap_q == '0))
  `SCP_ASSERT(no_cap_after_read_err, done_o && read_err_q |-> (cap_q == '0))
  `SCP_COVER(read_error_seen, (state_q == ST_ABORT))
  `SCP_COVER(cap_table_refused, done_o && caps_used && budget_err_q)
  `SCP_COVER(cap_table_taken, done_o && caps_used && !budget_err_q && !read_err_q)

endmodule
