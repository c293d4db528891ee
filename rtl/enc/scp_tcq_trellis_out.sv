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
    // Residuals and coefficient signs of a quantizer item are not used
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
    output logic [GROUP_IDX_W:0]     level_release_words_o,
    output logic                     item_valid_o,
    input  logic                     item_ready_i,
    output tq_item_t                 item_o
);

  `include "scp_assert.svh"

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned OutDepth = 4;

  // Block items of the quantizer and the groups of its transform-skip blocks,
  // in order. Trellis blocks take their groups from the level store.
  typedef struct packed {
    tq_item_e                kind;
    logic [GROUP_IDX_W-1:0]  group;
    logic [GROUP_WORD_W-1:0] levels;
    block_meta_t             meta;
  } entry_t;

  logic        queue_in_ready;
  logic        queue_valid;
  logic        queue_pop;
  entry_t      queue_in;
  entry_t      queue_entry;
  block_meta_t queue_head;
  logic [$clog2(QueueDepth+1)-1:0] unused_queue_count;
  logic        quant_block;
  logic        quant_kept;
  logic        head_block;
  logic        head_pass;

  assign quant_block = quant_i.kind == TQ_ITEM_BLOCK;
  assign quant_kept = quant_block || quant_i.meta.hdr.ts;
  assign quant_ready_o = !quant_kept || queue_in_ready;

  assign queue_in.kind = quant_i.kind;
  assign queue_in.group = quant_i.group;
  assign queue_in.levels = quant_i.levels;
  assign queue_in.meta = quant_i.meta;

  scp_fifo #(
      .DEPTH(QueueDepth),
      .WIDTH($bits(entry_t))
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (quant_valid_i && quant_kept),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_entry),
      .count_o    (unused_queue_count)
  );

  assign queue_head = queue_entry.meta;
  assign head_block = queue_valid && (queue_entry.kind == TQ_ITEM_BLOCK);
  assign head_pass = queue_valid && (queue_entry.kind == TQ_ITEM_GROUP);

  // Patch the coded block's metadata with the trellis result
  logic        coded;
  logic        has_groups;
  block_meta_t meta;

  assign coded = queue_head.cbf && !queue_head.no_block && !queue_head.hdr.ts;
  assign has_groups = coded && trace_i.cbf;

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

  // Issue one item a cycle: the groups from the last one down to 0, then the block item.
  // Every issue waits one cycle in the push stage, where a group meets its level word.
  logic                          walk_q;
  logic [GROUP_IDX_W-1:0]        group_q;
  logic                          tail_q;
  logic                          push_q;
  logic                          push_group_q;
  logic [GROUP_IDX_W-1:0]        push_index_q;
  block_meta_t                   push_meta_q;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic                          out_in_ready;
  logic                          room;
  logic                          ready_block;
  logic                          issue_first;
  logic                          issue_walk;
  logic                          issue_block;
  logic                          issue_pass;
  logic [GROUP_IDX_W-1:0]        read_group;
  logic                          push_pass_q;
  logic [GROUP_WORD_W-1:0]       push_levels_q;
  logic [GROUP_WORD_W-1:0]       push_levels;

  // Count the item in the push stage, so that a full queue never meets a push
  assign room = (32'(out_count) + 32'(push_q)) < OutDepth;
  assign ready_block = head_block && (!coded || trace_valid_i);
  assign issue_first = room && !walk_q && !tail_q && ready_block && has_groups;
  assign issue_walk = room && walk_q;
  assign issue_block = room && (tail_q || (!walk_q && ready_block && !has_groups));
  assign issue_pass = room && !walk_q && !tail_q && head_pass;
  assign read_group = walk_q ? group_q : trace_i.last_group;

  assign queue_pop = issue_block || issue_pass;
  assign trace_ready_o = issue_block && coded;
  assign level_release_o = issue_block && coded;
  assign level_release_words_o = trace_i.level_words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q  <= 1'b0;
      group_q <= '0;
      tail_q  <= 1'b0;
    end else if (tile_start_i) begin
      walk_q <= 1'b0;
      tail_q <= 1'b0;
    end else begin
      if (issue_first || issue_walk) begin
        walk_q  <= read_group != '0;
        tail_q  <= read_group == '0;
        group_q <= read_group - 1'b1;
      end
      if (issue_block) begin
        tail_q <= 1'b0;
      end
    end
  end

  assign level_re_o = issue_first || issue_walk;
  assign level_raddr_o = trace_i.level_base + POOL_ADDR_W'(read_group);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else if (tile_start_i) begin
      push_q <= 1'b0;
    end else begin
      push_q <= issue_first || issue_walk || issue_block || issue_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    push_group_q  <= !issue_block;
    push_index_q  <= issue_pass ? queue_entry.group : read_group;
    push_meta_q   <= meta;
    push_pass_q   <= issue_pass;
    if (issue_pass) begin
      push_levels_q <= queue_entry.levels;
    end
  end

  assign push_levels = push_pass_q ? push_levels_q : level_rdata_i;

  // Output queue
  tq_item_t push_item;

  always_comb begin
    push_item = '0;
    push_item.meta = push_meta_q;
    if (push_group_q) begin
      push_item.kind = TQ_ITEM_GROUP;
      push_item.group = push_index_q;
      push_item.levels = push_levels;
      for (int i = 0; i < 16; i++) begin
        push_item.coef_neg[i] = push_levels[i*LEVEL_W+LEVEL_W-1];
      end
    end else begin
      push_item.kind = TQ_ITEM_BLOCK;
    end
  end

  scp_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(tq_item_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (push_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (push_item),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .out_data_o (item_o),
      .count_o    (out_count)
  );

  `SCP_ASSERT(out_room, push_q |-> out_in_ready)
  `SCP_ASSERT(one_issue, $countones({issue_first, issue_walk, issue_block, issue_pass}) <= 1)
  `SCP_ASSERT(pass_is_ts, head_pass |-> queue_head.hdr.ts && queue_head.cbf && !queue_head.no_block)
  `SCP_ASSERT(pass_no_trace, issue_pass |-> !trace_ready_o)
  `SCP_ASSERT(ts_kept_coded, quant_valid_i && !quant_block && quant_i.meta.hdr.ts |-> quant_i.meta.cbf)
  `SCP_COVER(ts_pass, issue_pass)
  `SCP_COVER(ts_after_trellis, issue_pass && push_q && !push_pass_q)
  `SCP_ASSERT(walk_or_tail, !(walk_q && tail_q))
  `SCP_ASSERT(walk_has_block, walk_q || tail_q |-> ready_block && has_groups)
  `SCP_ASSERT(group_in_block, issue_first |-> trace_i.last_group <= GROUP_IDX_W'(trace_i.level_words - 1'b1))
  `SCP_ASSERT_HANDSHAKE(item_hs, item_valid_o, item_ready_i, item_o)

endmodule
