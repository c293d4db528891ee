// One-read one-write RAM wrapper

module scp_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

`include "scp_assert.svh"

  // Behavioral model: registered read, read-during-write returns old data
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  `SCP_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < DEPTH))
  `SCP_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < DEPTH))

endmodule
