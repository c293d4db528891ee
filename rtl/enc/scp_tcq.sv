// Encoder quantizer front end

module scp_tcq
  import scp_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  frame_cfg_t                  cfg_i,
    input  logic                        scale_wr_valid_i,
    input  scale_wr_t                   scale_wr_i,
    input  logic                        job_valid_i,
    output logic                        job_ready_o,
    input  tile_job_t                   job_i,
    output logic                        rd_req_valid_o,
    input  logic                        rd_req_ready_i,
    output rd_req_t                     rd_req_o,
    input  logic                        rd_item_valid_i,
    output logic                        rd_item_ready_o,
    input  rd_item_t                    rd_item_i,
    output logic                        rd_abort_o,
    output logic                        tile_start_o,
    output tile_job_t                   tile_job_o,
    input  logic                        retire_valid_i,
    input  logic                        tile_done_i,
    output logic                        block_valid_o,
    output block_hdr_t                  block_hdr_o,
    output logic                        block_take_o,
    input  logic                        qp_valid_i,
    input  qp_t                         qp_i,
    output logic                        item_valid_o,
    input  logic                        item_ready_i,
    output tq_item_t                    item_o,
    output logic       [           1:0] perf_coefs_o,
    output logic                        perf_eligible_o,
    output logic                        perf_counted_o,
    input  shadow_t                     shadow_i,
    // The lane connects the context copy's done flag; a quantizer test alone may leave it
    input  logic                        shadow_ready_i = 1'b1,
    output logic                        shadow_merge_o,
    output logic       [LAG_SLOT_W-1:0] shadow_block_o,
    output logic                        shadow_second_o
);

  `include "scp_assert.svh"

  typedef enum logic [1:0] {
    TILE_IDLE  = 2'd0,
    TILE_RUN   = 2'd1,
    TILE_DRAIN = 2'd2
  } tile_state_e;

  tile_state_e        state_q;
  logic               alive_q;
  tile_job_t          job_q;
  logic               start_q;
  logic               req_pending_q;
  logic        [31:0] retired_q;
  logic        [31:0] prep_index_q;
  logic               tile_last;

  // Accept a job only between tiles, and never in reset
  assign job_ready_o = alive_q && (state_q == TILE_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= TILE_IDLE;
      job_q         <= '0;
      start_q       <= 1'b0;
      req_pending_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      if (rd_req_valid_o && rd_req_ready_i) begin
        req_pending_q <= 1'b0;
      end
      unique case (state_q)
        TILE_IDLE: begin
          if (job_valid_i && job_ready_o) begin
            state_q       <= TILE_RUN;
            job_q         <= job_i;
            start_q       <= 1'b1;
            req_pending_q <= 1'b1;
          end
        end
        TILE_RUN: begin
          if (tile_last) begin
            state_q <= TILE_DRAIN;
          end
        end
        TILE_DRAIN: begin
          if (tile_done_i) begin
            state_q <= TILE_IDLE;
          end
        end
        default: state_q <= TILE_IDLE;
      endcase
    end
  end

  assign tile_start_o = start_q;
  assign tile_job_o = job_q;

  // Open the tile's block-mode read
  assign rd_req_valid_o = req_pending_q;
  assign rd_req_o.addr = job_q.src_addr;
  assign rd_req_o.bytes = job_q.src_bytes;
  assign rd_req_o.mode = RD_MODE_BLOCK;
  assign rd_req_o.block_count = job_q.block_count;

  // The DMA closes the range itself on every input error, so the encoder
  // never needs to discard a read
  assign rd_abort_o = 1'b0;

  // Scaling matrices
  logic [2:0][7:0][8*WEIGHT_W-1:0] weights;

  scp_tcq_weights u_weights (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .scale_wr_valid_i(scale_wr_valid_i),
      .scale_wr_i      (scale_wr_i),
      .weights_o       (weights)
  );

  // Count retired blocks of this tile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else if (start_q) begin
      retired_q <= '0;
    end else if (retire_valid_i) begin
      retired_q <= retired_q + 32'd1;
    end
  end

  // Count blocks taken and not yet retired, which the retirement wait keeps to LAG_MAX
  logic [LAG_W-1:0] unretired_q;
  logic             block_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unretired_q <= '0;
    end else if (start_q) begin
      unretired_q <= '0;
    end else begin
      unretired_q <= unretired_q + LAG_W'(block_take) - LAG_W'(retire_valid_i);
    end
  end

  // Intake
  logic                                             row_we;
  logic         [             1:0]                  row_bank;
  logic         [ POOL_ADDR_W-1:0]                  row_addr;
  logic         [  ROW_WORD_W-1:0]                  row_data;
  logic                                             max_we;
  logic         [ POOL_ADDR_W-1:0]                  max_waddr;
  logic         [            31:0]                  max_wdata;
  logic                                             max_re;
  logic         [ POOL_ADDR_W-1:0]                  max_raddr;
  logic         [            31:0]                  max_rdata;
  logic                                             group_re;
  logic         [ POOL_ADDR_W-1:0]                  group_addr;
  logic         [GROUP_WORD_W-1:0]                  group_data;
  logic         [             1:0]                  free_valid;
  logic         [             1:0][POOL_ADDR_W-1:0] free_word;
  logic                                             map_we;
  logic         [  MAP_ADDR_W-1:0]                  map_waddr;
  logic         [ POOL_ADDR_W-1:0]                  map_wdata;
  logic         [  MAP_ADDR_W-1:0]                  map_head;
  logic                                             map_alloc;
  logic                                             lossless_q;
  logic                                             block_valid;
  block_hdr_t                                       block_hdr;
  logic         [  MAP_ADDR_W-1:0]                  block_base;
  logic         [            31:0]                  landed;
  logic                                             ingest_done;
  logic                                             ingest_end_ok;
  tile_status_t                                     ingest_status;

  scp_tcq_ingest u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_start_i   (start_q),
      .lossless_i     (lossless_q),
      .weights_i      (weights),
      .rd_item_valid_i(rd_item_valid_i),
      .rd_item_ready_o(rd_item_ready_o),
      .rd_item_i      (rd_item_i),
      .free_valid_i   (free_valid),
      .free_word_i    (free_word),
      .map_we_o       (map_we),
      .map_waddr_o    (map_waddr),
      .map_wdata_o    (map_wdata),
      .row_we_o       (row_we),
      .row_bank_o     (row_bank),
      .row_addr_o     (row_addr),
      .row_data_o     (row_data),
      .max_we_o       (max_we),
      .max_waddr_o    (max_waddr),
      .max_wdata_o    (max_wdata),
      .block_valid_o  (block_valid),
      .block_hdr_o    (block_hdr),
      .block_base_o   (block_base),
      .block_pop_i    (block_take),
      .map_head_o     (map_head),
      .alloc_o        (map_alloc),
      .landed_o       (landed),
      .done_o         (ingest_done),
      .end_ok_o       (ingest_end_ok),
      .status_o       (ingest_status)
  );

  scp_tcq_pool u_pool (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .row_we_i    (row_we),
      .row_bank_i  (row_bank),
      .row_addr_i  (row_addr),
      .row_data_i  (row_data),
      .group_re_i  (group_re),
      .group_addr_i(group_addr),
      .group_data_o(group_data),
      .max_we_i    (max_we),
      .max_waddr_i (max_waddr),
      .max_wdata_i (max_wdata),
      .max_re_i    (max_re),
      .max_raddr_i (max_raddr),
      .max_rdata_o (max_rdata)
  );

  // Decide how the tile ends
  logic         normal_end;
  logic         block_ready;
  logic         block_last;
  logic         final_valid;
  logic         final_take;
  tile_status_t final_status;
  logic         prep_busy;

  assign normal_end = ingest_done && ingest_end_ok && (landed == job_q.block_count)
      && (job_q.block_count != '0);
  assign block_last = (prep_index_q + 32'd1 == job_q.block_count) && normal_end;
  assign final_valid = (state_q == TILE_RUN) && !start_q && ingest_done && !normal_end
      && (prep_index_q == landed) && !prep_busy;

  always_comb begin
    final_status = ingest_status;
    if (ingest_end_ok && landed != job_q.block_count) begin
      final_status[TS_DIR_ERR] = 1'b1;
    end
  end

  // Retirement lag of the block waiting to start
  logic [LAG_W-1:0] lag;

  scp_lag u_lag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_start_i(start_q),
      .stored_i    (block_hdr.stored),
      .step_i      (block_take),
      .lag_o       (lag)
  );

  // Start block k once it has landed, blocks 0 to k - d(k) have retired and its QP is known.
  // Blocks 0 to k - 1 have started, so the wait holds while d(k) or more of them are unretired.
  logic retire_wait;

  assign retire_wait = (unretired_q >= lag);
  assign block_ready = (state_q == TILE_RUN) && !start_q && block_valid
      && (landed > prep_index_q) && !retire_wait && qp_valid_i
      && ((prep_index_q + 32'd1 != job_q.block_count) || ingest_done);

  // Offer the next block's header to the rate controller
  assign block_valid_o = (state_q == TILE_RUN) && !start_q && block_valid;
  assign block_hdr_o = block_hdr;
  assign block_take_o = block_take;

  // Keep the QP of the block being prepared for its metadata. The next block
  // can start only after this one has been taken by the quantizer.
  logic [QP_W-1:0] block_qp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_qp_q <= '0;
    end else if (start_q) begin
      block_qp_q <= job_q.qp;
    end else if (block_take) begin
      block_qp_q <= qp_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_index_q <= '0;
    end else if (start_q) begin
      prep_index_q <= '0;
    end else if (block_take) begin
      prep_index_q <= prep_index_q + 32'd1;
    end
  end

  // Count a block as held from the moment it may start
  logic block_held;

  assign block_held = prep_busy || block_ready;

  // Block start and coding order
  logic                         rec_valid;
  logic                         rec_done;
  logic                         flags_live;
  logic                         flags_final;
  logic                         rec_take;
  block_hdr_t                   rec_hdr;
  logic       [ MAP_ADDR_W-1:0] rec_base;
  logic       [POOL_ADDR_W-1:0] rec_word;
  logic                         rec_last;
  logic       [ MAX_GROUPS-1:0] rec_flags;
  logic                         rec_cbf;
  logic       [GROUP_IDX_W-1:0] rec_group;
  logic       [GROUP_IDX_W-1:0] rec_top;
  logic       [            2:0] rec_group_x;
  logic       [            2:0] rec_group_y;
  logic       [           14:0] rec_qs;
  logic       [            5:0] rec_shift9;

  scp_tcq_prep u_prep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_start_i (start_q),
      .bit_depth_i  (cfg_i.bit_depth),
      .qp_i         (qp_i),
      .block_ready_i(block_ready),
      .block_hdr_i  (block_hdr),
      .block_base_i (block_base),
      .block_last_i (block_last),
      .block_take_o (block_take),
      .map_we_i     (map_we),
      .map_waddr_i  (map_waddr),
      .map_wdata_i  (map_wdata),
      .free_valid_o (free_valid[1]),
      .free_word_o  (free_word[1]),
      .max_re_o     (max_re),
      .max_raddr_o  (max_raddr),
      .max_rdata_i  (max_rdata),
      .busy_o       (prep_busy),
      .rec_valid_o  (rec_valid),
      .rec_done_o   (rec_done),
      .flags_live_o (flags_live),
      .flags_final_o(flags_final),
      .rec_take_i   (rec_take),
      .rec_hdr_o    (rec_hdr),
      .rec_base_o   (rec_base),
      .rec_word_o   (rec_word),
      .rec_last_o   (rec_last),
      .rec_flags_o  (rec_flags),
      .rec_cbf_o    (rec_cbf),
      .rec_group_o  (rec_group),
      .rec_top_o    (rec_top),
      .rec_group_x_o(rec_group_x),
      .rec_group_y_o(rec_group_y),
      .rec_qs_o     (rec_qs),
      .rec_shift9_o (rec_shift9)
  );

  logic                      tcq;
  logic                      quant_eligible;
  logic                      trellis_take_ok;
  logic                      tap_valid;
  scp_tcq_trellis_pkg::tap_t tap;
  logic                      quant_valid;
  logic                      quant_ready;
  logic                      trellis_take;
  tq_item_t                  quant_item;

  // Register the mode, so that the output select does not run from a port. The frame
  // parameters are latched long before the first tile starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tcq        <= 1'b0;
      lossless_q <= 1'b0;
    end else begin
      tcq        <= (cfg_i.quant == QUANT_TCQ);
      lossless_q <= (cfg_i.quant == QUANT_LOSSLESS);
    end
  end

  scp_tcq_quant u_quant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_start_i   (start_q),
      .weights_i      (weights),
      .qp_i           (block_qp_q),
      .block_held_i   (block_held),
      .rec_valid_i    (rec_valid),
      .rec_done_i     (rec_done),
      .flags_live_i   (flags_live),
      .flags_final_i  (flags_final),
      .rec_take_o     (rec_take),
      .rec_hdr_i      (rec_hdr),
      .rec_base_i     (rec_base),
      .rec_word_i     (rec_word),
      .rec_last_i     (rec_last),
      .rec_flags_i    (rec_flags),
      .rec_cbf_i      (rec_cbf),
      .rec_group_i    (rec_group),
      .rec_top_i      (rec_top),
      .rec_group_x_i  (rec_group_x),
      .rec_group_y_i  (rec_group_y),
      .rec_qs_i       (rec_qs),
      .rec_shift9_i   (rec_shift9),
      .final_valid_i  (final_valid),
      .final_status_i (final_status),
      .final_take_o   (final_take),
      .tile_last_o    (tile_last),
      .group_re_o     (group_re),
      .group_addr_o   (group_addr),
      .group_data_i   (group_data),
      .map_we_i       (map_we),
      .map_waddr_i    (map_waddr),
      .map_wdata_i    (map_wdata),
      .free_valid_o   (free_valid[0]),
      .free_word_o    (free_word[0]),
      .item_valid_o   (quant_valid),
      .item_ready_i   (quant_ready),
      .item_o         (quant_item),
      .perf_coefs_o   (perf_coefs_o),
      .perf_eligible_o(quant_eligible),
      .tcq_i          (tcq),
      .take_ok_i      (trellis_take_ok && shadow_ready_i),
      .tap_valid_o    (tap_valid),
      .tap_o          (tap),
      .trellis_take_o (trellis_take)
  );

  // Trellis for the TCQ quantizer, which replaces the levels of every coded block
  // except transform-skip ones, which it passes on in their place
  scp_tcq_trellis_pkg::tap_t trellis_tap;

  // Steps reach the trellis only with the TCQ quantizer, block marks always
  always_comb begin
    trellis_tap = tap;
    trellis_tap.pair = tap.pair && tcq;
  end

  logic            trellis_quant_ready;
  logic            trellis_valid;
  tq_item_t        trellis_item;
  logic     [31:0] merged;

  scp_tcq_trellis u_trellis (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_start_i   (start_q),
      .bit_depth_i    (cfg_i.bit_depth),
      .tap_valid_i    (tap_valid),
      .tap_i          (trellis_tap),
      .shadow_i       (shadow_i),
      .shadow_merge_o (shadow_merge_o),
      .shadow_block_o (shadow_block_o),
      .shadow_second_o(shadow_second_o),
      .merged_o       (merged),
      .take_i         (trellis_take),
      .take_group_i   (rec_group),
      .take_ok_o      (trellis_take_ok),
      .quant_valid_i  (tcq && quant_valid),
      .quant_ready_o  (trellis_quant_ready),
      .quant_i        (quant_item),
      .item_valid_o   (trellis_valid),
      .item_ready_i   (tcq && item_ready_i),
      .item_o         (trellis_item)
  );

  assign quant_ready = tcq ? trellis_quant_ready : item_ready_i;
  assign item_valid_o = tcq ? trellis_valid : quant_valid;
  assign item_o = tcq ? trellis_item : quant_item;

  // Count the tile's cycles from its read request to its last coefficient,
  // leaving out cycles with nothing issued while the output is full or the
  // retirement wait holds the next block
  logic perf_window_q;
  logic perf_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_window_q <= 1'b0;
    end else if (tile_last) begin
      perf_window_q <= 1'b0;
    end else if (rd_req_valid_o) begin
      perf_window_q <= 1'b1;
    end
  end

  assign perf_held = (item_valid_o && !item_ready_i) ||
      ((state_q == TILE_RUN) && block_valid && (landed > prep_index_q) && retire_wait);
  assign perf_counted_o = (perf_window_q || rd_req_valid_o) && !(perf_held && perf_coefs_o == '0);

  // Only the bit depth of the frame parameters matters here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i, final_take};

  `SCP_ASSERT_HANDSHAKE(job_hs, job_valid_i, job_ready_o, job_i)
  `SCP_ASSERT_HANDSHAKE(rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `SCP_ASSERT_HANDSHAKE(item_hs, item_valid_o, item_ready_i, item_o)
  `SCP_ASSERT(landed_bound, landed <= job_q.block_count || state_q == TILE_IDLE || start_q)
  `SCP_ASSERT(done_in_drain, tile_done_i |-> state_q == TILE_DRAIN)
  `SCP_ASSERT(no_retire_idle, retire_valid_i |-> state_q != TILE_IDLE)
  `SCP_ASSERT_KNOWN(item_valid_known, item_valid_o)
  `SCP_ASSERT_KNOWN(job_ready_known, job_ready_o)
  `SCP_ASSERT_KNOWN(rd_req_valid_known, rd_req_valid_o)
  `SCP_ASSERT_KNOWN(rd_item_ready_known, rd_item_ready_o)
  `SCP_ASSERT(retire_wait_met, block_take |-> prep_index_q + 32'd1 <= retired_q + 32'(lag))
  `SCP_ASSERT(unretired_count, unretired_q == LAG_W'(prep_index_q - retired_q) || start_q)
  `SCP_ASSERT(unretired_bound, 32'(unretired_q) <= LAG_MAX)
  // Every merged block has retired
  `SCP_ASSERT(merge_after_retire, shadow_merge_o |-> merged <= retired_q && merged != '0)
  // A TCQ block waiting for the context copy waits like one held by the retirement wait,
  // because the first blocks of a tile are rated from the copied table
  assign perf_eligible_o = quant_eligible && (!tcq || shadow_ready_i);

`ifndef SYNTHESIS
  // Check that the map never laps the oldest block still using it
  logic [MAP_ADDR_W-1:0] map_floor;
  logic [MAP_ADDR_W-1:0] map_span;

  always_comb begin
    map_floor = map_head;
    if (u_quant.active_q) begin
      map_floor = u_quant.blk_base_q;
    end else if (prep_busy || rec_valid) begin
      map_floor = rec_base;
    end else if (block_valid) begin
      map_floor = block_base;
    end
  end

  assign map_span = map_head - map_floor;

  `SCP_ASSERT(map_no_lap, map_alloc |-> map_span < MAP_ADDR_W'(2 ** MAP_ADDR_W - 1))
`endif

  `SCP_ASSERT(trellis_idle_off_tcq, !tcq |-> !trellis_valid)
  `SCP_ASSERT(mode_steady, !$stable(tcq) |-> !item_valid_o && !quant_valid)
  `SCP_ASSERT(lossless_steady, !$stable(lossless_q) |-> !item_valid_o && !quant_valid)
  `SCP_ASSERT(lossless_off_tcq, lossless_q |-> !tcq)
  `SCP_COVER(tile_error_end, final_take && final_status != '0)
  `SCP_ASSERT(qp_known_at_take, block_take |-> qp_valid_i)
  `SCP_COVER(retire_wait_seen, block_valid && landed > prep_index_q && retire_wait)
  `SCP_COVER(retire_wait_longest,
             block_take && lag == LAG_W'(LAG_MAX) && unretired_q == LAG_W'(LAG_MAX - 1))
  `SCP_COVER(qp_wait_seen, block_valid && landed > prep_index_q && !retire_wait && !qp_valid_i)

endmodule
