// Tile order proof harness

module scp_sched_dispatch_fv
  import scp_pkg::*;
#(
    parameter int unsigned NUM_LANES = 2,
    parameter int unsigned MAX_FRAME_TILES = 5
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          go_i,
    input dir_e                          go_dir_i,
    input logic         [TILE_CNT_W-1:0] go_tiles_i,
    input addr_t                         go_src_base_i,
    input addr_t                         go_dst_base_i,
    input logic         [          31:0] go_cap_i,
    input logic                          go_cap_table_i,
    input logic         [      QP_W-1:0] go_qp_i,
    input logic         [ 4*32+QP_W-1:0] tbl_rdata_i,
    input logic         [          63:0] cap_rdata_i,
    input logic         [ NUM_LANES-1:0] enc_job_ready_i,
    input logic         [ NUM_LANES-1:0] dec_job_ready_i,
    input logic         [ NUM_LANES-1:0] enc_finish_i,
    input logic         [ NUM_LANES-1:0] dec_finish_i,
    input tile_status_t [ NUM_LANES-1:0] enc_status_i,
    input tile_status_t [ NUM_LANES-1:0] dec_status_i,
    input logic         [ NUM_LANES-1:0] enc_rd_busy_i,
    input logic         [ NUM_LANES-1:0] dec_rd_busy_i
);

  localparam int unsigned AllLanes = 2 * NUM_LANES;

  logic drained;
  tile_status_t status_or;
  logic tbl_re;
  logic [TILE_IDX_W-1:0] tbl_raddr;
  logic [NUM_LANES-1:0] enc_job_valid, dec_job_valid;
  tile_job_t enc_job, dec_job;
  logic [NUM_LANES-1:0] enc_rpt_valid, dec_rpt_valid;
  logic [NUM_LANES-1:0] enc_rpt_ready, dec_rpt_ready;
  tile_report_t [NUM_LANES-1:0] enc_rpt, dec_rpt;
  logic [NUM_LANES-1:0] pk_start_valid;
  tile_job_t pk_start;
  logic pk_rpt_valid;
  tile_report_t pk_rpt;
  logic [NUM_LANES-1:0] enc_held_q, dec_held_q;
  logic [NUM_LANES-1:0] enc_done_q, dec_done_q;
  logic [NUM_LANES-1:0][TILE_IDX_W-1:0] enc_tile_q, dec_tile_q;
  logic [NUM_LANES-1:0] enc_taken, dec_taken;

  scp_sched_dispatch #(
      .NUM_LANES(NUM_LANES)
  ) dut (
      .clk_i,
      .rst_ni,
      .go_i,
      .go_dir_i,
      .go_tiles_i,
      .go_src_base_i,
      .go_dst_base_i,
      .go_cap_i,
      .go_cap_table_i,
      .go_qp_i,
      .drained_o       (drained),
      .status_or_o     (status_or),
      .tbl_re_o        (tbl_re),
      .tbl_raddr_o     (tbl_raddr),
      .tbl_rdata_i,
      .cap_rdata_i,
      .enc_job_valid_o (enc_job_valid),
      .enc_job_ready_i (enc_job_ready_i & ~enc_held_q),
      .enc_job_o       (enc_job),
      .enc_rpt_valid_i (enc_rpt_valid),
      .enc_rpt_ready_o (enc_rpt_ready),
      .enc_rpt_i       (enc_rpt),
      .enc_rd_busy_i,
      .dec_job_valid_o (dec_job_valid),
      .dec_job_ready_i (dec_job_ready_i & ~dec_held_q),
      .dec_job_o       (dec_job),
      .dec_rpt_valid_i (dec_rpt_valid),
      .dec_rpt_ready_o (dec_rpt_ready),
      .dec_rpt_i       (dec_rpt),
      .dec_rd_busy_i,
      .pk_start_valid_o(pk_start_valid),
      .pk_start_o      (pk_start),
      .pk_rpt_valid_o  (pk_rpt_valid),
      .pk_rpt_o        (pk_rpt)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Start a frame only once the last one has drained
  always @(*) begin
    assume (go_tiles_i <= TILE_CNT_W'(MAX_FRAME_TILES));
    if (go_i) begin
      assume (drained);
    end
  end

  // Model each lane as holding one job until its report is taken

  assign enc_taken = enc_job_valid & enc_job_ready_i & ~enc_held_q;
  assign dec_taken = dec_job_valid & dec_job_ready_i & ~dec_held_q;

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_lane
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enc_held_q[i] <= 1'b0;
        dec_held_q[i] <= 1'b0;
        enc_done_q[i] <= 1'b0;
        dec_done_q[i] <= 1'b0;
        enc_tile_q[i] <= '0;
        dec_tile_q[i] <= '0;
      end else begin
        if (enc_taken[i]) begin
          enc_held_q[i] <= 1'b1;
          enc_tile_q[i] <= enc_job.tile;
        end else if (enc_held_q[i] && !enc_done_q[i] && enc_finish_i[i]) begin
          enc_done_q[i] <= 1'b1;
        end else if (enc_rpt_valid[i] && enc_rpt_ready[i]) begin
          enc_held_q[i] <= 1'b0;
          enc_done_q[i] <= 1'b0;
        end
        if (dec_taken[i]) begin
          dec_held_q[i] <= 1'b1;
          dec_tile_q[i] <= dec_job.tile;
        end else if (dec_held_q[i] && !dec_done_q[i] && dec_finish_i[i]) begin
          dec_done_q[i] <= 1'b1;
        end else if (dec_rpt_valid[i] && dec_rpt_ready[i]) begin
          dec_held_q[i] <= 1'b0;
          dec_done_q[i] <= 1'b0;
        end
      end
    end

    always @(*) begin
      enc_rpt[i] = '0;
      enc_rpt[i].tile = enc_tile_q[i];
      enc_rpt[i].status = enc_status_i[i];
      dec_rpt[i] = '0;
      dec_rpt[i].tile = dec_tile_q[i];
      dec_rpt[i].status = dec_status_i[i];
    end
  end

  assign enc_rpt_valid = enc_done_q;
  assign dec_rpt_valid = dec_done_q;

  // Shadow of the frame: tiles expected, dispatched and reported
  logic active_q;
  logic [TILE_CNT_W-1:0] tiles_q;
  logic [TILE_CNT_W-1:0] expected_q;
  logic [MAX_TILES-1:0] dispatched_q;
  logic [MAX_TILES-1:0] reported_q;
  logic [MAX_TILES-1:0] all_tiles;
  logic [AllLanes-1:0] taken;
  tile_job_t job;
  logic [AllLanes-1:0] report_taken;
  tile_report_t report;

  logic [AllLanes-1:0] offers;

  assign offers = {dec_job_valid, enc_job_valid};
  assign taken = {dec_taken, enc_taken};
  assign job = (enc_taken != '0) ? enc_job : dec_job;
  assign report_taken = {dec_rpt_valid & dec_rpt_ready, enc_rpt_valid & enc_rpt_ready};
  assign all_tiles = (MAX_TILES'(1) << tiles_q) - 1'b1;

  always @(*) begin
    report = '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      if (report_taken[i]) report = enc_rpt[i];
      if (report_taken[NUM_LANES+i]) report = dec_rpt[i];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      tiles_q <= '0;
      expected_q <= '0;
      dispatched_q <= '0;
      reported_q <= '0;
    end else if (go_i) begin
      active_q <= 1'b1;
      tiles_q <= go_tiles_i;
      expected_q <= '0;
      dispatched_q <= '0;
      reported_q <= '0;
    end else begin
      if (taken != '0) begin
        expected_q <= expected_q + 1'b1;
        dispatched_q[job.tile] <= 1'b1;
      end
      if (report_taken != '0) begin
        reported_q[report.tile] <= 1'b1;
      end
    end
  end

  // Remember the offers and read activity of the last cycle
  logic [NUM_LANES-1:0] enc_offer_q, dec_offer_q;
  logic [NUM_LANES-1:0] enc_rd_busy_q, dec_rd_busy_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_offer_q   <= '0;
      dec_offer_q   <= '0;
      enc_rd_busy_q <= '0;
      dec_rd_busy_q <= '0;
    end else begin
      enc_offer_q   <= enc_job_valid;
      dec_offer_q   <= dec_job_valid;
      enc_rd_busy_q <= enc_rd_busy_i;
      dec_rd_busy_q <= dec_rd_busy_i;
    end
  end

  // Properties
  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      // One job offered at a time, to one direction
      assert (((offers - 1'b1) & offers) == '0);
      assert (((report_taken - 1'b1) & report_taken) == '0);
      // Ascending order, within the frame, each tile once
      if (taken != '0) begin
        assert (active_q);
        assert (7'(job.tile) == expected_q);
        assert (expected_q < tiles_q);
        assert (!dispatched_q[job.tile]);
      end
      // Never to a lane that holds a job or drains reads
      for (int i = 0; i < NUM_LANES; i++) begin
        if (enc_job_valid[i]) assert (!enc_held_q[i]);
        if (dec_job_valid[i]) assert (!dec_held_q[i]);
        if (enc_job_valid[i] && !enc_offer_q[i]) assert (!enc_rd_busy_q[i]);
        if (dec_job_valid[i] && !dec_offer_q[i]) assert (!dec_rd_busy_q[i]);
      end
      // Reports only for dispatched tiles, each once
      if (report_taken != '0) begin
        assert (dispatched_q[report.tile] && !reported_q[report.tile]);
      end
      // The frame ends only with every tile dispatched and reported
      if (active_q && drained) begin
        assert (dispatched_q == all_tiles);
        assert (reported_q == all_tiles);
        assert ((enc_held_q == '0) && (dec_held_q == '0));
      end
    end
  end

  // Cover a frame of three tiles on both lanes
  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      cover (active_q && drained && (tiles_q == 7'd3) && (reported_q == 64'h7));
    end
  end

endmodule
