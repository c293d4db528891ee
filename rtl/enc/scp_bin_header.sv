// Block header fields

module scp_bin_header
  import scp_pkg::*;
(
    input  logic [     QP_W-1:0] qp_i,
    input  logic [     QP_W-1:0] prev_qp_i,
    input  logic [          2:0] log2w_i,
    input  logic [          2:0] log2h_i,
    input  logic                 chroma_i,
    input  logic [    POS_W-1:0] last_x_i,
    input  logic [    POS_W-1:0] last_y_i,
    input  logic [          3:0] prefix_bin_i,
    output logic                 qp_change_o,
    output logic [         15:0] qp_code_o,
    output logic [          4:0] qp_code_len_o,
    output logic [          3:0] prefix_x_o,
    output logic [          3:0] prefix_y_o,
    output logic [          3:0] bins_x_o,
    output logic [          3:0] bins_y_o,
    output logic [CTX_IDX_W-1:0] ctx_x_o,
    output logic [CTX_IDX_W-1:0] ctx_y_o,
    output logic [         15:0] suffix_code_o,
    output logic [          4:0] suffix_len_o
);

  // Prefix of every last-position coordinate 0 to 31
  localparam logic [3:0] GroupIdx[32] = '{
      4'd0,
      4'd1,
      4'd2,
      4'd3,
      4'd4,
      4'd4,
      4'd5,
      4'd5,
      4'd6,
      4'd6,
      4'd6,
      4'd6,
      4'd7,
      4'd7,
      4'd7,
      4'd7,
      4'd8,
      4'd8,
      4'd8,
      4'd8,
      4'd8,
      4'd8,
      4'd8,
      4'd8,
      4'd9,
      4'd9,
      4'd9,
      4'd9,
      4'd9,
      4'd9,
      4'd9,
      4'd9
  };

  // Smallest coordinate of each prefix. Prefixes above 9 cannot occur, and
  // their entries only fill the table to the reach of its index.
  localparam logic [4:0] MinInGroup[16] = '{
      5'd0,
      5'd1,
      5'd2,
      5'd3,
      5'd4,
      5'd6,
      5'd8,
      5'd12,
      5'd16,
      5'd24,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0,
      5'd0
  };

  // Luma context offset by log2 size minus 2, filled to eight entries
  localparam logic [4:0] LastLumaOff[8] = '{5'd0, 5'd3, 5'd6, 5'd10, 5'd15, 5'd15, 5'd15, 5'd15};

  function automatic logic [2:0] min_stored(input logic [2:0] log2_dim);
    return (log2_dim > 3'd5) ? 3'd5 : log2_dim;
  endfunction

  // Context of prefix bin i of one last-position coordinate
  function automatic logic [CTX_IDX_W-1:0] last_ctx(input logic [CTX_IDX_W-1:0] base,
                                                    input logic chroma, input logic [2:0] log2_dim,
                                                    input logic [3:0] bin);
    logic [4:0] off;
    logic [1:0] shift;
    if (chroma) begin
      off   = 5'(CTX_LAST_CHROMA);
      shift = (log2_dim >= 3'd4) ? 2'd2 : 2'(log2_dim - 3'd2);
    end else begin
      off   = LastLumaOff[3'(log2_dim-3'd2)];
      shift = (log2_dim == 3'd2) ? 2'd0 : 2'd1;
    end
    return base + CTX_IDX_W'(off) + CTX_IDX_W'(bin >> shift);
  endfunction

  // QP change, sign then EG0 of the magnitude less one
  logic signed [QP_W:0] qp_delta;
  logic [QP_W-1:0] qp_mag_m1;
  logic [QP_W:0] qp_plus;
  logic [2:0] eg_ones;
  logic [QP_W-1:0] eg_rest;

  always_comb begin
    qp_delta  = signed'({1'b0, qp_i}) - signed'({1'b0, prev_qp_i});
    qp_mag_m1 = QP_W'((qp_delta < 0) ? -qp_delta : qp_delta) - 1'b1;
    qp_plus   = (QP_W + 1)'(qp_mag_m1) + 1'b1;
    eg_ones   = '0;
    for (int b = 1; b <= QP_W; b++) begin
      if (qp_plus[b]) begin
        eg_ones = 3'(b);
      end
    end
    eg_rest = qp_mag_m1 - ((QP_W'(1) << eg_ones) - 1'b1);
  end

  assign qp_change_o = (qp_delta != 0);
  assign qp_code_o = (16'(qp_delta < 0) << (2 * eg_ones + 1)) |
      (((16'd1 << eg_ones) - 16'd1) << (eg_ones + 1)) | 16'(eg_rest);
  assign qp_code_len_o = 5'(2 * eg_ones) + 5'd2;

  // Last position prefixes, suffixes and contexts
  logic [2:0] stored_w_log2;
  logic [2:0] stored_h_log2;
  logic [3:0] cmax_x;
  logic [3:0] cmax_y;
  logic [2:0] suffix_len_x;
  logic [2:0] suffix_len_y;
  logic [4:0] suffix_x;
  logic [4:0] suffix_y;

  assign stored_w_log2 = min_stored(log2w_i);
  assign stored_h_log2 = min_stored(log2h_i);

  always_comb begin
    prefix_x_o = GroupIdx[last_x_i];
    prefix_y_o = GroupIdx[last_y_i];
    cmax_x = GroupIdx[5'((6'd1<<stored_w_log2)-6'd1)];
    cmax_y = GroupIdx[5'((6'd1<<stored_h_log2)-6'd1)];
    bins_x_o = prefix_x_o + 4'(prefix_x_o < cmax_x);
    bins_y_o = prefix_y_o + 4'(prefix_y_o < cmax_y);
    suffix_len_x = (prefix_x_o > 4'd3) ? 3'((prefix_x_o >> 1) - 4'd1) : 3'd0;
    suffix_len_y = (prefix_y_o > 4'd3) ? 3'((prefix_y_o >> 1) - 4'd1) : 3'd0;
    suffix_x = last_x_i - MinInGroup[prefix_x_o];
    suffix_y = last_y_i - MinInGroup[prefix_y_o];
  end

  assign ctx_x_o = last_ctx(CTX_IDX_W'(CTX_LAST_X), chroma_i, log2w_i, prefix_bin_i);
  assign ctx_y_o = last_ctx(CTX_IDX_W'(CTX_LAST_Y), chroma_i, log2h_i, prefix_bin_i);
  assign suffix_code_o = (16'(suffix_x) << suffix_len_y) | 16'(suffix_y);
  assign suffix_len_o = 5'(suffix_len_x) + 5'(suffix_len_y);

endmodule
