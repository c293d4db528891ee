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
    input  logic         [ GROUP_IDX_W-1:0]                      rec_top_i,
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
    input  logic                                                 map_we_i,
    input  logic         [  MAP_ADDR_W-1:0]                      map_waddr_i,
    input  logic         [ POOL_ADDR_W-1:0]                      map_wdata_i,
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
    output tap_t                                                 tap_o,
    output logic                                                 trellis_take_o
);

  `include "scp_assert.svh"

  localparam int unsigned CreditW = $clog2(OUT_DEPTH + 3);
  localparam int unsigned MetaDepth = 2 * OUT_DEPTH;

  // Active block
  logic                    active_q;
  logic  [            2:0] blk_log2w_q;
  logic  [            2:0] blk_log2h_q;
  comp_e                   blk_comp_q;
  logic  [ MAP_ADDR_W-1:0] blk_base_q;
  logic  [POOL_ADDR_W-1:0] word_q;
  logic  [ MAX_GROUPS-1:0] blk_flags_q;
  logic  [GROUP_IDX_W-1:0] blk_group_q;
  logic  [GROUP_IDX_W-1:0] blk_top_q;
  logic                    blk_ts_q;
  logic                    reached;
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
  logic  [ MAP_ADDR_W-1:0] map_addr;
  logic  [POOL_ADDR_W-1:0] map_word;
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

  // Reserve output slots before a group or block item is started. The trellis
  // needs every group from the first coded one down, a transform-skip block
  // only its coded ones.
  assign group_coded = blk_flags_q[group_q] || (tcq_i && !blk_ts_q);
  assign need = (pair_q != '0) ? 2'd0 : ((group_q == '0) ? 2'd2 : 2'd1);
  assign room = (32'(reserved_q) + 32'(need) <= OUT_DEPTH);
  assign room_solo = (32'(reserved_q) + 1 <= OUT_DEPTH);

  // A transform-skip block can begin with an uncoded group. Its item must not
  // meet the block item of the block before, which is written in the cycle
  // after that block's end.
  assign issue_pair = active_q && group_coded && room;
  assign issue_zero = active_q && !group_coded && room && !prev_end_q;
  assign group_done = (issue_pair && pair_q == 3'd7) || issue_zero;
  assign block_done = group_done && (group_q == '0);

  // A single-token block must not follow a block end at once, because the
  // block item of that end is still being written in the next cycle
  assign take_coded = rec_valid_i && rec_cbf_i && (!active_q || block_done)
      && (!tcq_i || take_ok_i || rec_hdr_i.ts);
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
      blk_top_q    <= '0;
      blk_ts_q     <= 1'b0;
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
        word_q  <= map_word;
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
        blk_top_q    <= rec_top_i;
        blk_ts_q     <= rec_hdr_i.ts;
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
  assign map_addr = blk_base_q + MAP_ADDR_W'({step_y, 3'b000} >> (2'd3 - width_log_q))
      + MAP_ADDR_W'(step_x);

  scp_tcq_map u_map (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (map_we_i),
      .waddr_i(map_waddr_i),
      .wdata_i(map_wdata_i),
      .raddr_i(map_addr),
      .rdata_o(map_word)
  );

  // Free each group's word once it is done. The group walk has already freed
  // the words of a transform-skip block's groups ahead of its first coded one.
  assign reached = !blk_ts_q || (group_q <= blk_top_q);
  assign free_valid_o = group_done && reached;
  assign free_word_o = word_q;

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

  // Block metadata in issue order. A coded block's group flags are taken from the flags FIFO
  // when its block item leaves, and an uncoded block has none, so this FIFO leaves them out.
  typedef struct packed {
    block_hdr_t             hdr;
    logic [QP_W-1:0]        qp;
    logic                   cbf;
    logic [GROUP_IDX_W-1:0] last_group;
    logic                   no_block;
    logic                   tile_last;
    tile_status_t           status;
  } meta_entry_t;

  meta_entry_t                           meta_push;
  meta_entry_t                           meta_entry;
  block_meta_t                           meta_head;
  logic                                  meta_push_valid;
  logic                                  meta_push_ready;
  logic                                  meta_head_valid;
  logic                                  meta_pop;
  logic        [$clog2(MetaDepth+1)-1:0] unused_meta_count;

  always_comb begin
    meta_push           = '0;
    meta_push.qp        = qp_i;
    meta_push.tile_last = 1'b1;
    meta_push.no_block  = 1'b1;
    meta_push.status    = final_status_i;
    if (!issue_final) begin
      meta_push.hdr        = rec_hdr_i;
      meta_push.cbf        = rec_cbf_i;
      meta_push.last_group = rec_cbf_i ? rec_group_i : '0;
      meta_push.tile_last  = rec_last_i;
      meta_push.no_block   = 1'b0;
      meta_push.status     = '0;
    end
  end

  assign meta_push_valid = take_coded || take_solo || issue_final;

  scp_fifo #(
      .DEPTH(MetaDepth),
      .WIDTH($bits(meta_entry_t))
  ) u_meta_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (meta_push_valid),
      .in_ready_o (meta_push_ready),
      .in_data_i  (meta_push),
      .out_valid_o(meta_head_valid),
      .out_ready_i(meta_pop),
      .out_data_o (meta_entry),
      .count_o    (unused_meta_count)
  );

  always_comb begin
    meta_head            = '0;
    meta_head.hdr        = meta_entry.hdr;
    meta_head.qp         = meta_entry.qp;
    meta_head.cbf        = meta_entry.cbf;
    meta_head.last_group = meta_entry.last_group;
    meta_head.no_block   = meta_entry.no_block;
    meta_head.tile_last  = meta_entry.tile_last;
    meta_head.status     = meta_entry.status;
  end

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
  logic      t1_valid_q;
  tq_token_t t1_token_q;
  tq_token_t token;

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

  logic t1_flat_q;

  always_ff @(posedge clk_i) begin
    t1_token_q <= token;
    t1_flat_q  <= blk_ts_q;
  end

  tq_blk_info_t t1_info_q;

  // Take an uncoded block's stored count from its record, because it never loads the block
  // registers and the trellis counts every block's coefficients for the retirement lag
  always_ff @(posedge clk_i) begin
    t1_info_q.qp          <= blk_qp_q;
    t1_info_q.start_group <= blk_group_q;
    t1_info_q.log2w       <= blk_log2w_q;
    t1_info_q.log2h       <= blk_log2h_q;
    t1_info_q.comp        <= blk_comp_q;
    t1_info_q.stored      <= take_solo ? rec_hdr_i.stored : blk_stored_q;
  end

  // Pick, weigh and scale two coefficients a cycle
  logic       scaled_valid;
  tq_scaled_t scaled;

  scp_tcq_lanes u_lanes (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weights_i     (weights_i),
      .group_data_i  (group_data_i),
      .valid_i       (t1_valid_q),
      .token_i       (t1_token_q),
      .info_i        (t1_info_q),
      .flat_i        (t1_flat_q),
      .tap_valid_o   (tap_valid_o),
      .tap_o         (tap_o),
      .scaled_valid_o(scaled_valid),
      .scaled_o      (scaled)
  );

  // Assemble groups and block items
  scp_tcq_assemble #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_assemble (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tile_start_i     (tile_start_i),
      .scaled_valid_i   (scaled_valid),
      .scaled_i         (scaled),
      .meta_head_valid_i(meta_head_valid),
      .meta_head_i      (meta_head),
      .meta_pop_o       (meta_pop),
      .flags_head_i     (flags_head),
      .flags_pop_o      (flags_pop),
      .item_valid_o     (item_valid_o),
      .item_ready_i     (item_ready_i),
      .item_o           (item_o)
  );

  assign out_pop = item_valid_o && item_ready_i;

  // Take survivor words for trellis blocks only
  assign trellis_take_o = tcq_i && take_coded && !rec_hdr_i.ts;

  // Performance counts
  assign perf_coefs_o = issue_pair ? 2'd2 : 2'd0;
  assign perf_eligible_o = (active_q || rec_valid_i || block_held_i)
      && ((active_q && pair_q != '0) || (room_solo && (!active_q || room)));

  `SCP_ASSERT(meta_room, meta_push_valid |-> meta_push_ready)
  `SCP_ASSERT(flags_room, flags_push |-> flags_push_ready)
  `SCP_ASSERT(flags_present, flags_pop |-> flags_head_valid)
  `SCP_ASSERT(flags_live_active, flags_live_i |-> active_q)
  `SCP_ASSERT(single_flags_push, !(take_coded && rec_done_i && flags_final_i))
  `SCP_ASSERT(reserved_bound, 32'(reserved_q) <= OUT_DEPTH)
  `SCP_ASSERT(coded_last_group, take_coded && !rec_hdr_i.ts |-> rec_flags_i[rec_group_i])
  `SCP_ASSERT(ts_coded_top, take_coded && rec_hdr_i.ts |-> rec_flags_i[rec_top_i])
  `SCP_ASSERT(ts_start_group,
              take_coded && rec_hdr_i.ts |-> 32'(rec_group_i) + 1 == 32'(rec_hdr_i.stored >> 4))
  `SCP_ASSERT(top_is_start, take_coded && !rec_hdr_i.ts |-> rec_top_i == rec_group_i)
  `SCP_ASSERT(ts_pairs_coded, issue_pair && blk_ts_q |-> blk_flags_q[group_q])
  `SCP_ASSERT(uncoded_no_flags, take_solo |-> rec_flags_i == '0)
  `SCP_ASSERT(shift_in_range, issue_pair |-> (blk_shift9_q >= 6'd10 && blk_shift9_q <= 6'd32))
  `SCP_ASSERT(map_entry_written,
              group_done && (group_q != '0) && map_we_i |-> map_addr != map_waddr_i)
  `SCP_COVER(zero_group, issue_zero)
  `SCP_COVER(back_to_back, take_coded && active_q)
  `SCP_COVER(ts_back_to_back, take_coded && active_q && rec_hdr_i.ts)
  `SCP_COVER(ts_leading_zero_held, active_q && !group_coded && room && prev_end_q)

endmodule
