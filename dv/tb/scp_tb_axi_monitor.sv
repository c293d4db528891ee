// AXI4 manager protocol checks

module scp_tb_axi_monitor #(
    parameter int unsigned AXI_DATA_W = 256
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           axi_awvalid_i,
    input  logic                           axi_awready_i,
    input  logic        [             3:0] axi_awid_i,
    input  logic        [            39:0] axi_awaddr_i,
    input  logic        [             7:0] axi_awlen_i,
    input  logic        [             2:0] axi_awsize_i,
    input  logic        [             1:0] axi_awburst_i,
    input  logic                           axi_awlock_i,
    input  logic        [             3:0] axi_awcache_i,
    input  logic        [             2:0] axi_awprot_i,
    input  logic        [             3:0] axi_awqos_i,
    input  logic                           axi_wvalid_i,
    input  logic                           axi_wready_i,
    input  logic        [  AXI_DATA_W-1:0] axi_wdata_i,
    input  logic        [AXI_DATA_W/8-1:0] axi_wstrb_i,
    input  logic                           axi_wlast_i,
    input  logic                           axi_bvalid_i,
    input  logic                           axi_bready_i,
    input  logic        [             3:0] axi_bid_i,
    input  logic        [             1:0] axi_bresp_i,
    input  logic                           axi_arvalid_i,
    input  logic                           axi_arready_i,
    input  logic        [             3:0] axi_arid_i,
    input  logic        [            39:0] axi_araddr_i,
    input  logic        [             7:0] axi_arlen_i,
    input  logic        [             2:0] axi_arsize_i,
    input  logic        [             1:0] axi_arburst_i,
    input  logic                           axi_arlock_i,
    input  logic        [             3:0] axi_arcache_i,
    input  logic        [             2:0] axi_arprot_i,
    input  logic        [             3:0] axi_arqos_i,
    input  logic                           axi_rvalid_i,
    input  logic                           axi_rready_i,
    input  logic        [             3:0] axi_rid_i,
    input  logic        [  AXI_DATA_W-1:0] axi_rdata_i,
    input  logic        [             1:0] axi_rresp_i,
    input  logic                           axi_rlast_i,
    output int unsigned                    outstanding_o
);

  `include "scp_assert.svh"

  localparam int unsigned BeatBytes = AXI_DATA_W / 8;
  localparam int unsigned SizeCode = $clog2(BeatBytes);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned SettleCycles = 3;

  // Bookkeeping read by the tests
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  int unsigned settle;
  logic [15:0] read_open;
  int unsigned read_left[16];
  int unsigned aw_accepted;
  int unsigned w_bursts;
  int unsigned w_beat;
  int unsigned aw_len_queue[$];
  longint unsigned read_beats;
  longint unsigned write_beats;

  // Handshake stability
  `SCP_ASSERT_HANDSHAKE(aw_stable, axi_awvalid_i, axi_awready_i, {
                        axi_awid_i, axi_awaddr_i, axi_awlen_i, axi_awsize_i, axi_awburst_i,
                        axi_awlock_i, axi_awcache_i, axi_awprot_i, axi_awqos_i})
  `SCP_ASSERT_HANDSHAKE(w_stable, axi_wvalid_i, axi_wready_i, {
                        axi_wdata_i, axi_wstrb_i, axi_wlast_i})
  `SCP_ASSERT_HANDSHAKE(ar_stable, axi_arvalid_i, axi_arready_i, {
                        axi_arid_i, axi_araddr_i, axi_arlen_i, axi_arsize_i, axi_arburst_i,
                        axi_arlock_i, axi_arcache_i, axi_arprot_i, axi_arqos_i})
  `SCP_ASSERT_HANDSHAKE(r_stable, axi_rvalid_i, axi_rready_i, {axi_rid_i, axi_rdata_i, axi_rresp_i,
                                                               axi_rlast_i})
  `SCP_ASSERT_HANDSHAKE(b_stable, axi_bvalid_i, axi_bready_i, {axi_bid_i, axi_bresp_i})

  // Burst attributes
  `SCP_ASSERT(
      aw_attributes,
      axi_awvalid_i |-> axi_awid_i == 4'd0 && axi_awsize_i == 3'(SizeCode) && axi_awburst_i == 2'b01 && !axi_awlock_i && axi_awcache_i == 4'b0011 && axi_awprot_i == 3'd0 && axi_awqos_i == 4'd0)
  `SCP_ASSERT(
      ar_attributes,
      axi_arvalid_i |-> axi_arsize_i == 3'(SizeCode) && axi_arburst_i == 2'b01 && !axi_arlock_i && axi_arcache_i == 4'b0011 && axi_arprot_i == 3'd0 && axi_arqos_i == 4'd0)
  `SCP_ASSERT(aw_aligned, axi_awvalid_i |-> axi_awaddr_i[BeatShift-1:0] == '0)
  `SCP_ASSERT(ar_aligned, axi_arvalid_i |-> axi_araddr_i[BeatShift-1:0] == '0)
  `SCP_ASSERT(
      aw_in_16_beats,
      axi_awvalid_i |-> axi_awlen_i < 8'd16 && {4'd0, axi_awaddr_i[BeatShift+:4]} + axi_awlen_i < 8'd16)
  `SCP_ASSERT(
      ar_in_16_beats,
      axi_arvalid_i |-> axi_arlen_i < 8'd16 && {4'd0, axi_araddr_i[BeatShift+:4]} + axi_arlen_i < 8'd16)

  // Ready outputs stay high once out of reset
  `SCP_ASSERT(r_ready_high, settle >= SettleCycles |-> axi_rready_i)
  `SCP_ASSERT(b_ready_high, settle >= SettleCycles |-> axi_bready_i)

  // Known control out of reset
  `SCP_ASSERT_KNOWN(valids_known, {axi_awvalid_i, axi_wvalid_i, axi_arvalid_i, axi_rready_i,
                                   axi_bready_i})

  // Quiet in reset, checked from the second edge because the first one applies it
  logic rst_previous = 1'b1;
  always @(posedge clk_i) begin
    if (!rst_ni && !rst_previous && (axi_awvalid_i || axi_wvalid_i || axi_arvalid_i ||
                                     axi_rready_i || axi_bready_i)) begin
      $error("axi_monitor: AXI valid or ready high while reset is asserted");
    end
    rst_previous <= rst_ni;
  end

  // Transaction ledger, emptied by reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_outstanding = 0;
      writes_outstanding = 0;
      settle = 0;
      read_open = '0;
      aw_accepted = 0;
      w_bursts = 0;
      w_beat = 0;
      aw_len_queue.delete();
      for (int i = 0; i < 16; i++) read_left[i] = 0;
    end else begin
      if (settle < SettleCycles) settle++;

      if (axi_arvalid_i && axi_arready_i) begin
        if (read_open[axi_arid_i]) begin
          $error("axi_monitor: ARID %0d reused while its read is outstanding", axi_arid_i);
        end
        read_open[axi_arid_i] = 1'b1;
        read_left[axi_arid_i] = int'(axi_arlen_i) + 1;
        reads_outstanding++;
      end

      if (axi_rvalid_i && axi_rready_i) begin
        read_beats++;
        if (!read_open[axi_rid_i]) begin
          $error("axi_monitor: read data for ID %0d with no read issued since reset", axi_rid_i);
        end else begin
          read_left[axi_rid_i]--;
          if (axi_rlast_i != (read_left[axi_rid_i] == 0)) begin
            $error("axi_monitor: RLAST misplaced on ID %0d", axi_rid_i);
          end
          if (read_left[axi_rid_i] == 0) begin
            read_open[axi_rid_i] = 1'b0;
            reads_outstanding--;
          end
        end
      end

      if (axi_awvalid_i && axi_awready_i) begin
        aw_accepted++;
        aw_len_queue.push_back(int'(axi_awlen_i));
      end

      if (axi_wvalid_i && aw_accepted == w_bursts) begin
        $error("axi_monitor: WVALID before the burst address was accepted");
      end

      if (axi_wvalid_i && axi_wready_i) begin
        write_beats++;
        if (aw_len_queue.size() != 0) begin
          if (axi_wlast_i != (w_beat == aw_len_queue[0])) begin
            $error("axi_monitor: WLAST on beat %0d of a %0d-beat burst", w_beat,
                   aw_len_queue[0] + 1);
          end
        end
        w_beat++;
        if (axi_wlast_i) begin
          w_beat = 0;
          w_bursts++;
          writes_outstanding++;
          if (aw_len_queue.size() != 0) void'(aw_len_queue.pop_front());
        end
      end

      if (axi_bvalid_i && axi_bready_i) begin
        if (writes_outstanding == 0) begin
          $error("axi_monitor: write response with no write issued since reset");
        end else begin
          writes_outstanding--;
        end
      end
    end
  end

  assign outstanding_o = reads_outstanding + (aw_accepted - w_bursts) + writes_outstanding;

endmodule
