// Write engine

module scp_dma_wr
  import scp_pkg::*;
#(
    parameter  int unsigned NUM_BURST   = 3,
    parameter  int unsigned NUM_BLOCK   = 2,
    parameter  int unsigned AXI_DATA_W  = 128,
    parameter  int unsigned MAX_PENDING = 16,
    localparam int unsigned StrbW       = AXI_DATA_W / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Burst clients
    input  logic    [NUM_BURST-1:0]                 wr_cmd_valid_i,
    output logic    [NUM_BURST-1:0]                 wr_cmd_ready_o,
    input  wr_cmd_t [NUM_BURST-1:0]                 wr_cmd_i,
    input  logic    [NUM_BURST-1:0]                 wr_data_valid_i,
    output logic    [NUM_BURST-1:0]                 wr_data_ready_o,
    input  logic    [NUM_BURST-1:0][AXI_DATA_W-1:0] wr_data_i,
    input  logic    [NUM_BURST-1:0][     StrbW-1:0] wr_strb_i,
    input  logic    [NUM_BURST-1:0]                 wr_last_i,
    output logic    [NUM_BURST-1:0]                 wr_err_o,
    output logic    [NUM_BURST-1:0]                 wr_resp_o,

    // Block writers
    input  logic    [NUM_BLOCK-1:0]                 bw_cmd_valid_i,
    output logic    [NUM_BLOCK-1:0]                 bw_cmd_ready_o,
    input  wr_cmd_t [NUM_BLOCK-1:0]                 bw_cmd_i,
    input  logic    [NUM_BLOCK-1:0]                 bw_beat_valid_i,
    output logic    [NUM_BLOCK-1:0]                 bw_beat_ready_o,
    input  logic    [NUM_BLOCK-1:0][AXI_DATA_W-1:0] bw_beat_data_i,
    input  logic    [NUM_BLOCK-1:0][     StrbW-1:0] bw_beat_strb_i,
    output logic    [NUM_BLOCK-1:0]                 bw_resp_o,
    output logic    [NUM_BLOCK-1:0]                 bw_err_o,
    input  logic    [NUM_BLOCK-1:0]                 bw_idle_i,

    output logic wr_idle_o,

    // AXI write channels
    output logic                  axi_awvalid_o,
    input  logic                  axi_awready_i,
    output logic [  AXI_ID_W-1:0] axi_awid_o,
    output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
    output logic [           7:0] axi_awlen_o,
    output logic [           2:0] axi_awsize_o,
    output logic [           1:0] axi_awburst_o,
    output logic                  axi_awlock_o,
    output logic [           3:0] axi_awcache_o,
    output logic [           2:0] axi_awprot_o,
    output logic [           3:0] axi_awqos_o,
    output logic                  axi_wvalid_o,
    input  logic                  axi_wready_i,
    output logic [AXI_DATA_W-1:0] axi_wdata_o,
    output logic [     StrbW-1:0] axi_wstrb_o,
    output logic                  axi_wlast_o,
    input  logic                  axi_bvalid_i,
    output logic                  axi_bready_o,
    input  logic [  AXI_ID_W-1:0] axi_bid_i,
    input  logic [           1:0] axi_bresp_i
);

  `include "scp_assert.svh"

  localparam int unsigned NumClients = NUM_BURST + NUM_BLOCK;
  localparam int unsigned ClientW = $clog2(NumClients);
  localparam int unsigned BeatShift = $clog2(StrbW);
  localparam int unsigned BurstShift = $clog2(AXI_BURST_BEATS);
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned WBeatW = AXI_DATA_W + StrbW + 1;

  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [3:0]         beats_m1;
  } w_order_t;

  logic     [           NumClients-1:0] req;
  wr_cmd_t  [           NumClients-1:0] cmd;
  logic     [           NumClients-1:0] gnt;
  logic     [              ClientW-1:0] gnt_idx;
  logic                                 gnt_valid;
  logic                                 grant;
  wr_cmd_t                              win_cmd;

  logic                                 aw_valid_q;
  wr_cmd_t                              aw_cmd_q;
  logic     [              ClientW-1:0] aw_client_q;
  logic                                 aw_done;

  logic                                 order_in_ready;
  logic                                 order_valid;
  w_order_t                             order_head;
  logic                                 resp_in_ready;
  logic                                 resp_valid;
  logic     [              ClientW-1:0] resp_client;
  logic     [$clog2(MAX_PENDING+1)-1:0] resp_count;
  logic     [ $clog2(OrderDepth+1)-1:0] order_count;

  logic     [                      3:0] w_beat_q;
  logic                                 w_src_valid;
  logic     [           AXI_DATA_W-1:0] w_src_data;
  logic     [                StrbW-1:0] w_src_strb;
  logic                                 w_src_last;
  logic                                 w_take;
  logic                                 w_in_ready;
  logic     [                      1:0] w_count;

  logic                                 bready_q;
  logic                                 b_take;
  logic     [           NumClients-1:0] err_q;
  logic     [            NUM_BLOCK-1:0] bw_resp_q;
  logic     [            NUM_BURST-1:0] wr_resp_q;

  // Gather commands from both kinds of client
  assign req = {bw_cmd_valid_i, wr_cmd_valid_i};
  assign cmd = {bw_cmd_i, wr_cmd_i};

  scp_rr_arb #(
      .WIDTH(NumClients)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .take_i     (grant),
      .gnt_valid_o(gnt_valid),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx)
  );

  // Select the winner's command with the one-hot grant
  always_comb begin
    win_cmd = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      win_cmd |= gnt[c] ? cmd[c] : '0;
    end
  end

  // Take a command only with room to track its data and response
  assign grant = gnt_valid && !aw_valid_q && order_in_ready && resp_in_ready;
  assign wr_cmd_ready_o = grant ? gnt[NUM_BURST-1:0] : '0;
  assign bw_cmd_ready_o = grant ? gnt[NumClients-1:NUM_BURST] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q  <= 1'b0;
      aw_cmd_q    <= '0;
      aw_client_q <= '0;
    end else begin
      if (aw_done) begin
        aw_valid_q <= 1'b0;
      end
      if (grant) begin
        aw_valid_q  <= 1'b1;
        aw_cmd_q    <= win_cmd;
        aw_client_q <= gnt_idx;
      end
    end
  end

  assign aw_done = axi_awvalid_o && axi_awready_i;
  assign axi_awvalid_o = aw_valid_q;
  assign axi_awid_o = '0;
  assign axi_awaddr_o = aw_cmd_q.addr;
  assign axi_awlen_o = 8'(aw_cmd_q.beats_m1);
  assign axi_awsize_o = 3'(BeatShift);
  assign axi_awburst_o = 2'b01;
  assign axi_awlock_o = 1'b0;
  assign axi_awcache_o = 4'b0011;
  assign axi_awprot_o = 3'b000;
  assign axi_awqos_o = 4'b0000;

  // Queue each accepted address for its data and its response
  scp_fifo #(
      .DEPTH(OrderDepth),
      .WIDTH($bits(w_order_t))
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_done),
      .in_ready_o (order_in_ready),
      .in_data_i  ({aw_client_q, aw_cmd_q.beats_m1}),
      .out_valid_o(order_valid),
      .out_ready_i(w_take && w_src_last),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  scp_fifo #(
      .DEPTH(MAX_PENDING),
      .WIDTH(ClientW)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_done),
      .in_ready_o (resp_in_ready),
      .in_data_i  (aw_client_q),
      .out_valid_o(resp_valid),
      .out_ready_i(b_take),
      .out_data_o (resp_client),
      .count_o    (resp_count)
  );

  // Select the data source of the burst at the head
  always_comb begin
    w_src_valid = 1'b0;
    w_src_data  = '0;
    w_src_strb  = '0;
    for (int unsigned c = 0; c < NUM_BURST; c++) begin
      if (32'(order_head.client) == c) begin
        w_src_valid = wr_data_valid_i[c];
        w_src_data  = wr_data_i[c];
        w_src_strb  = wr_strb_i[c];
      end
    end
    for (int unsigned b = 0; b < NUM_BLOCK; b++) begin
      if (32'(order_head.client) == NUM_BURST + b) begin
        w_src_valid = bw_beat_valid_i[b];
        w_src_data  = bw_beat_data_i[b];
        w_src_strb  = bw_beat_strb_i[b];
      end
    end
  end

  assign w_src_last = (w_beat_q == order_head.beats_m1);
  assign w_take = order_valid && w_src_valid && w_in_ready;

  for (genvar c = 0; c < NUM_BURST; c++) begin : gen_burst_ready
    assign wr_data_ready_o[c] = order_valid && w_in_ready && (32'(order_head.client) == c);
  end
  for (genvar b = 0; b < NUM_BLOCK; b++) begin : gen_block_ready
    assign bw_beat_ready_o[b] = order_valid && w_in_ready
        && (32'(order_head.client) == NUM_BURST + b);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_take) begin
      w_beat_q <= w_src_last ? '0 : w_beat_q + 1'b1;
    end
  end

  // Register the W channel with a two-beat skid
  scp_fifo #(
      .DEPTH(2),
      .WIDTH(WBeatW)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (w_take),
      .in_ready_o (w_in_ready),
      .in_data_i  ({w_src_last, w_src_strb, w_src_data}),
      .out_valid_o(axi_wvalid_o),
      .out_ready_i(axi_wready_i),
      .out_data_o ({axi_wlast_o, axi_wstrb_o, axi_wdata_o}),
      .count_o    (w_count)
  );

  // Return responses to their owners in issue order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign axi_bready_o = bready_q;
  assign b_take = axi_bvalid_i && bready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q     <= '0;
      bw_resp_q <= '0;
      wr_resp_q <= '0;
    end else begin
      err_q     <= '0;
      bw_resp_q <= '0;
      wr_resp_q <= '0;
      if (b_take) begin
        err_q[resp_client] <= (axi_bresp_i != 2'b00);
        if (32'(resp_client) >= NUM_BURST) begin
          bw_resp_q[32'(resp_client)-NUM_BURST] <= 1'b1;
        end
        for (int c = 0; c < NUM_BURST; c++) begin
          if (32'(resp_client) == c) begin
            wr_resp_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  assign wr_err_o  = err_q[NUM_BURST-1:0];
  assign wr_resp_o = wr_resp_q;
  assign bw_err_o  = err_q[NumClients-1:NUM_BURST];
  assign bw_resp_o = bw_resp_q;

  assign wr_idle_o = !aw_valid_q && (resp_count == '0) && (&bw_idle_i);

  // Every write uses ID 0, so BID carries nothing
  logic unused_bid;
  assign unused_bid = ^axi_bid_i;

`ifndef SYNTHESIS
  `SCP_ASSERT_HANDSHAKE(aw_hs, axi_awvalid_o, axi_awready_i, {axi_awaddr_o, axi_awlen_o})
  `SCP_ASSERT_HANDSHAKE(w_hs, axi_wvalid_o, axi_wready_i, {axi_wlast_o, axi_wstrb_o, axi_wdata_o})
  `SCP_ASSERT(aw_aligned, axi_awvalid_o |-> (axi_awaddr_o[BeatShift-1:0] == '0))
  `SCP_ASSERT(
      aw_within_burst_window,
      axi_awvalid_o |-> (32'(axi_awaddr_o[BeatShift+:BurstShift]) + 32'(axi_awlen_o) < AXI_BURST_BEATS))
  `SCP_ASSERT(w_after_aw, w_take |-> order_valid)
  `SCP_ASSERT(b_expected, b_take |-> resp_valid)
  `SCP_ASSERT(bready_high, bready_q |=> axi_bready_o)
  `SCP_ASSERT(order_within_resp, 32'(order_count) <= 32'(resp_count))
  `SCP_ASSERT_KNOWN(bvalid_known, axi_bvalid_i)

  for (genvar c = 0; c < NUM_BURST; c++) begin : gen_client_checks
    `SCP_ASSERT_HANDSHAKE(cmd_hs, wr_cmd_valid_i[c], wr_cmd_ready_o[c], wr_cmd_i[c])
    `SCP_ASSERT_HANDSHAKE(data_hs, wr_data_valid_i[c], wr_data_ready_o[c], {
                          wr_last_i[c], wr_strb_i[c], wr_data_i[c]})
    `SCP_ASSERT(cmd_within_burst_window,
                wr_cmd_valid_i[c] |-> (32'(wr_cmd_i[c].addr[BeatShift+:BurstShift])
                                       + 32'(wr_cmd_i[c].beats_m1) < AXI_BURST_BEATS))
    `SCP_ASSERT(burst_last_matches,
                w_take && (32'(order_head.client) == c) |-> (wr_last_i[c] == w_src_last))
    `SCP_ASSERT(cmd_aligned, wr_cmd_valid_i[c] |-> (wr_cmd_i[c].addr[BeatShift-1:0] == '0))
  end

  `SCP_COVER(w_stall, axi_wvalid_o && !axi_wready_i)
  `SCP_COVER(w_skid_full, w_count == 2'd2)
  `SCP_COVER(b_error, b_take && (axi_bresp_i != 2'b00))
`endif

endmodule
