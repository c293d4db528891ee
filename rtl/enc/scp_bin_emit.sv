// Binarizer and packet emitter

module scp_bin_emit
  import scp_pkg::*;
  import scp_bin_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     item_valid_i,
    output logic                     item_ready_o,
    input  logic                     item_ctx_valid_i,
    input  logic     [CTX_IDX_W-1:0] item_ctx_idx_i,
    input  logic                     item_ctx_bin_i,
    input  logic                     item_term_valid_i,
    input  logic                     item_term_bin_i,
    input  logic                     item_flush_i,
    input  logic                     item_end_block_i,
    input  logic                     item_rice_i,
    input  logic     [         16:0] item_value_i,
    input  logic     [          4:0] item_length_i,
    input  logic     [ RICE_M_W-1:0] item_rice_m_i,
    output logic                     pkt_valid_o,
    input  logic                     pkt_ready_i,
    output bin_pkt_t                 pkt_o
);

  `include "scp_assert.svh"

  // The longest Rice codeword is 34 bins (a level of 32768 with m = 0, or a
  // transform-skip level of 32768 with its sign)
  localparam int unsigned CodeW = 40;
  localparam int unsigned CodeLenW = 6;

  typedef struct packed {
    logic                 ctx_valid;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic                 ctx_bin;
    logic                 term_valid;
    logic                 term_bin;
    logic                 flush;
    logic                 end_block;
    logic [CodeW-1:0]     code;
    logic [CodeLenW-1:0]  code_len;
  } built_t;

  // Split each codeword into leading ones, an optional zero and a suffix
  typedef struct packed {
    logic                 ctx_valid;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic                 ctx_bin;
    logic                 term_valid;
    logic                 term_bin;
    logic                 flush;
    logic                 end_block;
    logic [CodeLenW-1:0]  ones;
    logic                 zero;
    logic [16:0]          suffix;
    logic [CodeLenW-1:0]  suffix_len;
  } split_t;

  // Item register
  logic item_valid_q;
  logic item_ctx_valid_q;
  logic [CTX_IDX_W-1:0] item_ctx_idx_q;
  logic item_ctx_bin_q;
  logic item_term_valid_q;
  logic item_term_bin_q;
  logic item_flush_q;
  logic item_end_block_q;
  logic item_rice_q;
  logic [16:0] item_value_q;
  logic [4:0] item_length_q;
  logic [RICE_M_W-1:0] item_rice_m_q;
  logic split_ready;

  assign item_ready_o = !item_valid_q || split_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
      item_ctx_valid_q <= 1'b0;
      item_ctx_idx_q <= '0;
      item_ctx_bin_q <= 1'b0;
      item_term_valid_q <= 1'b0;
      item_term_bin_q <= 1'b0;
      item_flush_q <= 1'b0;
      item_end_block_q <= 1'b0;
      item_rice_q <= 1'b0;
      item_value_q <= '0;
      item_length_q <= '0;
      item_rice_m_q <= '0;
    end else if (item_ready_o) begin
      item_valid_q <= item_valid_i;
      item_ctx_valid_q <= item_ctx_valid_i;
      item_ctx_idx_q <= item_ctx_idx_i;
      item_ctx_bin_q <= item_ctx_bin_i;
      item_term_valid_q <= item_term_valid_i;
      item_term_bin_q <= item_term_bin_i;
      item_flush_q <= item_flush_i;
      item_end_block_q <= item_end_block_i;
      item_rice_q <= item_rice_i;
      item_value_q <= item_value_i;
      item_length_q <= item_length_i;
      item_rice_m_q <= item_rice_m_i;
    end
  end

  split_t split;
  logic [16:0] rice_prefix;
  logic [16:0] escape_base;
  logic [16:0] below_lead;
  logic [4:0] escape_lead;

  // With w = v - (4 << m) the escape's ones follow from the leading one of w,
  // and its suffix is w without that bit. This keeps the subtraction, the
  // leading-one search and the suffix in one short chain.
  always_comb begin
    rice_prefix = item_value_q >> item_rice_m_q;
    escape_base = item_value_q - (17'd4 << item_rice_m_q);
    for (int b = 0; b < 17; b++) begin
      below_lead[b] = |(escape_base >> (b + 1));
    end
    escape_lead = '0;
    for (int b = 1; b < 17; b++) begin
      if (escape_base[b]) begin
        escape_lead = 5'(b);
      end
    end

    split = '0;
    split.ctx_valid = item_ctx_valid_q;
    split.ctx_idx = item_ctx_idx_q;
    split.ctx_bin = item_ctx_bin_q;
    split.term_valid = item_term_valid_q;
    split.term_bin = item_term_bin_q;
    split.flush = item_flush_q;
    split.end_block = item_end_block_q;
    if (!item_rice_q) begin
      split.suffix = item_value_q;
      split.suffix_len = CodeLenW'(item_length_q);
    end else if (rice_prefix < 17'd6) begin
      split.ones = CodeLenW'(rice_prefix);
      split.zero = 1'b1;
      split.suffix = item_value_q & ((17'd1 << item_rice_m_q) - 17'd1);
      split.suffix_len = CodeLenW'(item_rice_m_q);
    end else begin
      split.ones = CodeLenW'(escape_lead) + CodeLenW'(5) - CodeLenW'(item_rice_m_q);
      split.zero = 1'b1;
      split.suffix = escape_base & below_lead;
      split.suffix_len = CodeLenW'(escape_lead);
    end
  end

  logic   split_valid_q;
  split_t split_q;
  logic   built_ready;

  assign split_ready = !split_valid_q || built_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
      split_q <= '0;
    end else if (split_ready) begin
      split_valid_q <= item_valid_q;
      split_q <= split;
    end
  end

  // Assemble the codeword, left aligned
  built_t built;
  logic [CodeLenW-1:0] lead_len;

  always_comb begin
    lead_len = split_q.ones + CodeLenW'(split_q.zero);
    built = '0;
    built.ctx_valid = split_q.ctx_valid;
    built.ctx_idx = split_q.ctx_idx;
    built.ctx_bin = split_q.ctx_bin;
    built.term_valid = split_q.term_valid;
    built.term_bin = split_q.term_bin;
    built.flush = split_q.flush;
    built.end_block = split_q.end_block;
    built.code_len = lead_len + split_q.suffix_len;
    built.code = ~({CodeW{1'b1}} >> split_q.ones);
    built.code = built.code |
        (CodeW'(split_q.suffix) << (CodeLenW'(CodeW) - lead_len - split_q.suffix_len));
  end

  // Queue built items
  built_t head;
  logic head_valid;
  logic head_pop;
  logic [1:0] unused_queue_count;

  scp_fifo #(
      .DEPTH(2),
      .WIDTH($bits(built_t))
  ) u_item_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (split_valid_q),
      .in_ready_o (built_ready),
      .in_data_i  (built),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (unused_queue_count)
  );

  // Cut the head item into packets
  logic started_q;
  logic [CodeW-1:0] code_q;
  logic [CodeLenW-1:0] left_q;
  logic [CodeW-1:0] code;
  logic [CodeLenW-1:0] left;
  logic [2:0] take_bins;
  bin_pkt_t packet;
  logic item_last;

  assign code = started_q ? code_q : head.code;
  assign left = started_q ? left_q : head.code_len;

  always_comb begin
    take_bins = (left > CodeLenW'(BYPASS_MAX)) ? 3'(BYPASS_MAX) : 3'(left);
    packet = '0;
    if (!started_q) begin
      packet.ctx_valid = head.ctx_valid;
      packet.ctx_idx = head.ctx_idx;
      packet.ctx_bin = head.ctx_bin;
      packet.term_valid = head.term_valid;
      packet.term_bin = head.term_bin;
      packet.flush = head.flush;
    end
    packet.byp_count = take_bins;
    packet.byp_bins = 4'(code[CodeW-1-:4] >> (3'(BYPASS_MAX) - take_bins));
    item_last = (left == CodeLenW'(take_bins));
    packet.block_end = head.end_block && item_last;
  end

  // Hold the newest packet back until it is known whether it ends a block. The end comes
  // with the block's last item, or alone after a last group that sent none.
  logic held_valid_q;
  bin_pkt_t held_q;
  logic out_valid_q;
  bin_pkt_t out_q;
  logic out_free;
  logic end_only;
  logic make_packet;
  logic mark_end;
  logic release_held;

  assign out_free = !out_valid_q || pkt_ready_i;
  assign end_only = head.end_block && !head.ctx_valid && !head.term_valid && (head.code_len == '0);
  assign make_packet = head_valid && !end_only && (!held_valid_q || out_free);
  assign mark_end = head_valid && end_only && (!held_valid_q || out_free);
  assign release_held = !make_packet && held_valid_q && (held_q.flush || held_q.block_end) && out_free;
  assign head_pop = mark_end || (make_packet && item_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      code_q <= '0;
      left_q <= '0;
    end else if (make_packet) begin
      started_q <= !item_last;
      code_q <= code << take_bins;
      left_q <= left - CodeLenW'(take_bins);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_q <= '0;
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else begin
      if (pkt_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (make_packet) begin
        held_valid_q <= 1'b1;
        held_q <= packet;
        if (held_valid_q) begin
          out_valid_q <= 1'b1;
          out_q <= held_q;
        end
      end else if (mark_end) begin
        held_valid_q <= 1'b0;
        if (held_valid_q) begin
          out_valid_q <= 1'b1;
          out_q <= held_q;
          out_q.block_end <= 1'b1;
        end
      end else if (release_held) begin
        held_valid_q <= 1'b0;
        out_valid_q <= 1'b1;
        out_q <= held_q;
      end
    end
  end

  assign pkt_valid_o = out_valid_q;
  assign pkt_o = out_q;

  `SCP_ASSERT_HANDSHAKE(pkt_hs, pkt_valid_o, pkt_ready_i, pkt_o)
  `SCP_ASSERT(code_fits, split_valid_q |-> (32'(built.code_len) <= CodeW))
  `SCP_ASSERT(rice_m_in_range, item_valid_q && item_rice_q |-> (32'(item_rice_m_q) <= RICE_M_MAX))
  `SCP_ASSERT(
      escape_ones_limited,
      item_valid_q && item_rice_q && (rice_prefix >= 17'd6) |-> (split.ones <= CodeLenW'(20)))
  `SCP_ASSERT(end_follows_packet, mark_end |-> held_valid_q)
  `SCP_ASSERT(packet_not_empty,
              pkt_valid_o |-> pkt_o.ctx_valid || pkt_o.term_valid || (pkt_o.byp_count != '0))
  `SCP_ASSERT_KNOWN(pkt_known, pkt_valid_o ? pkt_o : '0)

endmodule
