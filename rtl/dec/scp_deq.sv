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
  localparam int unsigned GroupsPerHalf = 64;
  localparam int unsigned BufWords = 2 * GroupsPerHalf;
  localparam int unsigned BufAddrW = $clog2(BufWords);
  localparam int unsigned LevelScaleW = 7;
  localparam int unsigned QStarW = 18;
  localparam int unsigned WeightedW = WEIGHT_W + QStarW;
  localparam int unsigned ProdW = WeightedW + LevelScaleW + 2;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned CompCount = 3;
  localparam int unsigned WideW = ProdW + 10;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [2:0] gx;
    logic [2:0] gy;
    logic [3:0] pos;
  } slot_t;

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
  logic [1:0] half_busy_q;
  block_hdr_t [1:0] half_hdr_q;
  logic [1:0][GroupsPerHalf-1:0] group_valid_q;

  // Parameters of the block being filled
  logic [2:0] blk_lw_q, blk_lh_q;
  logic [1:0] blk_comp_q;
  logic blk_left_q;
  logic [ShiftW-1:0] blk_amount_q;
  logic [LevelScaleW-1:0] blk_scale_q;
  logic blk_tcq_q;

  logic [6:0] qp_eff;
  logic [3:0] qp_div;
  logic [2:0] qp_mod;
  logic [3:0] beta;
  logic gamma;
  logic [ShiftW-1:0] shift;

  always_comb begin
    logic [11:0] product;
    qp_eff = (cfg_i.quant == QUANT_TCQ) ? 7'(in_hdr_i.qp) + 7'd1 : 7'(in_hdr_i.qp);
    product = 12'(qp_eff) * 12'd43;
    qp_div = 4'(product >> 8);
    qp_mod = 3'(qp_eff - 7'(qp_div) * 7'd6);
    beta = (4'(in_hdr_i.hdr.log2w) + 4'(in_hdr_i.hdr.log2h) + 4'd1) >> 1;
    gamma = (({beta, 1'b0}) != 5'(in_hdr_i.hdr.log2w) + 5'(in_hdr_i.hdr.log2h));
    shift = cfg_i.bit_depth + 5'(beta) - ((cfg_i.quant == QUANT_TCQ) ? 5'd4 : 5'd5);
  end

  assign in_ready_o = !(in_hdr_en_i && half_busy_q[next_half_q]);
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
      half_hdr_q <= '0;
    end else if (take && in_hdr_en_i) begin
      next_half_q <= !next_half_q;
      fill_half_q <= next_half_q;
      half_hdr_q[next_half_q] <= in_hdr_i.hdr;
      blk_lw_q <= in_hdr_i.hdr.log2w;
      blk_lh_q <= in_hdr_i.hdr.log2h;
      blk_comp_q <= in_hdr_i.hdr.comp;
      blk_left_q <= (ShiftW'(qp_div) >= shift);
      blk_amount_q <= (ShiftW'(qp_div) >= shift) ? ShiftW'(qp_div) - shift : shift - ShiftW'(qp_div);
      blk_scale_q <= level_scale(gamma, qp_mod);
      blk_tcq_q <= (cfg_i.quant == QUANT_TCQ);
    end
  end

  // Stage 1: weight and the TCQ level
  logic s1_valid_q;
  logic [Lanes-1:0] s1_en_q;
  logic [Lanes-1:0][WEIGHT_W-1:0] s1_weight_q;
  logic [Lanes-1:0][QStarW-1:0] s1_qstar_q;
  slot_t [Lanes-1:0] s1_slot_q;
  logic s1_commit_q, s1_drop_q, s1_tile_end_q;
  logic s1_half_q;
  logic [LevelScaleW-1:0] s1_scale_q;
  logic s1_left_q;
  logic [ShiftW-1:0] s1_amount_q;

  logic [Lanes-1:0][WEIGHT_W-1:0] weight;
  logic [Lanes-1:0][QStarW-1:0] qstar;
  slot_t [Lanes-1:0] slot;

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
      weight[i] = cfg_i.scaling_en ? matrix[row][WEIGHT_W*col+:WEIGHT_W] : 8'd16;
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
      s1_en_q <= '0;
      s1_weight_q <= '0;
      s1_qstar_q <= '0;
      s1_slot_q <= '0;
      s1_commit_q <= 1'b0;
      s1_drop_q <= 1'b0;
      s1_tile_end_q <= 1'b0;
      s1_half_q <= 1'b0;
      s1_scale_q <= '0;
      s1_left_q <= 1'b0;
      s1_amount_q <= '0;
    end else begin
      s1_valid_q <= take && (|in_lvl_en_i || in_commit_i || in_drop_i || in_tile_end_i);
      s1_en_q <= take ? in_lvl_en_i : '0;
      s1_weight_q <= weight;
      s1_qstar_q <= qstar;
      s1_slot_q <= slot;
      s1_commit_q <= take && in_commit_i;
      s1_drop_q <= take && in_drop_i;
      s1_tile_end_q <= take && in_tile_end_i;
      s1_half_q <= (take && in_hdr_en_i) ? next_half_q : fill_half_q;
      s1_scale_q <= blk_scale_q;
      s1_left_q <= blk_left_q;
      s1_amount_q <= blk_amount_q;
    end
  end

  // Stage 2: level times weight
  logic s2_valid_q;
  logic [Lanes-1:0] s2_en_q;
  logic [Lanes-1:0][WeightedW-1:0] s2_weighted_q;
  slot_t [Lanes-1:0] s2_slot_q;
  logic s2_commit_q, s2_drop_q, s2_tile_end_q;
  logic s2_half_q;
  logic [LevelScaleW-1:0] s2_scale_q;
  logic s2_left_q;
  logic [ShiftW-1:0] s2_amount_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_en_q <= '0;
      s2_weighted_q <= '0;
      s2_slot_q <= '0;
      s2_commit_q <= 1'b0;
      s2_drop_q <= 1'b0;
      s2_tile_end_q <= 1'b0;
      s2_half_q <= 1'b0;
      s2_scale_q <= '0;
      s2_left_q <= 1'b0;
      s2_amount_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_en_q <= s1_en_q;
      for (int i = 0; i < Lanes; i++) begin
        s2_weighted_q[i] <= WeightedW'($signed({1'b0, s1_weight_q[i]}) * $signed(s1_qstar_q[i]));
      end
      s2_slot_q <= s1_slot_q;
      s2_commit_q <= s1_commit_q;
      s2_drop_q <= s1_drop_q;
      s2_tile_end_q <= s1_tile_end_q;
      s2_half_q <= s1_half_q;
      s2_scale_q <= s1_scale_q;
      s2_left_q <= s1_left_q;
      s2_amount_q <= s1_amount_q;
    end
  end

  // Stage 3: times the level scale of equation (4), plus the rounding term of a right shift
  logic s3_valid_q;
  logic [Lanes-1:0] s3_en_q;
  logic [Lanes-1:0][ProdW-1:0] s3_prod_q;
  slot_t [Lanes-1:0] s3_slot_q;
  logic s3_commit_q, s3_drop_q, s3_tile_end_q;
  logic s3_half_q;
  logic s3_left_q;
  logic [ShiftW-1:0] s3_amount_q;
  logic [ProdW-1:0] round;

  assign round = s2_left_q ? '0 : (ProdW'(1) << s2_amount_q) >> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_en_q <= '0;
      s3_prod_q <= '0;
      s3_slot_q <= '0;
      s3_commit_q <= 1'b0;
      s3_drop_q <= 1'b0;
      s3_tile_end_q <= 1'b0;
      s3_half_q <= 1'b0;
      s3_left_q <= 1'b0;
      s3_amount_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_en_q <= s2_en_q;
      for (int i = 0; i < Lanes; i++) begin
        s3_prod_q[i] <= ProdW'($signed(s2_weighted_q[i]) * $signed({1'b0, s2_scale_q})) + round;
      end
      s3_slot_q <= s2_slot_q;
      s3_commit_q <= s2_commit_q;
      s3_drop_q <= s2_drop_q;
      s3_tile_end_q <= s2_tile_end_q;
      s3_half_q <= s2_half_q;
      s3_left_q <= s2_left_q;
      s3_amount_q <= s2_amount_q;
    end
  end

  // Stage 4: shift and clip. The two shifts of equation (4) are merged into one, a left shift
  // where the exponent is the larger and else a right shift, whose rounding term is added in
  // stage 3.
  logic s4_valid_q;
  logic [Lanes-1:0] s4_en_q;
  logic [Lanes-1:0][COEF_W-1:0] s4_coef_q;
  slot_t [Lanes-1:0] s4_slot_q;
  logic s4_commit_q, s4_drop_q, s4_tile_end_q;
  logic s4_half_q;

  logic [Lanes-1:0][COEF_W-1:0] coef;

  localparam logic signed [WideW-1:0] CoefMax = WideW'(32767);
  localparam logic signed [WideW-1:0] CoefMin = -WideW'(32768);

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      logic signed [WideW-1:0] wide;
      logic signed [WideW-1:0] rounded;
      wide = WideW'($signed(s3_prod_q[i]));
      if (s3_left_q) begin
        rounded = wide <<< s3_amount_q;
      end else begin
        rounded = wide >>> s3_amount_q;
      end
      if (rounded > CoefMax) begin
        coef[i] = 16'h7fff;
      end else if (rounded < CoefMin) begin
        coef[i] = 16'h8000;
      end else begin
        coef[i] = COEF_W'(rounded);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_en_q <= '0;
      s4_coef_q <= '0;
      s4_slot_q <= '0;
      s4_commit_q <= 1'b0;
      s4_drop_q <= 1'b0;
      s4_tile_end_q <= 1'b0;
      s4_half_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s4_en_q <= s3_en_q;
      s4_coef_q <= coef;
      s4_slot_q <= s3_slot_q;
      s4_commit_q <= s3_commit_q;
      s4_drop_q <= s3_drop_q;
      s4_tile_end_q <= s3_tile_end_q;
      s4_half_q <= s3_half_q;
    end
  end

  // Group assembly into the raster buffer
  logic asm_valid_q;
  logic [2:0] asm_gx_q, asm_gy_q;
  logic asm_half_q;
  logic [GROUP_WORD_W-1:0] asm_word_q;

  logic new_group;
  logic flush_group;
  logic buf_we;
  logic [BufAddrW-1:0] buf_waddr;
  logic [GROUP_WORD_W-1:0] buf_wdata;
  logic [GROUP_WORD_W-1:0] asm_base;

  // Queue of committed halves waiting for write-out, in block order
  logic [1:0] queue_valid_q;
  logic [1:0] queue_half_q;
  logic tile_end_q;
  logic out_done;
  logic out_half;

  always_comb begin
    new_group = s4_valid_q && (|s4_en_q) &&
        (!asm_valid_q || asm_gx_q != s4_slot_q[0].gx || asm_gy_q != s4_slot_q[0].gy ||
         asm_half_q != s4_half_q);
    flush_group = asm_valid_q && (new_group || (s4_valid_q && s4_commit_q));
    buf_we = flush_group;
    buf_waddr = {asm_half_q, asm_gy_q, asm_gx_q};
    buf_wdata = asm_word_q;
    asm_base = new_group ? '0 : asm_word_q;
    for (int i = 0; i < Lanes; i++) begin
      if (s4_valid_q && s4_en_q[i]) begin
        asm_base[COEF_W*s4_slot_q[i].pos+:COEF_W] = s4_coef_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_valid_q <= 1'b0;
      asm_gx_q <= '0;
      asm_gy_q <= '0;
      asm_half_q <= 1'b0;
      asm_word_q <= '0;
    end else if (s4_valid_q) begin
      if (s4_commit_q || s4_drop_q) begin
        asm_valid_q <= 1'b0;
      end else if (|s4_en_q) begin
        asm_valid_q <= 1'b1;
        asm_gx_q <= s4_slot_q[0].gx;
        asm_gy_q <= s4_slot_q[0].gy;
        asm_half_q <= s4_half_q;
        asm_word_q <= asm_base;
      end
    end
  end

  // Clear group valid bits at block start, so untouched groups read as zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
    end else begin
      if (take && in_hdr_en_i) begin
        group_valid_q[next_half_q] <= '0;
      end
      if (buf_we) begin
        group_valid_q[asm_half_q][{asm_gy_q, asm_gx_q}] <= 1'b1;
      end
    end
  end

  // Half ownership and the write-out queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_busy_q <= '0;
      queue_valid_q <= '0;
      queue_half_q <= '0;
      tile_end_q <= 1'b0;
    end else begin
      if (take && in_hdr_en_i) begin
        half_busy_q[next_half_q] <= 1'b1;
      end
      if (s4_valid_q && s4_drop_q) begin
        half_busy_q[s4_half_q] <= 1'b0;
      end
      if (out_done) begin
        half_busy_q[out_half] <= 1'b0;
      end

      // Pop the head when its write-out ends, push a commit at the tail
      if (out_done) begin
        queue_valid_q <= {1'b0, queue_valid_q[1]};
        queue_half_q  <= {1'b0, queue_half_q[1]};
      end
      if (s4_valid_q && s4_commit_q) begin
        if (out_done) begin
          queue_valid_q[queue_valid_q[1]] <= 1'b1;
          queue_half_q[queue_valid_q[1]]  <= s4_half_q;
        end else begin
          queue_valid_q[queue_valid_q[0]] <= 1'b1;
          queue_half_q[queue_valid_q[0]]  <= s4_half_q;
        end
      end

      if (s4_valid_q && s4_tile_end_q) begin
        tile_end_q <= 1'b1;
      end else if (tile_done_o) begin
        tile_end_q <= 1'b0;
      end
    end
  end

  // Raster buffer
  logic buf_re;
  logic [BufAddrW-1:0] buf_raddr;
  logic [GROUP_WORD_W-1:0] buf_rdata;

  scp_ram_1r1w #(
      .DEPTH(BufWords),
      .WIDTH(GROUP_WORD_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (buf_we),
      .waddr_i(buf_waddr),
      .wdata_i(buf_wdata),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // Write out the header, then stored rows in raster order
  typedef enum logic [1:0] {
    OutIdle,
    OutRows,
    OutEnd,
    OutWait
  } out_state_e;

  out_state_e out_state_q;
  logic [POS_W-1:0] out_y_q;
  logic [2:0] out_gx_q;
  logic issue;
  logic issue_hdr;
  logic issue_end;
  logic issue_last;
  logic [2:0] width_groups_last;
  logic [POS_W-1:0] height_last;
  block_hdr_t out_hdr;

  // Items in flight through the buffer read
  logic rd_valid_q;
  logic rd_hdr_q;
  logic rd_end_q;
  logic rd_group_valid_q;
  logic [1:0] rd_row_q;
  logic [63:0] rd_raw_q;

  logic fifo_in_valid;
  logic fifo_in_ready;
  bw_item_t fifo_in;
  logic [OutCountW-1:0] fifo_count;

  assign out_half = queue_half_q[0];
  assign out_hdr = half_hdr_q[out_half];
  assign width_groups_last = 3'(((5'd1 << ((out_hdr.log2w > 3'd5) ? 3'd5 : out_hdr.log2w)) >> 2) - 5'd1);
  assign height_last = POS_W'((6'd1 << ((out_hdr.log2h > 3'd5) ? 3'd5 : out_hdr.log2h)) - 6'd1);

  // Keep room for every item already issued
  logic room;
  assign room = (32'(fifo_count) + 32'(rd_valid_q)) < OutDepth - 1;

  always_comb begin
    issue = 1'b0;
    issue_hdr = 1'b0;
    issue_end = 1'b0;
    issue_last = 1'b0;
    out_done = 1'b0;
    buf_re = 1'b0;
    buf_raddr = {out_half, out_y_q[POS_W-1:2], out_gx_q};
    case (out_state_q)
      OutIdle: begin
        if (room && queue_valid_q[0]) begin
          issue = 1'b1;
          issue_hdr = 1'b1;
        end else if (room && tile_end_q && !queue_valid_q[0] && !s4_valid_q && !asm_valid_q) begin
          issue = 1'b1;
          issue_end = 1'b1;
        end
      end
      OutRows: begin
        if (room) begin
          issue = 1'b1;
          buf_re = group_valid_q[out_half][{out_y_q[POS_W-1:2], out_gx_q}];
          issue_last = (out_y_q == height_last) && (out_gx_q == width_groups_last);
          out_done = issue_last;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q <= OutIdle;
      out_y_q <= '0;
      out_gx_q <= '0;
    end else begin
      case (out_state_q)
        OutIdle: begin
          out_y_q  <= '0;
          out_gx_q <= '0;
          if (issue_hdr) begin
            out_state_q <= OutRows;
          end else if (issue_end) begin
            out_state_q <= OutWait;
          end
        end
        OutRows: begin
          if (issue) begin
            if (issue_last) begin
              out_state_q <= OutIdle;
            end else if (out_gx_q == width_groups_last) begin
              out_gx_q <= '0;
              out_y_q  <= out_y_q + 1'b1;
            end else begin
              out_gx_q <= out_gx_q + 1'b1;
            end
          end
        end
        OutWait: begin
          if (tile_done_o) begin
            out_state_q <= OutIdle;
          end
        end
        default: out_state_q <= OutIdle;
      endcase
    end
  end

  // Read the group word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_hdr_q <= 1'b0;
      rd_end_q <= 1'b0;
      rd_group_valid_q <= 1'b0;
      rd_row_q <= '0;
      rd_raw_q <= '0;
    end else begin
      rd_valid_q <= issue;
      rd_hdr_q <= issue_hdr;
      rd_end_q <= issue_end;
      rd_group_valid_q <= buf_re;
      rd_row_q <= out_y_q[1:0];
      rd_raw_q <= {
        16'd0,
        5'd0,
        out_hdr.stored,
        7'd0,
        out_hdr.row_start,
        6'd0,
        out_hdr.comp,
        5'd0,
        out_hdr.log2h,
        5'd0,
        out_hdr.log2w
      };
    end
  end

  always_comb begin
    fifo_in_valid = rd_valid_q;
    fifo_in.kind  = rd_hdr_q ? BW_ITEM_HEADER : rd_end_q ? BW_ITEM_END : BW_ITEM_DATA;
    if (rd_hdr_q) begin
      fifo_in.data = rd_raw_q;
    end else if (rd_group_valid_q) begin
      fifo_in.data = buf_rdata[64*rd_row_q+:64];
    end else begin
      fifo_in.data = '0;
    end
  end

  scp_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(bw_item_t))
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(bw_item_valid_o),
      .out_ready_i(bw_item_ready_i),
      .out_data_o (bw_item_o),
      .count_o    (fifo_count)
  );

  assign tile_done_o = bw_item_valid_o && bw_item_ready_i && (bw_item_o.kind == BW_ITEM_END);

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
  assign unused_cfg = ^{cfg_i.dir, cfg_i.bank, cfg_i.chroma, cfg_i.init_qp, cfg_i.width,
                        cfg_i.height, cfg_i.tile_cols, cfg_i.tile_rows, cfg_i.tile_count,
                        cfg_i.budget_bits, cfg_i.coef_base, cfg_i.stream_base, cfg_i.scaling_base,
                        cfg_i.record_base, cfg_i.stream_size, cfg_i.coef_size, cfg_i.table_id,
                        cfg_i.desc_index, tile_addr_i[2:0], in_hdr_i.zero, in_hdr_i.hdr.row_start,
                        in_hdr_i.hdr.stored};

  `SCP_ASSERT(fifo_never_full, fifo_in_valid |-> fifo_in_ready)
  `SCP_ASSERT(
      one_group_a_beat,
      in_valid_i && in_lvl_en_i == 2'b11 |-> in_lvl_i[0].x[POS_W-1:2] == in_lvl_i[1].x[POS_W-1:2] && in_lvl_i[0].y[POS_W-1:2] == in_lvl_i[1].y[POS_W-1:2])
  `SCP_ASSERT(levels_apart_from_end,
              in_valid_i && |in_lvl_en_i |-> !in_commit_i && !in_drop_i && !in_tile_end_i)
  `SCP_ASSERT(lane_zero_first, in_valid_i && in_lvl_en_i[1] |-> in_lvl_en_i[0])
  `SCP_ASSERT(queue_bound, !(s4_valid_q && s4_commit_q && queue_valid_q == 2'b11 && !out_done))
  `SCP_ASSERT_HANDSHAKE(bw_item_hs, bw_item_valid_o, bw_item_ready_i, bw_item_o)
  `SCP_ASSERT_KNOWN(bw_item_known, bw_item_valid_o ? bw_item_o : '0)
  `SCP_COVER(both_halves_busy, half_busy_q == 2'b11)
  `SCP_COVER(clip_high, s4_valid_q && s4_en_q[0] && s4_coef_q[0] == 16'h7fff)

endmodule
