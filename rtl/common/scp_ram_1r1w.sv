// One-read one-write RAM wrapper

module scp_ram_1r1w #(
    parameter  int unsigned DEPTH = 128,
    parameter  int unsigned WIDTH = 64,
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

  // Map to macros in synthesis, but keep the behavioural array for proofs
  // SCP_MACRO_SIM selects the macros in simulation, with the models of rtl/common/macros.
`ifdef SYNTHESIS
`ifndef FORMAL
  `define SCP_RAM_1R1W_MACROS
`endif
`elsif SCP_MACRO_SIM
  `define SCP_RAM_1R1W_MACROS
`endif

`ifdef SCP_RAM_1R1W_MACROS
  localparam int unsigned FlopMaxBits = 4096;

  // Tile choice by total macro area, in units of 0.01 square micrometres
  function automatic int unsigned tile_area(int unsigned macro_depth, int unsigned macro_width,
                                            int unsigned macro_area);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width) *
        macro_area;
  endfunction

  if (DEPTH * WIDTH <= FlopMaxBits) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic unused_rst;

    assign unused_rst = rst_ni;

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
  end else begin : g_macro
    // Leave out the 128x64 register file
    // The router left spacing faults along its pin edge that wider halos and lower utilization
    // did not clear in every layout, so 128-word arrays take two rows of 64x64 files.
    localparam int unsigned Area64x64 = tile_area(64, 64, 23408);
    localparam int unsigned Area32x46 = tile_area(32, 46, 10214);
    localparam int unsigned MacroDepth = (Area64x64 <= Area32x46) ? 64 : 32;
    localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic                         wr_valid_q;
    logic [  AddrW-1:0]           wr_addr_q;
    logic [  WIDTH-1:0]           wr_data_q;
    logic [   PadW-1:0]           wr_data_pad;
    logic [   RowW-1:0]           wr_row;
    logic [   RowW-1:0]           rd_row;
    logic [   RowW-1:0]           rd_row_q;
    logic                         bypass;
    logic                         fresh_q;
    logic [  WIDTH-1:0]           held_q;
    logic [2**RowW-1:0][PadW-1:0] tile_rdata;
    logic [   PadW-1:0]           row_rdata;
    logic [   Rows-1:0]           row_wen;
    logic                         unused_rst;

    assign unused_rst = rst_ni;

    // Delay each write by one cycle
    // The macros leave a read of the word being written on the same edge undefined. Writes
    // land one cycle late, and a read that hits the waiting write takes it from the register
    // and ignores the macro, which keeps the old-data rule of the behavioural model.
    // wr_valid_q has no reset, because a reset must never undo a write that the wrapper has
    // sampled. It loads we_i on every edge, so it is known after the first edge in reset.
    always_ff @(posedge clk_i) begin
      wr_valid_q <= we_i;
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        wr_addr_q <= waddr_i;
        wr_data_q <= wdata_i;
      end
    end

    assign bypass = wr_valid_q && (wr_addr_q == raddr_i);
    assign wr_data_pad = PadW'(wr_data_q);

    // Decode rows
    if (Rows > 1) begin : g_rows
      assign wr_row = wr_addr_q[AddrW-1:MacroAddrW];
      assign rd_row = raddr_i[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rd_row_q <= rd_row;
      end
    end

    // Tie off missing rows
    // Rows past the last macro read as zero, so the row select has no index past the end.
    for (genvar r = Rows; r < 2 ** RowW; r++) begin : g_no_row
      assign tile_rdata[r] = '0;
    end

    // Tile the macros
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = wr_valid_q && (wr_row == RowW'(r));
      assign ren = re_i && (rd_row == RowW'(r));
      assign row_wen[r] = wen;

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (MacroDepth == 64) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (MacroAddrW'(raddr_i)),
              .rdata_out(tile_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (MacroAddrW'(wr_addr_q)),
              .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (MacroAddrW'(raddr_i)),
              .rdata_out(tile_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (MacroAddrW'(wr_addr_q)),
              .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    // Hold read data between reads
    // The macro outputs are not defined after an edge without a read, so the word on rdata_o
    // is copied into held_q before the macro can lose it. fresh_q has no reset, so that a read
    // issued before a reset still returns its word to a read-modify-write in flight.
    always_ff @(posedge clk_i) begin
      fresh_q <= re_i && !bypass;
    end

    always_ff @(posedge clk_i) begin
      if (re_i && bypass) begin
        held_q <= wr_data_q;
      end else if (fresh_q) begin
        held_q <= rdata_o;
      end
    end

    assign row_rdata = tile_rdata[rd_row_q];
    assign rdata_o   = fresh_q ? row_rdata[WIDTH-1:0] : held_q;

    if (PadW > WIDTH) begin : g_pad
      logic [PadW-WIDTH-1:0] unused_pad;

      assign unused_pad = row_rdata[PadW-1:WIDTH];
    end

    // Check through reset that every sampled write reaches exactly one row
    // The data is compared with ===, because a merged word can carry unwritten bits.
    `SCP_ASSERT(write_reaches_macro, we_i |=> $onehot(row_wen) && (wr_addr_q == $past(waddr_i)),
                clk_i, 1'b1)
    `SCP_ASSERT(write_data_kept, we_i |=> (wr_data_q === $past(wdata_i)), clk_i, 1'b1)
  end

  `SCP_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < DEPTH))
  `SCP_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < DEPTH))
`else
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
`endif
  `undef SCP_RAM_1R1W_MACROS

endmodule
