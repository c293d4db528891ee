// Four-state trellis quantizer

module scp_tcq_trellis
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   tile_start_i,
    input  logic [BIT_DEPTH_W-1:0] bit_depth_i,
    input  logic                   tap_valid_i,
    input  tap_t                   tap_i,
    input  shadow_t                shadow_i,
    output logic                   shadow_merge_o,
    output logic [LAG_SLOT_W-1:0]  shadow_block_o,
    output logic                   shadow_second_o,
    output logic [31:0]            merged_o,
    input  logic                   take_i,
    input  logic [GROUP_IDX_W-1:0] take_group_i,
    output logic                   take_ok_o,
    input  logic                   quant_valid_i,
    output logic                   quant_ready_o,
    input  tq_item_t               quant_i,
    output logic                   item_valid_o,
    input  logic                   item_ready_i,
    output tq_item_t               item_o
);

  `include "scp_assert.svh"

  // Blocks between take and the end of their traceback, which bounds the forward results waiting
  localparam int unsigned BlocksInFlight = 4;

  // Blocks between their block item at the output and its issue, which bounds the traceback
  // results waiting
  localparam int unsigned LevelBlocks = 4;

  logic  step_valid;
  step_t step;

  scp_tcq_trellis_front u_front (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_start_i (tile_start_i),
      .bit_depth_i  (bit_depth_i),
      .tap_valid_i  (tap_valid_i),
      .tap_i        (tap_i),
      .shadow_i     (shadow_i),
      .merge_o      (shadow_merge_o),
      .merge_block_o (shadow_block_o),
      .merge_second_o(shadow_second_o),
      .merged_o      (merged_o),
      .step_valid_o (step_valid),
      .step_o       (step)
  );

  logic                   surv_we;
  logic [SURV_ADDR_W-1:0] surv_waddr;
  surv_word_t             surv_wdata;
  logic                   surv_re;
  logic [SURV_ADDR_W-2:0] surv_raddr;
  surv_word_t [1:0]       surv_rdata;
  logic                   fwd_valid;
  fwd_done_t              fwd;

  scp_tcq_trellis_acs u_acs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_start_i (tile_start_i),
      .step_valid_i (step_valid),
      .step_i       (step),
      .surv_we_o    (surv_we),
      .surv_waddr_o (surv_waddr),
      .surv_wdata_o (surv_wdata),
      .done_valid_o (fwd_valid),
      .done_o       (fwd)
  );

  // Forward results, survivor banks, level words and traceback results
  logic                    fwd_q_valid;
  logic                    fwd_q_ready;
  fwd_done_t               fwd_q;
  logic                    base_push;
  logic [POOL_ADDR_W-1:0]  base_in;
  logic                    base_valid;
  logic [POOL_ADDR_W-1:0]  base;
  logic                    level_take;
  logic                    surv_release;
  logic                    block_release;
  logic [SURV_ADDR_W:0]    surv_release_steps;
  logic                    level_we;
  logic [POOL_ADDR_W-1:0]  level_waddr;
  logic [GROUP_WORD_W-1:0] level_wdata;
  logic                    ts_we;
  logic [POOL_ADDR_W-1:0]  ts_waddr;
  logic [GROUP_WORD_W-1:0] ts_wdata;
  logic                    level_re;
  logic [POOL_ADDR_W-1:0]  level_raddr;
  logic [GROUP_WORD_W-1:0] level_rdata;
  logic                    trace_valid;
  trace_done_t             trace;
  logic                    done_q_valid;
  logic                    done_q_ready;
  trace_done_t             done_q;

  scp_tcq_trellis_store #(
      .FWD_BLOCKS  (BlocksInFlight),
      .LEVEL_BLOCKS(LevelBlocks)
  ) u_store (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .tile_start_i         (tile_start_i),
      .surv_we_i            (surv_we),
      .surv_waddr_i         (surv_waddr),
      .surv_wdata_i         (surv_wdata),
      .surv_re_i            (surv_re),
      .surv_raddr_i         (surv_raddr),
      .surv_rdata_o         (surv_rdata),
      .fwd_valid_i          (fwd_valid),
      .fwd_i                (fwd),
      .fwd_valid_o          (fwd_q_valid),
      .fwd_ready_i          (fwd_q_ready),
      .fwd_o                (fwd_q),
      .base_valid_i         (base_push),
      .base_i               (base_in),
      .base_valid_o         (base_valid),
      .base_ready_i         (level_take),
      .base_o               (base),
      .level_we_i           (level_we),
      .level_waddr_i        (level_waddr),
      .level_wdata_i        (level_wdata),
      .ts_we_i              (ts_we),
      .ts_waddr_i           (ts_waddr),
      .ts_wdata_i           (ts_wdata),
      .level_re_i           (level_re),
      .level_raddr_i        (level_raddr),
      .level_rdata_o        (level_rdata),
      .trace_valid_i        (trace_valid),
      .trace_i              (trace),
      .done_valid_o         (done_q_valid),
      .done_ready_i         (done_q_ready),
      .done_o               (done_q)
  );

  scp_tcq_trellis_trace u_trace (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_start_i      (tile_start_i),
      .fwd_valid_i       (fwd_q_valid),
      .fwd_ready_o       (fwd_q_ready),
      .fwd_i             (fwd_q),
      .level_base_valid_i(base_valid),
      .level_base_i      (base),
      .level_take_o      (level_take),
      .surv_re_o         (surv_re),
      .surv_raddr_o      (surv_raddr),
      .surv_rdata_i      (surv_rdata),
      .level_we_o        (level_we),
      .level_waddr_o     (level_waddr),
      .level_wdata_o     (level_wdata),
      .release_valid_o   (surv_release),
      .release_steps_o   (surv_release_steps),
      .block_release_o   (block_release),
      .done_valid_o      (trace_valid),
      .done_o            (trace)
  );

  scp_tcq_trellis_out #(
      .QUEUE_DEPTH(LevelBlocks)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_start_i   (tile_start_i),
      .quant_valid_i  (quant_valid_i),
      .quant_ready_o  (quant_ready_o),
      .quant_i        (quant_i),
      .base_valid_o   (base_push),
      .base_o         (base_in),
      .level_busy_i   (level_we),
      .level_we_o     (ts_we),
      .level_waddr_o  (ts_waddr),
      .level_wdata_o  (ts_wdata),
      .trace_valid_i  (done_q_valid),
      .trace_ready_o  (done_q_ready),
      .trace_i        (done_q),
      .level_re_o     (level_re),
      .level_raddr_o  (level_raddr),
      .level_rdata_i  (level_rdata),
      .item_valid_o   (item_valid_o),
      .item_ready_i   (item_ready_i),
      .item_o         (item_o)
  );

  // Survivor words: a block takes eight a group when it is taken, and gives each back when the
  // traceback has read it. A block is open from its take until the traceback's last read.
  logic [SURV_ADDR_W:0] surv_free_q;
  logic [SURV_ADDR_W:0] take_steps;
  logic [2:0]           open_q;

  assign take_steps = (SURV_ADDR_W + 1)'({take_group_i, 3'b000}) + (SURV_ADDR_W + 1)'(8);
  // Compare whole groups of free words, which needs no adder on the port path
  assign take_ok_o = (surv_free_q[SURV_ADDR_W:3] > (SURV_ADDR_W - 2)'(take_group_i))
      && (open_q < 3'(BlocksInFlight));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      surv_free_q <= (SURV_ADDR_W + 1)'(SURV_WORDS);
      open_q      <= '0;
    end else if (tile_start_i) begin
      surv_free_q <= (SURV_ADDR_W + 1)'(SURV_WORDS);
      open_q      <= '0;
    end else begin
      surv_free_q <= surv_free_q - (take_i ? take_steps : '0)
          + (surv_release ? surv_release_steps : '0);
      open_q <= open_q + 3'(take_i) - 3'(block_release);
    end
  end

  `SCP_ASSERT(take_allowed, take_i |-> take_ok_o)
  `SCP_ASSERT(surv_count, 32'(surv_free_q) <= SURV_WORDS)
  `SCP_ASSERT(open_count, 32'(open_q) <= BlocksInFlight && !(block_release && open_q == '0))
  `SCP_ASSERT(surv_release_held,
              surv_release |-> 32'(surv_free_q) + 32'(surv_release_steps) <= SURV_WORDS)

  `SCP_COVER(trace_back_to_back, level_take && trace_valid)

endmodule
