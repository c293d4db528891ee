// Digit-serial multiplier

module scp_rc_mul #(
    parameter int unsigned A_W = 36,
    parameter int unsigned B_W = 32,
    localparam int unsigned ProductW = A_W + B_W
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       kill_i,
    input  logic                       start_i,
    input  logic signed [     A_W-1:0] a_i,
    input  logic        [     B_W-1:0] b_i,
    output logic                       ready_o,
    output logic                       done_o,
    output logic signed [ProductW-1:0] product_o
);

  `include "scp_assert.svh"

  localparam int unsigned DigitW = 8;
  localparam int unsigned Digits = (B_W + DigitW - 1) / DigitW;
  localparam int unsigned StepW = $clog2(Digits + 2);
  localparam int unsigned PartialW = A_W + DigitW + 1;
  localparam int unsigned AccW = PartialW + 1;
  localparam int unsigned LowW = (Digits - 1) * DigitW;

  // One digit of b a cycle, least significant first. The partial product is
  // registered before it is added, and the accumulator drops its low byte
  // each step, so the adder is only as wide as a partial product.
  logic signed [A_W-1:0] a_q;
  logic [Digits*DigitW-1:0] b_q;
  logic [StepW-1:0] step_q;
  logic busy_q;
  logic partial_valid_q;
  logic signed [PartialW-1:0] partial_q;
  logic signed [AccW-1:0] acc_q;
  logic [LowW-1:0] low_q;
  logic done_q;
  logic last_partial_q;
  logic [DigitW-1:0] digit;

  assign digit = b_q[DigitW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= '0;
      b_q <= '0;
      step_q <= '0;
      busy_q <= 1'b0;
      partial_valid_q <= 1'b0;
      partial_q <= '0;
      last_partial_q <= 1'b0;
      acc_q <= '0;
      low_q <= '0;
      done_q <= 1'b0;
    end else if (kill_i) begin
      busy_q <= 1'b0;
      partial_valid_q <= 1'b0;
      last_partial_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;

      // Load the operands
      if (start_i) begin
        a_q <= a_i;
        b_q <= (Digits * DigitW)'(b_i);
        step_q <= '0;
        busy_q <= 1'b1;
        acc_q <= '0;
      end else if (busy_q) begin
        b_q <= b_q >> DigitW;
        step_q <= step_q + 1'b1;
        if (step_q == StepW'(Digits - 1)) begin
          busy_q <= 1'b0;
        end
      end

      // Form one partial product
      partial_valid_q <= busy_q && !start_i;
      last_partial_q <= busy_q && !start_i && (step_q == StepW'(Digits - 1));
      partial_q <= PartialW'(a_q) * $signed({1'b0, digit});

      // Accumulate and keep the finished low byte
      if (partial_valid_q) begin
        acc_q  <= (acc_q >>> DigitW) + AccW'(partial_q);
        low_q  <= {acc_q[DigitW-1:0], low_q[LowW-1:DigitW]};
        done_q <= last_partial_q;
      end
    end
  end

  // The product fits its width, so the top of the sign extension is dropped
  assign ready_o = !busy_q && !partial_valid_q;
  assign done_o = done_q;
  assign product_o = ProductW'({acc_q, low_q});

  `SCP_ASSERT(start_when_idle, start_i |-> !busy_q && !partial_valid_q)
  `SCP_ASSERT_KNOWN(done_known, done_o)

endmodule
