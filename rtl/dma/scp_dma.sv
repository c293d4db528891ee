// AXI4 read and write engines

module scp_dma
  import scp_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 2,
    parameter  int unsigned AXI_DATA_W = 128,
    localparam int unsigned NUM_RD     = 1 + 2 * NUM_LANES,
    localparam int unsigned NUM_WR     = NUM_LANES + 1,
    localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager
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
    output logic [AXI_STRB_W-1:0] axi_wstrb_o,
    output logic                  axi_wlast_o,
    input  logic                  axi_bvalid_i,
    output logic                  axi_bready_o,
    input  logic [  AXI_ID_W-1:0] axi_bid_i,
    input  logic [           1:0] axi_bresp_i,
    output logic                  axi_arvalid_o,
    input  logic                  axi_arready_i,
    output logic [  AXI_ID_W-1:0] axi_arid_o,
    output logic [AXI_ADDR_W-1:0] axi_araddr_o,
    output logic [           7:0] axi_arlen_o,
    output logic [           2:0] axi_arsize_o,
    output logic [           1:0] axi_arburst_o,
    output logic                  axi_arlock_o,
    output logic [           3:0] axi_arcache_o,
    output logic [           2:0] axi_arprot_o,
    output logic [           3:0] axi_arqos_o,
    input  logic                  axi_rvalid_i,
    output logic                  axi_rready_o,
    input  logic [  AXI_ID_W-1:0] axi_rid_i,
    input  logic [AXI_DATA_W-1:0] axi_rdata_i,
    input  logic [           1:0] axi_rresp_i,
    input  logic                  axi_rlast_i,

    // Frame chroma format for the block header check
    input chroma_e chroma_i,
    // Frame transform-skip enable and lossless quantizer for the same check
    input logic    ts_en_i,
    input logic    lossless_i,

    // Read clients
    input  logic     [NUM_RD-1:0] rd_req_valid_i,
    output logic     [NUM_RD-1:0] rd_req_ready_o,
    input  rd_req_t  [NUM_RD-1:0] rd_req_i,
    output logic     [NUM_RD-1:0] rd_item_valid_o,
    input  logic     [NUM_RD-1:0] rd_item_ready_i,
    output rd_item_t [NUM_RD-1:0] rd_item_o,
    input  logic     [NUM_RD-1:0] rd_abort_i,
    output logic     [NUM_RD-1:0] rd_busy_o,

    // Burst write clients
    input  logic    [NUM_WR-1:0]                 wr_cmd_valid_i,
    output logic    [NUM_WR-1:0]                 wr_cmd_ready_o,
    input  wr_cmd_t [NUM_WR-1:0]                 wr_cmd_i,
    input  logic    [NUM_WR-1:0]                 wr_data_valid_i,
    output logic    [NUM_WR-1:0]                 wr_data_ready_o,
    input  logic    [NUM_WR-1:0][AXI_DATA_W-1:0] wr_data_i,
    input  logic    [NUM_WR-1:0][AXI_STRB_W-1:0] wr_strb_i,
    input  logic    [NUM_WR-1:0]                 wr_last_i,
    output logic    [NUM_WR-1:0]                 wr_err_o,
    output logic    [NUM_WR-1:0]                 wr_resp_o,

    // Decoder block writers
    input  logic     [NUM_LANES-1:0] bw_base_valid_i,
    input  addr_t    [NUM_LANES-1:0] bw_base_i,
    input  logic     [NUM_LANES-1:0] bw_item_valid_i,
    output logic     [NUM_LANES-1:0] bw_item_ready_o,
    input  bw_item_t [NUM_LANES-1:0] bw_item_i,
    output logic     [NUM_LANES-1:0] bw_idle_o,
    output logic     [NUM_LANES-1:0] bw_err_o,

    output logic wr_idle_o
);

  `include "scp_assert.svh"

  // Every lane client lands 2 KB, which is also the slot cap times a full burst
  localparam int unsigned LandBytes = 2048;
  localparam int unsigned LandBeats = LandBytes / AXI_STRB_W;
  localparam int unsigned LandIdxW = $clog2(LandBeats);
  localparam int unsigned SlotCap = LandBeats / AXI_BURST_BEATS;
  localparam int unsigned Words = AXI_DATA_W / 64;
  localparam int unsigned WordSelW = (Words > 1) ? $clog2(Words) : 1;
  localparam int unsigned ClientW = $clog2(NUM_RD);
  localparam int unsigned SlotW = $clog2(READ_SLOTS);
  localparam int unsigned CapW = $clog2(SlotCap + 1);
  localparam int unsigned LenW = $clog2(AXI_BURST_BEATS + 1);
  localparam int unsigned MaxWrPending = 16;

  // Read side
  logic    [    NUM_RD-1:0]                 open;
  logic    [    NUM_RD-1:0]                 idle;
  logic    [    NUM_RD-1:0]                 stop;
  logic    [    NUM_RD-1:0]                 stop_q;
  logic    [    NUM_RD-1:0]                 flush;
  logic    [    NUM_RD-1:0]                 issue_active;
  logic    [    NUM_RD-1:0]                 parse_busy;
  logic    [    NUM_RD-1:0]                 land_empty;
  logic    [    NUM_RD-1:0][    LandIdxW:0] land_free;
  logic    [    NUM_RD-1:0][  LandIdxW-1:0] land_base;
  logic    [    NUM_RD-1:0][      CapW-1:0] outstanding;
  logic    [    NUM_RD-1:0]                 reserve;
  logic    [    NUM_RD-1:0]                 land_we;
  logic    [  LandIdxW-1:0]                 land_addr;
  logic    [AXI_DATA_W-1:0]                 land_data;
  logic                                     land_err;
  logic    [    NUM_RD-1:0]                 word_valid;
  logic    [    NUM_RD-1:0][          63:0] word;
  logic    [    NUM_RD-1:0]                 word_err;
  logic    [    NUM_RD-1:0]                 word_take;

  logic                                     slot_free_valid;
  logic    [     SlotW-1:0]                 slot_free;
  logic                                     alloc;
  logic    [     SlotW-1:0]                 alloc_slot;
  logic    [   ClientW-1:0]                 alloc_client;
  logic    [  LandIdxW-1:0]                 alloc_base;
  logic    [      LenW-1:0]                 alloc_beats;

  // Write side
  logic    [ NUM_LANES-1:0]                 bw_cmd_valid;
  logic    [ NUM_LANES-1:0]                 bw_cmd_ready;
  wr_cmd_t [ NUM_LANES-1:0]                 bw_cmd;
  logic    [ NUM_LANES-1:0]                 bw_beat_valid;
  logic    [ NUM_LANES-1:0]                 bw_beat_ready;
  logic    [ NUM_LANES-1:0][AXI_DATA_W-1:0] bw_beat_data;
  logic    [ NUM_LANES-1:0][AXI_STRB_W-1:0] bw_beat_strb;
  logic    [ NUM_LANES-1:0]                 bw_resp;

  // Accept a range only when nothing of the last one remains
  assign idle = ~issue_active & ~parse_busy & land_empty & ~stop_q;
  for (genvar c = 0; c < NUM_RD; c++) begin : gen_idle
    assign rd_req_ready_o[c] = idle[c] && (outstanding[c] == '0);
    assign rd_busy_o[c] = !rd_req_ready_o[c];
  end
  assign open = rd_req_valid_i & rd_req_ready_o & ~rd_abort_i;

  // Stop a range one cycle after its last item, which keeps the header check off the flush path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= '0;
    end else begin
      stop_q <= stop & ~rd_abort_i;
    end
  end

  assign flush = rd_abort_i | stop_q;

  scp_dma_rd_issue #(
      .NUM_CLIENTS(NUM_RD),
      .AXI_DATA_W (AXI_DATA_W),
      .LAND_IDX_W (LandIdxW),
      .SLOT_CAP   (SlotCap)
  ) u_rd_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .open_i           (open),
      .req_i            (rd_req_i),
      .flush_i          (flush),
      .active_o         (issue_active),
      .land_free_i      (land_free),
      .land_base_i      (land_base),
      .outstanding_i    (outstanding),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free),
      .alloc_o          (alloc),
      .alloc_slot_o     (alloc_slot),
      .alloc_client_o   (alloc_client),
      .alloc_base_o     (alloc_base),
      .alloc_beats_o    (alloc_beats),
      .reserve_o        (reserve),
      .axi_arvalid_o    (axi_arvalid_o),
      .axi_arready_i    (axi_arready_i),
      .axi_arid_o       (axi_arid_o),
      .axi_araddr_o     (axi_araddr_o),
      .axi_arlen_o      (axi_arlen_o),
      .axi_arsize_o     (axi_arsize_o),
      .axi_arburst_o    (axi_arburst_o),
      .axi_arlock_o     (axi_arlock_o),
      .axi_arcache_o    (axi_arcache_o),
      .axi_arprot_o     (axi_arprot_o),
      .axi_arqos_o      (axi_arqos_o)
  );

  scp_dma_rd_slots #(
      .NUM_CLIENTS(NUM_RD),
      .AXI_DATA_W (AXI_DATA_W),
      .LAND_IDX_W (LandIdxW),
      .SLOT_CAP   (SlotCap)
  ) u_rd_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .free_valid_o  (slot_free_valid),
      .free_slot_o   (slot_free),
      .alloc_i       (alloc),
      .alloc_slot_i  (alloc_slot),
      .alloc_client_i(alloc_client),
      .alloc_base_i  (alloc_base),
      .alloc_beats_i (alloc_beats),
      .flush_i       (flush),
      .outstanding_o (outstanding),
      .axi_rvalid_i  (axi_rvalid_i),
      .axi_rready_o  (axi_rready_o),
      .axi_rid_i     (axi_rid_i),
      .axi_rdata_i   (axi_rdata_i),
      .axi_rresp_i   (axi_rresp_i),
      .axi_rlast_i   (axi_rlast_i),
      .land_we_o     (land_we),
      .land_addr_o   (land_addr),
      .land_data_o   (land_data),
      .land_err_o    (land_err)
  );

  for (genvar c = 0; c < NUM_RD; c++) begin : gen_rd_client
    scp_dma_landing #(
        .AXI_DATA_W(AXI_DATA_W),
        .LAND_BEATS(LandBeats)
    ) u_landing (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .flush_i        (flush[c]),
        .open_i         (open[c]),
        .start_word_i   (rd_req_i[c].addr[3+:WordSelW]),
        .reserve_i      (reserve[c]),
        .reserve_beats_i(alloc_beats),
        .free_o         (land_free[c]),
        .base_o         (land_base[c]),
        .we_i           (land_we[c]),
        .waddr_i        (land_addr),
        .wdata_i        (land_data),
        .werr_i         (land_err),
        .word_valid_o   (word_valid[c]),
        .word_o         (word[c]),
        .word_err_o     (word_err[c]),
        .word_take_i    (word_take[c]),
        .empty_o        (land_empty[c])
    );

    scp_dma_block_parse u_parse (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .chroma_i    (chroma_i),
        .ts_en_i     (ts_en_i),
        .lossless_i  (lossless_i),
        .open_i      (open[c]),
        .req_i       (rd_req_i[c]),
        .abort_i     (rd_abort_i[c]),
        .stop_o      (stop[c]),
        .busy_o      (parse_busy[c]),
        .word_valid_i(word_valid[c]),
        .word_i      (word[c]),
        .word_err_i  (word_err[c]),
        .word_take_o (word_take[c]),
        .item_valid_o(rd_item_valid_o[c]),
        .item_ready_i(rd_item_ready_i[c]),
        .item_o      (rd_item_o[c])
    );
  end

  // Block writers and write engine
  for (genvar b = 0; b < NUM_LANES; b++) begin : gen_block_writer
    scp_dma_block_writer #(
        .AXI_DATA_W (AXI_DATA_W),
        .MAX_PENDING(MaxWrPending)
    ) u_block_writer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .base_valid_i(bw_base_valid_i[b]),
        .base_i      (bw_base_i[b]),
        .item_valid_i(bw_item_valid_i[b]),
        .item_ready_o(bw_item_ready_o[b]),
        .item_i      (bw_item_i[b]),
        .idle_o      (bw_idle_o[b]),
        .cmd_valid_o (bw_cmd_valid[b]),
        .cmd_ready_i (bw_cmd_ready[b]),
        .cmd_o       (bw_cmd[b]),
        .beat_valid_o(bw_beat_valid[b]),
        .beat_ready_i(bw_beat_ready[b]),
        .beat_data_o (bw_beat_data[b]),
        .beat_strb_o (bw_beat_strb[b]),
        .resp_i      (bw_resp[b])
    );
  end

  scp_dma_wr #(
      .NUM_BURST  (NUM_WR),
      .NUM_BLOCK  (NUM_LANES),
      .AXI_DATA_W (AXI_DATA_W),
      .MAX_PENDING(MaxWrPending)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_cmd_valid_i (wr_cmd_valid_i),
      .wr_cmd_ready_o (wr_cmd_ready_o),
      .wr_cmd_i       (wr_cmd_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_data_i      (wr_data_i),
      .wr_strb_i      (wr_strb_i),
      .wr_last_i      (wr_last_i),
      .wr_err_o       (wr_err_o),
      .wr_resp_o      (wr_resp_o),
      .bw_cmd_valid_i (bw_cmd_valid),
      .bw_cmd_ready_o (bw_cmd_ready),
      .bw_cmd_i       (bw_cmd),
      .bw_beat_valid_i(bw_beat_valid),
      .bw_beat_ready_o(bw_beat_ready),
      .bw_beat_data_i (bw_beat_data),
      .bw_beat_strb_i (bw_beat_strb),
      .bw_resp_o      (bw_resp),
      .bw_err_o       (bw_err_o),
      .bw_idle_i      (bw_idle_o),
      .wr_idle_o      (wr_idle_o),
      .axi_awvalid_o  (axi_awvalid_o),
      .axi_awready_i  (axi_awready_i),
      .axi_awid_o     (axi_awid_o),
      .axi_awaddr_o   (axi_awaddr_o),
      .axi_awlen_o    (axi_awlen_o),
      .axi_awsize_o   (axi_awsize_o),
      .axi_awburst_o  (axi_awburst_o),
      .axi_awlock_o   (axi_awlock_o),
      .axi_awcache_o  (axi_awcache_o),
      .axi_awprot_o   (axi_awprot_o),
      .axi_awqos_o    (axi_awqos_o),
      .axi_wvalid_o   (axi_wvalid_o),
      .axi_wready_i   (axi_wready_i),
      .axi_wdata_o    (axi_wdata_o),
      .axi_wstrb_o    (axi_wstrb_o),
      .axi_wlast_o    (axi_wlast_o),
      .axi_bvalid_i   (axi_bvalid_i),
      .axi_bready_o   (axi_bready_o),
      .axi_bid_i      (axi_bid_i),
      .axi_bresp_i    (axi_bresp_i)
  );

  // Reset keeps every valid and ready low. The check starts at the second
  // sampled edge of a reset, because a simulation that starts with the reset
  // net already low gives the flops no falling edge before the first clock.
  `SCP_ASSERT(reset_quiet_ar, !rst_ni ##1 !rst_ni |-> !axi_arvalid_o, clk_i, 1'b1)
  `SCP_ASSERT(reset_quiet_aw, !rst_ni ##1 !rst_ni |-> !axi_awvalid_o, clk_i, 1'b1)
  `SCP_ASSERT(reset_quiet_w, !rst_ni ##1 !rst_ni |-> !axi_wvalid_o, clk_i, 1'b1)
  `SCP_ASSERT(reset_quiet_r, !rst_ni ##1 !rst_ni |-> !axi_rready_o, clk_i, 1'b1)
  `SCP_ASSERT(reset_quiet_b, !rst_ni ##1 !rst_ni |-> !axi_bready_o, clk_i, 1'b1)

  for (genvar c = 0; c < NUM_RD; c++) begin : gen_client_checks
    `SCP_ASSERT_HANDSHAKE(req_hs, rd_req_valid_i[c] && !rd_abort_i[c], rd_req_ready_o[c],
                          rd_req_i[c])
    `SCP_ASSERT(busy_while_outstanding, (outstanding[c] != '0) |-> rd_busy_o[c])
  end

endmodule
