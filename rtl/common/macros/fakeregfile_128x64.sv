// ASAP7 fakeregfile_128x64 model

module fakeregfile_128x64 #(
    localparam int unsigned Words = 128,
    localparam int unsigned Bits  = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [ Bits-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [ Bits-1:0] wdata_in,
    input  logic [ Bits-1:0] wmask_in
);

`include "scp_assert.svh"

scp_regfile_model #(
      .DEPTH(Words),
      .WIDTH(Bits)
  ) u_model (
      .rclk_i (rclk),
      .ren_i  (ren_in),
      .raddr_i(raddr_in),
      .rdata_o(rdata_out),
      .wclk_i (wclk),
      .wen_i  (wen_in),
      .waddr_i(waddr_in),
      .wdata_i(wdata_in),
      .wmask_i(wmask_in)
  );

endmodule
