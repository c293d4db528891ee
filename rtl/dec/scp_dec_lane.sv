// Decoder lane

module scp_dec_lane
  import scp_pkg::*;
#(
    // Carried for a uniform lane interface; the lane itself has no bus-wide path
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned AXI_DATA_W = 256
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  frame_cfg_t         cfg_i,
    input  logic               scale_wr_valid_i,
    input  scale_wr_t          scale_wr_i,
    input  logic               job_valid_i,
    output logic               job_ready_o,
    input  tile_job_t          job_i,
    output logic               rpt_valid_o,
    input  logic               rpt_ready_i,
    output tile_report_t       rpt_o,
    output logic               rd_req_valid_o,
    input  logic               rd_req_ready_i,
    output rd_req_t            rd_req_o,
    input  logic               rd_item_valid_i,
    output logic               rd_item_ready_o,
    input  rd_item_t           rd_item_i,
    output logic               rd_abort_o,
    output logic               tbl_req_o,
    input  logic               tbl_gnt_i,
    input  logic               tbl_beat_valid_i,
    input  table_beat_t        tbl_beat_i,
    output logic               bw_base_valid_o,
    output addr_t              bw_base_o,
    output logic               bw_item_valid_o,
    input  logic               bw_item_ready_i,
    output bw_item_t           bw_item_o,
    input  logic               bw_idle_i,
    input  logic               bw_err_i,
    output logic         [2:0] perf_d_bins_o,
    output logic               perf_d_eligible_o,
    output logic               perf_d_counted_o
);

  `include "scp_assert.svh"

  // Parser to context memory
  logic init_start;
  logic init_done;
  logic [1:0] ctx_rd_en;
  logic [1:0][CTX_IDX_W-1:0] ctx_rd_idx;
  ctx_entry_t [1:0] ctx_rd_entry;
  logic ctx_wr_en;
  logic [CTX_IDX_W-1:0] ctx_wr_idx;
  ctx_entry_t ctx_wr_entry;

  // Parser to dequantizer
  logic deq_tile_valid;
  addr_t deq_tile_addr;
  logic deq_valid;
  logic deq_ready;
  logic deq_hdr_en;
  dec_block_t deq_hdr;
  logic [1:0] deq_lvl_en;
  dec_level_t [1:0] deq_lvl;
  logic deq_commit;
  logic deq_drop;
  logic deq_tile_end;
  logic deq_tile_done;

  // Encoder-side context ports, tied off
  logic pkt_ready_unused;
  logic cpkt_valid_unused;
  coder_pkt_t cpkt_unused;
  shadow_t shadow_unused;

  scp_bacd u_bacd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .job_valid_i     (job_valid_i),
      .job_ready_o     (job_ready_o),
      .job_i           (job_i),
      .rpt_valid_o     (rpt_valid_o),
      .rpt_ready_i     (rpt_ready_i),
      .rpt_o           (rpt_o),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req_o),
      .rd_item_valid_i (rd_item_valid_i),
      .rd_item_ready_o (rd_item_ready_o),
      .rd_item_i       (rd_item_i),
      .rd_abort_o      (rd_abort_o),
      .init_start_o    (init_start),
      .init_done_i     (init_done),
      .ctx_rd_en_o     (ctx_rd_en),
      .ctx_rd_idx_o    (ctx_rd_idx),
      .ctx_rd_entry_i  (ctx_rd_entry),
      .ctx_wr_en_o     (ctx_wr_en),
      .ctx_wr_idx_o    (ctx_wr_idx),
      .ctx_wr_entry_o  (ctx_wr_entry),
      .deq_tile_valid_o(deq_tile_valid),
      .deq_tile_addr_o (deq_tile_addr),
      .deq_valid_o     (deq_valid),
      .deq_ready_i     (deq_ready),
      .deq_hdr_en_o    (deq_hdr_en),
      .deq_hdr_o       (deq_hdr),
      .deq_lvl_en_o    (deq_lvl_en),
      .deq_lvl_o       (deq_lvl),
      .deq_commit_o    (deq_commit),
      .deq_drop_o      (deq_drop),
      .deq_tile_end_o  (deq_tile_end),
      .deq_tile_done_i (deq_tile_done),
      .bw_idle_i       (bw_idle_i),
      .bw_err_i        (bw_err_i),
      .perf_bins_o     (perf_d_bins_o),
      .perf_eligible_o (perf_d_eligible_o),
      .perf_counted_o  (perf_d_counted_o)
  );

  scp_ctx #(
      .DECODER(1'b1)
  ) u_ctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .init_start_i    (init_start),
      .init_done_o     (init_done),
      .tbl_req_o       (tbl_req_o),
      .tbl_gnt_i       (tbl_gnt_i),
      .tbl_beat_valid_i(tbl_beat_valid_i),
      .tbl_beat_i      (tbl_beat_i),
      .pkt_valid_i     (1'b0),
      .pkt_ready_o     (pkt_ready_unused),
      .pkt_i           ('0),
      .cpkt_valid_o    (cpkt_valid_unused),
      .cpkt_ready_i    (1'b0),
      .cpkt_o          (cpkt_unused),
      .dec_rd_en_i     (ctx_rd_en),
      .dec_rd_idx_i    (ctx_rd_idx),
      .dec_rd_entry_o  (ctx_rd_entry),
      .dec_wr_en_i     (ctx_wr_en),
      .dec_wr_idx_i    (ctx_wr_idx),
      .dec_wr_entry_i  (ctx_wr_entry),
      .shadow_o        (shadow_unused),
      .shadow_merge_i  (1'b0),
      .shadow_block_i  ('0),
      .shadow_second_i (1'b0)
  );

  scp_deq u_deq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .scale_wr_valid_i(scale_wr_valid_i),
      .scale_wr_i      (scale_wr_i),
      .tile_valid_i    (deq_tile_valid),
      .tile_addr_i     (deq_tile_addr),
      .in_valid_i      (deq_valid),
      .in_ready_o      (deq_ready),
      .in_hdr_en_i     (deq_hdr_en),
      .in_hdr_i        (deq_hdr),
      .in_lvl_en_i     (deq_lvl_en),
      .in_lvl_i        (deq_lvl),
      .in_commit_i     (deq_commit),
      .in_drop_i       (deq_drop),
      .in_tile_end_i   (deq_tile_end),
      .tile_done_o     (deq_tile_done),
      .bw_base_valid_o (bw_base_valid_o),
      .bw_base_o       (bw_base_o),
      .bw_item_valid_o (bw_item_valid_o),
      .bw_item_ready_i (bw_item_ready_i),
      .bw_item_o       (bw_item_o)
  );

  logic unused_ctx;
  assign unused_ctx = ^{pkt_ready_unused, cpkt_valid_unused, cpkt_unused, shadow_unused};

endmodule
