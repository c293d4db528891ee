// ASAP7 fakeram7_64x256 model

module fakeram7_64x256 #(
    localparam int unsigned Words = 64,
    localparam int unsigned Bits  = 256,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [ Bits-1:0] wd_in,
    output logic [ Bits-1:0] rd_out
);

`include "scp_assert.svh"

scp_sram_model #(
      .DEPTH(Words),
      .WIDTH(Bits)
  ) u_model (
      .clk_i  (clk),
      .ce_i   (ce_in),
      .we_i   (we_in),
      .addr_i (addr_in),
      .wdata_i(wd_in),
      .rdata_o(rd_out)
  );

endmodule
