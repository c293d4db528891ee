// One-port RAM wrapper

module scp_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

`include "scp_assert.svh"

  // Map to macros in synthesis, but keep the behavioural array for proofs
  // SCP_MACRO_SIM selects the macros in simulation, with the models of rtl/common/macros.
`ifdef SYNTHESIS
`ifndef FORMAL
`define SCP_RAM_1P_MACROS
`endif
`elsif SCP_MACRO_SIM
`define SCP_RAM_1P_MACROS
`endif

`ifdef SCP_RAM_1P_MACROS
  localparam int unsigned FlopMaxBits = 4096;

  // Macro sizes and areas, in units of 0.01 square micrometres
  localparam int unsigned NumMacros = 5;
  localparam int unsigned MacroDepths[NumMacros] = '{2048, 256, 64, 128, 256};
  localparam int unsigned MacroWidths[NumMacros] = '{39, 256, 256, 64, 32};
  localparam int unsigned MacroAreas[NumMacros] = '{338698, 279300, 155610, 36115, 35112};

  // Pick the macro with the least tiled area
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    int unsigned best_area = 0;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      int unsigned area;
      area = ((DEPTH + MacroDepths[m] - 1) / MacroDepths[m]) *
          ((WIDTH + MacroWidths[m] - 1) / MacroWidths[m]) * MacroAreas[m];
      if (m == 0 || area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FlopMaxBits) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic unused_rst;

    assign unused_rst = rst_ni;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    localparam int unsigned MacroIndex = pick_macro();
    localparam int unsigned MacroDepth = MacroDepths[MacroIndex];
    localparam int unsigned MacroWidth = MacroWidths[MacroIndex];
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [   RowW-1:0]           row;
    logic [   RowW-1:0]           row_q;
    logic                         fresh_q;
    logic [  WIDTH-1:0]           held_q;
    logic [   PadW-1:0]           wdata_pad;
    logic [2**RowW-1:0][PadW-1:0] tile_rdata;
    logic [   PadW-1:0]           row_rdata;
    logic                         unused_rst;

    assign unused_rst = rst_ni;

    if (Rows > 1) begin : g_rows
      assign row = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign row = '0;
    end

    assign wdata_pad = PadW'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    // Tie off missing rows
    // Rows past the last macro read as zero, so the row select has no index past the end.
    for (genvar r = Rows; r < 2 ** RowW; r++) begin : g_no_row
      assign tile_rdata[r] = '0;
    end

    // Tile the macros
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;

      assign ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (MacroIndex == 0) begin : g_ram2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(MacroAddrW'(addr_i)),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroIndex == 1) begin : g_ram256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(MacroAddrW'(addr_i)),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroIndex == 2) begin : g_ram64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(MacroAddrW'(addr_i)),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroIndex == 3) begin : g_ram128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(MacroAddrW'(addr_i)),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_ram256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(MacroAddrW'(addr_i)),
              .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Hold read data between reads
    // A write or an idle edge leaves the macro outputs undefined, so the last word read is
    // copied into held_q before the macro can lose it. fresh_q has no reset, so that a read
    // issued before a reset still returns its word.
    always_ff @(posedge clk_i) begin
      fresh_q <= req_i && !we_i;
    end

    always_ff @(posedge clk_i) begin
      if (fresh_q) begin
        held_q <= rdata_o;
      end
    end

    assign row_rdata = tile_rdata[row_q];
    assign rdata_o   = fresh_q ? row_rdata[WIDTH-1:0] : held_q;

    if (PadW > WIDTH) begin : g_pad
      logic [PadW-WIDTH-1:0] unused_pad;

      assign unused_pad = row_rdata[PadW-1:WIDTH];
    end
  end

  `SCP_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < DEPTH))
`else
  // Behavioral model: registered read, a write returns no data
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  `SCP_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < DEPTH))
`endif
`undef SCP_RAM_1P_MACROS

endmodule
