// Cover points of the cap check and tail escape

module scp_tb_cover_cap
  import scp_pkg::WBOUND_W;
#(
    parameter int unsigned NEED_W  = 40,
    parameter int unsigned COUNT_W = 32
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               pop_i,
    input logic               fits_i,
    input logic               escaped_i,
    input logic [COUNT_W-1:0] popped_i,
    // Room left for the compared bound, and the bound, a cycle before fits_i
    input logic signed [NEED_W+1:0] room_i,
    input logic [WBOUND_W-1:0] bound_i
);

  // Margin of the check that fits_i gives, kept in step with it
  logic signed [NEED_W+2:0] margin_q;
  always_ff @(posedge clk_i) margin_q <= (NEED_W + 3)'(room_i) - (NEED_W + 3)'(bound_i);

  logic escape_now;
  assign escape_now = pop_i && !fits_i && !escaped_i;

  tail_escape_at_first_block :
  cover property (@(posedge clk_i) disable iff (!rst_ni) escape_now && popped_i == '0);
  tail_escape_mid_tile :
  cover property (@(posedge clk_i) disable iff (!rst_ni) escape_now && popped_i != '0);
  cap_check_exactly_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i && !escaped_i && margin_q == '0);
  cap_check_one_bit_over :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i && !escaped_i && margin_q == -1);

endmodule
