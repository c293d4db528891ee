// Dequantizer and block writer feed

module scp_deq
  import scp_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  frame_cfg_t       cfg_i,
    input  logic             scale_wr_valid_i,
    input  scale_wr_t        scale_wr_i,
    input  logic             tile_valid_i,
    input  addr_t            tile_addr_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic             in_hdr_en_i,
    input  dec_block_t       in_hdr_i,
    input  logic       [1:0] in_lvl_en_i,
    input  dec_level_t [1:0] in_lvl_i,
    input  logic             in_commit_i,
    input  logic             in_drop_i,
    input  logic             in_tile_end_i,
    output logic             tile_done_o,
    output logic             bw_base_valid_o,
    output addr_t            bw_base_o,
    output logic             bw_item_valid_o,
    input  logic             bw_item_ready_i,
    output bw_item_t         bw_item_o
);

  `include "scp_assert.svh"

  localparam int unsigned Lanes = 2;
  localparam int unsigned LevelScaleW = 7;
  localparam int unsigned QStarW = 18;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned CompCount = 3;

  function automatic logic [6:0] level_scale(input logic gamma, input logic [2:0] m);
    logic [6:0] a;
    case ({
      gamma, m
    })
      4'b0_000: a = 7'd40;
      4'b0_001: a = 7'd45;
      4'b0_010: a = 7'd51;
      4'b0_011: a = 7'd57;
      4'b0_100: a = 7'd64;
      4'b0_101: a = 7'd72;
      4'b1_000: a = 7'd57;
      4'b1_001: a = 7'd64;
      4'b1_010: a = 7'd72;
      4'b1_011: a = 7'd80;
      4'b1_100: a = 7'd90;
      default:  a = 7'd102;
    endcase
    return a;
  endfunction

  // Scaling matrices, one per component
  logic [CompCount-1:0][7:0][8*WEIGHT_W-1:0] weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
    end else if (scale_wr_valid_i) begin
      for (int c = 0; c < CompCount; c++) begin
        if (scale_wr_i.comp == 2'(c)) begin
          weight_q[c][scale_wr_i.row] <= scale_wr_i.weights;
        end
      end
    end
  end

  // Block intake and the ping-pong halves
  logic take;
  logic next_half_q;
  logic fill_half_q;
  logic [1:0] half_busy;

  // Parameters of the block being filled
  logic [2:0] blk_lw_q, blk_lh_q;
  logic [1:0] blk_comp_q;
  logic blk_left_q;
  logic [ShiftW-1:0] blk_amount_q;
  logic [LevelScaleW-1:0] blk_scale_q;
  logic blk_tcq_q;
  logic blk_flat_q;

  logic ts;
  logic tcq;
  logic [6:0] qp_eff;
  logic [3:0] qp_div;
  logic [2:0] qp_mod;
  logic [3:0] beta;
  logic gamma;
  logic [ShiftW-1:0] shift;

  // Reconstruct a transform-skip block by equation (5), with the QP floor, weight 16, gamma 0,
  // b = 10 and no TCQ
  assign ts  = in_hdr_i.hdr.ts;
  assign tcq = (cfg_i.quant == QUANT_TCQ) && !ts;

  always_comb begin
    logic [11:0] product;
    if (ts) begin
      qp_eff = (in_hdr_i.qp < QP_W'(TS_QP_FLOOR)) ? 7'(TS_QP_FLOOR) : 7'(in_hdr_i.qp);
    end else begin
      qp_eff = tcq ? 7'(in_hdr_i.qp) + 7'd1 : 7'(in_hdr_i.qp);
    end
    product = 12'(qp_eff) * 12'd43;
    qp_div = 4'(product >> 8);
    qp_mod = 3'(qp_eff - 7'(qp_div) * 7'd6);
    beta = (4'(in_hdr_i.hdr.log2w) + 4'(in_hdr_i.hdr.log2h) + 4'd1) >> 1;
    gamma = !ts && (({beta, 1'b0}) != 5'(in_hdr_i.hdr.log2w) + 5'(in_hdr_i.hdr.log2h));
    shift = ts ? ShiftW'(10) : cfg_i.bit_depth + 5'(beta) - (tcq ? 5'd4 : 5'd5);
  end

  assign in_ready_o = !(in_hdr_en_i && half_busy[next_half_q]);
  assign take = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_half_q <= 1'b0;
      fill_half_q <= 1'b0;
      blk_lw_q <= 3'd2;
      blk_lh_q <= 3'd2;
      blk_comp_q <= '0;
      blk_left_q <= 1'b0;
      blk_amount_q <= '0;
      blk_scale_q <= '0;
      blk_tcq_q <= 1'b0;
      blk_flat_q <= 1'b0;
    end else if (take && in_hdr_en_i) begin
      next_half_q <= !next_half_q;
      fill_half_q <= next_half_q;
      blk_lw_q <= in_hdr_i.hdr.log2w;
      blk_lh_q <= in_hdr_i.hdr.log2h;
      blk_comp_q <= in_hdr_i.hdr.comp;
      blk_left_q <= (ShiftW'(qp_div) >= shift);
      blk_amount_q <= (ShiftW'(qp_div) >= shift) ? ShiftW'(qp_div) - shift : shift - ShiftW'(qp_div);
      blk_scale_q <= level_scale(gamma, qp_mod);
      blk_tcq_q <= tcq;
      blk_flat_q <= !cfg_i.scaling_en || ts;
    end
  end

  // Stage 1: weight and the TCQ level
  logic s1_valid_q;
  deq_tag_t s1_tag_q;
  logic [Lanes-1:0][WEIGHT_W-1:0] s1_weight_q;
  logic [Lanes-1:0][QStarW-1:0] s1_qstar_q;
  logic [LevelScaleW-1:0] s1_scale_q;
  logic s1_left_q;
  logic [ShiftW-1:0] s1_amount_q;

  logic [Lanes-1:0][WEIGHT_W-1:0] weight;
  logic [Lanes-1:0][QStarW-1:0] qstar;
  deq_slot_t [Lanes-1:0] slot;

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      logic [2:0] row;
      logic [2:0] col;
      logic [7:0][8*WEIGHT_W-1:0] matrix;
      logic signed [QStarW-1:0] level;
      row = 3'(({3'd0, in_lvl_i[i].y} << 3) >> blk_lh_q);
      col = 3'(({3'd0, in_lvl_i[i].x} << 3) >> blk_lw_q);
      case (blk_comp_q)
        2'd0: matrix = weight_q[0];
        2'd1: matrix = weight_q[1];
        default: matrix = weight_q[2];
      endcase
      weight[i] = blk_flat_q ? 8'd16 : matrix[row][WEIGHT_W*col+:WEIGHT_W];
      level = QStarW'($signed(in_lvl_i[i].level));
      if (blk_tcq_q) begin
        qstar[i] = QStarW'(level <<< 1);
        if (in_lvl_i[i].state[1]) begin
          qstar[i] = level[QStarW-1] ? qstar[i] + QStarW'(1) : qstar[i] - QStarW'(1);
        end
      end else begin
        qstar[i] = level;
      end
      slot[i].gx  = in_lvl_i[i].x[POS_W-1:2];
      slot[i].gy  = in_lvl_i[i].y[POS_W-1:2];
      slot[i].pos = {in_lvl_i[i].y[1:0], in_lvl_i[i].x[1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_tag_q <= '0;
      s1_weight_q <= '0;
      s1_qstar_q <= '0;
      s1_scale_q <= '0;
      s1_left_q <= 1'b0;
      s1_amount_q <= '0;
    end else begin
      s1_valid_q <= take && (|in_lvl_en_i || in_commit_i || in_drop_i || in_tile_end_i);
      s1_tag_q.en <= take ? in_lvl_en_i : '0;
      s1_weight_q <= weight;
      s1_qstar_q <= qstar;
      s1_tag_q.slot <= slot;
      s1_tag_q.commit <= take && in_commit_i;
      s1_tag_q.drop <= take && in_drop_i;
      s1_tag_q.tile_end <= take && in_tile_end_i;
      s1_tag_q.half <= (take && in_hdr_en_i) ? next_half_q : fill_half_q;
      s1_scale_q <= blk_scale_q;
      s1_left_q <= blk_left_q;
      s1_amount_q <= blk_amount_q;
    end
  end

  // Stages 2 to 4: products, shift and clip
  logic s4_valid;
  deq_tag_t s4_tag;
  logic [Lanes-1:0][COEF_W-1:0] s4_coef;

  scp_deq_scale #(
      .QSTAR_W      (QStarW),
      .LEVEL_SCALE_W(LevelScaleW),
      .AMOUNT_W     (ShiftW)
  ) u_scale (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (s1_valid_q),
      .tag_i   (s1_tag_q),
      .weight_i(s1_weight_q),
      .qstar_i (s1_qstar_q),
      .scale_i (s1_scale_q),
      .left_i  (s1_left_q),
      .amount_i(s1_amount_q),
      .valid_o (s4_valid),
      .tag_o   (s4_tag),
      .coef_o  (s4_coef)
  );

  // Group assembly, raster buffer and block write-out
  scp_deq_out u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_i         (take && in_hdr_en_i),
      .open_half_i    (next_half_q),
      .open_hdr_i     (in_hdr_i.hdr),
      .lossless_i     (cfg_i.quant == QUANT_LOSSLESS),
      .half_busy_o    (half_busy),
      .valid_i        (s4_valid),
      .tag_i          (s4_tag),
      .coef_i         (s4_coef),
      .tile_done_o    (tile_done_o),
      .bw_item_valid_o(bw_item_valid_o),
      .bw_item_ready_i(bw_item_ready_i),
      .bw_item_o      (bw_item_o)
  );

  // Pass on the tile base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bw_base_valid_o <= 1'b0;
      bw_base_o <= '0;
    end else begin
      bw_base_valid_o <= tile_valid_i;
      if (tile_valid_i) begin
        bw_base_o <= {tile_addr_i[AXI_ADDR_W-1:3], 3'b000};
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.dir, cfg_i.ts_en, cfg_i.bank, cfg_i.chroma, cfg_i.init_qp, cfg_i.width,
                        cfg_i.height, cfg_i.tile_cols, cfg_i.tile_rows, cfg_i.tile_count,
                        cfg_i.budget_bits, cfg_i.coef_base, cfg_i.stream_base, cfg_i.scaling_base,
                        cfg_i.record_base, cfg_i.stream_size, cfg_i.coef_size, cfg_i.table_id,
                        cfg_i.desc_index, cfg_i.rice, cfg_i.cap_table, tile_addr_i[2:0], in_hdr_i.zero, in_hdr_i.hdr.row_start,
                        in_hdr_i.hdr.stored};

  `SCP_ASSERT(
      one_group_a_beat,
      in_valid_i && in_lvl_en_i == 2'b11 |-> in_lvl_i[0].x[POS_W-1:2] == in_lvl_i[1].x[POS_W-1:2] && in_lvl_i[0].y[POS_W-1:2] == in_lvl_i[1].y[POS_W-1:2])
  `SCP_ASSERT(levels_apart_from_end,
              in_valid_i && |in_lvl_en_i |-> !in_commit_i && !in_drop_i && !in_tile_end_i)
  `SCP_ASSERT(lane_zero_first, in_valid_i && in_lvl_en_i[1] |-> in_lvl_en_i[0])
  `SCP_ASSERT(ts_shape, in_valid_i && in_hdr_en_i && ts |-> ts_shape_ok(in_hdr_i.hdr.log2w,
                                                                        in_hdr_i.hdr.log2h))
  `SCP_ASSERT(ts_right_shift, take && in_hdr_en_i && ts |-> ShiftW'(qp_div) <= shift)
  `SCP_COVER(ts_floor, take && in_hdr_en_i && ts && in_hdr_i.qp < QP_W'(TS_QP_FLOOR))
  `SCP_COVER(ts_in_tcq, take && in_hdr_en_i && ts && cfg_i.quant == QUANT_TCQ)

endmodule
