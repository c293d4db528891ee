// Substream writer for one encoder lane

module scp_pack_lane_writer #(
    parameter  int unsigned AXI_DATA_W = 256,
    localparam int unsigned BeatBytes  = AXI_DATA_W / 8
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_valid_i,
    // A writer needs only the slot address and cap of a job
    /* verilator lint_off UNUSEDSIGNAL */
    input  scp_pkg::tile_job_t                   start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 sub_valid_i,
    output logic                                 sub_ready_o,
    input  scp_pkg::sub_bytes_t                  sub_i,
    output logic                                 sub_done_o,
    output logic                [          31:0] sub_len_o,
    output logic                                 sub_overflow_o,
    output logic                                 wr_cmd_valid_o,
    input  logic                                 wr_cmd_ready_i,
    output scp_pkg::wr_cmd_t                     wr_cmd_o,
    output logic                                 wr_data_valid_o,
    input  logic                                 wr_data_ready_i,
    output logic                [AXI_DATA_W-1:0] wr_data_o,
    output logic                [ BeatBytes-1:0] wr_strb_o,
    output logic                                 wr_last_o
);

  `include "scp_assert.svh"

  import scp_pkg::*;

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned SubBytes = 4;

  typedef enum logic [2:0] {
    StIdle,
    StFill,
    StTail,
    StPrefix,
    StDrain
  } state_e;

  state_e state_q, state_d;
  addr_t slot_addr_q;
  logic [31:0] beats_left_q, beats_left_d;
  logic [BeatShift-1:0] fill_q, fill_d;
  logic [AXI_DATA_W-1:0] beat_data_q, beat_data_d;
  logic [BeatBytes-1:0] beat_strb_q, beat_strb_d;
  logic full_q, full_d;
  logic [31:0] len_q, len_d;
  logic overflow_q, overflow_d;
  logic done_q;

  logic take;
  logic [2:0] count;
  logic [BeatShift:0] fill_sum;
  logic complete;
  logic last_beat;
  logic [AXI_DATA_W-1:0] placed_data;
  logic [AXI_DATA_W-1:0] wrap_data;
  logic [BeatBytes-1:0] here_strb;
  logic [BeatBytes-1:0] wrap_strb;
  logic [BeatShift:0] kept;
  logic [3:0] kept_low;
  logic [28:0] len_high;
  logic [31:0] len_sum;

  logic addr_load;
  addr_t load_addr;
  logic addr_free;
  logic beat_valid;
  logic beat_ready;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [BeatBytes-1:0] beat_strb;
  logic beat_last;
  logic close;
  logic burst_idle;

  assign sub_ready_o = (state_q == StFill) && beat_ready;
  assign take = sub_valid_i && sub_ready_o;
  assign count = sub_i.count;

  // Place the input bytes around the fill point
  always_comb begin
    placed_data = '0;
    wrap_data   = '0;
    here_strb   = '0;
    wrap_strb   = '0;
    for (int j = 0; j < BeatBytes; j++) begin
      logic [BeatShift-1:0] rel;
      rel = BeatShift'(j) - fill_q;
      if (32'(rel) < SubBytes) begin
        placed_data[8*j+:8] = sub_i.data[8*rel[1:0]+:8];
        if (3'(rel) < count) begin
          if (BeatShift'(j) >= fill_q) begin
            here_strb[j] = 1'b1;
          end else begin
            wrap_strb[j] = 1'b1;
            wrap_data[8*j+:8] = sub_i.data[8*rel[1:0]+:8];
          end
        end
      end
    end
  end

  assign fill_sum  = {1'b0, fill_q} + (BeatShift + 1)'(count);
  assign complete  = fill_sum[BeatShift];
  assign last_beat = (beats_left_q == 32'd1);

  // Drop bytes past the slot end
  always_comb begin
    if (full_q) begin
      kept = '0;
    end else if (complete && last_beat) begin
      kept = (BeatShift + 1)'(BeatBytes) - (BeatShift + 1)'(fill_q);
    end else begin
      kept = (BeatShift + 1)'(count);
    end
  end

  // Add the kept bytes to the length
  // A word keeps at most its count, which is below 8, so only the carry out of bits [2:0] reaches
  // the upper bits. Their increment is formed from len_q alone to keep the lane's count off the
  // carry chain.
  assign kept_low = 4'(len_q[2:0]) + 4'(kept);
  assign len_high = kept_low[3] ? len_q[31:3] + 29'd1 : len_q[31:3];
  assign len_sum  = {len_high, kept_low[2:0]};

  // Assemble beats
  always_comb begin
    state_d = state_q;
    beats_left_d = beats_left_q;
    fill_d = fill_q;
    beat_data_d = beat_data_q;
    beat_strb_d = beat_strb_q;
    full_d = full_q;
    len_d = len_q;
    overflow_d = overflow_q;
    addr_load = 1'b0;
    load_addr = slot_addr_q;
    beat_valid = 1'b0;
    beat_data = beat_data_q;
    beat_strb = beat_strb_q;
    beat_last = 1'b0;
    close = 1'b0;

    for (int j = 0; j < BeatBytes; j++) begin
      if (here_strb[j]) begin
        beat_data[8*j+:8] = placed_data[8*j+:8];
      end
    end
    beat_strb = beat_strb_q | here_strb;

    unique case (state_q)
      StIdle: begin
        if (start_valid_i) begin
          state_d = StFill;
          beats_left_d = start_i.dst_bytes >> BeatShift;
          fill_d = BeatShift'(SLOT_PREFIX_BYTES);
          beat_data_d = '0;
          beat_strb_d = '0;
          full_d = 1'b0;
          len_d = '0;
          overflow_d = 1'b0;
          addr_load = 1'b1;
          load_addr = start_i.dst_addr;
        end
      end

      StFill: begin
        if (take) begin
          len_d = len_sum;
          if (full_q) begin
            overflow_d = overflow_q || (count != '0);
          end else if (complete) begin
            beat_valid = 1'b1;
            beats_left_d = beats_left_q - 1'b1;
            fill_d = fill_sum[BeatShift-1:0];
            if (last_beat) begin
              full_d = 1'b1;
              overflow_d = overflow_q || (wrap_strb != '0);
              beat_data_d = '0;
              beat_strb_d = '0;
            end else begin
              beat_data_d = wrap_data;
              beat_strb_d = wrap_strb;
            end
          end else begin
            fill_d = fill_sum[BeatShift-1:0];
            beat_data_d = beat_data;
            beat_strb_d = beat_strb;
          end
          if (sub_i.tile_end) begin
            state_d = StTail;
          end
        end
      end

      // Push the partial beat, or close the region when there is none
      StTail: begin
        if (beat_strb_q != '0) begin
          beat_valid = 1'b1;
          beat_last  = 1'b1;
          beat_data  = beat_data_q;
          beat_strb  = beat_strb_q;
          if (beat_ready) begin
            state_d = StPrefix;
          end
        end else begin
          close   = 1'b1;
          state_d = StPrefix;
        end
      end

      // Write the length as a one-beat burst of its own once the body is out. The first body beat
      // already skips these four bytes, so no beat is held back and every byte is written once.
      StPrefix: begin
        beat_data = AXI_DATA_W'(len_q);
        beat_strb = BeatBytes'(4'hf);
        if (addr_free) begin
          addr_load  = 1'b1;
          beat_valid = 1'b1;
          beat_last  = 1'b1;
          if (beat_ready) begin
            state_d = StDrain;
          end
        end
      end

      StDrain: begin
        if (burst_idle) begin
          state_d = StIdle;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      slot_addr_q <= '0;
      beats_left_q <= '0;
      fill_q <= '0;
      beat_data_q <= '0;
      beat_strb_q <= '0;
      full_q <= 1'b0;
      len_q <= '0;
      overflow_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if ((state_q == StIdle) && start_valid_i) begin
        slot_addr_q <= start_i.dst_addr;
      end
      beats_left_q <= beats_left_d;
      fill_q <= fill_d;
      beat_data_q <= beat_data_d;
      beat_strb_q <= beat_strb_d;
      full_q <= full_d;
      len_q <= len_d;
      overflow_q <= overflow_d;
      done_q <= (state_q == StDrain) && burst_idle;
    end
  end

  assign sub_done_o = done_q;
  assign sub_len_o = len_q;
  assign sub_overflow_o = overflow_q;

  scp_pack_burst #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_burst (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .addr_load_i    (addr_load),
      .addr_i         (load_addr),
      .addr_free_o    (addr_free),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .beat_data_i    (beat_data),
      .beat_strb_i    (beat_strb),
      .beat_last_i    (beat_last),
      .close_i        (close),
      .idle_o         (burst_idle),
      .wr_cmd_valid_o (wr_cmd_valid_o),
      .wr_cmd_ready_i (wr_cmd_ready_i),
      .wr_cmd_o       (wr_cmd_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_strb_o      (wr_strb_o),
      .wr_last_o      (wr_last_o)
  );

`ifndef SYNTHESIS
  // Track the slot of the job and the next body burst
  localparam int unsigned AddrW = $bits(addr_t);

  logic [31:0] obs_slot_bytes_q;
  addr_t obs_next_q;
  logic [AddrW:0] obs_slot_end;
  logic [AddrW:0] obs_cmd_end;

  assign obs_slot_end = (AddrW + 1)'(slot_addr_q) + (AddrW + 1)'(obs_slot_bytes_q);
  assign obs_cmd_end = (AddrW + 1)'(wr_cmd_o.addr) +
      ((AddrW + 1)'(wr_cmd_o.beats_m1) + 1'b1) * (AddrW + 1)'(BeatBytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_slot_bytes_q <= '0;
      obs_next_q <= '0;
    end else if ((state_q == StIdle) && start_valid_i) begin
      obs_slot_bytes_q <= start_i.dst_bytes;
      obs_next_q <= start_i.dst_addr;
    end else if (wr_cmd_valid_o && wr_cmd_ready_i && (state_q != StDrain)) begin
      obs_next_q <= addr_t'(obs_cmd_end);
    end
  end

  // Keep every burst inside the slot, body bursts in order and the length beat at its start
  `SCP_ASSERT(burst_in_slot,
              wr_cmd_valid_o |-> (wr_cmd_o.addr >= slot_addr_q) && (obs_cmd_end <= obs_slot_end))
  `SCP_ASSERT(body_bursts_in_order,
              wr_cmd_valid_o && (state_q != StDrain) |-> (wr_cmd_o.addr == obs_next_q))
  `SCP_ASSERT(
      length_beat_at_slot_start,
      wr_cmd_valid_o && (state_q == StDrain) |-> (wr_cmd_o.addr == slot_addr_q) && (wr_cmd_o.beats_m1 == '0))
  `SCP_ASSERT(length_in_slot,
              sub_done_o |-> (sub_len_o + 32'(SLOT_PREFIX_BYTES) <= obs_slot_bytes_q))
`endif

  `SCP_ASSERT(start_when_idle, start_valid_i |-> (state_q == StIdle))
  `SCP_ASSERT(sub_only_in_tile, sub_valid_i |-> (state_q != StIdle))
  `SCP_ASSERT(sub_count_legal, sub_valid_i |-> (sub_i.count <= 3'(SubBytes)))
  `SCP_ASSERT(
      slot_aligned,
      start_valid_i |-> (start_i.dst_addr[BeatShift-1:0] == '0) && (start_i.dst_bytes[BeatShift-1:0] == '0) && (start_i.dst_bytes > 32'(BeatBytes)))
  `SCP_ASSERT(full_at_slot_end, full_q |-> (beats_left_q == '0))
  `SCP_ASSERT(kept_within_count, take |-> (kept <= (BeatShift + 1)'(count)))
  `SCP_ASSERT(length_sum_exact, take |-> (len_sum == len_q + 32'(kept)))
  `SCP_ASSERT_HANDSHAKE(sub_hs, sub_valid_i, sub_ready_o, sub_i)
  `SCP_COVER(overflow_seen, sub_done_o && sub_overflow_o)
  `SCP_COVER(wrap_on_end, take && sub_i.tile_end && complete && (wrap_strb != '0))

endmodule
