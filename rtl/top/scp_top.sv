// Scorpius-CABAC top level

module scp_top #(
    parameter  int unsigned NUM_LANES  = 8,
    parameter  int unsigned AXI_DATA_W = 256,
    localparam int unsigned AxiStrbW   = AXI_DATA_W / 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           apb_psel_i,
    input  logic                           apb_penable_i,
    input  logic                           apb_pwrite_i,
    input  logic [scp_pkg::APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [                   31:0] apb_pwdata_i,
    input  logic [                    3:0] apb_pstrb_i,
    input  logic [                    2:0] apb_pprot_i,
    output logic [                   31:0] apb_prdata_o,
    output logic                           apb_pready_o,
    output logic                           apb_pslverr_o,
    output logic                           irq_o,
    output logic                           axi_awvalid_o,
    input  logic                           axi_awready_i,
    output logic [  scp_pkg::AXI_ID_W-1:0] axi_awid_o,
    output logic [scp_pkg::AXI_ADDR_W-1:0] axi_awaddr_o,
    output logic [                    7:0] axi_awlen_o,
    output logic [                    2:0] axi_awsize_o,
    output logic [                    1:0] axi_awburst_o,
    output logic                           axi_awlock_o,
    output logic [                    3:0] axi_awcache_o,
    output logic [                    2:0] axi_awprot_o,
    output logic [                    3:0] axi_awqos_o,
    output logic                           axi_wvalid_o,
    input  logic                           axi_wready_i,
    output logic [         AXI_DATA_W-1:0] axi_wdata_o,
    output logic [           AxiStrbW-1:0] axi_wstrb_o,
    output logic                           axi_wlast_o,
    input  logic                           axi_bvalid_i,
    output logic                           axi_bready_o,
    input  logic [  scp_pkg::AXI_ID_W-1:0] axi_bid_i,
    input  logic [                    1:0] axi_bresp_i,
    output logic                           axi_arvalid_o,
    input  logic                           axi_arready_i,
    output logic [  scp_pkg::AXI_ID_W-1:0] axi_arid_o,
    output logic [scp_pkg::AXI_ADDR_W-1:0] axi_araddr_o,
    output logic [                    7:0] axi_arlen_o,
    output logic [                    2:0] axi_arsize_o,
    output logic [                    1:0] axi_arburst_o,
    output logic                           axi_arlock_o,
    output logic [                    3:0] axi_arcache_o,
    output logic [                    2:0] axi_arprot_o,
    output logic [                    3:0] axi_arqos_o,
    input  logic                           axi_rvalid_i,
    output logic                           axi_rready_o,
    input  logic [  scp_pkg::AXI_ID_W-1:0] axi_rid_i,
    input  logic [         AXI_DATA_W-1:0] axi_rdata_i,
    input  logic [                    1:0] axi_rresp_i,
    input  logic                           axi_rlast_i
);

  import scp_pkg::*;

  localparam int unsigned NumRd = 1 + 2 * NUM_LANES;
  localparam int unsigned NumWr = NUM_LANES + 1;
  localparam int unsigned NumTbl = 2 * NUM_LANES;

  logic rst_n;

  // Frame control
  logic sched_idle;
  logic frame_start;
  frame_cfg_t frame_cfg;
  logic frame_done;
  frame_status_t frame_status;
  logic [31:0] frame_bytes;
  check_e check_code;
  frame_cfg_t lane_cfg;
  logic scale_wr_valid;
  scale_wr_t scale_wr;

  // Table copy
  logic [NumTbl-1:0] tbl_req;
  logic [NumTbl-1:0] tbl_gnt;
  logic tbl_beat_valid;
  table_beat_t tbl_beat;

  // Read clients
  logic [NumRd-1:0] rd_req_valid;
  logic [NumRd-1:0] rd_req_ready;
  rd_req_t [NumRd-1:0] rd_req;
  logic [NumRd-1:0] rd_item_valid;
  logic [NumRd-1:0] rd_item_ready;
  rd_item_t [NumRd-1:0] rd_item;
  logic [NumRd-1:0] rd_abort;
  logic [NumRd-1:0] rd_busy;

  // Lane side of the read request slices
  logic [NumRd-1:1] lane_rd_req_valid;
  logic [NumRd-1:1] lane_rd_req_ready;
  rd_req_t [NumRd-1:1] lane_rd_req;
  logic [NumRd-1:1] lane_rd_busy;

  // Burst write clients
  logic [NumWr-1:0] wr_cmd_valid;
  logic [NumWr-1:0] wr_cmd_ready;
  wr_cmd_t [NumWr-1:0] wr_cmd;
  logic [NumWr-1:0] wr_data_valid;
  logic [NumWr-1:0] wr_data_ready;
  logic [NumWr-1:0][AXI_DATA_W-1:0] wr_data;
  logic [NumWr-1:0][AxiStrbW-1:0] wr_strb;
  logic [NumWr-1:0] wr_last;
  logic [NumWr-1:0] wr_err;
  logic [NumWr-1:0] wr_resp;
  logic wr_idle;

  // Decoder block writers
  logic [NUM_LANES-1:0] bw_base_valid;
  addr_t [NUM_LANES-1:0] bw_base;
  logic [NUM_LANES-1:0] bw_item_valid;
  logic [NUM_LANES-1:0] bw_item_ready;
  bw_item_t [NUM_LANES-1:0] bw_item;
  logic [NUM_LANES-1:0] bw_idle;
  logic [NUM_LANES-1:0] bw_err;

  // Tile jobs and reports
  logic [NUM_LANES-1:0] enc_job_valid;
  logic [NUM_LANES-1:0] enc_job_ready;
  tile_job_t enc_job;
  logic [NUM_LANES-1:0] enc_rpt_valid;
  logic [NUM_LANES-1:0] enc_rpt_ready;
  tile_report_t [NUM_LANES-1:0] enc_rpt;
  logic [NUM_LANES-1:0] dec_job_valid;
  logic [NUM_LANES-1:0] dec_job_ready;
  tile_job_t dec_job;
  logic [NUM_LANES-1:0] dec_rpt_valid;
  logic [NUM_LANES-1:0] dec_rpt_ready;
  tile_report_t [NUM_LANES-1:0] dec_rpt;

  // Lane side of the report slices
  logic [NUM_LANES-1:0] enc_lane_rpt_valid;
  logic [NUM_LANES-1:0] enc_lane_rpt_ready;
  tile_report_t [NUM_LANES-1:0] enc_lane_rpt;
  logic [NUM_LANES-1:0] dec_lane_rpt_valid;
  logic [NUM_LANES-1:0] dec_lane_rpt_ready;
  tile_report_t [NUM_LANES-1:0] dec_lane_rpt;

  // Packer
  logic [NUM_LANES-1:0] pk_start_valid;
  tile_job_t pk_start;
  logic pk_rpt_valid;
  tile_report_t pk_rpt;
  logic pk_finish_valid;
  logic pk_finish_ready;
  pack_finish_t pk_finish;
  logic pk_done;
  logic [31:0] pk_bytes;
  logic [NUM_LANES-1:0] sub_valid;
  logic [NUM_LANES-1:0] sub_ready;
  sub_bytes_t [NUM_LANES-1:0] sub;
  logic [NUM_LANES-1:0] sub_done;
  logic [NUM_LANES-1:0][31:0] sub_len;
  logic [NUM_LANES-1:0] sub_overflow;

  // Lane counters are read by the testbench through the hierarchy
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LANES-1:0][1:0] perf_q_coefs;
  logic [NUM_LANES-1:0] perf_q_eligible;
  logic [NUM_LANES-1:0][2:0] perf_c_bins;
  logic [NUM_LANES-1:0] perf_c_eligible;
  logic [NUM_LANES-1:0] perf_q_counted;
  logic [NUM_LANES-1:0] perf_c_counted;
  logic [NUM_LANES-1:0][2:0] perf_d_bins;
  logic [NUM_LANES-1:0] perf_d_eligible;
  logic [NUM_LANES-1:0] perf_d_counted;
  /* verilator lint_on UNUSEDSIGNAL */

  scp_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  scp_regs #(
      .NUM_LANES (NUM_LANES),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .apb_psel_i      (apb_psel_i),
      .apb_penable_i   (apb_penable_i),
      .apb_pwrite_i    (apb_pwrite_i),
      .apb_paddr_i     (apb_paddr_i),
      .apb_pwdata_i    (apb_pwdata_i),
      .apb_pstrb_i     (apb_pstrb_i),
      .apb_pprot_i     (apb_pprot_i),
      .apb_prdata_o    (apb_prdata_o),
      .apb_pready_o    (apb_pready_o),
      .apb_pslverr_o   (apb_pslverr_o),
      .irq_o           (irq_o),
      .sched_idle_i    (sched_idle),
      .frame_start_o   (frame_start),
      .frame_cfg_o     (frame_cfg),
      .frame_done_i    (frame_done),
      .frame_status_i  (frame_status),
      .frame_bytes_i   (frame_bytes),
      .check_code_i    (check_code),
      .tbl_req_i       (tbl_req),
      .tbl_gnt_o       (tbl_gnt),
      .tbl_beat_valid_o(tbl_beat_valid),
      .tbl_beat_o      (tbl_beat)
  );

  scp_sched #(
      .NUM_LANES (NUM_LANES),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .sched_idle_o     (sched_idle),
      .frame_start_i    (frame_start),
      .frame_cfg_i      (frame_cfg),
      .frame_done_o     (frame_done),
      .frame_status_o   (frame_status),
      .frame_bytes_o    (frame_bytes),
      .check_code_o     (check_code),
      .lane_cfg_o       (lane_cfg),
      .scale_wr_valid_o (scale_wr_valid),
      .scale_wr_o       (scale_wr),
      .rd_req_valid_o   (rd_req_valid[0]),
      .rd_req_ready_i   (rd_req_ready[0]),
      .rd_req_o         (rd_req[0]),
      .rd_item_valid_i  (rd_item_valid[0]),
      .rd_item_ready_o  (rd_item_ready[0]),
      .rd_item_i        (rd_item[0]),
      .rd_abort_o       (rd_abort[0]),
      .rd_busy_i        (rd_busy[0]),
      .enc_job_valid_o  (enc_job_valid),
      .enc_job_ready_i  (enc_job_ready),
      .enc_job_o        (enc_job),
      .enc_rpt_valid_i  (enc_rpt_valid),
      .enc_rpt_ready_o  (enc_rpt_ready),
      .enc_rpt_i        (enc_rpt),
      .enc_rd_busy_i    (lane_rd_busy[NUM_LANES:1]),
      .dec_job_valid_o  (dec_job_valid),
      .dec_job_ready_i  (dec_job_ready),
      .dec_job_o        (dec_job),
      .dec_rpt_valid_i  (dec_rpt_valid),
      .dec_rpt_ready_o  (dec_rpt_ready),
      .dec_rpt_i        (dec_rpt),
      .dec_rd_busy_i    (lane_rd_busy[2*NUM_LANES:NUM_LANES+1]),
      .pk_start_valid_o (pk_start_valid),
      .pk_start_o       (pk_start),
      .pk_rpt_valid_o   (pk_rpt_valid),
      .pk_rpt_o         (pk_rpt),
      .pk_finish_valid_o(pk_finish_valid),
      .pk_finish_ready_i(pk_finish_ready),
      .pk_finish_o      (pk_finish),
      .pk_done_i        (pk_done),
      .pk_bytes_i       (pk_bytes),
      .wr_idle_i        (wr_idle),
      .wr_err_i         ((|wr_err) || (|bw_err)),
      .wr_tile_err_i    (|wr_err[NUM_LANES-1:0])
  );

  scp_dma #(
      .NUM_LANES (NUM_LANES),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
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
      .axi_bresp_i    (axi_bresp_i),
      .axi_arvalid_o  (axi_arvalid_o),
      .axi_arready_i  (axi_arready_i),
      .axi_arid_o     (axi_arid_o),
      .axi_araddr_o   (axi_araddr_o),
      .axi_arlen_o    (axi_arlen_o),
      .axi_arsize_o   (axi_arsize_o),
      .axi_arburst_o  (axi_arburst_o),
      .axi_arlock_o   (axi_arlock_o),
      .axi_arcache_o  (axi_arcache_o),
      .axi_arprot_o   (axi_arprot_o),
      .axi_arqos_o    (axi_arqos_o),
      .axi_rvalid_i   (axi_rvalid_i),
      .axi_rready_o   (axi_rready_o),
      .axi_rid_i      (axi_rid_i),
      .axi_rdata_i    (axi_rdata_i),
      .axi_rresp_i    (axi_rresp_i),
      .axi_rlast_i    (axi_rlast_i),
      .chroma_i       (lane_cfg.chroma),
      .ts_en_i        (lane_cfg.ts_en),
      .lossless_i     (lane_cfg.quant == QUANT_LOSSLESS),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_item_valid_o(rd_item_valid),
      .rd_item_ready_i(rd_item_ready),
      .rd_item_o      (rd_item),
      .rd_abort_i     (rd_abort),
      .rd_busy_o      (rd_busy),
      .wr_cmd_valid_i (wr_cmd_valid),
      .wr_cmd_ready_o (wr_cmd_ready),
      .wr_cmd_i       (wr_cmd),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_strb_i      (wr_strb),
      .wr_last_i      (wr_last),
      .wr_err_o       (wr_err),
      .wr_resp_o      (wr_resp),
      .bw_base_valid_i(bw_base_valid),
      .bw_base_i      (bw_base),
      .bw_item_valid_i(bw_item_valid),
      .bw_item_ready_o(bw_item_ready),
      .bw_item_i      (bw_item),
      .bw_idle_o      (bw_idle),
      .bw_err_o       (bw_err),
      .wr_idle_o      (wr_idle)
  );

  scp_pack #(
      .NUM_LANES (NUM_LANES),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_pack (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (lane_cfg),
      .scale_wr_valid_i(scale_wr_valid),
      .scale_wr_i      (scale_wr),
      .start_valid_i   (pk_start_valid),
      .start_i         (pk_start),
      .sub_valid_i     (sub_valid),
      .sub_ready_o     (sub_ready),
      .sub_i           (sub),
      .sub_done_o      (sub_done),
      .sub_len_o       (sub_len),
      .sub_overflow_o  (sub_overflow),
      .rpt_valid_i     (pk_rpt_valid),
      .rpt_i           (pk_rpt),
      .finish_valid_i  (pk_finish_valid),
      .finish_ready_o  (pk_finish_ready),
      .finish_i        (pk_finish),
      .done_o          (pk_done),
      .bytes_o         (pk_bytes),
      .wr_idle_i       (wr_idle),
      .wr_resp_i       (wr_resp),
      .wr_err_i        (wr_err),
      .wr_cmd_valid_o  (wr_cmd_valid),
      .wr_cmd_ready_i  (wr_cmd_ready),
      .wr_cmd_o        (wr_cmd),
      .wr_data_valid_o (wr_data_valid),
      .wr_data_ready_i (wr_data_ready),
      .wr_data_o       (wr_data),
      .wr_strb_o       (wr_strb),
      .wr_last_o       (wr_last)
  );

  // Register the lane boundary. The lanes are laid out as partitions of their own, and a
  // read request or report taken straight into the DMA or the scheduler left the top too
  // little of the cycle. Each slice costs a cycle once a tile.
  for (genvar c = 1; c < NumRd; c++) begin : gen_rd_req_slice
    scp_reg_slice #(
        .WIDTH($bits(rd_req_t))
    ) u_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .flush_i    (rd_abort[c]),
        .in_valid_i (lane_rd_req_valid[c]),
        .in_ready_o (lane_rd_req_ready[c]),
        .in_data_i  (lane_rd_req[c]),
        .out_valid_o(rd_req_valid[c]),
        .out_ready_i(rd_req_ready[c]),
        .out_data_o (rd_req[c])
    );

    // Count a held request as a busy read, so that no lane is freed ahead of it
    assign lane_rd_busy[c] = rd_busy[c] || rd_req_valid[c];
  end

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_rpt_slice
    scp_reg_slice #(
        .WIDTH($bits(tile_report_t))
    ) u_enc_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .flush_i    (1'b0),
        .in_valid_i (enc_lane_rpt_valid[i]),
        .in_ready_o (enc_lane_rpt_ready[i]),
        .in_data_i  (enc_lane_rpt[i]),
        .out_valid_o(enc_rpt_valid[i]),
        .out_ready_i(enc_rpt_ready[i]),
        .out_data_o (enc_rpt[i])
    );

    scp_reg_slice #(
        .WIDTH($bits(tile_report_t))
    ) u_dec_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .flush_i    (1'b0),
        .in_valid_i (dec_lane_rpt_valid[i]),
        .in_ready_o (dec_lane_rpt_ready[i]),
        .in_data_i  (dec_lane_rpt[i]),
        .out_valid_o(dec_rpt_valid[i]),
        .out_ready_i(dec_rpt_ready[i]),
        .out_data_o (dec_rpt[i])
    );
  end

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_enc_lane
    scp_enc_lane #(
        .AXI_DATA_W(AXI_DATA_W)
    ) u_enc_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .cfg_i            (lane_cfg),
        .scale_wr_valid_i (scale_wr_valid),
        .scale_wr_i       (scale_wr),
        .job_valid_i      (enc_job_valid[i]),
        .job_ready_o      (enc_job_ready[i]),
        .job_i            (enc_job),
        .rpt_valid_o      (enc_lane_rpt_valid[i]),
        .rpt_ready_i      (enc_lane_rpt_ready[i]),
        .rpt_o            (enc_lane_rpt[i]),
        .rd_req_valid_o   (lane_rd_req_valid[1+i]),
        .rd_req_ready_i   (lane_rd_req_ready[1+i]),
        .rd_req_o         (lane_rd_req[1+i]),
        .rd_item_valid_i  (rd_item_valid[1+i]),
        .rd_item_ready_o  (rd_item_ready[1+i]),
        .rd_item_i        (rd_item[1+i]),
        .rd_abort_o       (rd_abort[1+i]),
        .tbl_req_o        (tbl_req[i]),
        .tbl_gnt_i        (tbl_gnt[i]),
        .tbl_beat_valid_i (tbl_beat_valid),
        .tbl_beat_i       (tbl_beat),
        .sub_valid_o      (sub_valid[i]),
        .sub_ready_i      (sub_ready[i]),
        .sub_o            (sub[i]),
        .sub_done_i       (sub_done[i]),
        .sub_len_i        (sub_len[i]),
        .sub_overflow_i   (sub_overflow[i]),
        .perf_q_coefs_o   (perf_q_coefs[i]),
        .perf_q_eligible_o(perf_q_eligible[i]),
        .perf_c_bins_o    (perf_c_bins[i]),
        .perf_c_eligible_o(perf_c_eligible[i]),
        .perf_q_counted_o (perf_q_counted[i]),
        .perf_c_counted_o (perf_c_counted[i])
    );
  end

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_dec_lane
    scp_dec_lane #(
        .AXI_DATA_W(AXI_DATA_W)
    ) u_dec_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .cfg_i            (lane_cfg),
        .scale_wr_valid_i (scale_wr_valid),
        .scale_wr_i       (scale_wr),
        .job_valid_i      (dec_job_valid[i]),
        .job_ready_o      (dec_job_ready[i]),
        .job_i            (dec_job),
        .rpt_valid_o      (dec_lane_rpt_valid[i]),
        .rpt_ready_i      (dec_lane_rpt_ready[i]),
        .rpt_o            (dec_lane_rpt[i]),
        .rd_req_valid_o   (lane_rd_req_valid[1+NUM_LANES+i]),
        .rd_req_ready_i   (lane_rd_req_ready[1+NUM_LANES+i]),
        .rd_req_o         (lane_rd_req[1+NUM_LANES+i]),
        .rd_item_valid_i  (rd_item_valid[1+NUM_LANES+i]),
        .rd_item_ready_o  (rd_item_ready[1+NUM_LANES+i]),
        .rd_item_i        (rd_item[1+NUM_LANES+i]),
        .rd_abort_o       (rd_abort[1+NUM_LANES+i]),
        .tbl_req_o        (tbl_req[NUM_LANES+i]),
        .tbl_gnt_i        (tbl_gnt[NUM_LANES+i]),
        .tbl_beat_valid_i (tbl_beat_valid),
        .tbl_beat_i       (tbl_beat),
        .bw_base_valid_o  (bw_base_valid[i]),
        .bw_base_o        (bw_base[i]),
        .bw_item_valid_o  (bw_item_valid[i]),
        .bw_item_ready_i  (bw_item_ready[i]),
        .bw_item_o        (bw_item[i]),
        .bw_idle_i        (bw_idle[i]),
        .bw_err_i         (bw_err[i]),
        .perf_d_bins_o    (perf_d_bins[i]),
        .perf_d_eligible_o(perf_d_eligible[i]),
        .perf_d_counted_o (perf_d_counted[i])
    );
  end

endmodule
