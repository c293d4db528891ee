// Trellis block output in coding order

module scp_tcq_trellis_out
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     tile_start_i,
    input  logic                     quant_valid_i,
    output logic                     quant_ready_o,
    // Residuals and coefficient signs of a quantizer item are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tq_item_t                 quant_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     base_valid_o,
    output logic [POOL_ADDR_W-1:0]   base_o,
    input  logic                     level_busy_i,
    output logic                     level_we_o,
    output logic [POOL_ADDR_W-1:0]   level_waddr_o,
    output logic [GROUP_WORD_W-1:0]  level_wdata_o,
    input  logic                     trace_valid_i,
    output logic                     trace_ready_o,
    input  trace_done_t              trace_i,
    output logic                     level_re_o,
    output logic [POOL_ADDR_W-1:0]   level_raddr_o,
    input  logic [GROUP_WORD_W-1:0]  level_rdata_i,
    output logic                     item_valid_o,
    input  logic                     item_ready_i,
    output tq_item_t                 item_o
);

  `include "scp_assert.svh"

  localparam int unsigned OutDepth = 4;
  localparam int unsigned FreeW = POOL_ADDR_W + 1;
  localparam int unsigned WordsW = GROUP_IDX_W + 1;

  // Block items in order, each with its words in the level buffer (none for a block without
  // groups). The groups themselves wait in the level buffer.
  typedef struct packed {
    logic [POOL_ADDR_W-1:0] base;
    logic [WordsW-1:0]      words;
    block_meta_t            meta;
  } entry_t;

  // Classify the quantizer item
  logic quant_group;
  logic quant_ts;
  logic quant_trellis_block;

  assign quant_group = quant_i.kind == TQ_ITEM_GROUP;
  assign quant_ts = quant_i.meta.hdr.ts;
  assign quant_trellis_block = !quant_group && quant_i.meta.cbf && !quant_i.meta.no_block
      && !quant_ts;

  // Level buffer ring, allocated in block order: a transform-skip block takes its words at its
  // first group, a trellis block at its block item, because its traceback writes the words later
  logic [POOL_ADDR_W-1:0] alloc_q;
  logic [FreeW-1:0]       free_q;
  logic                   first_q;
  logic                   wr_valid_q;
  logic [POOL_ADDR_W-1:0] wr_addr_q;
  logic [GROUP_WORD_W-1:0] wr_data_q;
  logic [POOL_ADDR_W-1:0] cur_base_q;
  logic [WordsW-1:0]      cur_words_q;
  logic                   trellis_fits_q;

  logic                   write_room;
  logic                   ts_fits;
  logic                   queue_in_ready;
  logic                   take_ts_group;
  logic                   take_block;
  logic                   take_any;
  logic                   alloc_ts;
  logic                   alloc_trellis;
  logic [WordsW-1:0]      alloc_words;
  logic                   release_words;
  logic [WordsW-1:0]      released;
  logic [POOL_ADDR_W-1:0] ts_base;
  logic [FreeW-1:0]       free_next;
  logic [WordsW-1:0]      cur_words_next;

  // Compare against the group index, which needs no adder on the port path
  assign ts_fits = free_q > FreeW'(quant_i.group);
  assign write_room = !wr_valid_q || !level_busy_i;

  always_comb begin
    if (quant_group && quant_ts) begin
      quant_ready_o = write_room && (!first_q || ts_fits);
    end else if (quant_group) begin
      quant_ready_o = 1'b1;
    end else begin
      quant_ready_o = queue_in_ready && (!quant_trellis_block || trellis_fits_q);
    end
  end

  assign take_any = quant_valid_i && quant_ready_o;
  assign take_ts_group = take_any && quant_group && quant_ts;
  assign take_block = take_any && !quant_group;
  assign alloc_ts = take_ts_group && first_q;
  assign alloc_trellis = take_block && quant_trellis_block;
  assign alloc_words = alloc_ts ? WordsW'(quant_i.group) + 1'b1 : cur_words_q;
  assign ts_base = first_q ? alloc_q : cur_base_q;

  always_comb begin
    cur_words_next = cur_words_q;
    if (take_any && quant_group && first_q) begin
      cur_words_next = WordsW'(quant_i.group) + 1'b1;
    end
    if (take_block) begin
      cur_words_next = '0;
    end
  end

  assign free_next = free_q - ((alloc_ts || alloc_trellis) ? FreeW'(alloc_words) : '0)
      + (release_words ? FreeW'(released) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q        <= '0;
      free_q         <= FreeW'(POOL_WORDS);
      first_q        <= 1'b1;
      cur_base_q     <= '0;
      cur_words_q    <= '0;
      trellis_fits_q <= 1'b0;
    end else if (tile_start_i) begin
      alloc_q        <= '0;
      free_q         <= FreeW'(POOL_WORDS);
      first_q        <= 1'b1;
      cur_words_q    <= '0;
      trellis_fits_q <= 1'b0;
    end else begin
      free_q         <= free_next;
      cur_words_q    <= cur_words_next;
      trellis_fits_q <= free_next >= FreeW'(cur_words_next);
      if (take_any) begin
        first_q <= take_block;
      end
      if (alloc_ts) begin
        alloc_q    <= alloc_q + POOL_ADDR_W'(alloc_words);
        cur_base_q <= alloc_q;
      end
      if (alloc_trellis) begin
        alloc_q <= alloc_q + POOL_ADDR_W'(alloc_words);
      end
    end
  end

  // The traceback writes a trellis block's levels from the base taken here
  assign base_valid_o = alloc_trellis;
  assign base_o = alloc_q;

  // Write a transform-skip group through a register, because the traceback's own write takes
  // the port first. The traceback writes at most once in four cycles, so a group waits one
  // cycle at most.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else if (tile_start_i) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= take_ts_group || (wr_valid_q && level_busy_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_ts_group) begin
      wr_addr_q <= ts_base + POOL_ADDR_W'(quant_i.group);
      wr_data_q <= quant_i.levels;
    end
  end

  assign level_we_o = wr_valid_q && !level_busy_i;
  assign level_waddr_o = wr_addr_q;
  assign level_wdata_o = wr_data_q;

  // Block queue
  logic                            queue_valid;
  logic                            queue_pop;
  entry_t                          queue_in;
  entry_t                          queue_entry;
  block_meta_t                     queue_head;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] unused_queue_count;

  assign queue_in.base = quant_trellis_block ? alloc_q : cur_base_q;
  assign queue_in.words = cur_words_q;
  assign queue_in.meta = quant_i.meta;

  scp_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (take_block),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_entry),
      .count_o    (unused_queue_count)
  );

  assign queue_head = queue_entry.meta;

  // Patch the coded block's metadata with the trellis result
  logic        coded;
  logic        ts_groups;
  logic        has_groups;
  block_meta_t meta;

  assign coded = queue_head.cbf && !queue_head.no_block && !queue_head.hdr.ts;
  assign ts_groups = queue_head.hdr.ts && (queue_entry.words != '0);
  assign has_groups = coded ? trace_i.cbf : ts_groups;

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
  logic [GROUP_IDX_W-1:0]        start_group;
  logic [GROUP_IDX_W-1:0]        read_group;

  // Count the item in the push stage, so that a full queue never meets a push. A
  // transform-skip block starts only once its last group has left the write register.
  assign room = (32'(out_count) + 32'(push_q)) < OutDepth;
  assign ready_block = queue_valid && (!coded || trace_valid_i);
  assign issue_first = room && !walk_q && !tail_q && ready_block && has_groups
      && !(ts_groups && wr_valid_q);
  assign issue_walk = room && walk_q;
  assign issue_block = room && (tail_q || (!walk_q && ready_block && !has_groups));
  assign start_group = coded ? trace_i.last_group : GROUP_IDX_W'(queue_entry.words - 1'b1);
  assign read_group = walk_q ? group_q : start_group;

  assign queue_pop = issue_block;
  assign trace_ready_o = issue_block && coded;
  assign release_words = issue_block;
  assign released = queue_entry.words;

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
  assign level_raddr_o = queue_entry.base + POOL_ADDR_W'(read_group);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else if (tile_start_i) begin
      push_q <= 1'b0;
    end else begin
      push_q <= issue_first || issue_walk || issue_block;
    end
  end

  always_ff @(posedge clk_i) begin
    push_group_q <= !issue_block;
    push_index_q <= read_group;
    push_meta_q  <= meta;
  end

  // Output queue
  tq_item_t push_item;

  always_comb begin
    push_item = '0;
    push_item.meta = push_meta_q;
    if (push_group_q) begin
      push_item.kind = TQ_ITEM_GROUP;
      push_item.group = push_index_q;
      push_item.levels = level_rdata_i;
      for (int i = 0; i < 16; i++) begin
        push_item.coef_neg[i] = level_rdata_i[i*LEVEL_W+LEVEL_W-1];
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
  `SCP_ASSERT(one_issue, $countones({issue_first, issue_walk, issue_block}) <= 1)
  `SCP_ASSERT(ts_kept_coded, quant_valid_i && quant_group && quant_ts |-> quant_i.meta.cbf)
  `SCP_ASSERT(free_bound, 32'(free_q) <= POOL_WORDS)
  `SCP_ASSERT(alloc_held, (alloc_ts || alloc_trellis) |-> 32'(alloc_words) <= 32'(free_q))
  `SCP_ASSERT(release_held, release_words |-> 32'(free_q) + 32'(released) <= POOL_WORDS)
  `SCP_ASSERT(trellis_has_groups, alloc_trellis |-> !first_q && cur_words_q != '0)
  `SCP_ASSERT(groups_are_coded,
              take_block && !quant_ts && cur_words_q != '0 |-> quant_trellis_block)
  `SCP_ASSERT(ts_groups_in_order, take_ts_group && !first_q |-> cur_words_q != '0)
  `SCP_ASSERT(no_write_clash, !(level_we_o && level_busy_i))
  `SCP_ASSERT(trace_words, coded && trace_valid_i && trace_i.cbf
      |-> trace_i.level_base == queue_entry.base && trace_i.level_words == queue_entry.words)
  `SCP_ASSERT(ts_words_match, queue_valid && ts_groups |-> 32'(queue_entry.words) == 32'(queue_head.hdr.stored >> 4))
  `SCP_COVER(ts_write_waits, wr_valid_q && level_busy_i)
  `SCP_COVER(ts_behind_trellis, take_ts_group && queue_valid && coded && !trace_valid_i)
  `SCP_COVER(ts_waits_for_words, quant_valid_i && quant_group && quant_ts && first_q && !ts_fits)
  `SCP_ASSERT(walk_or_tail, !(walk_q && tail_q))
  `SCP_ASSERT(walk_has_block, walk_q || tail_q |-> ready_block && has_groups)
  `SCP_ASSERT(group_in_block, issue_first |-> 32'(start_group) < 32'(queue_entry.words))
  `SCP_ASSERT_HANDSHAKE(item_hs, item_valid_o, item_ready_i, item_o)

endmodule
