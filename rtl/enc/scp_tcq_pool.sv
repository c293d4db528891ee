// Quantizer input pool

module scp_tcq_pool
  import scp_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    row_we_i,
    input  logic [             1:0] row_bank_i,
    input  logic [ POOL_ADDR_W-1:0] row_addr_i,
    input  logic [  ROW_WORD_W-1:0] row_data_i,
    input  logic                    group_re_i,
    input  logic [ POOL_ADDR_W-1:0] group_addr_i,
    output logic [GROUP_WORD_W-1:0] group_data_o,
    input  logic                    max_we_i,
    input  logic [ POOL_ADDR_W-1:0] max_waddr_i,
    input  logic [            31:0] max_wdata_i,
    input  logic                    max_re_i,
    input  logic [ POOL_ADDR_W-1:0] max_raddr_i,
    output logic [            31:0] max_rdata_o
);

  `include "scp_assert.svh"

  // One bank per row of a group
  for (genvar bank = 0; bank < 4; bank++) begin : gen_bank
    scp_ram_1r1w #(
        .DEPTH(POOL_WORDS),
        .WIDTH(ROW_WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (row_we_i && (row_bank_i == 2'(bank))),
        .waddr_i(row_addr_i),
        .wdata_i(row_data_i),
        .re_i   (group_re_i),
        .raddr_i(group_addr_i),
        .rdata_o(group_data_o[bank*ROW_WORD_W+:ROW_WORD_W])
    );
  end

  // Weighted group maxima
  scp_ram_1r1w #(
      .DEPTH(POOL_WORDS),
      .WIDTH(32)
  ) u_max_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (max_we_i),
      .waddr_i(max_waddr_i),
      .wdata_i(max_wdata_i),
      .re_i   (max_re_i),
      .raddr_i(max_raddr_i),
      .rdata_o(max_rdata_o)
  );

  `SCP_ASSERT_KNOWN(row_we_known, row_we_i)
  `SCP_ASSERT_KNOWN(group_re_known, group_re_i)
  `SCP_ASSERT_KNOWN(max_we_known, max_we_i)

endmodule
