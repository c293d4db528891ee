// Quantizer scaling lanes

module scp_tcq_lanes
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::tap_t;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic         [             2:0][7:0][8*WEIGHT_W-1:0] weights_i,
    input  logic         [GROUP_WORD_W-1:0]                      group_data_i,
    input  logic                                                 valid_i,
    input  tq_token_t                                            token_i,
    input  tq_blk_info_t                                         info_i,
    input  logic                                                 flat_i,
    output logic                                                 tap_valid_o,
    output tap_t                                                 tap_o,
    output logic                                                 scaled_valid_o,
    output tq_scaled_t                                           scaled_o
);

  `include "scp_assert.svh"

  // Raster index inside a group of each scan position
  localparam logic [3:0] RasterOfScan[16] = '{
      4'd0,
      4'd4,
      4'd1,
      4'd8,
      4'd5,
      4'd2,
      4'd12,
      4'd9,
      4'd6,
      4'd3,
      4'd13,
      4'd10,
      4'd7,
      4'd14,
      4'd11,
      4'd15
  };

  typedef struct packed {
    tq_mark_t    mark;
    logic [14:0] qs;
    logic [5:0]  shift9;
  } stage_t;

  typedef struct packed {
    tq_mark_t     mark;
    tq_lane_tag_t lane;
  } side_t;

  localparam int unsigned SideW = $bits(side_t);
  localparam int unsigned LaneTagW = $bits(tq_lane_tag_t);

  tq_blk_info_t t2_info_q;
  tq_blk_info_t t3_info_q;
  tq_blk_info_t t4_info_q;

  always_ff @(posedge clk_i) begin
    t2_info_q <= info_i;
    t3_info_q <= t2_info_q;
    t4_info_q <= t3_info_q;
  end

  // Pick two coefficients and their weights
  logic                     t2_valid_q;
  stage_t                   t2_token_q;
  tq_lane_tag_t [1:0]       t2_tag_q;
  logic         [1:0][15:0] t2_abs_q;
  logic         [1:0][ 7:0] t2_weight_q;
  logic                     t3_valid_q;
  stage_t                   t3_token_q;
  tq_lane_tag_t [1:0]       t3_tag_q;
  logic         [1:0][15:0] t3_abs_q;
  logic         [1:0][16:0] t3_recip_q;
  logic         [1:0][ 7:0] t3_weight_q;
  logic         [1:0][15:0] t4_abs_q;
  logic         [1:0][ 7:0] t4_weight_q;
  logic                     t4_valid_q;
  stage_t                   t4_token_q;
  tq_lane_tag_t [1:0]       t4_tag_q;
  logic         [1:0][31:0] t4_scaled_q;

  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
    logic [3:0] scan;
    logic [3:0] raster;
    logic [15:0] coef;
    logic [4:0] pos_x;
    logic [4:0] pos_y;
    logic [2:0] row;
    logic [2:0] column;
    logic [16:0] recip;

    logic [7:0][8*WEIGHT_W-1:0] matrix;

    always_comb begin
      unique case (token_i.comp)
        2'd1:    matrix = weights_i[1];
        2'd2:    matrix = weights_i[2];
        default: matrix = weights_i[0];
      endcase
    end

    assign scan = 4'(4'd15 - {token_i.pair, 1'b0} - 4'(lane));
    assign raster = RasterOfScan[scan];
    assign coef = group_data_i[raster[3:2]*ROW_WORD_W+raster[1:0]*COEF_W+:COEF_W];
    assign pos_x = {token_i.mark.x, raster[1:0]};
    assign pos_y = {token_i.mark.y, raster[3:2]};
    assign row = 3'({pos_y, 3'b000} >> token_i.log2h);
    assign column = 3'({pos_x, 3'b000} >> token_i.log2w);

    always_ff @(posedge clk_i) begin
      t2_tag_q[lane].neg    <= coef[15];
      t2_tag_q[lane].raster <= raster;
      t2_tag_q[lane].scan   <= scan;
      t2_abs_q[lane]        <= coef[15] ? 16'(-coef) : coef;
      t2_weight_q[lane]     <= flat_i ? 8'd16 : matrix[row][column*8+:8];
    end

    scp_tcq_recip_rom u_recip_rom (
        .weight_i(t2_weight_q[lane]),
        .recip_o (recip)
    );

    always_ff @(posedge clk_i) begin
      t3_tag_q[lane] <= t2_tag_q[lane];
      t3_abs_q[lane] <= t2_abs_q[lane];
      t3_recip_q[lane] <= recip;
      t3_weight_q[lane] <= t2_weight_q[lane];
      t4_abs_q[lane] <= t3_abs_q[lane];
      t4_weight_q[lane] <= t3_weight_q[lane];
      t4_tag_q[lane] <= t3_tag_q[lane];
      t4_scaled_q[lane] <= 32'(t3_abs_q[lane] * t3_recip_q[lane]);
    end
  end

  // Mark transform-skip tokens, which carry no trellis step
  logic t2_flat_q;
  logic t3_flat_q;
  logic t4_flat_q;

  always_ff @(posedge clk_i) begin
    t2_flat_q <= flat_i;
    t3_flat_q <= t2_flat_q;
    t4_flat_q <= t3_flat_q;
  end

  always_ff @(posedge clk_i) begin
    t2_token_q.mark   <= token_i.mark;
    t2_token_q.qs     <= token_i.qs;
    t2_token_q.shift9 <= token_i.shift9;
    t3_token_q        <= t2_token_q;
    t4_token_q        <= t3_token_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
      t3_valid_q <= 1'b0;
      t4_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= valid_i;
      t3_valid_q <= t2_valid_q;
      t4_valid_q <= t3_valid_q;
    end
  end

  // Hand every token to the trellis, which runs on the TCQ quantizer only
  assign tap_valid_o = t4_valid_q;

  always_comb begin
    tap_o             = '0;
    tap_o.pair        = (t4_token_q.mark.kind == TOKEN_PAIR) && !t4_flat_q;
    tap_o.solo        = (t4_token_q.mark.kind == TOKEN_SOLO) && !t4_token_q.mark.final_item;
    tap_o.final_item  = t4_token_q.mark.final_item;
    tap_o.block_end   = t4_token_q.mark.block_end;
    tap_o.group       = t4_token_q.mark.group;
    tap_o.group_x     = t4_token_q.mark.x;
    tap_o.group_y     = t4_token_q.mark.y;
    tap_o.walk_flag   = t4_token_q.mark.walk_flag;
    tap_o.log2w       = t4_info_q.log2w;
    tap_o.log2h       = t4_info_q.log2h;
    tap_o.comp        = t4_info_q.comp;
    tap_o.qp          = t4_info_q.qp;
    tap_o.start_group = t4_info_q.start_group;
    tap_o.stored      = t4_info_q.stored;
    for (int lane = 0; lane < 2; lane++) begin
      tap_o.raster[lane] = t4_tag_q[lane].raster;
      tap_o.scan[lane]   = t4_tag_q[lane].scan;
      tap_o.neg[lane]    = t4_tag_q[lane].neg;
      tap_o.abs[lane]    = t4_abs_q[lane];
      tap_o.weight[lane] = t4_weight_q[lane];
      tap_o.scaled[lane] = t4_scaled_q[lane];
    end
  end

  // Scale and round both lanes
  logic                     sc_valid;
  side_t                    sc_side;
  tq_lane_tag_t             sc_tag1;
  logic         [1:0][15:0] sc_abs;
  logic         [1:0][ 9:0] sc_residual;
  logic         [1:0]       unused_nonzero;
  logic                     sc_valid1;

  scp_tcq_scaler #(
      .SIDE_W(SideW)
  ) u_scaler0 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (t4_valid_q),
      .scaled_i   (t4_scaled_q[0]),
      .qs_i       (t4_token_q.qs),
      .shift9_i   (t4_token_q.shift9),
      .neg_i      (t4_tag_q[0].neg),
      .side_i     ({t4_token_q.mark, t4_tag_q[0]}),
      .valid_o    (sc_valid),
      .level_abs_o(sc_abs[0]),
      .residual_o (sc_residual[0]),
      .nonzero_o  (unused_nonzero[0]),
      .side_o     (sc_side)
  );

  scp_tcq_scaler #(
      .SIDE_W(LaneTagW)
  ) u_scaler1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (t4_valid_q),
      .scaled_i   (t4_scaled_q[1]),
      .qs_i       (t4_token_q.qs),
      .shift9_i   (t4_token_q.shift9),
      .neg_i      (t4_tag_q[1].neg),
      .side_i     (t4_tag_q[1]),
      .valid_o    (sc_valid1),
      .level_abs_o(sc_abs[1]),
      .residual_o (sc_residual[1]),
      .nonzero_o  (unused_nonzero[1]),
      .side_o     (sc_tag1)
  );

  assign scaled_valid_o = sc_valid;

  assign scaled_o.mark = sc_side.mark;
  assign scaled_o.tag[0] = sc_side.lane;
  assign scaled_o.tag[1] = sc_tag1;
  assign scaled_o.level_abs = sc_abs;
  assign scaled_o.residual = sc_residual;

  `SCP_ASSERT(scalers_in_step, sc_valid == sc_valid1)
  `SCP_ASSERT_KNOWN(tap_valid_known, tap_valid_o)

endmodule
