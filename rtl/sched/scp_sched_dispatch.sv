// Tile dispatch and report collection

module scp_sched_dispatch
  import scp_pkg::*;
#(
    parameter int unsigned NUM_LANES = 2,
    localparam int unsigned EntryW = 4 * 32 + QP_W
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          go_i,
    input  dir_e                          go_dir_i,
    input  logic         [TILE_CNT_W-1:0] go_tiles_i,
    input  addr_t                         go_src_base_i,
    input  addr_t                         go_dst_base_i,
    input  logic         [          31:0] go_cap_i,
    input  logic                          go_cap_table_i,
    input  logic         [      QP_W-1:0] go_qp_i,
    output logic                          drained_o,
    output tile_status_t                  status_or_o,
    output logic                          tbl_re_o,
    output logic         [TILE_IDX_W-1:0] tbl_raddr_o,
    input  logic         [    EntryW-1:0] tbl_rdata_i,
    input  logic         [          63:0] cap_rdata_i,
    output logic         [ NUM_LANES-1:0] enc_job_valid_o,
    input  logic         [ NUM_LANES-1:0] enc_job_ready_i,
    output tile_job_t                     enc_job_o,
    input  logic         [ NUM_LANES-1:0] enc_rpt_valid_i,
    output logic         [ NUM_LANES-1:0] enc_rpt_ready_o,
    input  tile_report_t [ NUM_LANES-1:0] enc_rpt_i,
    input  logic         [ NUM_LANES-1:0] enc_rd_busy_i,
    output logic         [ NUM_LANES-1:0] dec_job_valid_o,
    input  logic         [ NUM_LANES-1:0] dec_job_ready_i,
    output tile_job_t                     dec_job_o,
    input  logic         [ NUM_LANES-1:0] dec_rpt_valid_i,
    output logic         [ NUM_LANES-1:0] dec_rpt_ready_o,
    input  tile_report_t [ NUM_LANES-1:0] dec_rpt_i,
    input  logic         [ NUM_LANES-1:0] dec_rd_busy_i,
    output logic         [ NUM_LANES-1:0] pk_start_valid_o,
    output tile_job_t                     pk_start_o,
    output logic                          pk_rpt_valid_o,
    output tile_report_t                  pk_rpt_o
);

  `include "scp_assert.svh"

  localparam int unsigned AllLanes = 2 * NUM_LANES;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_FETCH,
    JOB_LOAD,
    JOB_FORM,
    JOB_OFFER
  } job_state_e;

  job_state_e job_state_q, job_state_d;

  // Frame parameters latched at go
  dir_e dir_q;
  logic [TILE_CNT_W-1:0] target_q;
  addr_t src_base_q;
  addr_t dst_q, dst_d;
  logic [31:0] cap_q;
  logic cap_table_q;
  logic [QP_W-1:0] qp_q;

  // Progress
  logic [TILE_CNT_W-1:0] next_tile_q, next_tile_d;
  logic [TILE_CNT_W-1:0] reported_q;
  logic [  AllLanes-1:0] busy_q;
  logic [NUM_LANES-1:0] offer_q, offer_d;
  tile_job_t job_q, job_d;
  tile_status_t status_or_q;

  // Lane state
  logic [NUM_LANES-1:0] lane_free;
  logic [NUM_LANES-1:0] lane_pick;
  logic [NUM_LANES-1:0] job_ready;
  logic [NUM_LANES-1:0] job_taken;
  logic any_taken;
  logic encode;

  // Report arbitration
  logic [AllLanes-1:0] rpt_valid;
  logic [AllLanes-1:0] rpt_grant;
  tile_report_t rpt_sel;
  logic rpt_taken;
  logic pk_rpt_valid_q;
  tile_report_t pk_rpt_q;
  logic [NUM_LANES-1:0] pk_start_valid_q;
  tile_job_t pk_start_q;

  // Table entry fields
  logic [EntryW-1:0] entry_q;
  logic [31:0] entry_cap_q;
  logic [31:0] entry_w0, entry_w1, entry_w2, entry_w3;
  logic [QP_W-1:0] entry_qp;

  assign encode = (dir_q == DIR_ENCODE);
  assign {entry_qp, entry_w3, entry_w2, entry_w1, entry_w0} = entry_q;

  // Find the lowest free lane of the frame direction
  always_comb begin
    for (int i = 0; i < NUM_LANES; i++) begin
      lane_free[i] = encode ? (!busy_q[i] && !enc_rd_busy_i[i]) :
          (!busy_q[NUM_LANES+i] && !dec_rd_busy_i[i]);
    end
    lane_pick = '0;
    for (int i = NUM_LANES - 1; i >= 0; i--) begin
      if (lane_free[i]) begin
        lane_pick = '0;
        lane_pick[i] = 1'b1;
      end
    end
  end

  assign job_ready = encode ? enc_job_ready_i : dec_job_ready_i;
  assign job_taken = offer_q & job_ready;
  assign any_taken = |job_taken;

  // Fetch, form and offer one job at a time
  always_comb begin
    job_state_d = job_state_q;
    next_tile_d = next_tile_q;
    dst_d = dst_q;
    offer_d = offer_q;
    job_d = job_q;
    tbl_re_o = 1'b0;

    unique case (job_state_q)
      JOB_IDLE: ;

      JOB_FETCH: begin
        tbl_re_o = 1'b1;
        job_state_d = JOB_LOAD;
      end

      // Register the entry so that the address adds start from a flop
      JOB_LOAD: begin
        job_state_d = JOB_FORM;
      end

      JOB_FORM: begin
        job_d.tile = next_tile_q[TILE_IDX_W-1:0];
        job_d.src_addr = src_base_q + addr_t'(entry_w0);
        job_d.src_bytes = entry_w1;
        job_d.block_count = entry_w2;
        job_d.coef_count = encode ? entry_w3 : 32'd0;
        job_d.dst_addr = dst_q;
        job_d.dst_bytes = !encode ? entry_w3 : cap_table_q ? entry_cap_q : cap_q;
        job_d.qp = encode ? qp_q : entry_qp;
        job_state_d = JOB_OFFER;
      end

      JOB_OFFER: begin
        if (offer_q == '0) begin
          offer_d = lane_pick;
        end else if (any_taken) begin
          offer_d = '0;
          next_tile_d = next_tile_q + 1'b1;
          dst_d = dst_q + addr_t'(job_q.dst_bytes);
          job_state_d = (next_tile_q + 1'b1 == target_q) ? JOB_IDLE : JOB_FETCH;
        end
      end

      default: job_state_d = JOB_IDLE;
    endcase

    if (go_i) begin
      next_tile_d = '0;
      dst_d = go_dst_base_i;
      offer_d = '0;
      job_state_d = (go_tiles_i == '0) ? JOB_IDLE : JOB_FETCH;
    end
  end

  assign tbl_raddr_o = next_tile_q[TILE_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q <= JOB_IDLE;
      next_tile_q <= '0;
      dst_q <= '0;
      offer_q <= '0;
      job_q <= '0;
      entry_q <= '0;
      entry_cap_q <= '0;
      dir_q <= DIR_ENCODE;
      target_q <= '0;
      src_base_q <= '0;
      cap_q <= '0;
      cap_table_q <= 1'b0;
      qp_q <= '0;
    end else begin
      job_state_q <= job_state_d;
      next_tile_q <= next_tile_d;
      dst_q <= dst_d;
      offer_q <= offer_d;
      job_q <= job_d;
      if (job_state_q == JOB_LOAD) begin
        entry_q <= tbl_rdata_i;
        entry_cap_q <= next_tile_q[0] ? cap_rdata_i[63:32] : cap_rdata_i[31:0];
      end
      if (go_i) begin
        dir_q <= go_dir_i;
        target_q <= go_tiles_i;
        src_base_q <= go_src_base_i;
        cap_q <= go_cap_i;
        cap_table_q <= go_cap_table_i && (go_dir_i == DIR_ENCODE);
        qp_q <= go_qp_i;
      end
    end
  end

  assign enc_job_valid_o = encode ? offer_q : '0;
  assign dec_job_valid_o = encode ? '0 : offer_q;
  assign enc_job_o = job_q;
  assign dec_job_o = job_q;

  // Take one report a cycle, lowest lane first
  assign rpt_valid = {dec_rpt_valid_i, enc_rpt_valid_i};

  always_comb begin
    rpt_grant = '0;
    for (int i = AllLanes - 1; i >= 0; i--) begin
      if (rpt_valid[i]) begin
        rpt_grant = '0;
        rpt_grant[i] = 1'b1;
      end
    end
    rpt_sel = '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      if (rpt_grant[i]) begin
        rpt_sel = enc_rpt_i[i];
      end
      if (rpt_grant[NUM_LANES+i]) begin
        rpt_sel = dec_rpt_i[i];
      end
    end
  end

  assign rpt_taken = |rpt_valid;
  assign enc_rpt_ready_o = rpt_grant[NUM_LANES-1:0];
  assign dec_rpt_ready_o = rpt_grant[AllLanes-1:NUM_LANES];

  // Track busy lanes and hand reports on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      reported_q <= '0;
      status_or_q <= '0;
      pk_rpt_valid_q <= 1'b0;
      pk_rpt_q <= '0;
      pk_start_valid_q <= '0;
      pk_start_q <= '0;
    end else begin
      busy_q <= (busy_q & ~rpt_grant) |
          (encode ? {{NUM_LANES{1'b0}}, job_taken} : {job_taken, {NUM_LANES{1'b0}}});
      pk_rpt_valid_q <= rpt_taken;
      if (rpt_taken) begin
        pk_rpt_q <= rpt_sel;
        reported_q <= reported_q + 1'b1;
        status_or_q <= status_or_q | rpt_sel.status;
      end
      if (go_i) begin
        reported_q  <= '0;
        status_or_q <= '0;
      end
      pk_start_valid_q <= job_taken;
      if (any_taken) begin
        pk_start_q <= job_q;
      end
    end
  end

  assign pk_rpt_valid_o = pk_rpt_valid_q;
  assign pk_rpt_o = pk_rpt_q;
  assign pk_start_valid_o = pk_start_valid_q;
  assign pk_start_o = pk_start_q;
  assign status_or_o = status_or_q;

  // Every tile has reported and every lane has drained
  assign drained_o = (job_state_q == JOB_IDLE) && (next_tile_q == target_q) &&
      (reported_q == target_q) && (busy_q == '0) && (enc_rd_busy_i == '0) &&
      (dec_rd_busy_i == '0) && !pk_rpt_valid_q;

`ifndef SYNTHESIS
  // Tiles dispatched and not yet reported
  logic [MAX_TILES-1:0] outstanding_q;
  logic [MAX_TILES-1:0] dispatched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      dispatched_q  <= '0;
    end else if (go_i) begin
      outstanding_q <= '0;
      dispatched_q  <= '0;
    end else begin
      if (any_taken) begin
        outstanding_q[job_q.tile] <= 1'b1;
        dispatched_q[job_q.tile]  <= 1'b1;
      end
      if (rpt_taken) begin
        outstanding_q[rpt_sel.tile] <= 1'b0;
      end
    end
  end

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_lane_assert
    `SCP_ASSERT_HANDSHAKE(enc_job_hs, enc_job_valid_o[i], enc_job_ready_i[i], enc_job_o)
    `SCP_ASSERT_HANDSHAKE(dec_job_hs, dec_job_valid_o[i], dec_job_ready_i[i], dec_job_o)
    `SCP_ASSERT(enc_offer_free, enc_job_valid_o[i] |-> !busy_q[i])
    `SCP_ASSERT(dec_offer_free, dec_job_valid_o[i] |-> !busy_q[NUM_LANES+i])
    `SCP_ASSERT(enc_offer_drained, $rose(enc_job_valid_o[i]) |-> $past(!enc_rd_busy_i[i]))
    `SCP_ASSERT(dec_offer_drained, $rose(dec_job_valid_o[i]) |-> $past(!dec_rd_busy_i[i]))
    `SCP_ASSERT(enc_report_busy, enc_rpt_valid_i[i] |-> busy_q[i])
    `SCP_ASSERT(dec_report_busy, dec_rpt_valid_i[i] |-> busy_q[NUM_LANES+i])
  end

  `SCP_ASSERT(offer_onehot, $onehot0(offer_q))
  `SCP_ASSERT(report_onehot, $onehot0(rpt_grant))
  `SCP_ASSERT(tile_in_order, any_taken |-> (7'(job_q.tile) == next_tile_q))
  `SCP_ASSERT(tile_in_range, any_taken |-> (next_tile_q < target_q))
  `SCP_ASSERT(tile_once, any_taken |-> !dispatched_q[job_q.tile])
  `SCP_ASSERT(report_outstanding, rpt_taken |-> outstanding_q[rpt_sel.tile])
  `SCP_ASSERT(drained_complete, drained_o |-> (outstanding_q == '0))
  `SCP_ASSERT(go_when_drained, go_i |-> drained_o)
  `SCP_ASSERT(report_count, reported_q <= next_tile_q)
  `SCP_ASSERT(slots_ascend, (job_state_q == JOB_OFFER) && any_taken |-> (dst_d >= dst_q))
  `SCP_ASSERT(encode_cap_set, any_taken && encode |-> (job_q.dst_bytes != '0))
  `SCP_COVER(two_lanes_busy, $countones(busy_q) >= 2)
  `SCP_COVER(report_and_dispatch, rpt_taken && any_taken)
`endif

endmodule
