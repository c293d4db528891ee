// Quantizer group and block item assembly

module scp_tcq_assemble
  import scp_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 6
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         tile_start_i,
    input  logic                         scaled_valid_i,
    input  tq_scaled_t                   scaled_i,
    input  logic                         meta_head_valid_i,
    input  block_meta_t                  meta_head_i,
    output logic                         meta_pop_o,
    input  logic        [MAX_GROUPS-1:0] flags_head_i,
    output logic                         flags_pop_o,
    output logic                         item_valid_o,
    input  logic                         item_ready_i,
    output tq_item_t                     item_o
);

  `include "scp_assert.svh"

  localparam int unsigned MetaW = $bits(block_meta_t);
  localparam int unsigned DataW = $bits(tq_item_t) - MetaW;

  // Scaled pair
  logic                     sc_valid;
  tq_lane_tag_t [1:0]       sc_tag;
  tq_mark_t                 sc_token;
  logic         [1:0][15:0] sc_abs;
  logic         [1:0][ 9:0] sc_residual;

  assign sc_valid    = scaled_valid_i;
  assign sc_token    = scaled_i.mark;
  assign sc_tag      = scaled_i.tag;
  assign sc_abs      = scaled_i.level_abs;
  assign sc_residual = scaled_i.residual;

  // Group accumulator and last position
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
  logic                                 found;
  logic        [      3:0]              last_n;
  logic        [POS_W-1:0]              last_x;
  logic        [POS_W-1:0]              last_y;
  block_meta_t                          meta_out;
  tq_item_t                             item_push;
  logic                                 push_group;
  logic                                 push_block;
  logic                                 out_push;
  logic                                 out_ready;
  logic                                 meta_pop;
  logic                                 flags_pop;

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
    meta_out = meta_head_i;
    // Patch in the final flags, because an early take pushed the meta with the
    // flags known at that time
    if (meta_head_i.cbf && !meta_head_i.no_block && block_pending_q) begin
      meta_out.cg_flags = flags_head_i;
    end
    if (meta_head_i.cbf && block_pending_q) begin
      meta_out.last_n = last_n_q;
      meta_out.last_x = last_x_q;
      meta_out.last_y = last_y_q;
    end else if (meta_head_i.cbf) begin
      meta_out.last_n = last_n;
      meta_out.last_x = last_x;
      meta_out.last_y = last_y;
    end
    // A transform-skip block has no last position. Its fields name the end of
    // the scan, so that the bound and the pool span cover every position.
    if (meta_head_i.cbf && meta_head_i.hdr.ts) begin
      meta_out.last_n = 4'd15;
      meta_out.last_x = POS_W'((6'd1 << meta_head_i.hdr.log2w) - 6'd1);
      meta_out.last_y = POS_W'((6'd1 << meta_head_i.hdr.log2h) - 6'd1);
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
  assign flags_pop = push_block && meta_head_i.cbf && !meta_head_i.no_block;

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

  assign meta_pop_o  = meta_pop;
  assign flags_pop_o = flags_pop;

  // Keep the block metadata and the group data in two FIFOs in lockstep, so
  // that each stays within the 4,096-bit limit that synthesis puts on a flop
  // array
  logic meta_in_ready;
  logic meta_out_valid;
  logic [$clog2(OUT_DEPTH+1)-1:0] meta_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] unused_out_count;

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

  logic unused_marks;
  assign unused_marks = ^{sc_token.walk_flag, sc_token.final_item};

  `SCP_ASSERT(out_room, out_push |-> out_ready)
  `SCP_ASSERT(meta_present, out_push |-> meta_head_valid_i)
  `SCP_ASSERT(single_push,
              !(block_pending_q && sc_valid && (sc_token.group_end || sc_token.kind == TOKEN_SOLO)))
  `SCP_ASSERT(last_found, push_group && sc_token.last_group && !meta_head_i.hdr.ts |-> found)
  `SCP_ASSERT(
      ts_every_group,
      push_block && meta_head_i.cbf && meta_head_i.hdr.ts |-> 32'(meta_head_i.last_group) + 1 == 32'(meta_head_i.hdr.stored >> 4))

endmodule
