// Packer lane slot checker

module scp_pack_lane_formal #(
    parameter int unsigned Entries   = 4,
    parameter int unsigned BeatBytes = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input scp_pkg::addr_t stream_base_i,
    input logic [31:0] budget_bits_i,
    input logic [scp_pkg::TILE_CNT_W-1:0] tile_count_i,
    input logic collect_i,
    input logic [2:0] jobs_i,
    input logic [Entries-1:0][31:0] caps_i,
    input logic [Entries:0][31:0] slot_start_i,
    input logic start_valid_i,
    input scp_pkg::tile_job_t start_i,
    input logic sub_done_i,
    input logic [31:0] sub_len_i,
    input logic cmd_valid_i,
    input logic cmd_ready_i,
    input scp_pkg::wr_cmd_t cmd_i,
    input logic data_valid_i,
    input logic data_ready_i,
    input logic last_i,
    input logic [2:0] state_i,
    input scp_pkg::addr_t slot_addr_i,
    input logic [31:0] beats_left_i,
    input logic full_i,
    input logic [31:0] len_i,
    input logic [3:0] fill_i,
    input logic [BeatBytes-1:0] beat_strb_i,
    input logic [4:0] pending_i,
    input logic last_pending_i,
    input logic [4:0] burst_left_i,
    input logic former_cmd_valid_i,
    input scp_pkg::wr_cmd_t former_cmd_i,
    input scp_pkg::addr_t next_addr_i,
    input logic [4:0] fifo_count_i,
    output logic busy_o,
    output logic [1:0] tile_o
);

  import scp_pkg::*;

  localparam logic [2:0] LaneIdle = 3'd0;
  localparam logic [2:0] LaneFill = 3'd1;
  localparam logic [2:0] LaneTail = 3'd2;
  localparam logic [2:0] LanePrefix = 3'd3;
  localparam logic [2:0] LaneDrain = 3'd4;

  // Address sums are two bits wider than an address, so that none of them wraps
  typedef logic [41:0] span_t;

  span_t budget_end;

  assign budget_end = span_t'(stream_base_i) + span_t'(budget_bits_i >> 3);

  logic busy_q;
  logic [1:0] tile_q;
  logic [4:0] burst_q;
  addr_t beat_q;
  addr_t expect_q;
  logic prefix_q;

  logic cmd_take;
  logic data_take;
  logic prefix_cmd;
  logic [31:0] cap;
  logic [31:0] cap_beats;
  span_t base;
  span_t limit;
  span_t cmd_end;

  logic in_body;
  span_t former_end;
  logic former_idle;

  assign busy_o = busy_q;
  assign tile_o = tile_q;
  assign cmd_take = cmd_valid_i && cmd_ready_i;
  assign data_take = data_valid_i && data_ready_i;
  assign cap = caps_i[tile_q];
  assign cap_beats = cap >> 4;
  assign base = span_t'(stream_base_i) + span_t'(slot_start_i[tile_q]);
  assign limit = base + span_t'(cap);
  assign cmd_end = span_t'(cmd_i.addr) + ((span_t'(cmd_i.beats_m1) + 1'b1) << 4);

  assign in_body = (state_i == LaneFill) || (state_i == LaneTail);
  assign former_end = span_t'(former_cmd_i.addr) + ((span_t'(former_cmd_i.beats_m1) + 1'b1) << 4);
  assign former_idle = (pending_i == '0) && !last_pending_i && !former_cmd_valid_i &&
      (burst_left_i == '0) && (fifo_count_i == '0);

  // The length beat is the only burst of the drain state
  assign prefix_cmd = (state_i == LaneDrain);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      tile_q   <= '0;
      burst_q  <= '0;
      beat_q   <= '0;
      expect_q <= '0;
      prefix_q <= 1'b0;
    end else begin
      if (start_valid_i) begin
        busy_q   <= 1'b1;
        tile_q   <= start_i.tile[1:0];
        expect_q <= start_i.dst_addr;
        prefix_q <= 1'b0;
      end else if (sub_done_i) begin
        busy_q <= 1'b0;
      end

      if (cmd_take) begin
        beat_q  <= cmd_i.addr;
        burst_q <= 5'(cmd_i.beats_m1) + 5'd1;
        if (prefix_cmd) begin
          prefix_q <= 1'b1;
        end else begin
          expect_q <= cmd_end;
        end
      end else if (data_take) begin
        beat_q  <= beat_q + addr_t'(BeatBytes);
        burst_q <= burst_q - 1'b1;
      end
    end
  end

  // Check every burst and beat against the slot
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!(cmd_valid_i || data_valid_i) || busy_q);
      assert (!cmd_take || ((span_t'(cmd_i.addr) >= base) && (cmd_end <= limit)));
      assert (!cmd_take ||
              (prefix_cmd ?
               ((span_t'(cmd_i.addr) == base) && (cmd_i.beats_m1 == '0) && !prefix_q) :
               (cmd_i.addr == expect_q)));
      assert (!cmd_valid_i || (5'(cmd_i.addr[7:4]) + 5'(cmd_i.beats_m1) < 5'd16));
      assert (!cmd_valid_i || (burst_q == '0) || data_take);
      assert (!data_valid_i || (burst_q != '0));
      assert (!data_valid_i || (last_i == (burst_q == 5'd1)));
      assert (!data_take ||
              ((span_t'(beat_q) >= base) && (span_t'(beat_q) + span_t'(BeatBytes) <= limit) &&
               (span_t'(beat_q) + span_t'(BeatBytes) <= budget_end)));
      assert (!sub_done_i || (prefix_q && (sub_len_i + 32'(SLOT_PREFIX_BYTES) <= cap)));
    end
  end

  // No beat lands in the slot of another tile
  for (genvar u = 0; u < Entries; u++) begin : gen_other
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (!(data_take && (u < 32'(tile_count_i)) && (u != 32'(tile_q))) ||
                (span_t'(beat_q) + span_t'(BeatBytes) <=
                 span_t'(stream_base_i) + span_t'(slot_start_i[u])) ||
                (span_t'(beat_q) >= span_t'(stream_base_i) + span_t'(slot_start_i[u+1])));
      end
    end
  end

  // Invariants of the lane writer and its burst former
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (busy_q || ((state_i == LaneIdle) && former_idle && (burst_q == '0)));
      assert (!busy_q || (state_i != LaneIdle) || sub_done_i);
      assert (!sub_done_i ||
              (busy_q && (state_i == LaneIdle) && former_idle && (burst_q == '0) && prefix_q));
      assert (!busy_q || (collect_i && (32'(tile_q) < 32'(jobs_i))));
      assert (!busy_q || (span_t'(slot_addr_i) == base));
      assert (!busy_q || ((span_t'(next_addr_i) >= base) && (next_addr_i[3:0] == '0)));
      assert (!former_cmd_valid_i ||
              ((span_t'(former_cmd_i.addr) >= base) && (former_end == span_t'(next_addr_i)) &&
               (5'(former_cmd_i.addr[7:4]) + 5'(former_cmd_i.beats_m1) < 5'd16)));
      assert (former_cmd_valid_i ?
              ((burst_q == '0) && (burst_left_i == 5'(former_cmd_i.beats_m1) + 5'd1)) :
              (burst_left_i == burst_q));
      assert (32'(fifo_count_i) == 32'(pending_i) + 32'(burst_left_i));
      assert (fifo_count_i <= 5'd16);
      assert (!(busy_q && (burst_q != '0)) ||
              ((span_t'(beat_q) >= base) && (span_t'(beat_q) + (span_t'(burst_q) << 4) <= limit)));

      assert (!in_body || !prefix_q);
      assert (!in_body || (full_i ? (beats_left_i == '0) :
                           ((beats_left_i != '0) && (beats_left_i <= cap_beats))));
      assert (!in_body ||
              (span_t'(next_addr_i) + ((span_t'(pending_i) + span_t'(beats_left_i)) << 4) <= limit));
      assert (!in_body ||
              (len_i + 32'(SLOT_PREFIX_BYTES) ==
               (full_i ? cap : (((cap_beats - beats_left_i) << 4) +
                              32'(fill_i)))));
      assert (!(in_body && full_i) || (beat_strb_i == '0));
      assert (!in_body || (former_cmd_valid_i ? (former_cmd_i.addr == expect_q) :
                           (next_addr_i == expect_q)));

      assert (!((state_i == LanePrefix) || (state_i == LaneDrain)) ||
              ((span_t'(next_addr_i) + (span_t'(pending_i) << 4) <= limit) &&
               (len_i + 32'(SLOT_PREFIX_BYTES) <= cap)));
      assert (!(state_i == LanePrefix) ||
              (!prefix_q && (former_cmd_valid_i ? (former_cmd_i.addr == expect_q) :
                             ((next_addr_i == expect_q) ||
                              ((span_t'(next_addr_i) == base) && (pending_i == '0) &&
                               !last_pending_i)))));
      assert (!(state_i == LaneDrain) ||
              (prefix_q ? (!former_cmd_valid_i && (pending_i == '0) && !last_pending_i) :
               former_cmd_valid_i ?
               ((span_t'(former_cmd_i.addr) == base) && (former_cmd_i.beats_m1 == '0) &&
                (pending_i == '0) && !last_pending_i) :
               ((span_t'(next_addr_i) == base) && (pending_i == 5'd1) && last_pending_i)));
      assert (state_i <= LaneDrain);
    end
  end

endmodule
