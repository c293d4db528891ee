// Forward scaler and dead-zone rounding

module scp_tcq_scaler #(
    parameter int unsigned SIDE_W = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [      31:0] scaled_i,
    input  logic [      14:0] qs_i,
    input  logic [       5:0] shift9_i,
    input  logic              neg_i,
    input  logic [SIDE_W-1:0] side_i,
    output logic              valid_o,
    output logic [      15:0] level_abs_o,
    output logic [       9:0] residual_o,
    output logic              nonzero_o,
    output logic [SIDE_W-1:0] side_o
);

  `include "scp_assert.svh"

  localparam int unsigned ProductW = 47;
  localparam int unsigned RoundedW = 37;
  localparam logic [RoundedW-1:0] DeadZone = RoundedW'(171);
  localparam logic [15:0] LimitPos = 16'd32767;
  localparam logic [15:0] LimitNeg = 16'd32768;

  logic                p1_valid_q;
  logic [        30:0] p1_high_q;
  logic [        30:0] p1_low_q;
  logic [         5:0] p1_shift9_q;
  logic                p1_neg_q;
  logic [  SIDE_W-1:0] p1_side_q;

  logic                p2_valid_q;
  logic [ProductW-1:0] p2_product_q;
  logic [         5:0] p2_shift9_q;
  logic                p2_neg_q;
  logic [  SIDE_W-1:0] p2_side_q;

  logic                p3_valid_q;
  logic [RoundedW-1:0] p3_rounded_q;
  logic                p3_neg_q;
  logic [  SIDE_W-1:0] p3_side_q;

  logic                p4_valid_q;
  logic [        15:0] p4_level_abs_q;
  logic [         9:0] p4_residual_q;
  logic                p4_nonzero_q;
  logic [  SIDE_W-1:0] p4_side_q;

  logic [ProductW-1:0] product;
  logic [RoundedW-1:0] rounded;
  logic [        27:0] magnitude;
  logic [        15:0] limit;
  logic                over;
  logic [  RoundedW:0] excess;
  logic [         9:0] fraction;
  logic [        15:0] level_abs;
  logic [         9:0] residual;

  // Split the 32x15 product in two halves to keep each multiplier at 16 bits
  always_ff @(posedge clk_i) begin
    p1_high_q   <= 31'(scaled_i[31:16] * qs_i);
    p1_low_q    <= 31'(scaled_i[15:0] * qs_i);
    p1_shift9_q <= shift9_i;
    p1_neg_q    <= neg_i;
    p1_side_q   <= side_i;
  end

  // Sum the halves
  assign product = (ProductW'(p1_high_q) << 16) + ProductW'(p1_low_q);

  always_ff @(posedge clk_i) begin
    p2_product_q <= product;
    p2_shift9_q  <= p1_shift9_q;
    p2_neg_q     <= p1_neg_q;
    p2_side_q    <= p1_side_q;
  end

  // Drop all but nine fraction bits and add the dead-zone offset
  assign rounded = RoundedW'(p2_product_q >> p2_shift9_q) + DeadZone;

  always_ff @(posedge clk_i) begin
    p3_rounded_q <= rounded;
    p3_neg_q     <= p2_neg_q;
    p3_side_q    <= p2_side_q;
  end

  // Clamp to 16 bits and form the residual in 1/256 of a step
  assign magnitude = p3_rounded_q[RoundedW-1:9];
  assign limit = p3_neg_q ? LimitNeg : LimitPos;
  assign over = (magnitude > 28'(limit));
  assign excess = {1'b0, p3_rounded_q} - (RoundedW + 1)'(DeadZone) - ((RoundedW + 1)'(limit) << 9);
  assign fraction = {1'b0, p3_rounded_q[8:0]} - 10'd171;

  always_comb begin
    if (over) begin
      level_abs = limit;
      residual  = (excess >= (RoundedW + 1)'(1022)) ? 10'd511 : excess[10:1];
    end else begin
      level_abs = magnitude[15:0];
      residual  = 10'($signed(fraction) >>> 1);
    end
  end

  always_ff @(posedge clk_i) begin
    p4_level_abs_q <= level_abs;
    p4_residual_q  <= residual;
    p4_nonzero_q   <= (magnitude != '0);
    p4_side_q      <= p3_side_q;
  end

  // Valid chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= valid_i;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
    end
  end

  assign valid_o = p4_valid_q;
  assign level_abs_o = p4_level_abs_q;
  assign residual_o = p4_residual_q;
  assign nonzero_o = p4_nonzero_q;
  assign side_o = p4_side_q;

  `SCP_ASSERT(excess_positive, p3_valid_q && over |-> !excess[RoundedW])

endmodule
