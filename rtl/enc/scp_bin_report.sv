// Tile accounting and report

module scp_bin_report
  import scp_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                tile_start_i,
    input  tile_job_t           tile_job_i,
    input  logic                lossless_i,
    input  logic                meta_pop_i,
    input  block_meta_t         meta_i,
    input  logic                escaped_i,
    input  logic                tile_end_i,
    input  logic                retire_valid_i,
    input  logic                sub_done_i,
    input  logic         [31:0] sub_len_i,
    input  logic                sub_overflow_i,
    output logic                rpt_valid_o,
    input  logic                rpt_ready_i,
    output tile_report_t        rpt_o,
    output logic                tile_done_o
);

  `include "scp_assert.svh"

  typedef enum logic [1:0] {
    StIdle,
    StCoding,
    StWaitSub,
    StReport
  } state_e;

  state_e state_q;
  logic [TILE_IDX_W-1:0] tile_q;
  logic [QP_W-1:0] first_qp_q;
  logic [QP_W-1:0] final_qp_q;
  logic [31:0] blocks_q;
  logic [31:0] coefs_q;
  logic [31:0] decoded_q;
  tile_status_t status_q;
  logic sub_done_q;
  logic [31:0] sub_len_q;
  logic sub_overflow_q;
  logic [31:0] retired_q;
  logic [31:0] escaped_q;
  logic block_taken;
  logic [2:0] stored_w_log2;
  logic [2:0] stored_h_log2;
  logic [10:0] coef_count;

  assign block_taken = meta_pop_i && !meta_i.no_block;
  assign stored_w_log2 = (meta_i.hdr.log2w > 3'd5) ? 3'd5 : meta_i.hdr.log2w;
  assign stored_h_log2 = (meta_i.hdr.log2h > 3'd5) ? 3'd5 : meta_i.hdr.log2h;
  assign coef_count = 11'd1 << (4'(stored_w_log2) + 4'(stored_h_log2));

  // Sequence the tile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (tile_start_i) begin
            state_q <= StCoding;
          end
        end
        StCoding: begin
          if (tile_end_i) begin
            state_q <= StWaitSub;
          end
        end
        StWaitSub: begin
          if (sub_done_q) begin
            state_q <= StReport;
          end
        end
        default: begin
          if (rpt_ready_i) begin
            state_q <= StIdle;
          end
        end
      endcase
    end
  end

  // Count blocks, coefficients and bytes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= '0;
      first_qp_q <= '0;
      final_qp_q <= '0;
      blocks_q <= '0;
      coefs_q <= '0;
      decoded_q <= '0;
      status_q <= '0;
      sub_done_q <= 1'b0;
      sub_len_q <= '0;
      sub_overflow_q <= 1'b0;
      retired_q <= '0;
      escaped_q <= '0;
    end else begin
      if (state_q == StIdle && tile_start_i) begin
        tile_q <= tile_job_i.tile;
        first_qp_q <= tile_job_i.qp;
        final_qp_q <= tile_job_i.qp;
        blocks_q <= '0;
        coefs_q <= '0;
        decoded_q <= '0;
        status_q <= '0;
        sub_done_q <= 1'b0;
        retired_q <= '0;
        escaped_q <= '0;
      end
      if (meta_pop_i) begin
        status_q <= status_q | meta_i.status;
      end
      if (block_taken) begin
        blocks_q  <= blocks_q + 1'b1;
        coefs_q   <= coefs_q + 32'(coef_count);
        decoded_q <= decoded_q + 32'(BLOCK_HDR_BYTES) + 32'({coef_count, 1'b0});
        if (escaped_i) begin
          escaped_q <= escaped_q + 1'b1;
          status_q[TS_ESCAPED] <= 1'b1;
        end else begin
          final_qp_q <= meta_i.qp;
        end

        // Mark a lossless tile lossy at its first raised or escaped block
        if (lossless_i && (escaped_i || meta_i.qp > QP_W'(LOSSLESS_QP))) begin
          status_q[TS_LOSSY] <= 1'b1;
        end
      end
      if (sub_done_i) begin
        sub_done_q <= 1'b1;
        sub_len_q <= sub_len_i;
        sub_overflow_q <= sub_overflow_i;
      end
      if (retire_valid_i) begin
        retired_q <= retired_q + 1'b1;
      end
    end
  end

  // Report
  always_comb begin
    rpt_o = '0;
    rpt_o.tile = tile_q;
    rpt_o.status = status_q | (tile_status_t'(sub_overflow_q) << TS_CAP_OVERFLOW);
    rpt_o.bytes = sub_len_q;
    rpt_o.blocks = blocks_q;
    rpt_o.decoded_bytes = decoded_q;
    rpt_o.coef_count = coefs_q;
    rpt_o.escaped = escaped_q;
    rpt_o.first_qp = first_qp_q;
    rpt_o.final_qp = final_qp_q;
  end

  assign rpt_valid_o = (state_q == StReport);
  assign tile_done_o = rpt_valid_o && rpt_ready_i;

  // Other job and block fields belong to the quantizer and the packer
  logic unused_job;
  assign unused_job = ^{tile_job_i, meta_i};

  `SCP_ASSERT(tile_start_idle, tile_start_i |-> state_q == StIdle)
  `SCP_ASSERT(blocks_retired, rpt_valid_o |-> (retired_q == blocks_q))
  `SCP_ASSERT(meta_in_tile, meta_pop_i |-> state_q == StCoding)
  `SCP_ASSERT(escape_on_block, escaped_i |-> block_taken)
  `SCP_ASSERT(lossy_only_lossless, rpt_valid_o && rpt_o.status[TS_LOSSY] |-> lossless_i)
  `SCP_COVER(lossy_by_qp, block_taken && lossless_i && !escaped_i && meta_i.qp > QP_W'(LOSSLESS_QP))
  `SCP_COVER(lossy_by_escape, block_taken && lossless_i && escaped_i)
  `SCP_ASSERT(slot_never_overflows, sub_done_i |-> !sub_overflow_i)
  `SCP_ASSERT_HANDSHAKE(rpt_hs, rpt_valid_o, rpt_ready_i, rpt_o)

endmodule
