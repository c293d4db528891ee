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
    output logic [1:0]                merge_block_o,
    output logic [31:0]               block_count_o,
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

  // Distortions
  logic [1:0][1:0][1:0][DIST_W-1:0] distortion_q;
  logic [1:0][DIST_W-1:0] dist0_q;
  logic [1:0][ZC_W-1:0] zc2_q;
  logic [1:0][ZC_W-1:0] zc3_q;
  logic [1:0][ZC_W-1:0] zc4_q;

  always_ff @(posedge clk_i) begin
    zc2_q <= zc_q;
    zc3_q <= zc2_q;
    zc4_q <= zc3_q;
    for (int lane = 0; lane < 2; lane++) begin
      dist0_q[lane] <= DIST_W'(token_q[5].tap.abs[lane] * token_q[5].tap.abs[lane]);
      for (int k = 0; k < 2; k++) begin
        for (int r = 0; r < 2; r++) begin
          logic signed [17:0] diff;
          logic [17:0] magnitude;
          diff = $signed(diff_q[lane][k][r]);
          magnitude = (diff < 0) ? 18'(-diff) : 18'(diff);
          distortion_q[lane][k][r] <= DIST_W'(magnitude * magnitude);
        end
      end
    end
  end

  // Block, group and step positions, tracked where the shadow is read
  logic                   new_block_q;
  logic [31:0]            block_count_q;
  logic [STEP_W-1:0]      step_q;
  logic [7:0][7:0]        group_map_q;
  token_t                 t5;
  logic                   t5_pair;
  logic                   t5_first;
  // Only the block marks of the earlier stage are read
  /* verilator lint_off UNUSEDSIGNAL */
  token_t                 t3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   t3_block;
  shadow_t                shadow_q;
  levels_t                level2;

  assign t5 = token_q[5];
  assign t3 = token_q[3];
  assign t5_pair = valid_q[5] && t5.tap.pair;
  assign t5_first = t5_pair && (t5.tap.group == t5.tap.start_group) && (t5.tap.scan[0] == 4'd15);

  // Form the candidate levels again from q*, rather than carry them down the stages
  assign level2 = step_levels(zc3_q, t5.tap.neg);

  // Register the shadow, so that its lookups start from a flop
  always_ff @(posedge clk_i) begin
    shadow_q <= shadow_i;
  end

  // Merge two cycles before a block's first token reads the registered shadow
  assign t3_block = valid_q[3] && new_block_q && !t3.tap.final_item;
  assign merge_o = t3_block && (block_count_q >= 32'(RETIRE_LAG));
  assign merge_block_o = block_count_q[1:0];
  assign block_count_o = block_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_block_q   <= 1'b1;
      block_count_q <= '0;
    end else if (tile_start_i) begin
      new_block_q   <= 1'b1;
      block_count_q <= '0;
    end else if (valid_q[3] && !t3.tap.final_item) begin
      if (new_block_q) begin
        block_count_q <= block_count_q + 32'd1;
      end
      new_block_q <= t3.tap.block_end || t3.tap.solo;
    end
  end

  logic [2:0] group_w;
  logic [2:0] group_h;
  logic [2:0] step_in_group;
  logic       cgf_neighbour;
  logic [7:0] cgf_index;
  logic [7:0] cbf_index;
  logic       chroma;

  assign chroma = (t5.tap.comp != 2'd0);
  assign group_w = 3'((4'd1 << ((t5.tap.log2w > 3'd5) ? 3'd3 : t5.tap.log2w - 3'd2)) - 4'd1);
  assign group_h = 3'((4'd1 << ((t5.tap.log2h > 3'd5) ? 3'd3 : t5.tap.log2h - 3'd2)) - 4'd1);
  assign step_in_group = 3'((4'd15 - t5.tap.scan[0]) >> 1);

  always_comb begin
    logic right;
    logic below;
    right = (t5.tap.group_x != group_w) && group_map_q[t5.tap.group_y][t5.tap.group_x + 3'd1];
    below = (t5.tap.group_y != group_h) && group_map_q[t5.tap.group_y + 3'd1][t5.tap.group_x];
    if (t5_first) begin
      right = 1'b0;
      below = 1'b0;
    end
    cgf_neighbour = right || below;
  end

  assign cgf_index = 8'(SH_CGF) + {6'd0, chroma, 1'b0} + 8'(cgf_neighbour);
  assign cbf_index = 8'(SH_CBF) + 8'(chroma);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      group_map_q  <= '0;
    end else if (t5_pair) begin
      step_q <= t5_first ? STEP_W'(1) : step_q + STEP_W'(1);
      if (step_in_group == 3'd0) begin
        group_map_q[t5.tap.group_y][t5.tap.group_x] <= t5.tap.walk_flag;
        if (t5_first) begin
          group_map_q <= '0;
          group_map_q[t5.tap.group_y][t5.tap.group_x] <= t5.tap.walk_flag;
        end
      end
    end
  end

  // Context states and costs of both positions from the shadow
  function automatic logic [PQ_W-1:0] entry_state(input shadow_t entries,
                                                  input logic [7:0] index);
    return entries[index];
  endfunction

  function automatic logic [7:0] entry_cost(input shadow_t entries, input logic [7:0] index,
                                            input logic bin);
    return bin_cost(entries[index], bin);
  endfunction

  // Clamp a last-position context index to the shadow, which every legal block stays inside
  function automatic logic [PQ_W-1:0] last_entry(input shadow_t entries, input logic [7:0] index);
    logic [7:0] bounded;
    bounded = (index > 8'(SHADOW_ENTRIES - 1)) ? 8'(SHADOW_ENTRIES - 1) : index;
    return entries[bounded];
  endfunction

  // Rates of the exit candidates and of the position after an exit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RATE_W-1:0] exit_level_rate(input cand_t cand,
                                                        input logic [2:0][1:0][7:0] ctx);
    logic [RATE_W-1:0] rate;
    rate = RATE_W'(ctx[0][cand.gt1]) + RATE_W'(32);
    if (cand.gt1) begin
      rate += RATE_W'(ctx[1][cand.par]) + RATE_W'(ctx[2][cand.gt3]);
    end
    if (cand.gt3) begin
      rate += RATE_W'({cand.rice1[0], 5'd0});
    end
    return rate;
  endfunction

  // Rate of a coded pass-1 position with an empty template
  function automatic logic [RATE_W-1:0] plain_rate(input cand_t cand, input logic zero,
                                                   input pos_costs_t pos_costs,
                                                   input logic [1:0] band);
    logic [RATE_W-1:0] rate;
    if (zero) begin
      rate = RATE_W'(pos_costs.sig[band][0][0]);
    end else begin
      rate = RATE_W'(pos_costs.sig[band][0][1]) + RATE_W'(pos_costs.gt1[0][cand.gt1]) + RATE_W'(32);
      if (cand.gt1) begin
        rate += RATE_W'(pos_costs.par[0][cand.par]) + RATE_W'(pos_costs.gt3[0][cand.gt3]);
      end
      if (cand.gt3) begin
        rate += RATE_W'({cand.rice1[0], 5'd0});
      end
    end
    return rate;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  pos_states_t [1:0] states;
  pos_costs_t after_costs;
  logic [1:0][1:0][7:0][7:0] unused_last;
  logic [1:0][RATE_W-1:0] last_rate;
  logic [1:0][2:0][1:0][7:0] exit_ctx;
  logic [1:0][1:0][RATE_W-1:0] exit_rate;
  logic [1:0][2:0][RATE_W-1:0] after_rate;

  // The last-position prefix contexts of one coordinate
  function automatic logic [RATE_W-1:0] last_coord_rate(input shadow_t entries,
                                                        input logic [4:0] value,
                                                        input logic [2:0] log2_size,
                                                        input logic [7:0] base,
                                                        input logic chroma_comp);
    logic [3:0] group_idx[32];
    logic [3:0] prefix;
    logic [3:0] cmax;
    logic [4:0] offset;
    logic [1:0] shift;
    logic [5:0] dim;
    logic [RATE_W-1:0] rate;
    group_idx = '{4'd0, 4'd1, 4'd2, 4'd3, 4'd4, 4'd4, 4'd5, 4'd5, 4'd6, 4'd6, 4'd6, 4'd6,
                  4'd7, 4'd7, 4'd7, 4'd7, 4'd8, 4'd8, 4'd8, 4'd8, 4'd8, 4'd8, 4'd8, 4'd8,
                  4'd9, 4'd9, 4'd9, 4'd9, 4'd9, 4'd9, 4'd9, 4'd9};
    dim = (log2_size > 3'd5) ? 6'd32 : 6'(6'd1 << log2_size);
    prefix = group_idx[value];
    cmax = group_idx[5'(dim - 6'd1)];
    if (chroma_comp) begin
      offset = 5'd20;
      shift = (log2_size - 3'd2 < 3'd2) ? 2'(log2_size - 3'd2) : 2'd2;
    end else begin
      unique case (log2_size)
        3'd2: offset = 5'd0;
        3'd3: offset = 5'd3;
        3'd4: offset = 5'd6;
        3'd5: offset = 5'd10;
        default: offset = 5'd15;
      endcase
      shift = (log2_size == 3'd2) ? 2'd0 : 2'd1;
    end
    rate = '0;
    for (int i = 0; i < 9; i++) begin
      if (4'(i) < prefix) begin
        rate += RATE_W'(bin_cost(last_entry(entries, base + 8'(offset) + (8'(i) >> shift)), 1'b1));
      end
    end
    if (prefix < cmax) begin
      rate += RATE_W'(bin_cost(last_entry(entries, base + 8'(offset) + 8'(prefix >> shift)), 1'b0));
    end
    if (prefix > 4'd3) begin
      rate += RATE_W'({(prefix >> 1) - 4'd1, 5'd0});
    end
    return rate;
  endfunction

  always_comb begin
    unused_last = '0;
    for (int lane = 0; lane < 2; lane++) begin
      logic [3:0] raster;
      logic [4:0] x;
      logic [4:0] y;
      logic [5:0] diag;
      logic [7:0] sig_base;
      logic [7:0] gt_base;
      logic [7:0] gt_zero;
      raster = t5.tap.raster[lane];
      x = {t5.tap.group_x, raster[1:0]};
      y = {t5.tap.group_y, raster[3:2]};
      diag = 6'(x) + 6'(y);
      if (chroma) begin
        sig_base = 8'd36 + ((diag < 6'd2) ? 8'd4 : 8'd0);
        gt_base = 8'd21 + ((diag == 6'd0) ? 8'd6 : 8'd1);
        gt_zero = 8'd21;
      end else begin
        sig_base = (diag < 6'd2) ? 8'd8 : (diag < 6'd5) ? 8'd4 : 8'd0;
        gt_base = (diag == 6'd0) ? 8'd16 : (diag < 6'd3) ? 8'd11 : (diag < 6'd10) ? 8'd6 : 8'd1;
        gt_zero = 8'd0;
      end
      for (int t = 0; t < 3; t++) begin
        for (int fs = 0; fs < 4; fs++) begin
          states[lane].sig[t][fs] = entry_state(shadow_q,
              8'(SH_SIG) + sig_base + 8'((chroma ? 8 : 12) * t) + 8'(fs));
        end
      end
      for (int fg = 0; fg < 5; fg++) begin
        states[lane].gt1[fg] = entry_state(shadow_q, 8'(SH_GT1) + gt_base + 8'(fg));
        states[lane].par[fg] = entry_state(shadow_q, 8'(SH_PAR) + gt_base + 8'(fg));
        states[lane].gt3[fg] = entry_state(shadow_q, 8'(SH_GT3) + gt_base + 8'(fg));
      end
      for (int b = 0; b < 2; b++) begin
        exit_ctx[lane][0][b] = entry_cost(shadow_q, 8'(SH_GT1) + gt_zero, b[0]);
        exit_ctx[lane][1][b] = entry_cost(shadow_q, 8'(SH_PAR) + gt_zero, b[0]);
        exit_ctx[lane][2][b] = entry_cost(shadow_q, 8'(SH_GT3) + gt_zero, b[0]);
      end
      last_rate[lane] = last_coord_rate(shadow_q, x, t5.tap.log2w, 8'(SH_LAST_X), chroma)
          + last_coord_rate(shadow_q, y, t5.tap.log2h, 8'(SH_LAST_Y), chroma)
          + RATE_W'(entry_cost(shadow_q, cbf_index, 1'b1));
      for (int r = 0; r < 2; r++) begin
        exit_rate[lane][r] = exit_level_rate(level_facts(level2[lane][0][r], 1'b0),
                                             exit_ctx[lane]);
      end
    end

    // The position after an exit at the first one is in state 0 or 2 with an empty template
    after_costs = costs_of(states[1]);
    for (int k = 0; k < 2; k++) begin
      after_rate[k][0] = plain_rate(level_facts(level2[1][k][0], k[0]), 1'b1, after_costs, 2'(k));
      after_rate[k][1] = plain_rate(level_facts(level2[1][k][0], k[0]), 1'b0, after_costs, 2'(k));
      after_rate[k][2] = plain_rate(level_facts(level2[1][k][1], k[0]), 1'b0, after_costs, 2'(k));
    end
  end

  // Stage six: costs, last-position rates and the group values
  logic                    s6_valid_q;
  token_t                  s6_token_q;
  logic                    s6_first_q;
  logic [2:0]              s6_step_in_group_q;
  logic [STEP_W-1:0]       s6_step_q;
  pos_states_t [1:0]       s6_states_q;
  logic [1:0][RATE_W-1:0]  s6_last_rate_q;
  logic [1:0][1:0][RATE_W-1:0] s6_exit_rate_q;
  logic [1:0][2:0][RATE_W-1:0] s6_after_rate_q;
  logic [7:0]              s6_cgf0_q;
  logic [7:0]              s6_cgf1_q;
  logic [7:0]              s6_cbf0_q;
  logic [DIST_W+4:0]       group_acc_q;
  logic [DIST_W+4:0]       group_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= t5_pair && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s6_token_q <= t5;
    s6_first_q <= t5_first;
    s6_step_in_group_q <= step_in_group;
    s6_step_q <= t5_first ? '0 : step_q;
    s6_states_q <= states;
    s6_last_rate_q <= last_rate;
    s6_exit_rate_q <= exit_rate;
    s6_after_rate_q <= after_rate;
    s6_cgf0_q <= entry_cost(shadow_q, cgf_index, 1'b0);
    s6_cgf1_q <= entry_cost(shadow_q, cgf_index, 1'b1);
    s6_cbf0_q <= entry_cost(shadow_q, cbf_index, 1'b0);
  end

  // Sum the unquantized distortion over each group
  assign group_sum = ((s6_step_in_group_q == 3'd0) ? '0 : group_acc_q)
      + (DIST_W + 5)'(dist0_q[0]) + (DIST_W + 5)'(dist0_q[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_acc_q <= '0;
    end else if (s6_valid_q) begin
      group_acc_q <= group_sum;
    end
  end

  step_t step;
  levels_t level3;
  logic [LAMBDA_W-1:0] lambda;
  logic [LSHIFT_W-1:0] lambda_shift;

  assign level3 = step_levels(zc4_q, s6_token_q.tap.neg);

  assign lambda = s6_token_q.params.lambda;
  assign lambda_shift = s6_token_q.params.lambda_shift;

  always_comb begin
    step = '0;
    step.block_start = s6_first_q;
    step.block_last = (s6_token_q.tap.group == '0) && (s6_step_in_group_q == 3'd7);
    step.group_first = (s6_step_in_group_q == 3'd0);
    step.group_last = (s6_step_in_group_q == 3'd7);
    step.group_inner = (s6_token_q.tap.group != '0);
    step.step_in_group = s6_step_in_group_q;
    step.step = s6_step_q;
    step.start_group = s6_token_q.tap.start_group;
    step.group_x = s6_token_q.tap.group_x;
    step.group_y = s6_token_q.tap.group_y;
    step.scan = s6_token_q.tap.scan;
    step.neg = s6_token_q.tap.neg;
    step.zc = zc4_q;
    step.dist0 = dist0_q;
    for (int lane = 0; lane < 2; lane++) begin
      for (int k = 0; k < 2; k++) begin
        for (int r = 0; r < 2; r++) begin
          step.cand[lane][k][r] = level_facts(level3[lane][k][r], k[0]);
          step.cand[lane][k][r].distortion = distortion_q[lane][k][r];
        end
      end
    end
    step.states = s6_states_q;
    step.lambda = lambda;
    step.lambda_shift = lambda_shift;
    step.rem0 = s6_token_q.params.rem0;
    step.cgf1_cost = rate_cost(lambda, lambda_shift, RATE_W'(s6_cgf1_q));
    step.zero_group_cost = (COST_W + 5)'(group_sum)
        + (COST_W + 5)'(rate_cost(lambda, lambda_shift, RATE_W'(s6_cgf0_q)));
    step.cbf0_cost = rate_cost(lambda, lambda_shift, RATE_W'(s6_cbf0_q));
    for (int lane = 0; lane < 2; lane++) begin
      for (int r = 0; r < 2; r++) begin
        step.exit_ok[lane][r] = step.cand[lane][0][r].nonzero;
        step.exit_cost[lane][r] = COST_W'(step.cand[lane][0][r].distortion)
            + rate_cost(lambda, lambda_shift, s6_exit_rate_q[lane][r])
            + rate_cost(lambda, lambda_shift, s6_last_rate_q[lane]);
      end
    end

    // Choose 0 or the even level by the sign of one difference, to keep a single carry chain
    for (int k = 0; k < 2; k++) begin
      logic [COST_W-1:0] zero_rate_cost;
      logic [COST_W-1:0] even_rate_cost;
      logic [COST_W+1:0] difference;
      zero_rate_cost = rate_cost(lambda, lambda_shift, s6_after_rate_q[k][0]);
      even_rate_cost = rate_cost(lambda, lambda_shift, s6_after_rate_q[k][1]);
      difference = (COST_W + 2)'(step.cand[1][k][0].distortion) + (COST_W + 2)'(even_rate_cost)
          - (COST_W + 2)'(dist0_q[1]) - (COST_W + 2)'(zero_rate_cost);
      step.after_exit_even[k] = step.cand[1][k][0].nonzero && difference[COST_W+1];
      step.after_exit_cost[k][0] = step.after_exit_even[k]
          ? COST_W'(step.cand[1][k][0].distortion) + even_rate_cost
          : COST_W'(dist0_q[1]) + zero_rate_cost;
      step.after_exit_cost[k][1] = COST_W'(step.cand[1][k][1].distortion)
          + rate_cost(lambda, lambda_shift, s6_after_rate_q[k][2]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_o <= 1'b0;
    end else begin
      step_valid_o <= s6_valid_q && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    step_o <= step;
  end

  `SCP_ASSERT(pair_in_order, t5_pair && !t5_first |-> step_q != '0)
  `SCP_ASSERT(shift_range, valid_q[2] && token_q[2].tap.pair |-> token_q[2].params.shift_m1 inside {[18:40]})

endmodule
