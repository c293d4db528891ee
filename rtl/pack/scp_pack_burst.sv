// Pack burst former

module scp_pack_burst #(
    parameter  int unsigned AXI_DATA_W = 256,
    localparam int unsigned BeatBytes  = AXI_DATA_W / 8
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              addr_load_i,
    input  scp_pkg::addr_t                    addr_i,
    output logic                              addr_free_o,
    input  logic                              beat_valid_i,
    output logic                              beat_ready_o,
    input  logic             [AXI_DATA_W-1:0] beat_data_i,
    input  logic             [ BeatBytes-1:0] beat_strb_i,
    input  logic                              beat_last_i,
    input  logic                              close_i,
    output logic                              idle_o,
    output logic                              wr_cmd_valid_o,
    input  logic                              wr_cmd_ready_i,
    output scp_pkg::wr_cmd_t                  wr_cmd_o,
    output logic                              wr_data_valid_o,
    input  logic                              wr_data_ready_i,
    output logic             [AXI_DATA_W-1:0] wr_data_o,
    output logic             [ BeatBytes-1:0] wr_strb_o,
    output logic                              wr_last_o
);

  `include "scp_assert.svh"

  import scp_pkg::*;

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned Depth = AXI_BURST_BEATS;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned EntryW = AXI_DATA_W + BeatBytes;

  logic fifo_in_ready;
  logic fifo_out_valid;
  logic [EntryW-1:0] fifo_out_data;
  logic [CountW-1:0] fifo_count;
  logic strobe_in_ready;
  logic strobe_out_valid;
  logic [CountW-1:0] strobe_count;
  logic push;
  logic data_take;

  logic [CountW-1:0] pending_q, pending_d;
  logic last_pending_q, last_pending_d;
  logic [CountW-1:0] burst_left_q, burst_left_d;
  logic cmd_valid_q;
  wr_cmd_t cmd_q;
  addr_t next_addr_q, next_addr_d;

  logic [CountW-1:0] to_boundary;
  logic [CountW-1:0] burst_beats;
  logic issue;

  // Beat buffer
  // Keep data and strobes in two FIFOs in lockstep, so that each stays within
  // the 4,096-bit limit that synthesis puts on a flop array
  scp_fifo #(
      .DEPTH(Depth),
      .WIDTH(AXI_DATA_W)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (beat_data_i),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(data_take),
      .out_data_o (fifo_out_data[AXI_DATA_W-1:0]),
      .count_o    (fifo_count)
  );

  scp_fifo #(
      .DEPTH(Depth),
      .WIDTH(BeatBytes)
  ) u_strobes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (strobe_in_ready),
      .in_data_i  (beat_strb_i),
      .out_valid_o(strobe_out_valid),
      .out_ready_i(data_take),
      .out_data_o (fifo_out_data[EntryW-1:AXI_DATA_W]),
      .count_o    (strobe_count)
  );

  // A region's last beat must get its command before the next region starts
  assign beat_ready_o = fifo_in_ready && !last_pending_q;
  assign push = beat_valid_i && beat_ready_o;

  // Size the next burst
  assign to_boundary = CountW'(Depth) - CountW'(next_addr_q[BeatShift+:4]);
  assign burst_beats = (pending_q < to_boundary) ? pending_q : to_boundary;
  assign issue = !cmd_valid_q && (burst_left_q == '0) && (pending_q != '0) &&
      ((pending_q >= to_boundary) || last_pending_q);

  always_comb begin
    pending_d = pending_q + CountW'(push);
    last_pending_d = last_pending_q;
    next_addr_d = next_addr_q;
    burst_left_d = burst_left_q - CountW'(data_take);

    if (issue) begin
      pending_d = pending_d - burst_beats;
      next_addr_d = next_addr_q + (addr_t'(burst_beats) << BeatShift);
      burst_left_d = burst_beats;
      if (burst_beats == pending_q) begin
        last_pending_d = 1'b0;
      end
    end

    if ((push && beat_last_i) || (close_i && (pending_d != '0))) begin
      last_pending_d = 1'b1;
    end

    if (addr_load_i) begin
      next_addr_d = addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      last_pending_q <= 1'b0;
      burst_left_q <= '0;
      next_addr_q <= '0;
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      pending_q <= pending_d;
      last_pending_q <= last_pending_d;
      burst_left_q <= burst_left_d;
      next_addr_q <= next_addr_d;
      if (issue) begin
        cmd_valid_q <= 1'b1;
        cmd_q.addr <= next_addr_q;
        cmd_q.beats_m1 <= 4'(burst_beats - 1'b1);
      end else if (wr_cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
    end
  end

  // Hold data until its command is taken
  assign wr_cmd_valid_o = cmd_valid_q;
  assign wr_cmd_o = cmd_q;
  assign wr_data_valid_o = fifo_out_valid && (burst_left_q != '0) && !cmd_valid_q;
  assign wr_data_o = fifo_out_data[AXI_DATA_W-1:0];
  assign wr_strb_o = fifo_out_data[EntryW-1:AXI_DATA_W];
  assign wr_last_o = (burst_left_q == CountW'(1));
  assign data_take = wr_data_valid_o && wr_data_ready_i;

  assign addr_free_o = (pending_q == '0) && !last_pending_q && !cmd_valid_q;
  assign idle_o = addr_free_o && (burst_left_q == '0);

  `SCP_ASSERT_HANDSHAKE(cmd_hs, wr_cmd_valid_o, wr_cmd_ready_i, wr_cmd_o)
  `SCP_ASSERT_HANDSHAKE(data_hs, wr_data_valid_o, wr_data_ready_i, {wr_data_o, wr_strb_o, wr_last_o
                        })
  `SCP_ASSERT(cmd_aligned, wr_cmd_valid_o |-> (wr_cmd_o.addr[BeatShift-1:0] == '0))
  `SCP_ASSERT(cmd_in_window,
              wr_cmd_valid_o |-> (5'(wr_cmd_o.addr[BeatShift+:4]) + 5'(wr_cmd_o.beats_m1) < 5'd16))
  `SCP_ASSERT(burst_beats_buffered, (burst_left_q != '0) |-> fifo_count >= burst_left_q)
  `SCP_ASSERT(
      strobes_in_step,
      (strobe_count == fifo_count) && (strobe_in_ready == fifo_in_ready) && (strobe_out_valid == fifo_out_valid))
  `SCP_ASSERT(pending_buffered, pending_q + burst_left_q <= fifo_count)
  `SCP_ASSERT(load_when_free, addr_load_i |-> addr_free_o)
  `SCP_ASSERT(no_strobe_free_beat, push |-> (beat_strb_i != '0))
  `SCP_ASSERT_KNOWN(cmd_valid_known, wr_cmd_valid_o)
  `SCP_ASSERT_KNOWN(data_valid_known, wr_data_valid_o)
  `SCP_COVER(full_burst, wr_cmd_valid_o && wr_cmd_ready_i && (wr_cmd_o.beats_m1 == 4'hf))

endmodule
