// Quantizer issue, scaling lanes and group assembly

module scp_tcq_quant
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::tap_t;
#(
    parameter int unsigned OUT_DEPTH = 6
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 tile_start_i,
    input  logic         [             2:0][7:0][8*WEIGHT_W-1:0] weights_i,
    input  logic         [        QP_W-1:0]                      qp_i,
    input  logic                                                 block_held_i,
    input  logic                                                 rec_valid_i,
    input  logic                                                 rec_done_i,
    input  logic                                                 flags_live_i,
    input  logic                                                 flags_final_i,
    output logic                                                 rec_take_o,
    input  block_hdr_t                                           rec_hdr_i,
    input  logic         [  MAP_ADDR_W-1:0]                      rec_base_i,
    input  logic         [ POOL_ADDR_W-1:0]                      rec_word_i,
    input  logic                                                 rec_last_i,
    input  logic         [  MAX_GROUPS-1:0]                      rec_flags_i,
    input  logic                                                 rec_cbf_i,
    input  logic         [ GROUP_IDX_W-1:0]                      rec_group_i,
    input  logic         [             2:0]                      rec_group_x_i,
    input  logic         [             2:0]                      rec_group_y_i,
    input  logic         [            14:0]                      rec_qs_i,
    input  logic         [             5:0]                      rec_shift9_i,
    input  logic                                                 final_valid_i,
    input  tile_status_t                                         final_status_i,
    output logic                                                 final_take_o,
    output logic                                                 tile_last_o,
    output logic                                                 group_re_o,
    output logic         [ POOL_ADDR_W-1:0]                      group_addr_o,
    input  logic         [GROUP_WORD_W-1:0]                      group_data_i,
    output logic         [  MAP_ADDR_W-1:0]                      map_addr_o,
    input  logic         [ POOL_ADDR_W-1:0]                      map_word_i,
    output logic                                                 free_valid_o,
    output logic         [ POOL_ADDR_W-1:0]                      free_word_o,
    output logic                                                 item_valid_o,
    input  logic                                                 item_ready_i,
    output tq_item_t                                             item_o,
    output logic         [             1:0]                      perf_coefs_o,
    output logic                                                 perf_eligible_o,
    input  logic                                                 tcq_i,
    input  logic                                                 take_ok_i,
    output logic                                                 tap_valid_o,
    output tap_t                                                 tap_o
);

  `include "scp_assert.svh"

  localparam int unsigned CreditW = $clog2(OUT_DEPTH + 3);
  localparam int unsigned MetaDepth = 2 * OUT_DEPTH;

  // Raster index inside a group of each scan position
  localparam logic [3:0] RasterOfScan[16] = '{
      4'd0,
      4'd4,
      4'd1,
      4'd8,
      4'd5,
      4'd2,
      4'd12,
      4'd9,
      4'd6,
      4'd3,
      4'd13,
      4'd10,
      4'd7,
      4'd14,
      4'd11,
      4'd15
  };

  typedef enum logic [1:0] {
    TOKEN_PAIR = 2'd0,
    TOKEN_ZERO = 2'd1,
    TOKEN_SOLO = 2'd2
  } token_kind_e;

  typedef struct packed {
    token_kind_e            kind;
    logic                   group_end;
    logic                   block_end;
    logic                   last_group;
    logic                   walk_flag;
    logic                   final_item;
    logic [GROUP_IDX_W-1:0] group;
    logic [2:0]             x;
    logic [2:0]             y;
  } mark_t;

  typedef struct packed {
    mark_t       mark;
    logic [2:0]  pair;
    logic [2:0]  log2w;
    logic [2:0]  log2h;
    logic [1:0]  comp;
    logic [14:0] qs;
    logic [5:0]  shift9;
  } token_t;

  typedef struct packed {
    logic       neg;
    logic [3:0] raster;
    logic [3:0] scan;
  } lane_tag_t;

  typedef struct packed {
    mark_t       mark;
    logic [14:0] qs;
    logic [5:0]  shift9;
  } stage_t;

  typedef struct packed {
    mark_t     mark;
    lane_tag_t lane;
  } side_t;

  // Block facts that the trellis needs with each step
  typedef struct packed {
    logic [QP_W-1:0]        qp;
    logic [GROUP_IDX_W-1:0] start_group;
    logic [2:0]             log2w;
    logic [2:0]             log2h;
    logic [1:0]             comp;
    logic [10:0]            stored;
  } blk_info_t;

  localparam int unsigned SideW = $bits(side_t);
  localparam int unsigned LaneTagW = $bits(lane_tag_t);

  // Active block
  logic                    active_q;
  logic  [            2:0] blk_log2w_q;
  logic  [            2:0] blk_log2h_q;
  comp_e                   blk_comp_q;
  logic  [ MAP_ADDR_W-1:0] blk_base_q;
  logic  [POOL_ADDR_W-1:0] word_q;
  logic  [ MAX_GROUPS-1:0] blk_flags_q;
  logic  [GROUP_IDX_W-1:0] blk_group_q;
  logic                    blk_last_q;
  logic  [           14:0] blk_qs_q;
  logic  [            5:0] blk_shift9_q;
  logic  [       QP_W-1:0] blk_qp_q;
  logic  [           10:0] blk_stored_q;
  logic  [            1:0] width_log_q;
  logic  [            1:0] height_log_q;
  logic  [GROUP_IDX_W-1:0] group_q;
  logic  [            2:0] x_q;
  logic  [            2:0] y_q;
  logic  [            2:0] pair_q;
  logic                    prev_end_q;
  logic  [    CreditW-1:0] reserved_q;

  logic  [            2:0] step_x;
  logic  [            2:0] step_y;
  logic                    group_coded;
  logic  [            1:0] need;
  logic                    room;
  logic                    room_solo;
  logic                    issue_pair;
  logic                    issue_zero;
  logic                    group_done;
  logic                    block_done;
  logic                    take_coded;
  logic                    take_solo;
  logic                    issue_final;
  logic  [            1:0] rec_width_log;
  logic  [            1:0] rec_height_log;
  logic                    out_pop;
  logic                    out_push;
  logic                    out_ready;

  function automatic logic [1:0] groups_log(input logic [2:0] log2_size);
    return (log2_size > 3'd5) ? 2'd3 : 2'(log2_size - 3'd2);
  endfunction

  assign rec_width_log  = groups_log(rec_hdr_i.log2w);
  assign rec_height_log = groups_log(rec_hdr_i.log2h);

  scp_tcq_scan_step u_step (
      .width_log_i (width_log_q),
      .height_log_i(height_log_q),
      .x_i         (x_q),
      .y_i         (y_q),
      .x_o         (step_x),
      .y_o         (step_y)
  );

  // Reserve output slots before a group or block item is started
  assign group_coded = blk_flags_q[group_q] || tcq_i;
  assign need = (pair_q != '0) ? 2'd0 : ((group_q == '0) ? 2'd2 : 2'd1);
  assign room = (32'(reserved_q) + 32'(need) <= OUT_DEPTH);
  assign room_solo = (32'(reserved_q) + 1 <= OUT_DEPTH);

  assign issue_pair = active_q && group_coded && room;
  assign issue_zero = active_q && !group_coded && room;
  assign group_done = (issue_pair && pair_q == 3'd7) || issue_zero;
  assign block_done = group_done && (group_q == '0);

  // A single-token block must not follow a block end at once, because the
  // block item of that end is still being written in the next cycle
  assign take_coded = rec_valid_i && rec_cbf_i && (!active_q || block_done)
      && (!tcq_i || take_ok_i);
  assign take_solo = rec_valid_i && !rec_cbf_i && !active_q && !prev_end_q && room_solo;
  assign issue_final = final_valid_i && !rec_valid_i && !active_q && !prev_end_q && room_solo;

  assign rec_take_o = take_coded || take_solo;
  assign final_take_o = issue_final;
  assign tile_last_o = (block_done && blk_last_q) || (take_solo && rec_last_i) || issue_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      blk_log2w_q  <= '0;
      blk_log2h_q  <= '0;
      blk_comp_q   <= COMP_Y;
      blk_base_q   <= '0;
      word_q       <= '0;
      blk_flags_q  <= '0;
      blk_group_q  <= '0;
      blk_last_q   <= 1'b0;
      blk_qs_q     <= '0;
      blk_shift9_q <= '0;
      blk_qp_q     <= '0;
      blk_stored_q <= '0;
      width_log_q  <= '0;
      height_log_q <= '0;
      group_q      <= '0;
      x_q          <= '0;
      y_q          <= '0;
      pair_q       <= '0;
      prev_end_q   <= 1'b0;
    end else if (tile_start_i) begin
      active_q   <= 1'b0;
      pair_q     <= '0;
      prev_end_q <= 1'b0;
    end else begin
      prev_end_q <= block_done;
      if (issue_pair) begin
        pair_q <= pair_q + 3'd1;
      end
      if (group_done) begin
        group_q <= group_q - 1'b1;
        x_q     <= step_x;
        y_q     <= step_y;
        word_q  <= map_word_i;
        if (group_q == '0) begin
          active_q <= 1'b0;
        end
      end
      if (flags_live_i) begin
        blk_flags_q <= rec_flags_i;
      end
      if (take_coded) begin
        active_q     <= 1'b1;
        blk_log2w_q  <= rec_hdr_i.log2w;
        blk_log2h_q  <= rec_hdr_i.log2h;
        blk_comp_q   <= rec_hdr_i.comp;
        blk_base_q   <= rec_base_i;
        word_q       <= rec_word_i;
        blk_flags_q  <= rec_flags_i;
        blk_group_q  <= rec_group_i;
        blk_last_q   <= rec_last_i;
        blk_qs_q     <= rec_qs_i;
        blk_shift9_q <= rec_shift9_i;
        blk_qp_q     <= qp_i;
        blk_stored_q <= rec_hdr_i.stored;
        width_log_q  <= rec_width_log;
        height_log_q <= rec_height_log;
        group_q      <= rec_group_i;
        x_q          <= rec_group_x_i;
        y_q          <= rec_group_y_i;
        pair_q       <= '0;
      end
    end
  end

  // Read a coded group once, before its first pair. The next group's pool
  // word is looked up in the map while this one is quantized.
  assign group_re_o = issue_pair && (pair_q == '0);
  assign group_addr_o = word_q;
  assign map_addr_o = blk_base_q + MAP_ADDR_W'({step_y, 3'b000} >> (2'd3 - width_log_q))
      + MAP_ADDR_W'(step_x);

  // Free each group's word once it is done
  assign free_valid_o = group_done;
  assign free_word_o  = word_q;

  // Output reservations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q
          + ((issue_pair || issue_zero) ? CreditW'(need) : '0)
          + ((take_solo || issue_final) ? CreditW'(1) : '0)
          - (out_pop ? CreditW'(1) : '0);
    end
  end

  // Block metadata in issue order
  block_meta_t                           meta_push;
  block_meta_t                           meta_head;
  logic                                  meta_push_valid;
  logic                                  meta_push_ready;
  logic                                  meta_head_valid;
  logic                                  meta_pop;
  logic        [$clog2(MetaDepth+1)-1:0] unused_meta_count;
  logic        [$clog2(OUT_DEPTH+1)-1:0] unused_out_count;

  always_comb begin
    meta_push           = '0;
    meta_push.qp        = qp_i;
    meta_push.tile_last = 1'b1;
    meta_push.no_block  = 1'b1;
    meta_push.status    = final_status_i;
    if (!issue_final) begin
      meta_push.hdr        = rec_hdr_i;
      meta_push.cbf        = rec_cbf_i;
      meta_push.cg_flags   = rec_flags_i;
      meta_push.last_group = rec_cbf_i ? rec_group_i : '0;
      meta_push.tile_last  = rec_last_i;
      meta_push.no_block   = 1'b0;
      meta_push.status     = '0;
    end
  end

  assign meta_push_valid = take_coded || take_solo || issue_final;

  scp_fifo #(
      .DEPTH(MetaDepth),
      .WIDTH($bits(block_meta_t))
  ) u_meta_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (meta_push_valid),
      .in_ready_o (meta_push_ready),
      .in_data_i  (meta_push),
      .out_valid_o(meta_head_valid),
      .out_ready_i(meta_pop),
      .out_data_o (meta_head),
      .count_o    (unused_meta_count)
  );

  // Final group flags of coded blocks, in block order
  logic                           flags_push;
  logic                           flags_push_ready;
  logic                           flags_head_valid;
  logic [         MAX_GROUPS-1:0] flags_head;
  logic                           flags_pop;
  logic [$clog2(MetaDepth+1)-1:0] unused_flags_count;

  assign flags_push = (take_coded && rec_done_i) || flags_final_i;

  scp_fifo #(
      .DEPTH(MetaDepth),
      .WIDTH(MAX_GROUPS)
  ) u_flags_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (flags_push),
      .in_ready_o (flags_push_ready),
      .in_data_i  (rec_flags_i),
      .out_valid_o(flags_head_valid),
      .out_ready_i(flags_pop),
      .out_data_o (flags_head),
      .count_o    (unused_flags_count)
  );

  // Token and pool data
  logic   t1_valid_q;
  token_t t1_token_q;
  token_t token;

  always_comb begin
    token                 = '0;
    token.pair            = pair_q;
    token.mark.group_end  = group_done;
    token.mark.block_end  = block_done;
    token.mark.last_group = (group_q == blk_group_q);
    token.mark.walk_flag  = blk_flags_q[group_q];
    token.mark.final_item = issue_final;
    token.mark.group      = group_q;
    token.mark.x          = x_q;
    token.mark.y          = y_q;
    token.log2w           = blk_log2w_q;
    token.log2h           = blk_log2h_q;
    token.comp            = blk_comp_q;
    token.qs              = blk_qs_q;
    token.shift9          = blk_shift9_q;
    if (issue_zero) begin
      token.mark.kind = TOKEN_ZERO;
    end else if (take_solo || issue_final) begin
      token.mark.kind = TOKEN_SOLO;
    end else begin
      token.mark.kind = TOKEN_PAIR;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= (issue_pair || issue_zero || take_solo || issue_final) && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    t1_token_q <= token;
  end

  blk_info_t t1_info_q;
  blk_info_t t2_info_q;
  blk_info_t t3_info_q;
  blk_info_t t4_info_q;

  always_ff @(posedge clk_i) begin
    t1_info_q.qp          <= blk_qp_q;
    t1_info_q.start_group <= blk_group_q;
    t1_info_q.log2w       <= blk_log2w_q;
    t1_info_q.log2h       <= blk_log2h_q;
    t1_info_q.comp        <= blk_comp_q;
    t1_info_q.stored      <= blk_stored_q;
    t2_info_q             <= t1_info_q;
    t3_info_q             <= t2_info_q;
    t4_info_q             <= t3_info_q;
  end

  // Pick two coefficients and their weights
  logic                  t2_valid_q;
  stage_t                t2_token_q;
  lane_tag_t [1:0]       t2_tag_q;
  logic      [1:0][15:0] t2_abs_q;
  logic      [1:0][ 7:0] t2_weight_q;
  logic                  t3_valid_q;
  stage_t                t3_token_q;
  lane_tag_t [1:0]       t3_tag_q;
  logic      [1:0][15:0] t3_abs_q;
  logic      [1:0][16:0] t3_recip_q;
  logic      [1:0][ 7:0] t3_weight_q;
  logic      [1:0][15:0] t4_abs_q;
  logic      [1:0][ 7:0] t4_weight_q;
  logic                  t4_valid_q;
  stage_t                t4_token_q;
  lane_tag_t [1:0]       t4_tag_q;
  logic      [1:0][31:0] t4_scaled_q;

  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
    logic [3:0] scan;
    logic [3:0] raster;
    logic [15:0] coef;
    logic [4:0] pos_x;
    logic [4:0] pos_y;
    logic [2:0] row;
    logic [2:0] column;
    logic [16:0] recip;

    logic [7:0][8*WEIGHT_W-1:0] matrix;

    always_comb begin
      unique case (t1_token_q.comp)
        2'd1:    matrix = weights_i[1];
        2'd2:    matrix = weights_i[2];
        default: matrix = weights_i[0];
      endcase
    end

    assign scan = 4'(4'd15 - {t1_token_q.pair, 1'b0} - 4'(lane));
    assign raster = RasterOfScan[scan];
    assign coef = group_data_i[raster[3:2]*ROW_WORD_W+raster[1:0]*COEF_W+:COEF_W];
    assign pos_x = {t1_token_q.mark.x, raster[1:0]};
    assign pos_y = {t1_token_q.mark.y, raster[3:2]};
    assign row = 3'({pos_y, 3'b000} >> t1_token_q.log2h);
    assign column = 3'({pos_x, 3'b000} >> t1_token_q.log2w);

    always_ff @(posedge clk_i) begin
      t2_tag_q[lane].neg    <= coef[15];
      t2_tag_q[lane].raster <= raster;
      t2_tag_q[lane].scan   <= scan;
      t2_abs_q[lane]        <= coef[15] ? 16'(-coef) : coef;
      t2_weight_q[lane]     <= matrix[row][column*8+:8];
    end

    scp_tcq_recip_rom u_recip_rom (
        .weight_i(t2_weight_q[lane]),
        .recip_o (recip)
    );

    always_ff @(posedge clk_i) begin
      t3_tag_q[lane] <= t2_tag_q[lane];
      t3_abs_q[lane] <= t2_abs_q[lane];
      t3_recip_q[lane] <= recip;
      t3_weight_q[lane] <= t2_weight_q[lane];
      t4_abs_q[lane] <= t3_abs_q[lane];
      t4_weight_q[lane] <= t3_weight_q[lane];
      t4_tag_q[lane] <= t3_tag_q[lane];
      t4_scaled_q[lane] <= 32'(t3_abs_q[lane] * t3_recip_q[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    t2_token_q.mark   <= t1_token_q.mark;
    t2_token_q.qs     <= t1_token_q.qs;
    t2_token_q.shift9 <= t1_token_q.shift9;
    t3_token_q        <= t2_token_q;
    t4_token_q        <= t3_token_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
      t3_valid_q <= 1'b0;
      t4_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q;
      t3_valid_q <= t2_valid_q;
      t4_valid_q <= t3_valid_q;
    end
  end

  // Hand every token to the trellis, which runs on the TCQ quantizer only
  assign tap_valid_o = t4_valid_q;

  always_comb begin
    tap_o             = '0;
    tap_o.pair        = (t4_token_q.mark.kind == TOKEN_PAIR);
    tap_o.solo        = (t4_token_q.mark.kind == TOKEN_SOLO) && !t4_token_q.mark.final_item;
    tap_o.final_item  = t4_token_q.mark.final_item;
    tap_o.block_end   = t4_token_q.mark.block_end;
    tap_o.group       = t4_token_q.mark.group;
    tap_o.group_x     = t4_token_q.mark.x;
    tap_o.group_y     = t4_token_q.mark.y;
    tap_o.walk_flag   = t4_token_q.mark.walk_flag;
    tap_o.log2w       = t4_info_q.log2w;
    tap_o.log2h       = t4_info_q.log2h;
    tap_o.comp        = t4_info_q.comp;
    tap_o.qp          = t4_info_q.qp;
    tap_o.start_group = t4_info_q.start_group;
    tap_o.stored      = t4_info_q.stored;
    for (int lane = 0; lane < 2; lane++) begin
      tap_o.raster[lane] = t4_tag_q[lane].raster;
      tap_o.scan[lane]   = t4_tag_q[lane].scan;
      tap_o.neg[lane]    = t4_tag_q[lane].neg;
      tap_o.abs[lane]    = t4_abs_q[lane];
      tap_o.weight[lane] = t4_weight_q[lane];
      tap_o.scaled[lane] = t4_scaled_q[lane];
    end
  end

  // Scale and round both lanes
  logic                  sc_valid;
  side_t                 sc_side;
  lane_tag_t             sc_tag1;
  logic      [1:0][15:0] sc_abs;
  logic      [1:0][ 9:0] sc_residual;
  logic      [1:0]       unused_nonzero;
  logic                  unused_valid1;

  scp_tcq_scaler #(
      .SIDE_W(SideW)
  ) u_scaler0 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (t4_valid_q),
      .scaled_i   (t4_scaled_q[0]),
      .qs_i       (t4_token_q.qs),
      .shift9_i   (t4_token_q.shift9),
      .neg_i      (t4_tag_q[0].neg),
      .side_i     ({t4_token_q.mark, t4_tag_q[0]}),
      .valid_o    (sc_valid),
      .level_abs_o(sc_abs[0]),
      .residual_o (sc_residual[0]),
      .nonzero_o  (unused_nonzero[0]),
      .side_o     (sc_side)
  );

  scp_tcq_scaler #(
      .SIDE_W(LaneTagW)
  ) u_scaler1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (t4_valid_q),
      .scaled_i   (t4_scaled_q[1]),
      .qs_i       (t4_token_q.qs),
      .shift9_i   (t4_token_q.shift9),
      .neg_i      (t4_tag_q[1].neg),
      .side_i     (t4_tag_q[1]),
      .valid_o    (unused_valid1),
      .level_abs_o(sc_abs[1]),
      .residual_o (sc_residual[1]),
      .nonzero_o  (unused_nonzero[1]),
      .side_o     (sc_tag1)
  );

  // Assemble groups and block items
  logic        [     15:0][LEVEL_W-1:0] acc_level_q;
  logic        [     15:0][        9:0] acc_residual_q;
  logic        [     15:0]              acc_neg_q;
  logic                                 found_q;
  logic        [      3:0]              last_n_q;
  logic        [POS_W-1:0]              last_x_q;
  logic        [POS_W-1:0]              last_y_q;
  logic                                 block_pending_q;

  logic        [     15:0][LEVEL_W-1:0] merged_level;
  logic        [     15:0][        9:0] merged_residual;
  logic        [     15:0]              merged_neg;
  lane_tag_t   [      1:0]              sc_tag;
  mark_t                                sc_token;
  logic                                 found;
  logic        [      3:0]              last_n;
  logic        [POS_W-1:0]              last_x;
  logic        [POS_W-1:0]              last_y;
  block_meta_t                          meta_out;
  tq_item_t                             item_push;
  logic                                 push_group;
  logic                                 push_block;

  assign sc_token  = sc_side.mark;
  assign sc_tag[0] = sc_side.lane;
  assign sc_tag[1] = sc_tag1;

  always_comb begin
    merged_level    = acc_level_q;
    merged_residual = acc_residual_q;
    merged_neg      = acc_neg_q;
    found           = found_q && !block_pending_q;
    last_n          = last_n_q;
    last_x          = last_x_q;
    last_y          = last_y_q;
    for (int lane = 0; lane < 2; lane++) begin
      merged_level[sc_tag[lane].raster] = sc_tag[lane].neg ? 16'(-sc_abs[lane]) : sc_abs[lane];
      merged_residual[sc_tag[lane].raster] = sc_residual[lane];
      merged_neg[sc_tag[lane].raster] = sc_tag[lane].neg;
      if (sc_valid && sc_token.kind == TOKEN_PAIR && sc_token.last_group && !found
          && sc_abs[lane] != '0) begin
        found  = 1'b1;
        last_n = sc_tag[lane].scan;
        last_x = {sc_token.x, sc_tag[lane].raster[1:0]};
        last_y = {sc_token.y, sc_tag[lane].raster[3:2]};
      end
    end
  end

  // The block item follows its group 0, while the next block may already be
  // searching for its last position, so it takes the registered position
  always_comb begin
    meta_out = meta_head;
    // Patch in the final flags, because an early take pushed the meta with the
    // flags known at that time
    if (meta_head.cbf && !meta_head.no_block && block_pending_q) begin
      meta_out.cg_flags = flags_head;
    end
    if (meta_head.cbf && block_pending_q) begin
      meta_out.last_n = last_n_q;
      meta_out.last_x = last_x_q;
      meta_out.last_y = last_y_q;
    end else if (meta_head.cbf) begin
      meta_out.last_n = last_n;
      meta_out.last_x = last_x;
      meta_out.last_y = last_y;
    end
  end

  assign push_group = sc_valid && sc_token.group_end
      && (sc_token.kind == TOKEN_PAIR || sc_token.kind == TOKEN_ZERO);
  assign push_block = block_pending_q || (sc_valid && sc_token.kind == TOKEN_SOLO);

  always_comb begin
    item_push = '0;
    item_push.meta = meta_out;
    if (push_block) begin
      item_push.kind = TQ_ITEM_BLOCK;
    end else begin
      item_push.kind  = TQ_ITEM_GROUP;
      item_push.group = sc_token.group;
      if (sc_token.kind == TOKEN_PAIR) begin
        item_push.levels    = merged_level;
        item_push.residuals = merged_residual;
        item_push.coef_neg  = merged_neg;
      end
    end
  end

  assign out_push  = push_group || push_block;
  assign meta_pop  = push_block;
  assign flags_pop = push_block && meta_head.cbf && !meta_head.no_block;

  always_ff @(posedge clk_i) begin
    if (sc_valid && sc_token.kind == TOKEN_PAIR) begin
      acc_level_q    <= merged_level;
      acc_residual_q <= merged_residual;
      acc_neg_q      <= merged_neg;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q         <= 1'b0;
      last_n_q        <= '0;
      last_x_q        <= '0;
      last_y_q        <= '0;
      block_pending_q <= 1'b0;
    end else if (tile_start_i) begin
      found_q         <= 1'b0;
      block_pending_q <= 1'b0;
    end else begin
      found_q         <= found;
      last_n_q        <= last_n;
      last_x_q        <= last_x;
      last_y_q        <= last_y;
      block_pending_q <= sc_valid && sc_token.block_end;
    end
  end

  // Keep the block metadata and the group data in two FIFOs in lockstep, so
  // that each stays within the 4,096-bit limit that synthesis puts on a flop
  // array
  localparam int unsigned MetaW = $bits(block_meta_t);
  localparam int unsigned DataW = $bits(tq_item_t) - MetaW;

  logic meta_in_ready;
  logic meta_out_valid;
  logic [$clog2(OUT_DEPTH+1)-1:0] meta_count;

  scp_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(DataW)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (item_push[$bits(tq_item_t)-1:MetaW]),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .out_data_o (item_o[$bits(tq_item_t)-1:MetaW]),
      .count_o    (unused_out_count)
  );

  scp_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(MetaW)
  ) u_out_meta_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (meta_in_ready),
      .in_data_i  (item_push[MetaW-1:0]),
      .out_valid_o(meta_out_valid),
      .out_ready_i(item_ready_i),
      .out_data_o (item_o[MetaW-1:0]),
      .count_o    (meta_count)
  );

  `SCP_ASSERT(
      out_fifos_in_step,
      (meta_count == unused_out_count) && (meta_in_ready == out_ready) && (meta_out_valid == item_valid_o))

  assign out_pop = item_valid_o && item_ready_i;

  logic unused_marks;
  assign unused_marks = ^{sc_token.walk_flag, sc_token.final_item};

  // Performance counts
  assign perf_coefs_o = issue_pair ? 2'd2 : 2'd0;
  assign perf_eligible_o = (active_q || rec_valid_i || block_held_i)
      && ((active_q && pair_q != '0) || (room_solo && (!active_q || room)));

  `SCP_ASSERT(out_room, out_push |-> out_ready)
  `SCP_ASSERT(meta_room, meta_push_valid |-> meta_push_ready)
  `SCP_ASSERT(flags_room, flags_push |-> flags_push_ready)
  `SCP_ASSERT(flags_present, flags_pop |-> flags_head_valid)
  `SCP_ASSERT(flags_live_active, flags_live_i |-> active_q)
  `SCP_ASSERT(single_flags_push, !(take_coded && rec_done_i && flags_final_i))
  `SCP_ASSERT(meta_present, out_push |-> meta_head_valid)
  `SCP_ASSERT(single_push,
              !(block_pending_q && sc_valid && (sc_token.group_end || sc_token.kind == TOKEN_SOLO)))
  `SCP_ASSERT(last_found, push_group && sc_token.last_group |-> found)
  `SCP_ASSERT(reserved_bound, 32'(reserved_q) <= OUT_DEPTH)
  `SCP_ASSERT(coded_last_group, take_coded |-> rec_flags_i[rec_group_i])
  `SCP_ASSERT(shift_in_range, issue_pair |-> (blk_shift9_q >= 6'd10 && blk_shift9_q <= 6'd32))
  `SCP_COVER(zero_group, issue_zero)
  `SCP_COVER(back_to_back, take_coded && active_q)

endmodule
