// Trellis branch front end

module scp_tcq_trellis_front
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::*;
  import scp_tcq_cost_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      tile_start_i,
    input  logic [BIT_DEPTH_W-1:0]    bit_depth_i,
    input  logic                      tap_valid_i,
    input  tap_t                      tap_i,
    input  shadow_t                   shadow_i,
    output logic                      merge_o,
    output logic [LAG_SLOT_W-1:0]     merge_block_o,
    output logic                      merge_second_o,
    output logic [31:0]               merged_o,
    output logic                      step_valid_o,
    output step_t                     step_o
);

  `include "scp_assert.svh"

  localparam int unsigned Stages = 5;

  // Per-block parameters of the trellis
  typedef struct packed {
    logic [3:0]            period;
    logic [5:0]            shift_m1;
    logic [14:0]           qs;
    logic [6:0]            scale_a;
    logic [4:0]            recon_b;
    logic [LAMBDA_W-1:0]   lambda;
    logic [LSHIFT_W-1:0]   lambda_shift;
    logic [REM_W-1:0]      rem0;
  } params_t;

  // Token travelling through the stages
  typedef struct packed {
    tap_t    tap;
    params_t params;
  } token_t;

  function automatic logic [14:0] step_size(input logic gamma, input logic [2:0] phase);
    logic [14:0] size;
    unique case ({gamma, phase})
      4'b0_000: size = 15'd26214;
      4'b0_001: size = 15'd23302;
      4'b0_010: size = 15'd20560;
      4'b0_011: size = 15'd18396;
      4'b0_100: size = 15'd16384;
      4'b0_101: size = 15'd14564;
      4'b1_000: size = 15'd18396;
      4'b1_001: size = 15'd16384;
      4'b1_010: size = 15'd14564;
      4'b1_011: size = 15'd13107;
      4'b1_100: size = 15'd11651;
      4'b1_101: size = 15'd10280;
      default:  size = 15'd16384;
    endcase
    return size;
  endfunction

  function automatic logic [6:0] level_scale(input logic gamma, input logic [2:0] phase);
    logic [6:0] scale;
    unique case ({gamma, phase})
      4'b0_000: scale = 7'd40;
      4'b0_001: scale = 7'd45;
      4'b0_010: scale = 7'd51;
      4'b0_011: scale = 7'd57;
      4'b0_100: scale = 7'd64;
      4'b0_101: scale = 7'd72;
      4'b1_000: scale = 7'd57;
      4'b1_001: scale = 7'd64;
      4'b1_010: scale = 7'd72;
      4'b1_011: scale = 7'd80;
      4'b1_100: scale = 7'd90;
      4'b1_101: scale = 7'd102;
      default:  scale = 7'd64;
    endcase
    return scale;
  endfunction

  // Derive the block parameters from the tap
  params_t params;
  logic [6:0] qp_next;
  logic [3:0] period;
  logic [2:0] phase;
  logic [3:0] size_sum;
  logic [2:0] beta;
  logic gamma;
  logic [6:0] scale_a;
  logic [13:0] scale_sq;
  logic signed [7:0] lambda_exp;
  logic [13:0] lambda_round;

  always_comb begin
    qp_next = 7'(tap_i.qp) + 7'd1;
    period = '0;
    for (int i = 1; i <= 10; i++) begin
      if (qp_next >= 7'(6 * i)) begin
        period = 4'(i);
      end
    end
    phase = 3'(qp_next - 7'(6 * period));
    size_sum = {1'b0, tap_i.log2w} + {1'b0, tap_i.log2h};
    beta = 3'((size_sum + 4'd1) >> 1);
    gamma = size_sum[0];
    scale_a = level_scale(gamma, phase);
    scale_sq = 14'(scale_a * scale_a);
    params.period = period;
    params.shift_m1 = 6'(7'd40 + 7'(period) - 7'(bit_depth_i) - 7'(beta));
    params.qs = step_size(gamma, phase);
    params.scale_a = scale_a;
    params.recon_b = 5'(bit_depth_i + 5'(beta) - 5'd4);
    lambda_exp = 8'sd12 + 8'($signed({4'b0, period, 1'b0}))
        - 8'($signed({2'b0, params.recon_b, 1'b0}));
    lambda_round = '0;
    if (lambda_exp >= 0) begin
      params.lambda = scale_sq;
      params.lambda_shift = LSHIFT_W'(lambda_exp);
    end else begin
      lambda_round = 14'((28'(scale_sq) + (28'd1 << (-lambda_exp - 8'sd1))) >> (-lambda_exp));
      params.lambda = lambda_round;
      params.lambda_shift = '0;
    end
    params.rem0 = REM_W'((14'(tap_i.stored) * 14'd7) >> 2);
  end

  // Stage registers
  logic   [Stages:1] valid_q;
  token_t [Stages:1] token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (tile_start_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], tap_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    token_q[1].tap <= tap_i;
    token_q[1].params <= params;
    for (int s = 2; s <= Stages; s++) begin
      token_q[s] <= token_q[s-1];
    end
  end

  // Scale and product halves
  logic [1:0][30:0] high_q;
  logic [1:0][30:0] low_q;
  logic [1:0][14:0] weight_scale_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      high_q[lane] <= 31'(token_q[1].tap.scaled[lane][31:16] * token_q[1].params.qs);
      low_q[lane] <= 31'(token_q[1].tap.scaled[lane][15:0] * token_q[1].params.qs);
      weight_scale_q[lane] <= 15'(token_q[1].tap.weight[lane] * token_q[1].params.scale_a);
    end
  end

  // Distance in q* steps, capped at 16 bits
  logic [1:0][ZC_W-1:0] zc_q;
  logic [1:0][14:0] weight_scale2_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [46:0] product;
      logic [46:0] steps;
      product = (47'(high_q[lane]) << 16) + 47'(low_q[lane]);
      steps = product >> token_q[2].params.shift_m1;
      zc_q[lane] <= (steps > 47'(16'hffff)) ? 16'hffff : steps[15:0];
      weight_scale2_q[lane] <= weight_scale_q[lane];
    end
  end

  // Small multiples of the weight scale, for the candidates around the lowest one
  function automatic logic [31:0] scale_step(input logic [14:0] scale, input logic [2:0] offset);
    logic [31:0] step;
    unique case (offset)
      3'd0: step = '0;
      3'd1: step = 32'(scale);
      3'd2: step = 32'(scale) << 1;
      3'd3: step = 32'(scale) + (32'(scale) << 1);
      3'd4: step = 32'(scale) << 2;
      default: step = -32'(scale);
    endcase
    return step;
  endfunction

  // Reconstruction products of the candidate levels
  logic [1:0][1:0][1:0][31:0] recon_q;

  // Every candidate level is the lowest one plus 0, 1 or 2, so one product serves both
  // quantizers: w a q* = 2 w a lowest + w a (2 (level - lowest) - k).
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [ZC_W-1:0] cap;
      logic [ZC_W-1:0] lowest;
      logic [31:0] twice;
      cap = token_q[3].tap.neg[lane] ? 16'd32767 : 16'd32766;
      lowest = (zc_q[lane][ZC_W-1:1] > 15'(cap)) ? cap : {1'b0, zc_q[lane][ZC_W-1:1]};
      twice = 32'(weight_scale2_q[lane] * lowest) << 1;
      for (int k = 0; k < 2; k++) begin
        logic [ZC_W:0] half;
        logic [ZC_W-1:0] base;
        half = ({1'b0, zc_q[lane]} + 17'(k)) >> 1;
        base = (half > 17'(cap)) ? cap : half[15:0];
        for (int r = 0; r < 2; r++) begin
          logic [ZC_W-1:0] level;
          logic [2:0] offset;
          level = (base[0] == r[0]) ? base : base + 16'd1;
          offset = 3'({level - lowest, 1'b0}) - 3'(k);
          recon_q[lane][k][r] <= (level == '0) ? '0
              : twice + scale_step(weight_scale2_q[lane], offset);
        end
      end
    end
  end

  // Reconstruction by equation (4) and the clip
  logic [1:0][1:0][1:0][17:0] diff_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int k = 0; k < 2; k++) begin
        for (int r = 0; r < 2; r++) begin
          logic [42:0] wide;
          logic [42:0] shifted;
          logic [16:0] limit;
          logic [16:0] recon;
          limit = token_q[4].tap.neg[lane] ? 17'd32768 : 17'd32767;
          wide = (43'(recon_q[lane][k][r]) << token_q[4].params.period)
              + (43'd1 << (token_q[4].params.recon_b - 5'd1))
              - 43'(token_q[4].tap.neg[lane]);
          shifted = wide >> token_q[4].params.recon_b;
          recon = (recon_q[lane][k][r] == '0) ? '0
              : (shifted > 43'(limit)) ? limit : shifted[16:0];
          diff_q[lane][k][r] <= 18'({1'b0, token_q[4].tap.abs[lane]}) - 18'(recon);
        end
      end
    end
  end

  // Block starts, found at stage 2 so that the merge they decide leaves from a register at
  // stage 3, two cycles before the block's first token reads the registered shadow. The stages
  // never stall, so a token at stage 2 is at stage 3 in the next cycle.
  logic [1:0][ZC_W-1:0] zc2_q;
  logic [1:0][ZC_W-1:0] zc3_q;
  logic                 new_block_q;
  logic                 t2_item;
  logic                 t2_block;

  always_ff @(posedge clk_i) begin
    zc2_q <= zc_q;
    zc3_q <= zc2_q;
  end

  assign t2_item  = valid_q[2] && !token_q[2].tap.final_item;
  assign t2_block = t2_item && new_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_block_q <= 1'b1;
    end else if (tile_start_i) begin
      new_block_q <= 1'b1;
    end else if (t2_item) begin
      new_block_q <= token_q[2].tap.block_end || token_q[2].tap.solo;
    end
  end

  // Retirement lag of the starting block, from the stored counts of every block mark
  logic [LAG_W-1:0] lag;

  scp_lag u_lag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_start_i(tile_start_i),
      .stored_i    (token_q[2].tap.stored),
      .step_i      (t2_block),
      .lag_o       (lag)
  );

  // Merge every block from the first unmerged one to block k - d(k). Before block k starts,
  // blocks k - d(k - 1) to k - 1 (or all of them, early in a tile) are unmerged, so at most
  // LAG_MAX are and a merge takes two at most.
  logic [LAG_W-1:0]      unmerged_q;
  logic [LAG_W:0]        reach;
  logic [LAG_W:0]        merge_blocks;
  logic [31:0]           merged_q;
  logic                  merge_q;
  logic                  merge_second_q;
  logic [LAG_SLOT_W-1:0] merge_block_q;

  assign reach = {1'b0, unmerged_q} + 1'b1;
  assign merge_blocks = (reach > (LAG_W + 1)'(lag)) ? reach - (LAG_W + 1)'(lag) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unmerged_q     <= '0;
      merged_q       <= '0;
      merge_q        <= 1'b0;
      merge_second_q <= 1'b0;
      merge_block_q  <= '0;
    end else if (tile_start_i) begin
      unmerged_q     <= '0;
      merged_q       <= '0;
      merge_q        <= 1'b0;
      merge_second_q <= 1'b0;
      merge_block_q  <= '0;
    end else begin
      merge_q <= 1'b0;
      if (t2_block) begin
        unmerged_q     <= LAG_W'(reach - merge_blocks);
        merged_q       <= merged_q + 32'(merge_blocks);
        merge_q        <= (merge_blocks != '0);
        merge_second_q <= (merge_blocks == (LAG_W + 1)'(2));
        merge_block_q  <= LAG_SLOT_W'(merged_q);
      end
    end
  end

  assign merge_o = merge_q;
  assign merge_block_o = merge_block_q;
  assign merge_second_o = merge_second_q;
  assign merged_o = merged_q;

  `SCP_ASSERT(merge_at_most_two, t2_block |-> merge_blocks <= (LAG_W + 1)'(2))
  `SCP_ASSERT(unmerged_bound, 32'(unmerged_q) <= LAG_MAX)
  `SCP_ASSERT(merge_at_block_start, merge_o |-> valid_q[3] && !token_q[3].tap.final_item)
  `SCP_COVER(merge_two_blocks, t2_block && merge_blocks == (LAG_W + 1)'(2))
  `SCP_COVER(merge_skipped, t2_block && merge_blocks == '0 && merged_q != '0)

  // Distortions, context lookups and step costs
  scp_tcq_trellis_costs u_costs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_start_i  (tile_start_i),
      .tap_valid_i   (valid_q[5]),
      .tap_i         (token_q[5].tap),
      .lambda_i      (token_q[5].params.lambda),
      .lambda_shift_i(token_q[5].params.lambda_shift),
      .rem0_i        (token_q[5].params.rem0),
      .zc_i          (zc3_q),
      .diff_i        (diff_q),
      .shadow_i      (shadow_i),
      .step_valid_o  (step_valid_o),
      .step_o        (step_o)
  );

  `SCP_ASSERT(shift_range, valid_q[2] && token_q[2].tap.pair |-> token_q[2].params.shift_m1 inside {[18:40]})

endmodule
