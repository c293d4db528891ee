// Restoring divider

module scp_divider #(
    parameter int unsigned DIVIDEND_W = 32,
    parameter int unsigned DIVISOR_W = 8,
    localparam int unsigned CountW = $clog2(DIVIDEND_W + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    output logic                  busy_o,
    output logic [DIVIDEND_W-1:0] quotient_o
);

  `include "scp_assert.svh"

  logic [DIVIDEND_W-1:0] quotient_q, quotient_d;
  logic [DIVISOR_W-1:0] divisor_q, divisor_d;
  logic [DIVISOR_W:0] remainder_q, remainder_d;
  logic [CountW-1:0] count_q, count_d;
  logic busy_q, busy_d;

  logic [DIVISOR_W:0] shifted;
  logic [DIVISOR_W:0] trial;

  // Shift in one dividend bit and try the subtract
  assign shifted = {remainder_q[DIVISOR_W-1:0], quotient_q[DIVIDEND_W-1]};
  assign trial   = shifted - {1'b0, divisor_q};

  always_comb begin
    quotient_d  = quotient_q;
    divisor_d   = divisor_q;
    remainder_d = remainder_q;
    count_d     = count_q;
    busy_d      = busy_q;

    if (start_i) begin
      quotient_d  = dividend_i;
      divisor_d   = divisor_i;
      remainder_d = '0;
      count_d     = CountW'(DIVIDEND_W);
      busy_d      = 1'b1;
    end else if (busy_q) begin
      if (trial[DIVISOR_W]) begin
        remainder_d = shifted;
        quotient_d  = {quotient_q[DIVIDEND_W-2:0], 1'b0};
      end else begin
        remainder_d = trial;
        quotient_d  = {quotient_q[DIVIDEND_W-2:0], 1'b1};
      end
      count_d = count_q - 1'b1;
      if (count_q == CountW'(1)) begin
        busy_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quotient_q  <= '0;
      divisor_q   <= '0;
      remainder_q <= '0;
      count_q     <= '0;
      busy_q      <= 1'b0;
    end else begin
      quotient_q  <= quotient_d;
      divisor_q   <= divisor_d;
      remainder_q <= remainder_d;
      count_q     <= count_d;
      busy_q      <= busy_d;
    end
  end

  assign busy_o     = busy_q;
  assign quotient_o = quotient_q;

  `SCP_ASSERT(no_restart, start_i |-> !busy_q)
  `SCP_ASSERT(nonzero_divisor, start_i |-> (divisor_i != '0))
  `SCP_ASSERT(remainder_bound, busy_q |-> (remainder_q < {1'b0, divisor_q}))

endmodule
