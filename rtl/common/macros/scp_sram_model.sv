// One-port SRAM macro model

module scp_sram_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

`include "scp_assert.svh"

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  // Read, or lose the output
  // The Liberty model does not define the output after a write or an idle edge, so it
  // turns to X here.
  always_ff @(posedge clk_i) begin
    if (ce_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;

  `SCP_ASSERT_KNOWN(ce_known, ce_i, clk_i, 1'b1)
  `SCP_ASSERT_KNOWN(we_known, ce_i && we_i, clk_i, 1'b1)
  `SCP_ASSERT(addr_in_range, ce_i |-> (32'(addr_i) < DEPTH), clk_i, 1'b1)

endmodule
