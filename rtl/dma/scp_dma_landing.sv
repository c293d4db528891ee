// Read landing buffer

module scp_dma_landing #(
    parameter  int unsigned AXI_DATA_W = 128,
    parameter  int unsigned LAND_BEATS = 128,
    localparam int unsigned IdxW       = $clog2(LAND_BEATS),
    localparam int unsigned Words      = AXI_DATA_W / 64,
    localparam int unsigned WordSelW   = (Words > 1) ? $clog2(Words) : 1,
    localparam int unsigned LenW       = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Range start
    input logic                open_i,
    input logic [WordSelW-1:0] start_word_i,

    // Space reservation at burst issue
    input  logic            reserve_i,
    input  logic [LenW-1:0] reserve_beats_i,
    output logic [  IdxW:0] free_o,
    output logic [IdxW-1:0] base_o,

    // Returned beats
    input logic                  we_i,
    input logic [      IdxW-1:0] waddr_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic                  werr_i,

    // Drain in issue order, one 8-byte word at a time
    output logic        word_valid_o,
    output logic [63:0] word_o,
    output logic        word_err_o,
    input  logic        word_take_i,
    output logic        empty_o
);

  `include "scp_assert.svh"

  logic [IdxW:0] reserve_q;
  logic [IdxW:0] drain_q;
  logic [IdxW:0] used;
  logic [LAND_BEATS-1:0] filled_q;
  logic [LAND_BEATS-1:0] filled_d;
  logic beat_valid_q;
  logic first_q;
  logic [WordSelW-1:0] start_word_q;
  logic [WordSelW-1:0] word_idx_q;
  logic word_last;
  logic load;
  logic [AXI_DATA_W-1:0] rdata;
  logic [LAND_BEATS-1:0] err_q;
  logic beat_err_q;

  assign used = reserve_q - drain_q;
  assign free_o = (IdxW + 1)'(LAND_BEATS) - used;
  assign base_o = reserve_q[IdxW-1:0];

  // Fetch the next beat as the current one empties
  assign word_last = (word_idx_q == WordSelW'(Words - 1));
  assign load = filled_q[drain_q[IdxW-1:0]] && !flush_i
      && (!beat_valid_q || (word_take_i && word_last));

  scp_ram_1r1w #(
      .DEPTH(LAND_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (load),
      .raddr_i(drain_q[IdxW-1:0]),
      .rdata_o(rdata)
  );

  // Keep read errors in flops so that the RAM keeps the bus width
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      err_q[waddr_i] <= werr_i;
    end
    if (load) begin
      beat_err_q <= err_q[drain_q[IdxW-1:0]];
    end
  end

  // Track filled places
  always_comb begin
    filled_d = filled_q;
    if (we_i) begin
      filled_d[waddr_i] = 1'b1;
    end
    if (load) begin
      filled_d[drain_q[IdxW-1:0]] = 1'b0;
    end
    if (flush_i) begin
      filled_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q     <= '0;
      reserve_q    <= '0;
      drain_q      <= '0;
      beat_valid_q <= 1'b0;
      first_q      <= 1'b0;
      start_word_q <= '0;
      word_idx_q   <= '0;
    end else begin
      filled_q <= filled_d;
      if (flush_i) begin
        reserve_q    <= '0;
        drain_q      <= '0;
        beat_valid_q <= 1'b0;
        first_q      <= 1'b0;
      end else begin
        if (reserve_i) begin
          reserve_q <= reserve_q + (IdxW + 1)'(reserve_beats_i);
        end
        if (load) begin
          drain_q      <= drain_q + 1'b1;
          beat_valid_q <= 1'b1;
          first_q      <= 1'b0;
          word_idx_q   <= first_q ? start_word_q : '0;
        end else if (word_take_i) begin
          beat_valid_q <= !word_last;
          word_idx_q   <= word_idx_q + 1'b1;
        end
        if (open_i) begin
          first_q      <= 1'b1;
          start_word_q <= start_word_i;
        end
      end
    end
  end

  assign word_valid_o = beat_valid_q;
  assign word_o = rdata[64*word_idx_q+:64];
  assign word_err_o = beat_err_q;
  assign empty_o = (used == '0) && !beat_valid_q;

`ifndef SYNTHESIS
  logic [IdxW-1:0] write_offset;
  assign write_offset = waddr_i - drain_q[IdxW-1:0];

  `SCP_ASSERT(landing_no_overflow, used <= (IdxW + 1)'(LAND_BEATS))
  `SCP_ASSERT(reserve_fits, reserve_i |-> ((IdxW + 1)'(reserve_beats_i) <= free_o))
  `SCP_ASSERT(write_once, we_i && !flush_i |-> !filled_q[waddr_i])
  `SCP_ASSERT(write_in_reserved_window, we_i && !flush_i |-> ((IdxW + 1)'(write_offset) < used))
  `SCP_ASSERT(take_needs_word, word_take_i |-> word_valid_o)
  `SCP_ASSERT(open_when_empty, open_i |-> empty_o)
  `SCP_ASSERT_KNOWN(word_known, word_valid_o ? word_o : '0)
`endif

endmodule
