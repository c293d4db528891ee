// Trellis survivor and level store

module scp_tcq_trellis_store
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::*;
#(
    parameter int unsigned FWD_BLOCKS   = 4,
    parameter int unsigned LEVEL_BLOCKS = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           tile_start_i,
    input  logic                           surv_we_i,
    input  logic        [ SURV_ADDR_W-1:0] surv_waddr_i,
    input  surv_word_t                     surv_wdata_i,
    input  logic                           surv_re_i,
    input  logic        [ SURV_ADDR_W-2:0] surv_raddr_i,
    output surv_word_t  [             1:0] surv_rdata_o,
    input  logic                           fwd_valid_i,
    input  fwd_done_t                      fwd_i,
    output logic                           fwd_valid_o,
    input  logic                           fwd_ready_i,
    output fwd_done_t                      fwd_o,
    input  logic                           base_valid_i,
    input  logic        [ POOL_ADDR_W-1:0] base_i,
    output logic                           base_valid_o,
    input  logic                           base_ready_i,
    output logic        [ POOL_ADDR_W-1:0] base_o,
    input  logic                           level_we_i,
    input  logic        [ POOL_ADDR_W-1:0] level_waddr_i,
    input  logic        [GROUP_WORD_W-1:0] level_wdata_i,
    input  logic                           ts_we_i,
    input  logic        [ POOL_ADDR_W-1:0] ts_waddr_i,
    input  logic        [GROUP_WORD_W-1:0] ts_wdata_i,
    input  logic                           level_re_i,
    input  logic        [ POOL_ADDR_W-1:0] level_raddr_i,
    output logic        [GROUP_WORD_W-1:0] level_rdata_o,
    input  logic                           trace_valid_i,
    input  trace_done_t                    trace_i,
    output logic                           done_valid_o,
    input  logic                           done_ready_i,
    output trace_done_t                    done_o
);

  `include "scp_assert.svh"

  // Survivor banks of the even and the odd words, so that the traceback reads two steps a cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_survivors
    scp_ram_1r1w #(
        .DEPTH(SURV_WORDS / 2),
        .WIDTH($bits(surv_word_t))
    ) u_survivors (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (surv_we_i && (surv_waddr_i[0] == bank[0])),
        .waddr_i(surv_waddr_i[SURV_ADDR_W-1:1]),
        .wdata_i(surv_wdata_i),
        .re_i   (surv_re_i),
        .raddr_i(surv_raddr_i),
        .rdata_o(surv_rdata_o[bank])
    );
  end

  // Forward results wait here for the traceback
  logic                            fwd_in_ready;
  logic [$clog2(FWD_BLOCKS+1)-1:0] unused_fwd_count;

  scp_fifo #(
      .DEPTH(FWD_BLOCKS),
      .WIDTH($bits(fwd_done_t))
  ) u_fwd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (fwd_valid_i),
      .in_ready_o (fwd_in_ready),
      .in_data_i  (fwd_i),
      .out_valid_o(fwd_valid_o),
      .out_ready_i(fwd_ready_i),
      .out_data_o (fwd_o),
      .count_o    (unused_fwd_count)
  );

  // Level bases of trellis blocks, given by the output in block order, for the traceback
  logic                              base_in_ready;
  logic [$clog2(FWD_BLOCKS+1)-1:0]   unused_base_count;

  scp_fifo #(
      .DEPTH(FWD_BLOCKS),
      .WIDTH(POOL_ADDR_W)
  ) u_base_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (base_valid_i),
      .in_ready_o (base_in_ready),
      .in_data_i  (base_i),
      .out_valid_o(base_valid_o),
      .out_ready_i(base_ready_i),
      .out_data_o (base_o),
      .count_o    (unused_base_count)
  );

  // Level buffer: a ring of group words, allocated by the output in block order. The traceback
  // writes trellis blocks and the output transform-skip groups, the traceback first.
  logic                    level_we;
  logic [ POOL_ADDR_W-1:0] level_waddr;
  logic [GROUP_WORD_W-1:0] level_wdata;

  assign level_we = level_we_i || ts_we_i;
  assign level_waddr = level_we_i ? level_waddr_i : ts_waddr_i;
  assign level_wdata = level_we_i ? level_wdata_i : ts_wdata_i;

  scp_ram_1r1w #(
      .DEPTH(POOL_WORDS),
      .WIDTH(GROUP_WORD_W)
  ) u_levels (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (level_we),
      .waddr_i(level_waddr),
      .wdata_i(level_wdata),
      .re_i   (level_re_i),
      .raddr_i(level_raddr_i),
      .rdata_o(level_rdata_o)
  );

  // Every block holding level words has a place here, so the traceback never waits on it
  logic                              done_in_ready;
  logic [$clog2(LEVEL_BLOCKS+1)-1:0] unused_done_count;

  scp_fifo #(
      .DEPTH(LEVEL_BLOCKS),
      .WIDTH($bits(trace_done_t))
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (tile_start_i),
      .in_valid_i (trace_valid_i),
      .in_ready_o (done_in_ready),
      .in_data_i  (trace_i),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_o),
      .count_o    (unused_done_count)
  );

  `SCP_ASSERT(fwd_room, fwd_valid_i |-> fwd_in_ready)
  `SCP_ASSERT(done_room, trace_valid_i |-> done_in_ready)
  `SCP_ASSERT(base_room, base_valid_i |-> base_in_ready)
  `SCP_ASSERT(one_level_write, !(level_we_i && ts_we_i))

  // The forward pass of a later block never writes a word that the traceback reads
  `SCP_ASSERT(surv_no_overwrite,
              surv_we_i && surv_re_i |-> surv_waddr_i[SURV_ADDR_W-1:1] != surv_raddr_i)
  `SCP_COVER(trace_overlaps_forward, surv_we_i && surv_re_i)

endmodule
