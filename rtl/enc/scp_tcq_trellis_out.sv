// Trellis block output in coding order

module scp_tcq_trellis_out
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     tile_start_i,
    input  logic                     quant_valid_i,
    output logic                     quant_ready_o,
    // Only the kind and the metadata of a quantizer item are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tq_item_t                 quant_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     trace_valid_i,
    output logic                     trace_ready_o,
    input  trace_done_t              trace_i,
    output logic                     level_re_o,
    output logic [POOL_ADDR_W-1:0]   level_raddr_o,
    input  logic [GROUP_WORD_W-1:0]  level_rdata_i,
    output logic                     level_release_o,
    output logic                     item_valid_o,
    input  logic                     item_ready_i,
    output tq_item_t                 item_o
);

  `include "scp_assert.svh"

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned OutDepth = 4;

  // Block items of the quantizer, in order
  logic        queue_in_ready;
  logic        queue_valid;
  logic        queue_pop;
  block_meta_t queue_head;
  logic [$clog2(QueueDepth+1)-1:0] unused_queue_count;
  logic        quant_block;

  assign quant_block = quant_i.kind == TQ_ITEM_BLOCK;
  assign quant_ready_o = !quant_block || queue_in_ready;

  scp_fifo #(
      .DEPTH(QueueDepth),
      .WIDTH($bits(block_meta_t))
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (quant_valid_i && quant_block),
      .in_ready_o (queue_in_ready),
      .in_data_i  (quant_i.meta),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (unused_queue_count)
  );

  // Patch the coded block's metadata with the trellis result
  logic        coded;
  block_meta_t meta;

  assign coded = queue_head.cbf && !queue_head.no_block;

  always_comb begin
    meta = queue_head;
    if (coded) begin
      meta.cbf        = trace_i.cbf;
      meta.last_group = trace_i.cbf ? trace_i.last_group : '0;
      meta.last_n     = trace_i.last_n;
      meta.last_x     = trace_i.last_x;
      meta.last_y     = trace_i.last_y;
      meta.cg_flags   = trace_i.cbf ? trace_i.cg_flags : '0;
    end
  end

  // Walk the groups from the last one down to 0, then the block item
  logic                   emit_q;
  logic [GROUP_IDX_W-1:0] group_q;
  logic                   read_q;
  logic [GROUP_IDX_W-1:0] read_group_q;
  logic                   ready_block;
  logic                   room;
  logic                   issue_group;
  logic                   issue_block;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic                   out_in_ready;
  logic                   start_emit;
  logic                   pend1_q;
  logic                   pend2_q;

  assign start_emit = !emit_q && ready_block && coded && trace_i.cbf && !read_q;

  assign room = (out_count <= 3'd1) && !read_q && !pend1_q && !pend2_q;
  assign ready_block = queue_valid && (!coded || trace_valid_i);
  assign issue_group = emit_q && room;
  assign issue_block = ready_block && room
      && (!coded || !trace_i.cbf || (emit_q && group_q == '0 && issue_group));

  assign queue_pop = issue_block;
  assign trace_ready_o = issue_block && coded;
  assign level_release_o = issue_block && coded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q       <= 1'b0;
      group_q      <= '0;
      read_q       <= 1'b0;
      read_group_q <= '0;
    end else if (tile_start_i) begin
      emit_q <= 1'b0;
      read_q <= 1'b0;
    end else begin
      read_q       <= issue_group;
      read_group_q <= group_q;
      if (start_emit) begin
        emit_q  <= 1'b1;
        group_q <= trace_i.last_group;
      end else if (issue_group) begin
        if (group_q == '0) begin
          emit_q <= 1'b0;
        end else begin
          group_q <= group_q - 1'b1;
        end
      end
    end
  end

  assign level_re_o = issue_group;
  assign level_raddr_o = {trace_i.slot, group_q};

  // Output queue
  tq_item_t    push_item;
  logic        push;
  block_meta_t block_meta_q;
  block_meta_t group_meta_q;

  // A block item issued with its last group read follows that group two cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend1_q <= 1'b0;
      pend2_q <= 1'b0;
    end else if (tile_start_i) begin
      pend1_q <= 1'b0;
      pend2_q <= 1'b0;
    end else begin
      pend1_q <= issue_block && issue_group;
      pend2_q <= pend1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_block) begin
      block_meta_q <= meta;
    end
    if (start_emit) begin
      group_meta_q <= meta;
    end
  end

  always_comb begin
    push_item = '0;
    push = 1'b0;
    if (read_q) begin
      push = 1'b1;
      push_item.kind = TQ_ITEM_GROUP;
      push_item.group = read_group_q;
      push_item.levels = level_rdata_i;
      for (int i = 0; i < 16; i++) begin
        push_item.coef_neg[i] = level_rdata_i[i*LEVEL_W+LEVEL_W-1];
      end
      push_item.meta = group_meta_q;
    end else if (pend2_q) begin
      push = 1'b1;
      push_item.kind = TQ_ITEM_BLOCK;
      push_item.meta = block_meta_q;
    end else if (issue_block && !issue_group) begin
      push = 1'b1;
      push_item.kind = TQ_ITEM_BLOCK;
      push_item.meta = meta;
    end
  end

  scp_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(tq_item_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (push),
      .in_ready_o (out_in_ready),
      .in_data_i  (push_item),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .out_data_o (item_o),
      .count_o    (out_count)
  );

  `SCP_ASSERT(out_room, push |-> out_in_ready)
  `SCP_ASSERT(one_push_source, !(read_q && pend2_q) && !((read_q || pend2_q) && issue_block && !issue_group))
  `SCP_ASSERT_HANDSHAKE(item_hs, item_valid_o, item_ready_i, item_o)

endmodule
