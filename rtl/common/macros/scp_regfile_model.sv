// Register file macro model

module scp_regfile_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             rclk_i,
    input  logic             ren_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o,
    input  logic             wclk_i,
    input  logic             wen_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic [WIDTH-1:0] wmask_i
);

`include "scp_assert.svh"

  logic [WIDTH-1:0] mem_q     [DEPTH];
  logic [WIDTH-1:0] rdata_q;
  logic             collision;

  // Write the masked bits
  always_ff @(posedge wclk_i) begin
    if (wen_i) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  // Read, or lose the output
  // The Liberty model defines neither a read of the word being written on the same edge nor
  // the output after an edge without a read. Both give X here, so a design that relies on
  // either shows it in simulation.
  assign collision = wen_i && (waddr_i == raddr_i);

  always_ff @(posedge rclk_i) begin
    if (ren_i && !collision) begin
      rdata_q <= mem_q[raddr_i];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;

  `SCP_ASSERT_KNOWN(ren_known, ren_i, rclk_i, 1'b1)
  // Check the write enable from the third write edge on
  // The wrappers' delayed write has no reset, so its enable is unknown until the first edges
  // after power-up have loaded it, as in the macro.
  /* verilator lint_off PROCASSINIT */
  int unsigned write_edges = 0;
  /* verilator lint_on PROCASSINIT */
  logic        write_settled;

  always @(posedge wclk_i) begin
    if (write_edges < 3) write_edges <= write_edges + 1;
  end

  assign write_settled = (write_edges >= 3);

  `SCP_ASSERT(wen_known, write_settled |-> !$isunknown(wen_i), wclk_i, 1'b1)
  `SCP_ASSERT(raddr_in_range, ren_i |-> (32'(raddr_i) < DEPTH), rclk_i, 1'b1)
  `SCP_ASSERT(waddr_in_range, wen_i |-> (32'(waddr_i) < DEPTH), wclk_i, 1'b1)

endmodule
