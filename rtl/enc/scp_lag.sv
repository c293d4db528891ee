// Retirement lag of the current block of a tile
//
// Block k uses the state at the retirement of block k - d(k). The lag d(k) is the smallest d from
// LAG_MIN to LAG_MAX for which blocks k - d + 1 to k hold LAG_COEFS stored coefficients or more,
// with every block position below 0 counted as LAG_COEFS, or LAG_MAX when no d does, and it
// shrinks by one block at most from one block to the next. It depends on the stored counts alone.

module scp_lag
  import scp_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             tile_start_i,
    // Stored coefficients of the current block k
    input  logic [     10:0] stored_i,
    // Block k is taken, and block k + 1 becomes current
    input  logic             step_i,
    output logic [LAG_W-1:0] lag_o
);

  `include "scp_assert.svh"

  localparam int unsigned SumW = $clog2(LAG_COEFS + 1);

  // sum_q[m] holds the stored coefficients of blocks k - m to k - 1, capped at LAG_COEFS. Only
  // the comparison with LAG_COEFS matters, so the cap keeps every sum exact for it.
  logic [LAG_MAX-1:1][SumW-1:0] sum_q;
  logic [LAG_W-1:0] prev_q;

  logic [SumW-1:0] own;
  logic [LAG_MAX:1][SumW-1:0] window;
  logic [LAG_W-1:0] fit;
  logic [LAG_W-1:0] floor;

  assign own = (stored_i >= 11'(LAG_COEFS)) ? SumW'(LAG_COEFS) : SumW'(stored_i);

  always_comb begin
    window[1] = own;
    for (int d = 2; d <= LAG_MAX; d++) begin
      logic [SumW:0] total;
      total = {1'b0, own} + {1'b0, sum_q[d-1]};
      window[d] = (total >= (SumW + 1)'(LAG_COEFS)) ? SumW'(LAG_COEFS) : total[SumW-1:0];
    end
    fit = LAG_W'(LAG_MAX);
    for (int d = LAG_MAX - 1; d >= LAG_MIN; d--) begin
      if (window[d] == SumW'(LAG_COEFS)) begin
        fit = LAG_W'(d);
      end
    end
  end

  assign floor = prev_q - 1'b1;
  assign lag_o = (fit > floor) ? fit : floor;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q  <= {(LAG_MAX - 1) {SumW'(LAG_COEFS)}};
      prev_q <= LAG_W'(LAG_MIN);
    end else if (tile_start_i) begin
      sum_q  <= {(LAG_MAX - 1) {SumW'(LAG_COEFS)}};
      prev_q <= LAG_W'(LAG_MIN);
    end else if (step_i) begin
      for (int m = 1; m < LAG_MAX; m++) begin
        sum_q[m] <= window[m];
      end
      prev_q <= lag_o;
    end
  end

  `SCP_ASSERT(lag_in_range, step_i |-> lag_o >= LAG_W'(LAG_MIN) && lag_o <= LAG_W'(LAG_MAX))
  // The lag grows by one block at most, so the block whose retirement it names never moves back,
  // and shrinks by one at most, so that block moves on by two at most
  `SCP_ASSERT(lag_grows_by_one, step_i |-> lag_o <= prev_q + 1'b1)
  `SCP_ASSERT(lag_shrinks_by_one, step_i |-> lag_o + 1'b1 >= prev_q)
  `SCP_ASSERT_KNOWN(step_known, step_i)
  `SCP_ASSERT_KNOWN(lag_known, step_i ? lag_o : '0)
  `SCP_COVER(lag_longest, step_i && lag_o == LAG_W'(LAG_MAX))
  `SCP_COVER(lag_held_by_floor, step_i && fit < floor)
  `SCP_COVER(lag_between, step_i && lag_o > LAG_W'(LAG_MIN) && lag_o < LAG_W'(LAG_MAX))

endmodule
