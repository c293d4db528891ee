// Dequantizer products, shift and clip

module scp_deq_scale
  import scp_pkg::*;
#(
    parameter int unsigned QSTAR_W       = 18,
    parameter int unsigned LEVEL_SCALE_W = 7,
    parameter int unsigned AMOUNT_W      = 5
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       valid_i,
    input  deq_tag_t                                   tag_i,
    input  logic     [              1:0][WEIGHT_W-1:0] weight_i,
    input  logic     [              1:0][ QSTAR_W-1:0] qstar_i,
    input  logic     [LEVEL_SCALE_W-1:0]               scale_i,
    input  logic                                       left_i,
    input  logic     [     AMOUNT_W-1:0]               amount_i,
    output logic                                       valid_o,
    output deq_tag_t                                   tag_o,
    output logic     [              1:0][  COEF_W-1:0] coef_o
);

  `include "scp_assert.svh"

  localparam int unsigned Lanes = 2;
  localparam int unsigned WeightedW = WEIGHT_W + QSTAR_W;
  localparam int unsigned ProdW = WeightedW + LEVEL_SCALE_W + 2;
  localparam int unsigned WideW = ProdW + 10;

  // Stage 2: level times weight
  logic s2_valid_q;
  deq_tag_t s2_tag_q;
  logic [Lanes-1:0][WeightedW-1:0] s2_weighted_q;
  logic [LEVEL_SCALE_W-1:0] s2_scale_q;
  logic s2_left_q;
  logic [AMOUNT_W-1:0] s2_amount_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_tag_q <= '0;
      s2_weighted_q <= '0;
      s2_scale_q <= '0;
      s2_left_q <= 1'b0;
      s2_amount_q <= '0;
    end else begin
      s2_valid_q <= valid_i;
      s2_tag_q   <= tag_i;
      for (int i = 0; i < Lanes; i++) begin
        s2_weighted_q[i] <= WeightedW'($signed({1'b0, weight_i[i]}) * $signed(qstar_i[i]));
      end
      s2_scale_q  <= scale_i;
      s2_left_q   <= left_i;
      s2_amount_q <= amount_i;
    end
  end

  // Stage 3: times the level scale of equation (4), plus the rounding term of a right shift
  logic s3_valid_q;
  deq_tag_t s3_tag_q;
  logic [Lanes-1:0][ProdW-1:0] s3_prod_q;
  logic s3_left_q;
  logic [AMOUNT_W-1:0] s3_amount_q;
  logic [ProdW-1:0] round;

  assign round = s2_left_q ? '0 : (ProdW'(1) << s2_amount_q) >> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_tag_q <= '0;
      s3_prod_q <= '0;
      s3_left_q <= 1'b0;
      s3_amount_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_tag_q   <= s2_tag_q;
      for (int i = 0; i < Lanes; i++) begin
        s3_prod_q[i] <= ProdW'($signed(s2_weighted_q[i]) * $signed({1'b0, s2_scale_q})) + round;
      end
      s3_left_q   <= s2_left_q;
      s3_amount_q <= s2_amount_q;
    end
  end

  // Stage 4: shift and clip. The two shifts of equation (4) are merged into one, a left shift
  // where the exponent is the larger and else a right shift, whose rounding term is added in
  // stage 3.
  logic s4_valid_q;
  deq_tag_t s4_tag_q;
  logic [Lanes-1:0][COEF_W-1:0] s4_coef_q;

  logic [Lanes-1:0][COEF_W-1:0] coef;

  localparam logic signed [WideW-1:0] CoefMax = WideW'(32767);
  localparam logic signed [WideW-1:0] CoefMin = -WideW'(32768);

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      logic signed [WideW-1:0] wide;
      logic signed [WideW-1:0] rounded;
      wide = WideW'($signed(s3_prod_q[i]));
      if (s3_left_q) begin
        rounded = wide <<< s3_amount_q;
      end else begin
        rounded = wide >>> s3_amount_q;
      end
      if (rounded > CoefMax) begin
        coef[i] = 16'h7fff;
      end else if (rounded < CoefMin) begin
        coef[i] = 16'h8000;
      end else begin
        coef[i] = COEF_W'(rounded);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_tag_q   <= '0;
      s4_coef_q  <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s4_tag_q   <= s3_tag_q;
      s4_coef_q  <= coef;
    end
  end

  assign valid_o = s4_valid_q;
  assign tag_o   = s4_tag_q;
  assign coef_o  = s4_coef_q;

  `SCP_ASSERT_KNOWN(valid_known, s4_valid_q)
  `SCP_ASSERT(lanes_in_order, s4_valid_q && s4_tag_q.en[1] |-> s4_tag_q.en[0])
  `SCP_COVER(clip_high, s4_valid_q && s4_tag_q.en[0] && s4_coef_q[0] == 16'h7fff)

endmodule
