// RAM-backed FIFO with registered head

module scp_dma_ram_fifo #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned SIDE_W = 1,
    localparam int unsigned IdxW   = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ WIDTH-1:0] in_data_i,
    input  logic [SIDE_W-1:0] in_side_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ WIDTH-1:0] out_data_o,
    output logic [SIDE_W-1:0] out_side_o,
    output logic              empty_o
);

  `include "scp_assert.svh"

  logic [IdxW:0] wr_ptr_q;
  logic [IdxW:0] rd_ptr_q;
  logic [IdxW:0] stored;
  logic          head_valid_q;
  logic          push;
  logic          load;

  assign stored = wr_ptr_q - rd_ptr_q;
  assign in_ready_o = (stored != (IdxW + 1)'(DEPTH));
  assign push = in_valid_i && in_ready_o;

  // Refill the head register in the cycle it is taken
  assign load = (stored != '0) && (!head_valid_q || out_ready_i);

  scp_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push),
      .waddr_i(wr_ptr_q[IdxW-1:0]),
      .wdata_i(in_data_i),
      .re_i   (load),
      .raddr_i(rd_ptr_q[IdxW-1:0]),
      .rdata_o(out_data_o)
  );

  // Keep the side bits in flops so that the RAM keeps the bus width
  logic [DEPTH-1:0][SIDE_W-1:0] side_q;
  logic [SIDE_W-1:0] head_side_q;

  always_ff @(posedge clk_i) begin
    if (push) begin
      side_q[wr_ptr_q[IdxW-1:0]] <= in_side_i;
    end
    if (load) begin
      head_side_q <= side_q[rd_ptr_q[IdxW-1:0]];
    end
  end

  assign out_side_o = head_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (load) begin
        rd_ptr_q     <= rd_ptr_q + 1'b1;
        head_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  assign out_valid_o = head_valid_q;
  assign empty_o = (stored == '0) && !head_valid_q;

  `SCP_ASSERT(fill_bound, stored <= (IdxW + 1)'(DEPTH))
  `SCP_ASSERT_HANDSHAKE(in_hs, in_valid_i, in_ready_o, {in_side_i, in_data_i})
  `SCP_ASSERT_HANDSHAKE(out_hs, out_valid_o, out_ready_i, {out_side_o, out_data_o})

endmodule
