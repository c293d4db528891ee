// Reverse diagonal scan step over the group array

module scp_tcq_scan_step (
    input  logic [1:0] width_log_i,
    input  logic [1:0] height_log_i,
    input  logic [2:0] x_i,
    input  logic [2:0] y_i,
    output logic [2:0] x_o,
    output logic [2:0] y_o
);

  logic [2:0] x_max;
  logic [2:0] y_max;
  logic [3:0] diagonal;
  logic [3:0] x_start;

  assign x_max = 3'((4'd1 << width_log_i) - 4'd1);
  assign y_max = 3'((4'd1 << height_log_i) - 4'd1);
  assign diagonal = {1'b0, x_i} + {1'b0, y_i} - 4'd1;
  assign x_start = (diagonal > {1'b0, x_max}) ? {1'b0, x_max} : diagonal;

  // Move down-left along the diagonal, else to the right end of the one before
  always_comb begin
    if (x_i != '0 && y_i != y_max) begin
      x_o = x_i - 3'd1;
      y_o = y_i + 3'd1;
    end else begin
      x_o = x_start[2:0];
      y_o = 3'(diagonal - x_start);
    end
  end

endmodule
