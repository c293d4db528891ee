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
        .wr_cmd_valid_o (wr_cmd_valid_o[i]),
        .wr_cmd_ready_i (wr_cmd_ready_i[i]),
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
  `SCP_ASSERT(finish_after_lanes, finish_valid_i |-> (sub_valid_i == '0))

endmodule
