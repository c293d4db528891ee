// Encoder lane

module scp_enc_lane
  import scp_pkg::*;
#(
    // The bus width does not reach inside a lane in this release
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned AXI_DATA_W = 256
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  frame_cfg_t          cfg_i,
    input  logic                scale_wr_valid_i,
    input  scale_wr_t           scale_wr_i,
    input  logic                job_valid_i,
    output logic                job_ready_o,
    input  tile_job_t           job_i,
    output logic                rpt_valid_o,
    input  logic                rpt_ready_i,
    output tile_report_t        rpt_o,
    output logic                rd_req_valid_o,
    input  logic                rd_req_ready_i,
    output rd_req_t             rd_req_o,
    input  logic                rd_item_valid_i,
    output logic                rd_item_ready_o,
    input  rd_item_t            rd_item_i,
    output logic                rd_abort_o,
    output logic                tbl_req_o,
    input  logic                tbl_gnt_i,
    input  logic                tbl_beat_valid_i,
    input  table_beat_t         tbl_beat_i,
    output logic                sub_valid_o,
    input  logic                sub_ready_i,
    output sub_bytes_t          sub_o,
    input  logic                sub_done_i,
    input  logic         [31:0] sub_len_i,
    input  logic                sub_overflow_i,
    output logic         [ 1:0] perf_q_coefs_o,
    output logic                perf_q_eligible_o,
    output logic         [ 2:0] perf_c_bins_o,
    output logic                perf_c_eligible_o,
    output logic                perf_q_counted_o,
    output logic                perf_c_counted_o
);

  `include "scp_assert.svh"

  logic tile_start;
  tile_job_t tile_job;
  logic retire_valid;
  retire_t retire;
  logic tile_done;
  logic block_valid;
  block_hdr_t block_hdr;
  logic block_take;
  logic qp_valid;
  logic [QP_W-1:0] block_qp;
  logic escape;
  logic raw_valid;
  logic raw_ready;
  logic [7:0] raw_byte;
  logic raw_last;
  logic item_valid;
  logic item_ready;
  tq_item_t item;
  logic pool_wr_valid;
  pool_wr_t pool_wr;
  logic pool_release_valid;
  logic [POOL_ADDR_W:0] pool_release_words;
  logic meta_valid;
  logic meta_ready;
  block_meta_t meta;
  logic ctx_ready;
  logic bin_pkt_valid;
  logic bin_pkt_ready;
  bin_pkt_t bin_pkt;
  logic coder_pkt_valid;
  logic coder_pkt_ready;
  coder_pkt_t coder_pkt;
  ctx_entry_t [1:0] unused_dec_entry;
  shadow_t shadow;
  logic shadow_merge;
  logic shadow_merge_live;
  logic [LAG_SLOT_W-1:0] shadow_block;
  logic shadow_second;
  logic bin_rpt_valid;
  logic bin_rpt_ready;
  logic copy_open_q;

  scp_tcq u_tcq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .scale_wr_valid_i(scale_wr_valid_i),
      .scale_wr_i      (scale_wr_i),
      .job_valid_i     (job_valid_i),
      .job_ready_o     (job_ready_o),
      .job_i           (job_i),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req_o),
      .rd_item_valid_i (rd_item_valid_i),
      .rd_item_ready_o (rd_item_ready_o),
      .rd_item_i       (rd_item_i),
      .rd_abort_o      (rd_abort_o),
      .tile_start_o    (tile_start),
      .tile_job_o      (tile_job),
      .retire_valid_i  (retire_valid),
      .tile_done_i     (tile_done),
      .block_valid_o   (block_valid),
      .block_hdr_o     (block_hdr),
      .block_take_o    (block_take),
      .qp_valid_i      (qp_valid),
      .qp_i            (block_qp),
      .item_valid_o    (item_valid),
      .item_ready_i    (item_ready),
      .item_o          (item),
      .perf_coefs_o    (perf_q_coefs_o),
      .perf_eligible_o (perf_q_eligible_o),
      .perf_counted_o  (perf_q_counted_o),
      .shadow_i        (shadow),
      .shadow_ready_i  (ctx_ready),
      .shadow_merge_o  (shadow_merge),
      .shadow_block_o  (shadow_block),
      .shadow_second_o (shadow_second)
  );

  scp_rc u_rc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_start_i  (tile_start),
      .tile_job_i    (tile_job),
      .lossless_i    (cfg_i.quant == QUANT_LOSSLESS),
      .block_valid_i (block_valid),
      .block_hdr_i   (block_hdr),
      .block_take_i  (block_take),
      .qp_valid_o    (qp_valid),
      .qp_o          (block_qp),
      .retire_valid_i(retire_valid),
      .retire_i      (retire),
      .wbound_valid_i(meta_valid && meta_ready && !meta.no_block),
      .wbound_i      (meta.wbound)
  );

  // Drop merges after a tail escape. No context bin follows in the tile, and the
  // escaped blocks never pass scp_ctx, whose merge order counts their ends
  assign shadow_merge_live = shadow_merge && !escape;

  scp_sdh u_sdh (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .item_valid_i        (item_valid),
      .item_ready_o        (item_ready),
      .item_i              (item),
      .pool_wr_valid_o     (pool_wr_valid),
      .pool_wr_o           (pool_wr),
      .pool_release_valid_i(pool_release_valid),
      .pool_release_words_i(pool_release_words),
      .meta_valid_o        (meta_valid),
      .meta_ready_i        (meta_ready),
      .meta_o              (meta)
  );

  scp_bin u_bin (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .tile_start_i        (tile_start),
      .tile_job_i          (tile_job),
      .ctx_ready_i         (ctx_ready),
      .pool_wr_valid_i     (pool_wr_valid),
      .pool_wr_i           (pool_wr),
      .pool_release_valid_o(pool_release_valid),
      .pool_release_words_o(pool_release_words),
      .meta_valid_i        (meta_valid),
      .meta_ready_o        (meta_ready),
      .meta_i              (meta),
      .pkt_valid_o         (bin_pkt_valid),
      .pkt_ready_i         (bin_pkt_ready),
      .pkt_o               (bin_pkt),
      .retire_valid_i      (retire_valid),
      .retire_i            (retire),
      .escape_o            (escape),
      .raw_valid_o         (raw_valid),
      .raw_ready_i         (raw_ready),
      .raw_byte_o          (raw_byte),
      .raw_last_o          (raw_last),
      .sub_done_i          (sub_done_i),
      .sub_len_i           (sub_len_i),
      .sub_overflow_i      (sub_overflow_i),
      .rpt_valid_o         (bin_rpt_valid),
      .rpt_ready_i         (bin_rpt_ready),
      .rpt_o               (rpt_o),
      .tile_done_o         (tile_done)
  );

  // Track a table copy still streaming after its tile ended early
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_open_q <= 1'b0;
    end else if (tile_start) begin
      copy_open_q <= 1'b1;
    end else if (ctx_ready) begin
      copy_open_q <= 1'b0;
    end
  end

  // Hold the report until the copy ends. A tile cut short by a read error can finish
  // first, and the next tile's copy would then restart under the running one.
  assign rpt_valid_o   = bin_rpt_valid && !copy_open_q;
  assign bin_rpt_ready = rpt_ready_i && !copy_open_q;

  scp_ctx #(
      .DECODER(1'b0)
  ) u_ctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .init_start_i    (tile_start),
      .init_done_o     (ctx_ready),
      .tbl_req_o       (tbl_req_o),
      .tbl_gnt_i       (tbl_gnt_i),
      .tbl_beat_valid_i(tbl_beat_valid_i),
      .tbl_beat_i      (tbl_beat_i),
      .pkt_valid_i     (bin_pkt_valid),
      .pkt_ready_o     (bin_pkt_ready),
      .pkt_i           (bin_pkt),
      .cpkt_valid_o    (coder_pkt_valid),
      .cpkt_ready_i    (coder_pkt_ready),
      .cpkt_o          (coder_pkt),
      .dec_rd_en_i     ('0),
      .dec_rd_idx_i    ('0),
      .dec_rd_entry_o  (unused_dec_entry),
      .dec_wr_en_i     (1'b0),
      .dec_wr_idx_i    ('0),
      .dec_wr_entry_i  ('0),
      .shadow_o        (shadow),
      .shadow_merge_i  (shadow_merge_live),
      .shadow_block_i  (shadow_block),
      .shadow_second_i (shadow_second)
  );

  scp_bace u_bace (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pkt_valid_i    (coder_pkt_valid),
      .pkt_ready_o    (coder_pkt_ready),
      .pkt_i          (coder_pkt),
      .sub_valid_o    (sub_valid_o),
      .sub_ready_i    (sub_ready_i),
      .sub_o          (sub_o),
      .escape_i       (escape),
      .raw_valid_i    (raw_valid),
      .raw_ready_o    (raw_ready),
      .raw_byte_i     (raw_byte),
      .raw_last_i     (raw_last),
      .retire_valid_o (retire_valid),
      .retire_o       (retire),
      .perf_bins_o    (perf_c_bins_o),
      .perf_eligible_o(perf_c_eligible_o),
      .perf_counted_o (perf_c_counted_o)
  );

  `SCP_ASSERT_HANDSHAKE(rpt_hs, rpt_valid_o, rpt_ready_i, rpt_o)
  `SCP_ASSERT(job_after_copy, job_valid_i && job_ready_o |-> !copy_open_q)
  `SCP_COVER(report_held_for_copy, bin_rpt_valid && copy_open_q)

endmodule
