// Frame scheduler

module scp_sched
  import scp_pkg::*;
#(
    parameter int unsigned NUM_LANES  = 8,
    // Unused here, kept so that every unit takes the same build parameters
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned AXI_DATA_W = 256
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output logic                          sched_idle_o,
    input  logic                          frame_start_i,
    input  frame_cfg_t                    frame_cfg_i,
    output logic                          frame_done_o,
    output frame_status_t                 frame_status_o,
    output logic          [         31:0] frame_bytes_o,
    output check_e                        check_code_o,
    output frame_cfg_t                    lane_cfg_o,
    output logic                          scale_wr_valid_o,
    output scale_wr_t                     scale_wr_o,
    output logic                          rd_req_valid_o,
    input  logic                          rd_req_ready_i,
    output rd_req_t                       rd_req_o,
    input  logic                          rd_item_valid_i,
    output logic                          rd_item_ready_o,
    input  rd_item_t                      rd_item_i,
    output logic                          rd_abort_o,
    input  logic                          rd_busy_i,
    output logic          [NUM_LANES-1:0] enc_job_valid_o,
    input  logic          [NUM_LANES-1:0] enc_job_ready_i,
    output tile_job_t                     enc_job_o,
    input  logic          [NUM_LANES-1:0] enc_rpt_valid_i,
    output logic          [NUM_LANES-1:0] enc_rpt_ready_o,
    input  tile_report_t  [NUM_LANES-1:0] enc_rpt_i,
    input  logic          [NUM_LANES-1:0] enc_rd_busy_i,
    output logic          [NUM_LANES-1:0] dec_job_valid_o,
    input  logic          [NUM_LANES-1:0] dec_job_ready_i,
    output tile_job_t                     dec_job_o,
    input  logic          [NUM_LANES-1:0] dec_rpt_valid_i,
    output logic          [NUM_LANES-1:0] dec_rpt_ready_o,
    input  tile_report_t  [NUM_LANES-1:0] dec_rpt_i,
    input  logic          [NUM_LANES-1:0] dec_rd_busy_i,
    output logic          [NUM_LANES-1:0] pk_start_valid_o,
    output tile_job_t                     pk_start_o,
    output logic                          pk_rpt_valid_o,
    output tile_report_t                  pk_rpt_o,
    output logic                          pk_finish_valid_o,
    input  logic                          pk_finish_ready_i,
    output pack_finish_t                  pk_finish_o,
    input  logic                          pk_done_i,
    input  logic          [         31:0] pk_bytes_i,
    input  logic                          wr_idle_i,
    input  logic                          wr_err_i,
    input  logic                          wr_tile_err_i
);

  `include "scp_assert.svh"

  localparam int unsigned EntryW = 4 * 32 + QP_W;
  localparam int unsigned CapPairs = MAX_TILES / 2;
  localparam int unsigned CapAddrW = TILE_IDX_W - 1;
  localparam logic [7:0] TileErrMask = 8'((1 << TS_READ_ERR) | (1 << TS_BAD_HEADER) |
                                          (1 << TS_DIR_ERR) | (1 << TS_DECODE_ERR) |
                                          (1 << TS_CAP_OVERFLOW) | (1 << TS_WRITE_ERR));

  typedef enum logic [2:0] {
    FR_IDLE,
    FR_SETUP,
    FR_RUN,
    FR_FINISH,
    FR_WAIT
  } frame_state_e;

  frame_state_e state_q, state_d;

  // Setup results
  logic setup_start;
  logic setup_done;
  frame_cfg_t setup_cfg;
  logic [TILE_CNT_W-1:0] setup_tiles;
  logic [31:0] setup_cap;
  logic setup_cap_table;
  logic setup_read_err;
  logic setup_check_err;
  logic setup_budget_err;
  check_e setup_code;
  logic setup_failed;

  // Tile table
  logic tbl_we;
  logic [TILE_IDX_W-1:0] tbl_waddr;
  logic [EntryW-1:0] tbl_wdata;
  logic tbl_re;
  logic [TILE_IDX_W-1:0] tbl_raddr;
  logic [EntryW-1:0] tbl_rdata;
  logic setup_tbl_re;
  logic [TILE_IDX_W-1:0] setup_tbl_raddr;
  logic disp_tbl_re;
  logic [TILE_IDX_W-1:0] disp_tbl_raddr;

  // Cap table, two tiles a word
  logic cap_we;
  logic [CapAddrW-1:0] cap_waddr;
  logic [63:0] cap_wdata;
  logic [63:0] cap_rdata;

  // Dispatch
  logic go;
  addr_t go_src_base;
  addr_t go_dst_base;
  logic drained;
  tile_status_t status_or;

  // Frame result
  logic wr_err_q;
  logic wr_tile_err_q;
  frame_status_t status;
  logic done_q;
  frame_status_t done_status_q;
  logic [31:0] done_bytes_q;
  pack_finish_t finish_q;

  assign setup_start  = frame_start_i && (state_q == FR_IDLE);
  assign setup_failed = setup_read_err || setup_check_err || setup_budget_err;

  scp_sched_setup u_setup (
      .clk_i,
      .rst_ni,
      .start_i     (setup_start),
      .cfg_i       (frame_cfg_i),
      .done_o      (setup_done),
      .lane_cfg_o  (setup_cfg),
      .tile_count_o(setup_tiles),
      .cap_o       (setup_cap),
      .cap_table_o (setup_cap_table),
      .read_err_o  (setup_read_err),
      .check_err_o (setup_check_err),
      .budget_err_o(setup_budget_err),
      .check_code_o(setup_code),
      .scale_wr_valid_o,
      .scale_wr_o,
      .tbl_we_o    (tbl_we),
      .tbl_waddr_o (tbl_waddr),
      .tbl_wdata_o (tbl_wdata),
      .tbl_re_o    (setup_tbl_re),
      .tbl_raddr_o (setup_tbl_raddr),
      .tbl_rdata_i (tbl_rdata),
      .cap_we_o    (cap_we),
      .cap_waddr_o (cap_waddr),
      .cap_wdata_o (cap_wdata),
      .cap_rdata_i (cap_rdata),
      .rd_req_valid_o,
      .rd_req_ready_i,
      .rd_req_o,
      .rd_item_valid_i,
      .rd_item_ready_o,
      .rd_item_i,
      .rd_abort_o,
      .rd_busy_i
  );

  scp_ram_1r1w #(
      .DEPTH(MAX_TILES),
      .WIDTH(EntryW)
  ) u_tile_table (
      .clk_i,
      .rst_ni,
      .we_i   (tbl_we),
      .waddr_i(tbl_waddr),
      .wdata_i(tbl_wdata),
      .re_i   (tbl_re),
      .raddr_i(tbl_raddr),
      .rdata_o(tbl_rdata)
  );

  // Share the read port, setup scans the caps before any dispatch
  assign tbl_re = setup_tbl_re || disp_tbl_re;
  assign tbl_raddr = setup_tbl_re ? setup_tbl_raddr : disp_tbl_raddr;

  scp_ram_1r1w #(
      .DEPTH(CapPairs),
      .WIDTH(64)
  ) u_cap_table (
      .clk_i,
      .rst_ni,
      .we_i   (cap_we),
      .waddr_i(cap_waddr),
      .wdata_i(cap_wdata),
      .re_i   (tbl_re),
      .raddr_i(tbl_raddr[TILE_IDX_W-1:1]),
      .rdata_o(cap_rdata)
  );

  // Place slots after the frame header and decoded tiles after the directory
  assign go = setup_done;
  assign go_src_base = (setup_cfg.dir == DIR_ENCODE) ? setup_cfg.coef_base :
      setup_cfg.stream_base + addr_t'(SLOT_PREFIX_BYTES);
  assign go_dst_base = (setup_cfg.dir == DIR_ENCODE) ?
      setup_cfg.stream_base + addr_t'(STREAM_HDR_BYTES) :
      setup_cfg.coef_base + addr_t'({setup_tiles, 4'b0});

  scp_sched_dispatch #(
      .NUM_LANES(NUM_LANES)
  ) u_dispatch (
      .clk_i,
      .rst_ni,
      .go_i          (go),
      .go_dir_i      (setup_cfg.dir),
      .go_tiles_i    (setup_failed ? '0 : setup_tiles),
      .go_src_base_i (go_src_base),
      .go_dst_base_i (go_dst_base),
      .go_cap_i      (setup_cap),
      .go_cap_table_i(setup_cap_table),
      .go_qp_i       (setup_cfg.init_qp),
      .drained_o     (drained),
      .status_or_o   (status_or),
      .tbl_re_o      (disp_tbl_re),
      .tbl_raddr_o   (disp_tbl_raddr),
      .tbl_rdata_i   (tbl_rdata),
      .cap_rdata_i   (cap_rdata),
      .enc_job_valid_o,
      .enc_job_ready_i,
      .enc_job_o,
      .enc_rpt_valid_i,
      .enc_rpt_ready_o,
      .enc_rpt_i,
      .enc_rd_busy_i,
      .dec_job_valid_o,
      .dec_job_ready_i,
      .dec_job_o,
      .dec_rpt_valid_i,
      .dec_rpt_ready_o,
      .dec_rpt_i,
      .dec_rd_busy_i,
      .pk_start_valid_o,
      .pk_start_o,
      .pk_rpt_valid_o,
      .pk_rpt_o
  );

  // Sequence the frame
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FR_IDLE:   if (setup_start) state_d = FR_SETUP;
      FR_SETUP:  if (setup_done) state_d = FR_RUN;
      FR_RUN:    if (drained && wr_idle_i) state_d = FR_FINISH;
      FR_FINISH: if (pk_finish_ready_i) state_d = FR_WAIT;
      FR_WAIT:   if (pk_done_i) state_d = FR_IDLE;
      default:   state_d = FR_IDLE;
    endcase
  end

  // Compose the frame status
  always_comb begin
    status = '0;
    status[FS_BUDGET_ERR] = setup_budget_err;
    status[FS_SETUP_READ_ERR] = setup_read_err;
    status[FS_SETUP_CHECK_ERR] = setup_check_err;
    status[FS_WRITE_ERR] = wr_err_q || wr_err_i;
    status[15:8] = status_or | (tile_status_t'(wr_tile_err_q || wr_tile_err_i) << TS_WRITE_ERR);
    status[FS_TILE_ERR] = |(status[15:8] & TileErrMask);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FR_IDLE;
      wr_err_q <= 1'b0;
      wr_tile_err_q <= 1'b0;
      done_q <= 1'b0;
      done_status_q <= '0;
      done_bytes_q <= '0;
      finish_q <= '0;
    end else begin
      state_q <= state_d;
      done_q  <= (state_q == FR_WAIT) && pk_done_i;
      if (setup_start) begin
        wr_err_q <= 1'b0;
        wr_tile_err_q <= 1'b0;
      end else begin
        wr_err_q <= wr_err_q || wr_err_i;
        wr_tile_err_q <= wr_tile_err_q || wr_tile_err_i;
      end
      // Freeze the summary that scp_pack records
      // Errors of the header or directory writes arrive later, and scp_pack adds them to the
      // record's status.
      if ((state_q == FR_RUN) && (state_d == FR_FINISH)) begin
        finish_q.status <= status;
        finish_q.cap_bytes <= setup_cap;
        finish_q.setup_failed <= setup_failed;
      end
      if ((state_q == FR_WAIT) && pk_done_i) begin
        done_status_q <= status;
        done_bytes_q  <= pk_bytes_i;
      end
    end
  end

  assign sched_idle_o = (state_q == FR_IDLE);
  assign frame_done_o = done_q;
  assign frame_status_o = done_status_q;
  assign frame_bytes_o = done_bytes_q;
  assign check_code_o = setup_code;
  assign lane_cfg_o = setup_cfg;

  assign pk_finish_valid_o = (state_q == FR_FINISH);
  assign pk_finish_o = finish_q;

  `SCP_ASSERT_HANDSHAKE(rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `SCP_ASSERT_HANDSHAKE(finish_hs, pk_finish_valid_o, pk_finish_ready_i, pk_finish_o)
  `SCP_ASSERT(start_when_idle, frame_start_i |-> sched_idle_o)
  `SCP_ASSERT(finish_after_drain, pk_finish_valid_o |-> drained)
  `SCP_ASSERT(no_dispatch_in_setup, (state_q != FR_RUN) |-> !(|enc_job_valid_o || |dec_job_valid_o))
  `SCP_ASSERT(one_table_reader, !(setup_tbl_re && disp_tbl_re))
  `SCP_ASSERT(no_cap_write_in_run, cap_we |-> (state_q == FR_SETUP))
  `SCP_ASSERT(one_direction, !(|enc_job_valid_o && |dec_job_valid_o))
  `SCP_ASSERT(done_when_waiting, pk_done_i |-> (state_q == FR_WAIT))
  `SCP_ASSERT(
      status_after_freeze,
      (state_q == FR_FINISH) || (state_q == FR_WAIT) |-> ((status ^ finish_q.status) & ~(frame_status_t'(1) << FS_WRITE_ERR)) == '0)
  `SCP_ASSERT(
      write_error_kept,
      (state_q == FR_FINISH) || (state_q == FR_WAIT) |-> !finish_q.status[FS_WRITE_ERR] || status[FS_WRITE_ERR])
  `SCP_ASSERT_KNOWN(idle_known, sched_idle_o)
  `SCP_ASSERT_KNOWN(done_known, frame_done_o)
  `SCP_COVER(setup_refused, setup_done && setup_failed)
  `SCP_COVER(write_error_frame, frame_done_o && frame_status_o[FS_WRITE_ERR])

endmodule
