// Block queue, cap check and header fields

module scp_bin_block
  import scp_pkg::*;
#(
    parameter int unsigned BUDGET_W = 11
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        tile_start_i,
    input  tile_job_t                   tile_job_i,
    input  logic                        meta_valid_i,
    output logic                        meta_ready_o,
    input  block_meta_t                 meta_i,
    output logic                        head_valid_o,
    output block_meta_t                 head_o,
    input  logic                        head_pop_i,
    input  logic                        cap_pop_i,
    output logic                        cap_check_valid_o,
    output logic                        cap_fits_o,
    input  logic                        escape_start_i,
    output logic                        escaped_o,
    input  logic                        retire_valid_i,
    input  retire_t                     retire_i,
    input  logic                        tile_open_i,
    input  logic                        block_start_i,
    input  logic                        qp_sent_i,
    output block_meta_t                 block_o,
    output logic        [          2:0] width_log2_o,
    output logic        [          2:0] height_log2_o,
    output logic        [          2:0] stored_w_log2_o,
    output logic        [          2:0] stored_h_log2_o,
    output logic                        chroma_o,
    output logic        [ BUDGET_W-1:0] budget_o,
    input  logic        [          3:0] prefix_bin_i,
    output logic                        qp_change_o,
    output logic        [         15:0] qp_code_o,
    output logic        [          4:0] qp_code_len_o,
    output logic        [          3:0] prefix_x_o,
    output logic        [          3:0] prefix_y_o,
    output logic        [          3:0] bins_x_o,
    output logic        [          3:0] bins_y_o,
    output logic        [CTX_IDX_W-1:0] last_ctx_x_o,
    output logic        [CTX_IDX_W-1:0] last_ctx_y_o,
    output logic        [         15:0] suffix_code_o,
    output logic        [          4:0] suffix_len_o,
    output logic        [          7:0] raw_byte_o
);

  `include "scp_assert.svh"

  localparam int unsigned MetaDepth = 4;

  function automatic logic [2:0] min_stored(input logic [2:0] log2_dim);
    return (log2_dim > 3'd5) ? 3'd5 : log2_dim;
  endfunction

  // Block metadata queue
  block_meta_t meta;
  logic meta_valid;
  logic [$clog2(MetaDepth+1)-1:0] unused_meta_count;

  scp_fifo #(
      .DEPTH(MetaDepth),
      .WIDTH($bits(block_meta_t))
  ) u_meta_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (meta_valid_i),
      .in_ready_o (meta_ready_o),
      .in_data_i  (meta_i),
      .out_valid_o(meta_valid),
      .out_ready_i(head_pop_i),
      .out_data_o (meta),
      .count_o    (unused_meta_count)
  );

  assign head_valid_o = meta_valid;
  assign head_o = meta;

  // Tile and block registers
  block_meta_t block_q;
  logic [QP_W-1:0] prev_qp_q;

  logic [2:0] width_log2;
  logic [2:0] height_log2;
  logic [2:0] stored_w_log2;
  logic [2:0] stored_h_log2;
  logic chroma;

  assign width_log2 = block_q.hdr.log2w;
  assign height_log2 = block_q.hdr.log2h;
  assign stored_w_log2 = min_stored(width_log2);
  assign stored_h_log2 = min_stored(height_log2);
  assign chroma = (block_q.hdr.comp != COMP_Y);
  assign budget_o = BUDGET_W'((13'd7 << (4'(stored_w_log2) + 4'(stored_h_log2))) >> 2);

  assign block_o = block_q;
  assign width_log2_o = width_log2;
  assign height_log2_o = height_log2;
  assign stored_w_log2_o = stored_w_log2;
  assign stored_h_log2_o = stored_h_log2;
  assign chroma_o = chroma;

  // Cap check of the block at the head of the queue
  scp_bin_cap u_cap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_start_i  (tile_start_i),
      .tile_job_i    (tile_job_i),
      .head_valid_i  (meta_valid && !meta.no_block),
      .head_wbound_i (meta.wbound),
      .pop_i         (cap_pop_i),
      .escape_start_i(escape_start_i),
      .escaped_o     (escaped_o),
      .retire_valid_i(retire_valid_i),
      .retire_i      (retire_i),
      .check_valid_o (cap_check_valid_o),
      .fits_o        (cap_fits_o)
  );

  // Header fields
  scp_bin_header u_header (
      .qp_i         (block_q.qp),
      .prev_qp_i    (prev_qp_q),
      .log2w_i      (width_log2),
      .log2h_i      (height_log2),
      .chroma_i     (chroma),
      .last_x_i     (block_q.last_x),
      .last_y_i     (block_q.last_y),
      .prefix_bin_i (prefix_bin_i),
      .qp_change_o  (qp_change_o),
      .qp_code_o    (qp_code_o),
      .qp_code_len_o(qp_code_len_o),
      .prefix_x_o   (prefix_x_o),
      .prefix_y_o   (prefix_y_o),
      .bins_x_o     (bins_x_o),
      .bins_y_o     (bins_y_o),
      .ctx_x_o      (last_ctx_x_o),
      .ctx_y_o      (last_ctx_y_o),
      .suffix_code_o(suffix_code_o),
      .suffix_len_o (suffix_len_o)
  );

  // Block registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q   <= '0;
      prev_qp_q <= '0;
    end else begin
      if (tile_open_i) begin
        prev_qp_q <= tile_job_i.qp;
      end
      if (block_start_i) begin
        block_q <= meta;
      end
      if (qp_sent_i) begin
        prev_qp_q <= block_q.qp;
      end
    end
  end

  // Raw header of an escaped block
  assign raw_byte_o = {
    block_q.hdr.row_start, block_q.hdr.comp, 5'd5 * 5'(width_log2 - 3'd2) + 5'(height_log2 - 3'd2)
  };

  `SCP_ASSERT(pop_with_head, head_pop_i |-> meta_valid)
  `SCP_ASSERT(start_with_head, block_start_i |-> meta_valid)
  `SCP_ASSERT(no_block_ends_tile, meta_valid && meta.no_block |-> meta.tile_last)

endmodule
