// Block queue, cap check and block header

module scp_bin_block
  import scp_pkg::*;
  import scp_bin_pkg::*;
#(
    parameter int unsigned BUDGET_W = 11
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          tile_start_i,
    input  tile_job_t                     tile_job_i,
    input  logic                          ts_en_i,
    input  logic                          lossless_i,
    input  logic           [  RICE_W-1:0] rice_i,
    input  logic                          meta_valid_i,
    output logic                          meta_ready_o,
    input  block_meta_t                   meta_i,
    output logic                          head_valid_o,
    output block_meta_t                   head_o,
    input  logic                          head_pop_i,
    input  logic                          cap_pop_i,
    output logic                          cap_check_valid_o,
    output logic                          cap_fits_o,
    output logic                          escaped_o,
    input  logic                          retire_valid_i,
    input  retire_t                       retire_i,
    input  bin_state_e                    state_i,
    input  logic                          item_free_i,
    input  logic                          block_start_i,
    output block_meta_t                   block_o,
    output logic           [         1:0] groups_w_log2_o,
    output logic           [         1:0] groups_h_log2_o,
    output logic                          chroma_o,
    output logic                          ts_o,
    output logic           [  RICE_W-1:0] rice_o,
    output logic           [BUDGET_W-1:0] budget_o,
    output bin_head_item_t                item_o,
    output bin_state_e                    state_o,
    output logic           [         7:0] raw_byte_o
);

  `include "scp_assert.svh"

  // Hold every block that the retirement lag lets into flight
  localparam int unsigned MetaDepth = LAG_MAX;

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
  logic ts_allowed_q;
  logic ts_q;
  logic [RICE_W-1:0] rice_q;
  logic head_ts_shape;

  assign width_log2 = block_q.hdr.log2w;
  assign height_log2 = block_q.hdr.log2h;
  assign stored_w_log2 = min_stored(width_log2);
  assign stored_h_log2 = min_stored(height_log2);
  assign chroma = (block_q.hdr.comp != COMP_Y);
  assign budget_o = BUDGET_W'((13'd7 << (4'(stored_w_log2) + 4'(stored_h_log2))) >> 2);

  assign block_o = block_q;
  assign groups_w_log2_o = 2'(stored_w_log2 - 3'd2);
  assign groups_h_log2_o = 2'(stored_h_log2 - 3'd2);
  assign chroma_o = chroma;
  assign ts_o = ts_q;
  assign rice_o = rice_q;
  assign head_ts_shape = ts_shape_ok(meta.hdr.log2w, meta.hdr.log2h);

  // Cap check of the block at the head of the queue
  scp_bin_cap u_cap (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_start_i   (tile_start_i),
      .tile_job_i     (tile_job_i),
      .lossless_i     (lossless_i),
      .head_valid_i   (meta_valid && !meta.no_block),
      .head_wbound_i  (meta.wbound),
      .arrive_valid_i (meta_valid_i && meta_ready_o && !meta_valid && !meta_i.no_block),
      .arrive_wbound_i(meta_i.wbound),
      .pop_i          (cap_pop_i),
      .escape_start_i (state_i == StEscape && item_free_i),
      .escaped_o      (escaped_o),
      .retire_valid_i (retire_valid_i),
      .retire_i       (retire_i),
      .check_valid_o  (cap_check_valid_o),
      .fits_o         (cap_fits_o)
  );

  // Header fields
  logic qp_change;
  logic [15:0] qp_code;
  logic [4:0] qp_code_len;
  logic [3:0] prefix_x;
  logic [3:0] prefix_y;
  logic [3:0] bins_x;
  logic [3:0] bins_y;
  logic [CTX_IDX_W-1:0] last_ctx_x;
  logic [CTX_IDX_W-1:0] last_ctx_y;
  logic [15:0] suffix_code;
  logic [4:0] suffix_len;
  logic [3:0] prefix_bin_q;
  logic [3:0] prefix_bin_d;

  scp_bin_header u_header (
      .qp_i         (block_q.qp),
      .prev_qp_i    (prev_qp_q),
      .log2w_i      (width_log2),
      .log2h_i      (height_log2),
      .chroma_i     (chroma),
      .last_x_i     (block_q.last_x),
      .last_y_i     (block_q.last_y),
      .prefix_bin_i (prefix_bin_q),
      .qp_change_o  (qp_change),
      .qp_code_o    (qp_code),
      .qp_code_len_o(qp_code_len),
      .prefix_x_o   (prefix_x),
      .prefix_y_o   (prefix_y),
      .bins_x_o     (bins_x),
      .bins_y_o     (bins_y),
      .ctx_x_o      (last_ctx_x),
      .ctx_y_o      (last_ctx_y),
      .suffix_code_o(suffix_code),
      .suffix_len_o (suffix_len)
  );

  // Items of the header states, each sent when the binarizer has room
  always_comb begin
    item_o = '0;
    state_o = state_i;
    prefix_bin_d = prefix_bin_q;

    unique case (state_i)
      StShape: begin
        item_o.ctx_valid = 1'b1;
        item_o.ctx_idx = CTX_IDX_W'(CTX_ROW_START);
        item_o.ctx_bin = block_q.hdr.row_start;
        item_o.value = 16'({width_log2 - 3'd2, height_log2 - 3'd2, block_q.hdr.comp});
        item_o.length = 5'd8;
        if (item_free_i) begin
          state_o = StQp;
        end
      end

      StQp: begin
        item_o.ctx_valid = 1'b1;
        item_o.ctx_idx   = CTX_IDX_W'(CTX_QP_DELTA);
        item_o.ctx_bin   = qp_change;
        if (qp_change) begin
          item_o.value  = qp_code;
          item_o.length = qp_code_len;
        end
        if (item_free_i) begin
          state_o = StCbf;
        end
      end

      StCbf: begin
        item_o.ctx_valid = 1'b1;
        item_o.ctx_idx = CTX_IDX_W'(CTX_CBF) + CTX_IDX_W'(chroma);
        item_o.ctx_bin = block_q.cbf;
        prefix_bin_d = '0;
        if (item_free_i) begin
          if (!block_q.cbf) begin
            state_o = StBlockEnd;
          end else if (ts_allowed_q) begin
            state_o = StTsFlag;
          end else begin
            state_o = ts_o ? StTsGroup : StLastX;
          end
        end
      end

      StTsFlag: begin
        item_o.ctx_valid = 1'b1;
        item_o.ctx_idx   = CTX_IDX_W'(CTX_TS_FLAG) + CTX_IDX_W'(chroma);
        item_o.ctx_bin   = ts_o;
        if (item_free_i) begin
          state_o = ts_o ? StTsGroup : StLastX;
        end
      end

      // Last position
      StLastX: begin
        item_o.ctx_valid = 1'b1;
        item_o.ctx_idx   = last_ctx_x;
        item_o.ctx_bin   = (prefix_bin_q < prefix_x);
        if (item_free_i) begin
          prefix_bin_d = prefix_bin_q + 1'b1;
          if (prefix_bin_q + 1'b1 == bins_x) begin
            prefix_bin_d = '0;
            state_o = StLastY;
          end
        end
      end

      StLastY: begin
        item_o.ctx_valid = 1'b1;
        item_o.ctx_idx   = last_ctx_y;
        item_o.ctx_bin   = (prefix_bin_q < prefix_y);
        if (prefix_bin_q + 1'b1 == bins_y) begin
          item_o.value  = suffix_code;
          item_o.length = suffix_len;
        end
        if (item_free_i) begin
          prefix_bin_d = prefix_bin_q + 1'b1;
          if (prefix_bin_q + 1'b1 == bins_y) begin
            state_o = StGroup;
          end
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefix_bin_q <= '0;
    end else begin
      prefix_bin_q <= prefix_bin_d;
    end
  end

  // Block registers. The transform-skip choice is registered with the block,
  // because the pool release count depends on it and leaves through a port.
  // A lossless frame codes no flag and takes every block as transform skip.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
      prev_qp_q <= '0;
      ts_allowed_q <= 1'b0;
      ts_q <= 1'b0;
      rice_q <= RICE_W'(1);
    end else begin
      if (state_i == StIdle && tile_start_i) begin
        prev_qp_q <= tile_job_i.qp;
      end
      if (block_start_i) begin
        block_q <= meta;
        ts_allowed_q <= ts_en_i && !lossless_i && head_ts_shape;
        ts_q <= lossless_i || (ts_en_i && head_ts_shape && meta.hdr.ts);
        rice_q <= ts_rice(lossless_i, rice_i, meta.qp);
      end
      if (state_i == StQp && item_free_i) begin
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
  `SCP_ASSERT(lossless_block_flagged,
              block_start_i && lossless_i && meta.cbf |-> meta.hdr.ts && head_ts_shape)
  `SCP_ASSERT(rice_of_lossy_frame,
              state_i inside {StTsPass3, StTsBypass} && !lossless_i |-> rice_q == RICE_W'(1))
  `SCP_COVER(lossless_raised_block,
             block_start_i && lossless_i && meta.cbf && meta.qp > QP_W'(LOSSLESS_QP))
  `SCP_ASSERT(ts_only_where_allowed,
              state_i == StCbf && block_q.cbf && block_q.hdr.ts && !lossless_i |-> ts_allowed_q)
  `SCP_ASSERT(lossless_without_flag, state_i == StCbf && lossless_i |-> !ts_allowed_q && ts_q)

endmodule
