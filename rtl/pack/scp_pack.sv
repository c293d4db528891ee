// Tile substream packer

module scp_pack #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned AXI_DATA_W = 256,
    parameter int unsigned INDEX_ENTRIES = scp_pkg::MAX_TILES,
    localparam int unsigned NumWr = NUM_LANES + 1,
    localparam int unsigned BeatBytes = AXI_DATA_W / 8
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  scp_pkg::frame_cfg_t                                   cfg_i,
    input  logic                                                  scale_wr_valid_i,
    input  scp_pkg::scale_wr_t                                    scale_wr_i,
    input  logic                  [NUM_LANES-1:0]                 start_valid_i,
    input  scp_pkg::tile_job_t                                    start_i,
    input  logic                  [NUM_LANES-1:0]                 sub_valid_i,
    output logic                  [NUM_LANES-1:0]                 sub_ready_o,
    input  scp_pkg::sub_bytes_t   [NUM_LANES-1:0]                 sub_i,
    output logic                  [NUM_LANES-1:0]                 sub_done_o,
    output logic                  [NUM_LANES-1:0][          31:0] sub_len_o,
    output logic                  [NUM_LANES-1:0]                 sub_overflow_o,
    input  logic                                                  rpt_valid_i,
    input  scp_pkg::tile_report_t                                 rpt_i,
    input  logic                                                  finish_valid_i,
    output logic                                                  finish_ready_o,
    input  scp_pkg::pack_finish_t                                 finish_i,
    output logic                                                  done_o,
    output logic                  [         31:0]                 bytes_o,
    input  logic                                                  wr_idle_i,
    input  logic                  [    NumWr-1:0]                 wr_resp_i,
    input  logic                  [    NumWr-1:0]                 wr_err_i,
    output logic                  [    NumWr-1:0]                 wr_cmd_valid_o,
    input  logic                  [    NumWr-1:0]                 wr_cmd_ready_i,
    output scp_pkg::wr_cmd_t      [    NumWr-1:0]                 wr_cmd_o,
    output logic                  [    NumWr-1:0]                 wr_data_valid_o,
    input  logic                  [    NumWr-1:0]                 wr_data_ready_i,
    output logic                  [    NumWr-1:0][AXI_DATA_W-1:0] wr_data_o,
    output logic                  [    NumWr-1:0][ BeatBytes-1:0] wr_strb_o,
    output logic                  [    NumWr-1:0]                 wr_last_o
);

  `include "scp_assert.svh"

  import scp_pkg::*;

  logic lane_start_enable;

  // Lane writers start only in encode frames
  assign lane_start_enable = (cfg_i.dir == DIR_ENCODE);

  // Each lane keeps the tile of every burst awaiting its response, so that a
  // write error is charged to the tile that owns it, even after the lane has
  // moved on to its next tile
  localparam int unsigned MaxPending = 16;

  logic [NUM_LANES-1:0] lane_cmd_valid;
  logic [NUM_LANES-1:0] lane_cmd_ready;
  logic [NUM_LANES-1:0] owner_room;
  logic [NUM_LANES-1:0][TILE_IDX_W-1:0] lane_tile_q;
  logic [NUM_LANES-1:0][TILE_IDX_W-1:0] owner_tile;
  logic [NUM_LANES-1:0] owner_valid;
  logic werr_valid;
  logic [TILE_IDX_W-1:0] werr_tile;

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_owner
    logic [$clog2(MaxPending+1)-1:0] unused_owner_count;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_tile_q[i] <= '0;
      end else if (start_valid_i[i]) begin
        lane_tile_q[i] <= start_i.tile;
      end
    end

    assign wr_cmd_valid_o[i] = lane_cmd_valid[i] && owner_room[i];
    assign lane_cmd_ready[i] = wr_cmd_ready_i[i] && owner_room[i];

    scp_fifo #(
        .DEPTH(MaxPending),
        .WIDTH(TILE_IDX_W)
    ) u_owner_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (wr_cmd_valid_o[i] && wr_cmd_ready_i[i]),
        .in_ready_o (owner_room[i]),
        .in_data_i  (lane_tile_q[i]),
        .out_valid_o(owner_valid[i]),
        .out_ready_i(wr_resp_i[i]),
        .out_data_o (owner_tile[i]),
        .count_o    (unused_owner_count)
    );
  end

  // Errors of the header, directory and record writes have no tile and reach the frame status only
  logic own_werr;

  assign own_werr = wr_resp_i[NUM_LANES] && wr_err_i[NUM_LANES];

  // One response arrives a cycle, so at most one lane reports an error
  always_comb begin
    werr_valid = 1'b0;
    werr_tile  = '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      if (wr_resp_i[i] && wr_err_i[i]) begin
        werr_valid = 1'b1;
        werr_tile  = owner_tile[i];
      end
    end
  end

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_lane
    scp_pack_lane_writer #(
        .AXI_DATA_W(AXI_DATA_W)
    ) u_lane_writer (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_valid_i  (start_valid_i[i] && lane_start_enable),
        .start_i        (start_i),
        .sub_valid_i    (sub_valid_i[i]),
        .sub_ready_o    (sub_ready_o[i]),
        .sub_i          (sub_i[i]),
        .sub_done_o     (sub_done_o[i]),
        .sub_len_o      (sub_len_o[i]),
        .sub_overflow_o (sub_overflow_o[i]),
        .wr_cmd_valid_o (lane_cmd_valid[i]),
        .wr_cmd_ready_i (lane_cmd_ready[i]),
        .wr_cmd_o       (wr_cmd_o[i]),
        .wr_data_valid_o(wr_data_valid_o[i]),
        .wr_data_ready_i(wr_data_ready_i[i]),
        .wr_data_o      (wr_data_o[i]),
        .wr_strb_o      (wr_strb_o[i]),
        .wr_last_o      (wr_last_o[i])
    );
  end

  scp_pack_ctl #(
      .AXI_DATA_W   (AXI_DATA_W),
      .INDEX_ENTRIES(INDEX_ENTRIES)
  ) u_ctl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .scale_wr_valid_i(scale_wr_valid_i),
      .scale_wr_i      (scale_wr_i),
      .start_valid_i   (|start_valid_i),
      .start_i         (start_i),
      .rpt_valid_i     (rpt_valid_i),
      .rpt_i           (rpt_i),
      .finish_valid_i  (finish_valid_i),
      .finish_ready_o  (finish_ready_o),
      .finish_i        (finish_i),
      .done_o          (done_o),
      .bytes_o         (bytes_o),
      .wr_idle_i       (wr_idle_i),
      .werr_valid_i    (werr_valid),
      .werr_tile_i     (werr_tile),
      .own_werr_i      (own_werr),
      .wr_cmd_valid_o  (wr_cmd_valid_o[NUM_LANES]),
      .wr_cmd_ready_i  (wr_cmd_ready_i[NUM_LANES]),
      .wr_cmd_o        (wr_cmd_o[NUM_LANES]),
      .wr_data_valid_o (wr_data_valid_o[NUM_LANES]),
      .wr_data_ready_i (wr_data_ready_i[NUM_LANES]),
      .wr_data_o       (wr_data_o[NUM_LANES]),
      .wr_strb_o       (wr_strb_o[NUM_LANES]),
      .wr_last_o       (wr_last_o[NUM_LANES])
  );

  `SCP_ASSERT(start_one_hot, $onehot0(start_valid_i))
  `SCP_ASSERT(one_response, $onehot0(wr_resp_i))
  `SCP_ASSERT(response_has_owner, (wr_resp_i[NUM_LANES-1:0] & ~owner_valid) == '0)
  `SCP_ASSERT(error_with_response, (wr_err_i & ~wr_resp_i) == '0)
  `SCP_ASSERT(finish_after_lanes, finish_valid_i |-> (sub_valid_i == '0))

endmodule
