// Decoder block writer

module scp_dma_block_writer
  import scp_pkg::*;
#(
    parameter  int unsigned AXI_DATA_W  = 128,
    parameter  int unsigned STAGE_BEATS = 32,
    parameter  int unsigned MAX_PENDING = 16,
    localparam int unsigned StrbW       = AXI_DATA_W / 8,
    localparam int unsigned PendingW    = $clog2(MAX_PENDING + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lane side
    input  logic     base_valid_i,
    input  addr_t    base_i,
    input  logic     item_valid_i,
    output logic     item_ready_o,
    input  bw_item_t item_i,
    output logic     idle_o,

    // Burst commands and staged beats
    output logic                     cmd_valid_o,
    input  logic                     cmd_ready_i,
    output wr_cmd_t                  cmd_o,
    output logic                     beat_valid_o,
    input  logic                     beat_ready_i,
    output logic    [AXI_DATA_W-1:0] beat_data_o,
    output logic    [     StrbW-1:0] beat_strb_o,

    // Write responses of this writer
    input logic resp_i
);

  `include "scp_assert.svh"

  localparam int unsigned Words = AXI_DATA_W / 64;
  localparam int unsigned WordSelW = (Words > 1) ? $clog2(Words) : 1;
  localparam int unsigned BeatShift = $clog2(StrbW);
  localparam int unsigned WordAddrW = AXI_ADDR_W - 3;
  localparam int unsigned BeatAddrW = AXI_ADDR_W - BeatShift;
  localparam int unsigned BurstShift = $clog2(AXI_BURST_BEATS);
  localparam int unsigned CmdDepth = 4;

  logic    [         WordAddrW-1:0] addr_q;
  logic    [        AXI_DATA_W-1:0] asm_data_q;
  logic    [             Words-1:0] asm_mask_q;
  logic                             burst_open_q;
  logic    [         BeatAddrW-1:0] burst_beat_q;
  logic    [                   3:0] burst_beats_m1_q;
  logic    [          PendingW-1:0] pending_q;

  logic    [          WordSelW-1:0] word_sel;
  logic    [         BeatAddrW-1:0] cur_beat;
  logic                             accept;
  logic                             is_word;
  logic                             is_end;
  logic    [        AXI_DATA_W-1:0] beat_data;
  logic    [             Words-1:0] beat_mask;
  logic                             beat_push;
  logic                             beat_in_ready;
  logic                             burst_close;
  logic    [                   3:0] close_beats_m1;
  logic                             cmd_in_ready;
  logic                             cmd_push;
  wr_cmd_t                          cmd_push_data;
  logic    [             Words-1:0] stage_mask;
  logic                             stage_empty;
  logic    [$clog2(CmdDepth+1)-1:0] cmd_count;

  assign word_sel = addr_q[WordSelW-1:0];
  assign cur_beat = addr_q[WordAddrW-1:WordSelW];
  assign item_ready_o = beat_in_ready && cmd_in_ready;
  assign accept = item_valid_i && item_ready_o;
  assign is_word = accept && (item_i.kind != BW_ITEM_END);
  assign is_end = accept && (item_i.kind == BW_ITEM_END);

  // Merge the word into the beat being assembled
  always_comb begin
    beat_data = asm_data_q;
    beat_mask = asm_mask_q;
    if (is_word) begin
      beat_data[64*word_sel+:64] = item_i.data;
      beat_mask[word_sel] = 1'b1;
    end
  end

  // Push a beat when it fills or the lane flushes
  assign beat_push = (is_word && (word_sel == WordSelW'(Words - 1)))
      || (is_end && (asm_mask_q != '0));

  // Close a burst at its 16-beat boundary or on a flush
  assign burst_close = (beat_push && (cur_beat[BurstShift-1:0] == '1))
      || (is_end && (burst_open_q || beat_push));
  assign close_beats_m1 = !burst_open_q ? 4'd0
      : beat_push ? burst_beats_m1_q + 1'b1 : burst_beats_m1_q;
  assign cmd_push = burst_close;
  assign cmd_push_data.addr = {(burst_open_q ? burst_beat_q : cur_beat), BeatShift'(0)};
  assign cmd_push_data.beats_m1 = close_beats_m1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q           <= '0;
      asm_mask_q       <= '0;
      burst_open_q     <= 1'b0;
      burst_beat_q     <= '0;
      burst_beats_m1_q <= '0;
    end else begin
      if (base_valid_i) begin
        addr_q <= base_i[AXI_ADDR_W-1:3];
      end else if (is_word) begin
        addr_q <= addr_q + 1'b1;
      end
      if (beat_push) begin
        asm_mask_q <= '0;
      end else if (is_word) begin
        asm_mask_q <= beat_mask;
      end
      if (burst_close) begin
        burst_open_q <= 1'b0;
      end else if (beat_push) begin
        burst_open_q     <= 1'b1;
        burst_beat_q     <= burst_open_q ? burst_beat_q : cur_beat;
        burst_beats_m1_q <= burst_open_q ? burst_beats_m1_q + 1'b1 : 4'd0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_word) begin
      asm_data_q <= beat_data;
    end
  end

  // Stage whole bursts so that W follows AW without gaps
  scp_dma_ram_fifo #(
      .DEPTH (STAGE_BEATS),
      .WIDTH (AXI_DATA_W),
      .SIDE_W(Words)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_push),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_data),
      .in_side_i  (beat_mask),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_data_o),
      .out_side_o (stage_mask),
      .empty_o    (stage_empty)
  );

  for (genvar w = 0; w < Words; w++) begin : gen_strb
    assign beat_strb_o[8*w+:8] = {8{stage_mask[w]}};
  end

  scp_fifo #(
      .DEPTH(CmdDepth),
      .WIDTH($bits(wr_cmd_t))
  ) u_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cmd_push),
      .in_ready_o (cmd_in_ready),
      .in_data_i  (cmd_push_data),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o (cmd_o),
      .count_o    (cmd_count)
  );

  // Count bursts awaiting their response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(cmd_valid_o && cmd_ready_i) - PendingW'(resp_i);
    end
  end

  assign idle_o = (asm_mask_q == '0) && !burst_open_q && stage_empty
      && (cmd_count == '0) && (pending_q == '0);

  `SCP_ASSERT(base_aligned, base_valid_i |-> (base_i[2:0] == '0))
  `SCP_ASSERT(base_between_beats, base_valid_i |-> (asm_mask_q == '0) && !burst_open_q)
  `SCP_ASSERT(base_not_with_item, base_valid_i |-> !accept)
  `SCP_ASSERT(pending_no_underflow, resp_i |-> (pending_q != '0))
  `SCP_ASSERT(pending_bound, pending_q <= PendingW'(MAX_PENDING))
  `SCP_ASSERT(push_has_room, beat_push |-> beat_in_ready)
  `SCP_ASSERT(
      cmd_within_burst_window,
      cmd_push |-> (32'(cmd_push_data.addr[BeatShift+:BurstShift]) + 32'(cmd_push_data.beats_m1) < AXI_BURST_BEATS))
  `SCP_ASSERT_HANDSHAKE(item_hs, item_valid_i, item_ready_o, item_i)

endmodule
