// Register slice

module scp_reg_slice #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  `include "scp_assert.svh"

  logic full_q;
  logic [WIDTH-1:0] data_q;
  logic take;
  logic stalled;

  // Take a word only while empty. Both ready and valid then come from the flop, so no
  // path passes the slice, at the cost of one transfer every second cycle.
  assign in_ready_o  = !full_q;
  assign out_valid_o = full_q;
  assign out_data_o  = data_q;
  assign take        = in_valid_i && in_ready_o;
  assign stalled     = out_valid_o && !out_ready_i && !flush_i;

  // Track the held word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else if (flush_i) begin
      full_q <= 1'b0;
    end else if (take) begin
      full_q <= 1'b1;
    end else if (out_ready_i) begin
      full_q <= 1'b0;
    end
  end

  // Hold the payload
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= '0;
    end else if (take) begin
      data_q <= in_data_i;
    end
  end

  `SCP_ASSERT(out_hold, stalled |=> out_valid_o && $stable(out_data_o))
  `SCP_COVER(held_word, stalled)
  `SCP_COVER(flushed_word, out_valid_o && flush_i)

endmodule
