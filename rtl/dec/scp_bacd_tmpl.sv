// Decoder template store

module scp_bacd_tmpl
  import scp_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic [      2:0] width_log_i,
    input  logic [      2:0] height_log_i,
    input  logic             enter_i,
    input  logic [      2:0] enter_gx_i,
    input  logic [      2:0] enter_gy_i,
    input  logic             wr_i,
    input  logic [POS_W-1:0] wr_x_i,
    input  logic [POS_W-1:0] wr_y_i,
    input  logic [      2:0] wr_partial_i,
    input  logic [      6:0] wr_abs_i,
    input  logic [POS_W-1:0] cur_x_i,
    input  logic [POS_W-1:0] cur_y_i,
    output logic [      4:0] cur_partial_sum_o,
    output logic [      4:0] cur_excess_sum_o,
    output logic [      9:0] cur_abs_sum_o,
    input  logic [POS_W-1:0] next_x_i,
    input  logic [POS_W-1:0] next_y_i,
    output logic [      4:0] next_partial_sum_o,
    output logic [      4:0] next_excess_sum_o
);

  `include "scp_assert.svh"

  localparam int unsigned Side = 32;
  localparam int unsigned GroupSide = 8;
  localparam int unsigned Taps = 5;

  // Partial level (pass 1) and saturated absolute level per position
  logic [2:0] partial_q[Side*Side];
  logic [6:0] abs_q[Side*Side];
  logic [GroupSide*GroupSide-1:0] entered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
    end else if (clear_i) begin
      entered_q <= '0;
    end else if (enter_i) begin
      entered_q[{enter_gy_i, enter_gx_i}] <= 1'b1;
    end
  end

  // Zero a group on entry, then write decoded positions
  always_ff @(posedge clk_i) begin
    for (int y = 0; y < Side; y++) begin
      for (int x = 0; x < Side; x++) begin
        if (enter_i && (3'(y >> 2) == enter_gy_i) && (3'(x >> 2) == enter_gx_i)) begin
          partial_q[y*Side+x] <= '0;
          abs_q[y*Side+x] <= '0;
        end else if (wr_i && (POS_W'(y) == wr_y_i) && (POS_W'(x) == wr_x_i)) begin
          partial_q[y*Side+x] <= wr_partial_i;
          abs_q[y*Side+x] <= wr_abs_i;
        end
      end
    end
  end

  // Read one template position, zero outside the stored region or an unvisited group
  function automatic logic [9:0] tap(input logic [5:0] x, input logic [5:0] y,
                                     input logic [2:0] width_log, input logic [2:0] height_log,
                                     input logic [GroupSide*GroupSide-1:0] entered,
                                     input logic [2:0] partial, input logic [6:0] abs_level);
    logic in_region;
    in_region = ((x >> width_log) == '0) && ((y >> height_log) == '0) && entered[{y[4:2], x[4:2]}];
    return in_region ? {partial, abs_level} : '0;
  endfunction

  function automatic logic [4:0] excess(input logic [2:0] partial);
    return (partial > 3'd1) ? 5'(partial - 3'd1) : '0;
  endfunction

  logic [Taps-1:0][5:0] cur_tx, cur_ty, next_tx, next_ty;
  logic [Taps-1:0][9:0] cur_tap, next_tap;

  always_comb begin
    cur_tx = {6'(cur_x_i) + 6'd1, 6'(cur_x_i) + 6'd2, 6'(cur_x_i), 6'(cur_x_i), 6'(cur_x_i) + 6'd1};
    cur_ty = {6'(cur_y_i), 6'(cur_y_i), 6'(cur_y_i) + 6'd1, 6'(cur_y_i) + 6'd2, 6'(cur_y_i) + 6'd1};
    next_tx = {
      6'(next_x_i) + 6'd1, 6'(next_x_i) + 6'd2, 6'(next_x_i), 6'(next_x_i), 6'(next_x_i) + 6'd1
    };
    next_ty = {
      6'(next_y_i), 6'(next_y_i), 6'(next_y_i) + 6'd1, 6'(next_y_i) + 6'd2, 6'(next_y_i) + 6'd1
    };
    for (int k = 0; k < Taps; k++) begin
      cur_tap[k] = tap(
        cur_tx[k],
        cur_ty[k],
        width_log_i,
        height_log_i,
        entered_q,
        partial_q[{
          cur_ty[k][4:0], cur_tx[k][4:0]
        }],
        abs_q[{
          cur_ty[k][4:0], cur_tx[k][4:0]
        }]
      );
      next_tap[k] = tap(
        next_tx[k],
        next_ty[k],
        width_log_i,
        height_log_i,
        entered_q,
        partial_q[{
          next_ty[k][4:0], next_tx[k][4:0]
        }],
        abs_q[{
          next_ty[k][4:0], next_tx[k][4:0]
        }]
      );
    end
  end

  // Sum the template
  always_comb begin
    cur_partial_sum_o = '0;
    cur_excess_sum_o = '0;
    cur_abs_sum_o = '0;
    next_partial_sum_o = '0;
    next_excess_sum_o = '0;
    for (int k = 0; k < Taps; k++) begin
      cur_partial_sum_o += 5'(cur_tap[k][9:7]);
      cur_excess_sum_o += excess(cur_tap[k][9:7]);
      cur_abs_sum_o += 10'(cur_tap[k][6:0]);
      next_partial_sum_o += 5'(next_tap[k][9:7]);
      next_excess_sum_o += excess(next_tap[k][9:7]);
    end
  end

  logic unused_next_abs;
  always_comb begin
    unused_next_abs = 1'b0;
    for (int k = 0; k < Taps; k++) begin
      unused_next_abs ^= ^next_tap[k][6:0];
    end
  end

  `SCP_ASSERT(single_update,
              !(enter_i && wr_i && (wr_x_i[4:2] == enter_gx_i) && (wr_y_i[4:2] == enter_gy_i)))
  `SCP_ASSERT(partial_range, wr_i |-> wr_partial_i <= 3'd5)

endmodule
