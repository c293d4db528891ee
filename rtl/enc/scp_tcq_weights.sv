// Quantizer scaling matrices

module scp_tcq_weights
  import scp_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 scale_wr_valid_i,
    input  scale_wr_t                            scale_wr_i,
    output logic      [2:0][7:0][8*WEIGHT_W-1:0] weights_o
);

  `include "scp_assert.svh"

  // Store one matrix row a write
  logic [2:0][7:0][8*WEIGHT_W-1:0] weights_q;

  always_ff @(posedge clk_i) begin
    if (scale_wr_valid_i && scale_wr_i.comp != COMP_XX) begin
      weights_q[scale_wr_i.comp][scale_wr_i.row] <= scale_wr_i.weights;
    end
  end

  assign weights_o = weights_q;

  // Only the assertions use the reset, because the matrices have none
  logic unused_rst;
  assign unused_rst = rst_ni;

  `SCP_ASSERT_KNOWN(scale_wr_valid_known, scale_wr_valid_i)

endmodule
