// Synchronous FIFO with flop storage

module scp_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [WIDTH-1:0]  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [WIDTH-1:0]  out_data_o,
    output logic [CountW-1:0] count_o
);

`include "scp_assert.svh"

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PtrW-1:0] rd_ptr_q, rd_ptr_d;
  logic [PtrW-1:0] wr_ptr_q, wr_ptr_d;
  logic [CountW-1:0] count_q, count_d;
  logic push, pop;

  assign in_ready_o = (count_q != CountW'(DEPTH));
  assign out_valid_o = (count_q != '0);
  // Select the head by compare, so that no read passes the last entry of a depth short of 2^n
  always_comb begin
    out_data_o = mem_q[0];
    for (int entry = 1; entry < DEPTH; entry++) begin
      if (32'(rd_ptr_q) == entry) begin
        out_data_o = mem_q[entry];
      end
    end
  end

  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Advance pointers
  always_comb begin
    rd_ptr_d = rd_ptr_q;
    wr_ptr_d = wr_ptr_q;
    count_d = count_q;
    if (push) begin
      wr_ptr_d = (32'(wr_ptr_q) == DEPTH - 1) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = (32'(rd_ptr_q) == DEPTH - 1) ? '0 : rd_ptr_q + 1'b1;
    end
    count_d = count_q + CountW'(push) - CountW'(pop);
    if (flush_i) begin
      rd_ptr_d = '0;
      wr_ptr_d = '0;
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q <= count_d;
    end
  end

  // Store data
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  `SCP_ASSERT(count_bound, count_q <= CountW'(DEPTH))
  `SCP_ASSERT_HANDSHAKE(in_hs, in_valid_i && !flush_i, in_ready_o, in_data_i)

endmodule
