// Residual pass operands

module scp_bin_pass
  import scp_pkg::*;
(
    input  logic [         15:0][LEVEL_W-1:0] abs_i,
    input  logic [         15:0][        1:0] rice_pass2_i,
    input  logic [         15:0][        1:0] rice_pass3_i,
    input  logic [         15:0][        3:0] sig_off_i,
    input  logic [         15:0][        4:0] gtx_off_i,
    input  logic                              chroma_i,
    input  logic [          1:0]              tcq_i,
    input  logic [          3:0]              pos_i,
    input  logic [          1:0]              step_i,
    input  logic [         15:0]              pass2_mask_i,
    input  logic [          3:0]              pass3_pos_i,
    output logic [  LEVEL_W-1:0]              level_o,
    output logic [CTX_IDX_W-1:0]              pass1_ctx_o,
    output logic [          1:0]              pass1_tcq_o,
    output logic [         15:0]              pass2_rest_o,
    output logic [         15:0]              pass2_value_o,
    output logic [          1:0]              pass2_rice_o,
    output logic [  LEVEL_W-1:0]              pass3_value_o,
    output logic [          1:0]              pass3_rice_o,
    output logic [          1:0]              pass3_tcq_o
);

  function automatic logic [1:0] tcq_next(input logic [1:0] state, input logic parity);
    case (state)
      2'd0: return parity ? 2'd2 : 2'd0;
      2'd1: return parity ? 2'd0 : 2'd2;
      2'd2: return parity ? 2'd3 : 2'd1;
      default: return parity ? 2'd1 : 2'd3;
    endcase
  endfunction

  // Pass 1 context of the current step
  logic [1:0] tcq_band;
  logic [CTX_IDX_W-1:0] gtx_base;

  assign level_o  = abs_i[pos_i];
  assign tcq_band = (tcq_i == 2'd0) ? 2'd0 : tcq_i - 2'd1;
  assign gtx_base = CTX_IDX_W'(gtx_off_i[pos_i]) + (chroma_i ? CTX_IDX_W'(CTX_GTX_CHROMA) : '0);

  always_comb begin
    unique case (step_i)
      2'd0: begin
        pass1_ctx_o = chroma_i ?
            CTX_IDX_W'(CTX_SIG_CHROMA) + CTX_IDX_W'(tcq_band) * CTX_IDX_W'(8) + CTX_IDX_W'(sig_off_i[pos_i]) :
            CTX_IDX_W'(CTX_SIG_LUMA) + CTX_IDX_W'(tcq_band) * CTX_IDX_W'(12) + CTX_IDX_W'(sig_off_i[pos_i]);
      end
      2'd1: pass1_ctx_o = CTX_IDX_W'(CTX_GT1) + gtx_base;
      2'd2: pass1_ctx_o = CTX_IDX_W'(CTX_PAR) + gtx_base;
      default: pass1_ctx_o = CTX_IDX_W'(CTX_GT3) + gtx_base;
    endcase
  end

  assign pass1_tcq_o = tcq_next(tcq_i, level_o[0]);

  // Pass 2 takes the highest position still marked
  logic [3:0] pass2_pos;

  always_comb begin
    pass2_pos = '0;
    for (int n = 0; n < 16; n++) begin
      if (pass2_mask_i[n]) begin
        pass2_pos = 4'(n);
      end
    end
  end

  assign pass2_rest_o  = pass2_mask_i & ~(16'd1 << pass2_pos);
  assign pass2_value_o = 16'((abs_i[pass2_pos] - LEVEL_W'(4)) >> 1);
  assign pass2_rice_o  = rice_pass2_i[pass2_pos];

  // Pass 3 codes the whole level around the position of zero
  logic [LEVEL_W-1:0] pass3_level;
  logic [  LEVEL_W:0] pos0;

  always_comb begin
    pass3_level = abs_i[pass3_pos_i];
    pos0 = ((tcq_i < 2'd2) ? (LEVEL_W + 1)'(1) : (LEVEL_W + 1)'(2)) << rice_pass3_i[pass3_pos_i];
    if (pass3_level == '0) begin
      pass3_value_o = LEVEL_W'(pos0);
    end else if ((LEVEL_W + 1)'(pass3_level) <= pos0) begin
      pass3_value_o = pass3_level - 1'b1;
    end else begin
      pass3_value_o = pass3_level;
    end
  end

  assign pass3_rice_o = rice_pass3_i[pass3_pos_i];
  assign pass3_tcq_o  = tcq_next(tcq_i, pass3_level[0]);

endmodule
