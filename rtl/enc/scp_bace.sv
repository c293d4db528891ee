// Binary arithmetic encoder

module scp_bace
  import scp_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             pkt_valid_i,
    output logic             pkt_ready_o,
    input  coder_pkt_t       pkt_i,
    output logic             sub_valid_o,
    input  logic             sub_ready_i,
    output sub_bytes_t       sub_o,
    input  logic             escape_i,
    input  logic             raw_valid_i,
    output logic             raw_ready_o,
    input  logic       [7:0] raw_byte_i,
    input  logic             raw_last_i,
    output logic             retire_valid_o,
    output retire_t          retire_o,
    output logic       [2:0] perf_bins_o,
    output logic             perf_eligible_o,
    output logic             perf_counted_o
);

  `include "scp_assert.svh"

  // A packet shifts low by at most 10 (6 for an LPS and 4 bypass bins), and
  // low keeps up to 7 pending bits above the 9-bit coder window between packets.
  localparam int unsigned ShiftW = 4;
  localparam int unsigned AddendW = 20;
  localparam int unsigned PendingW = 7;
  localparam int unsigned LowW = RANGE_W + PendingW;
  localparam int unsigned WideW = LowW + 11;
  localparam int unsigned CountW = 5;
  localparam int unsigned RunW = 32;
  localparam int unsigned SubBytes = 4;
  localparam logic [RANGE_W-1:0] RangeInit = RANGE_W'(510);
  localparam logic [RANGE_W-1:0] RangeHalf = RANGE_W'(256);
  localparam logic [7:0] ByteFull = 8'hff;

  // Carry and whole bytes taken from low in one cycle, and the last bits of a flush
  typedef struct packed {
    logic            carry;
    logic [1:0]      leads;
    logic [1:0][7:0] lead;
    logic            flush;
    logic            escape;
    logic [1:0]      tail_count;
    logic [1:0][7:0] tail;
  } chunk_t;

  // Final bytes: head, then fill_count copies of fill, then the tail bytes
  typedef struct packed {
    logic                     head_valid;
    logic [7:0]               head;
    logic [7:0]               fill;
    logic [RunW-1:0]          fill_count;
    logic [SubBytes-1:0][7:0] tail;
    logic [2:0]               tail_count;
    logic                     tile_end;
  } drain_t;

  logic enable;
  logic take;

  assign pkt_ready_o = enable;
  assign take = pkt_valid_i && enable;

  // Range stage
  logic [RANGE_W-1:0] range_q;
  logic [BITPOS_W-1:0] bitpos_q;
  logic [7:0] rlps;
  logic mps;
  logic [RANGE_W-1:0] range_mps;
  logic [RANGE_W-1:0] range_term;
  logic [RANGE_W-1:0] range_bin;
  logic [RANGE_W-1:0] addend_bin;
  logic [2:0] shift_bin;
  logic [2:0] byp_count;
  logic [BYPASS_MAX-1:0] byp_value;
  logic [ShiftW-1:0] shift_total;

  assign mps = pkt_i.prob[PROB_W-1];
  assign rlps = ctx_rlps(range_q, pkt_i.prob);
  assign range_mps = range_q - RANGE_W'(rlps);
  assign range_term = range_q - RANGE_W'(2);

  // Renormalize after the context or terminate bin
  always_comb begin
    addend_bin = '0;
    shift_bin  = '0;
    range_bin  = range_q;
    if (pkt_i.ctx_valid) begin
      if (pkt_i.ctx_bin != mps) begin
        addend_bin = range_mps;
        if (rlps[7]) begin
          shift_bin = 3'd1;
        end else if (rlps[6]) begin
          shift_bin = 3'd2;
        end else if (rlps[5]) begin
          shift_bin = 3'd3;
        end else if (rlps[4]) begin
          shift_bin = 3'd4;
        end else if (rlps[3]) begin
          shift_bin = 3'd5;
        end else begin
          shift_bin = 3'd6;
        end
        range_bin = RANGE_W'(rlps) << shift_bin;
      end else if (!range_mps[RANGE_W-1]) begin
        shift_bin = 3'd1;
        range_bin = range_mps << 1;
      end else begin
        range_bin = range_mps;
      end
    end else if (pkt_i.term_valid) begin
      if (pkt_i.term_bin) begin
        addend_bin = range_term;
        shift_bin  = 3'd7;
        range_bin  = RangeHalf;
      end else if (!range_term[RANGE_W-1]) begin
        shift_bin = 3'd1;
        range_bin = range_term << 1;
      end else begin
        range_bin = range_term;
      end
    end
  end

  // Take the bypass bins, first bin most significant
  always_comb begin
    byp_count = (pkt_i.byp_count > 3'(BYPASS_MAX)) ? 3'(BYPASS_MAX) : pkt_i.byp_count;
    byp_value = pkt_i.byp_bins & BYPASS_MAX'((5'd1 << byp_count) - 5'd1);
  end

  assign shift_total = ShiftW'(shift_bin) + ShiftW'(byp_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q  <= RangeInit;
      bitpos_q <= '0;
    end else if (take) begin
      range_q  <= pkt_i.flush ? RangeInit : range_bin;
      bitpos_q <= pkt_i.flush ? '0 : bitpos_q + BITPOS_W'(shift_total);
    end
  end

  // Retire coded blocks, and every escaped block with its raw header
  logic retire_valid_q;
  retire_t retire_q;
  logic raw_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_q <= '0;
    end else begin
      retire_valid_q <= (take && pkt_i.block_end) || raw_take;
      if (take && pkt_i.block_end) begin
        retire_q.bitpos <= bitpos_q + BITPOS_W'(shift_total);
      end else if (raw_take) begin
        retire_q.bitpos <= bitpos_q;
      end
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_o = retire_q;

  // Addend stage
  logic s2_valid_q;
  logic [RANGE_W-1:0] s2_addend_q;
  logic [RANGE_W-1:0] s2_range_q;
  logic [ShiftW-1:0] s2_shift_q;
  logic [BYPASS_MAX-1:0] s2_byp_value_q;
  logic s2_flush_q;
  logic s2_escape_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_addend_q <= '0;
      s2_range_q <= '0;
      s2_shift_q <= '0;
      s2_byp_value_q <= '0;
      s2_flush_q <= 1'b0;
      s2_escape_q <= 1'b0;
    end else if (enable) begin
      s2_valid_q <= pkt_valid_i;
      s2_addend_q <= addend_bin;
      s2_range_q <= range_bin;
      s2_shift_q <= shift_total;
      s2_byp_value_q <= byp_value;
      s2_flush_q <= pkt_i.flush;
      s2_escape_q <= pkt_i.flush && escape_i;
    end
  end

  logic [AddendW-1:0] addend;

  assign addend = (AddendW'(s2_addend_q) << s2_shift_q) +
                  AddendW'(13'(s2_range_q) * 13'(s2_byp_value_q));

  // Low stage
  logic s3_valid_q;
  logic [AddendW-1:0] s3_addend_q;
  logic [ShiftW-1:0] s3_shift_q;
  logic s3_flush_q;
  logic s3_escape_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q  <= 1'b0;
      s3_addend_q <= '0;
      s3_shift_q  <= '0;
      s3_flush_q  <= 1'b0;
      s3_escape_q <= 1'b0;
    end else if (enable) begin
      s3_valid_q  <= s2_valid_q;
      s3_addend_q <= addend;
      s3_shift_q  <= s2_shift_q;
      s3_flush_q  <= s2_flush_q;
      s3_escape_q <= s2_escape_q;
    end
  end

  logic [LowW-1:0] low_q;
  logic [2:0] pending_bits_q;
  logic [WideW-1:0] wide;
  logic [CountW-1:0] pending_bits;
  logic [2:0] pending_rest;
  logic [LowW-1:0] low_rest;
  logic [WideW-1:0] aligned;
  logic [15:0] tail_bits;
  chunk_t chunk;
  logic chunk_push;
  logic chunk_ready;

  assign wide = (WideW'(low_q) << s3_shift_q) + WideW'(s3_addend_q);
  assign pending_bits = CountW'(pending_bits_q) + CountW'(s3_shift_q);
  assign pending_rest = pending_bits[2:0];

  // Move the carry bit to the top so that whole bytes sit at fixed places
  assign aligned = wide << (CountW'(WideW - RANGE_W - 1) - pending_bits);
  assign low_rest = LowW'(wide) & ((LowW'(1) << (LowW'(RANGE_W) + LowW'(pending_rest))) - 1'b1);

  // The stop bit follows the pending bits and bit 8 of low, left aligned
  assign tail_bits = 16'({low_rest[LowW-1:RANGE_W-1], 1'b1}) << (4'd14 - 4'(pending_rest));

  always_comb begin
    chunk = '0;
    chunk.carry = aligned[WideW-1];
    chunk.leads = pending_bits[4:3];
    chunk.lead[0] = aligned[WideW-2-:8];
    chunk.lead[1] = aligned[WideW-10-:8];
    chunk.flush = s3_flush_q;
    chunk.escape = s3_escape_q;
    chunk.tail_count = (pending_rest == 3'd7) ? 2'd2 : 2'd1;
    chunk.tail = {tail_bits[15:8], tail_bits[7:0]};
  end

  assign chunk_push = enable && s3_valid_q && (chunk.carry || (chunk.leads != '0) || chunk.flush);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
      pending_bits_q <= '0;
    end else if (enable && s3_valid_q) begin
      low_q <= s3_flush_q ? '0 : low_rest;
      pending_bits_q <= s3_flush_q ? '0 : pending_rest;
    end
  end

  // The whole front end moves together on the chunk queue's registered ready
  assign enable = chunk_ready;

  chunk_t queue_chunk;
  logic queue_valid;
  logic queue_pop;
  logic [1:0] unused_queue_count;

  scp_fifo #(
      .DEPTH(2),
      .WIDTH($bits(chunk_t))
  ) u_chunk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (chunk_push),
      .in_ready_o (chunk_ready),
      .in_data_i  (chunk),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_chunk),
      .count_o    (unused_queue_count)
  );

  // Carry resolution
  logic buffered_valid_q;
  logic [7:0] buffered_byte_q;
  logic [RunW-1:0] run_q;
  logic buffered_valid_d;
  logic [7:0] buffered_byte_d;
  logic [RunW-1:0] run_d;
  drain_t drain_new;
  logic long_tail;

  always_comb begin
    buffered_valid_d = buffered_valid_q;
    buffered_byte_d = buffered_byte_q;
    run_d = run_q;
    drain_new = '0;
    long_tail = 1'b0;

    // Resolve a carry into the buffered run
    if (queue_chunk.carry) begin
      drain_new.head_valid = 1'b1;
      drain_new.head = buffered_byte_d + 8'd1;
      drain_new.fill = 8'h00;
      drain_new.fill_count = run_d;
      buffered_valid_d = 1'b0;
      run_d = '0;
    end

    // Take whole bytes
    for (int i = 0; i < 2; i++) begin
      if (2'(i) < queue_chunk.leads) begin
        if (!buffered_valid_d) begin
          buffered_valid_d = 1'b1;
          buffered_byte_d = queue_chunk.lead[i];
          run_d = '0;
        end else if (queue_chunk.lead[i] == ByteFull) begin
          run_d = run_d + 1'b1;
        end else begin
          if (!drain_new.head_valid) begin
            drain_new.head_valid = 1'b1;
            drain_new.head = buffered_byte_d;
            drain_new.fill = ByteFull;
            drain_new.fill_count = run_d;
          end else begin
            drain_new.tail[drain_new.tail_count[1:0]] = buffered_byte_d;
            drain_new.tail_count = drain_new.tail_count + 1'b1;
            long_tail = long_tail || (run_d != '0);
          end
          buffered_byte_d = queue_chunk.lead[i];
          run_d = '0;
        end
      end
    end

    // Flush the buffered run and append the last bits
    if (queue_chunk.flush) begin
      if (buffered_valid_d) begin
        if (!drain_new.head_valid) begin
          drain_new.head_valid = 1'b1;
          drain_new.head = buffered_byte_d;
          drain_new.fill = ByteFull;
          drain_new.fill_count = run_d;
        end else begin
          drain_new.tail[drain_new.tail_count[1:0]] = buffered_byte_d;
          drain_new.tail_count = drain_new.tail_count + 1'b1;
          if (run_d != '0) begin
            drain_new.tail[drain_new.tail_count[1:0]] = ByteFull;
            drain_new.tail_count = drain_new.tail_count + 1'b1;
            long_tail = long_tail || (run_d != RunW'(1));
          end
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (2'(i) < queue_chunk.tail_count) begin
          if (!drain_new.head_valid) begin
            drain_new.head_valid = 1'b1;
            drain_new.head = queue_chunk.tail[1-i];
            drain_new.fill_count = '0;
          end else begin
            drain_new.tail[drain_new.tail_count[1:0]] = queue_chunk.tail[1-i];
            drain_new.tail_count = drain_new.tail_count + 1'b1;
          end
        end
      end
      drain_new.tile_end = !queue_chunk.escape;
      buffered_valid_d = 1'b0;
      run_d = '0;
    end
  end

  // Drain final bytes, four a cycle
  logic drain_busy_q;
  drain_t drain_q;
  logic [2:0] take_head;
  logic [2:0] take_fill;
  logic [2:0] take_tail;
  logic [2:0] room;
  logic drain_last;
  logic drain_free;
  sub_bytes_t sub;

  always_comb begin
    take_head = drain_q.head_valid ? 3'd1 : 3'd0;
    room = 3'(SubBytes) - take_head;
    take_fill = (drain_q.fill_count >= RunW'(room)) ? room : 3'(drain_q.fill_count);
    room = room - take_fill;
    take_tail = (drain_q.tail_count >= room) ? room : drain_q.tail_count;
    drain_last = (drain_q.fill_count == RunW'(take_fill)) && (drain_q.tail_count == take_tail);

    sub = '0;
    sub.count = take_head + take_fill + take_tail;
    sub.tile_end = drain_q.tile_end && drain_last;
    for (int j = 0; j < SubBytes; j++) begin
      if (3'(j) < take_head) begin
        sub.data[8*j+:8] = drain_q.head;
      end else if (3'(j) < take_head + take_fill) begin
        sub.data[8*j+:8] = drain_q.fill;
      end else if (3'(j) < sub.count) begin
        sub.data[8*j+:8] = drain_q.tail[2'(3'(j)-take_head-take_fill)];
      end
    end
  end

  assign drain_free = !drain_busy_q || (sub_ready_i && drain_last);
  assign queue_pop  = queue_valid && (drain_free || !drain_new.head_valid);

  // Raw header bytes follow the flush of a tail escape, one a cycle
  logic raw_armed_q;
  sub_bytes_t raw_sub;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_armed_q <= 1'b0;
    end else if (queue_pop && queue_chunk.flush && queue_chunk.escape) begin
      raw_armed_q <= 1'b1;
    end else if (raw_take && raw_last_i) begin
      raw_armed_q <= 1'b0;
    end
  end

  always_comb begin
    raw_sub = '0;
    raw_sub.data[7:0] = raw_byte_i;
    raw_sub.count = 3'd1;
    raw_sub.tile_end = raw_last_i;
  end

  assign raw_ready_o = raw_armed_q && !drain_busy_q && sub_ready_i;
  assign raw_take = raw_valid_i && raw_ready_o;
  assign sub_valid_o = drain_busy_q || (raw_armed_q && raw_valid_i);
  assign sub_o = drain_busy_q ? sub : raw_sub;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffered_valid_q <= 1'b0;
      buffered_byte_q <= '0;
      run_q <= '0;
    end else if (queue_pop) begin
      buffered_valid_q <= buffered_valid_d;
      buffered_byte_q <= buffered_byte_d;
      run_q <= run_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_busy_q <= 1'b0;
      drain_q <= '0;
    end else if (queue_pop && drain_new.head_valid) begin
      drain_busy_q <= 1'b1;
      drain_q <= drain_new;
    end else if (sub_valid_o && sub_ready_i) begin
      drain_busy_q <= !drain_last;
      drain_q.head_valid <= 1'b0;
      drain_q.fill_count <= drain_q.fill_count - RunW'(take_fill);
      drain_q.tail <= drain_q.tail >> (8 * take_tail);
      drain_q.tail_count <= drain_q.tail_count - take_tail;
    end
  end

  // Performance counts
  logic perf_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_window_q <= 1'b0;
    end else if (take && pkt_i.flush) begin
      perf_window_q <= 1'b0;
    end else if (pkt_valid_i) begin
      perf_window_q <= 1'b1;
    end
  end

  assign perf_eligible_o = pkt_valid_i;
  assign perf_bins_o = take ? (3'(pkt_i.ctx_valid) + byp_count + 3'(pkt_i.term_valid)) : '0;
  assign perf_counted_o = (perf_window_q || pkt_valid_i) && !(sub_valid_o && !sub_ready_i && !take);

  `SCP_ASSERT_HANDSHAKE(pkt_hs, pkt_valid_i, pkt_ready_o, pkt_i)
  `SCP_ASSERT_HANDSHAKE(sub_hs, sub_valid_o, sub_ready_i, sub_o)
  `SCP_ASSERT(range_normalized, range_q[RANGE_W-1])
  `SCP_ASSERT(bin_range_normalized, take |-> range_bin[RANGE_W-1])
  `SCP_ASSERT(term_alone, take && pkt_i.term_valid |-> !pkt_i.ctx_valid && (pkt_i.byp_count == '0))
  `SCP_ASSERT(flush_on_term_one, take && pkt_i.flush |-> pkt_i.term_valid && pkt_i.term_bin)
  `SCP_ASSERT(bypass_count_legal, take |-> (pkt_i.byp_count <= 3'(BYPASS_MAX)))
  `SCP_ASSERT(carry_has_buffer, queue_valid && queue_chunk.carry |-> buffered_valid_q)
  `SCP_ASSERT(tail_short, queue_pop |-> !long_tail && (drain_new.tail_count <= 3'(SubBytes)))
  `SCP_ASSERT(sub_count_legal, sub_valid_o |-> (sub_o.count != '0))
  `SCP_ASSERT_HANDSHAKE(raw_hs, raw_valid_i, raw_ready_o, {raw_byte_i, raw_last_i})
  `SCP_ASSERT(quiet_while_raw, raw_armed_q |-> !pkt_valid_i && !queue_valid)
  `SCP_ASSERT_KNOWN(sub_known, sub_valid_o ? sub_o : '0)
  `SCP_COVER(carry_through_run, queue_pop && queue_chunk.carry && (run_q > RunW'(SubBytes)))
  `SCP_COVER(two_leads, chunk_push && (chunk.leads == 2'd2))
  `SCP_COVER(tile_end_seen, sub_valid_o && sub_ready_i && sub_o.tile_end)
  `SCP_COVER(escape_flush, queue_pop && queue_chunk.flush && queue_chunk.escape)

endmodule
