// Quantizer group map copy

module scp_tcq_map
  import scp_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   we_i,
    input  logic [ MAP_ADDR_W-1:0] waddr_i,
    input  logic [POOL_ADDR_W-1:0] wdata_i,
    input  logic [ MAP_ADDR_W-1:0] raddr_i,
    output logic [POOL_ADDR_W-1:0] rdata_o
);

  `include "scp_assert.svh"

  localparam int unsigned MapDepth = 2 * POOL_WORDS;

  logic [POOL_ADDR_W-1:0] map_q[MapDepth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      map_q[waddr_i] <= wdata_i;
    end
  end

  assign rdata_o = map_q[raddr_i];

  `SCP_ASSERT_KNOWN(we_known, we_i)
  `SCP_ASSERT_KNOWN(waddr_known, we_i ? waddr_i : '0)

  if (MapDepth != 2 ** MAP_ADDR_W) begin : gen_depth_check
    $error("map depth %0d does not fill its address", MapDepth);
  end

endmodule
