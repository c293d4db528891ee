// Trellis distortions and step costs

module scp_tcq_trellis_costs
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::*;
  import scp_tcq_cost_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          tile_start_i,
    input  logic                          tap_valid_i,
    // The stages before take the scaled values and weights
    /* verilator lint_off UNUSEDSIGNAL */
    input  tap_t                          tap_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [LAMBDA_W-1:0]           lambda_i,
    input  logic [LSHIFT_W-1:0]           lambda_shift_i,
    input  logic [REM_W-1:0]              rem0_i,
    input  logic [1:0][ZC_W-1:0]          zc_i,
    input  logic [1:0][1:0][1:0][17:0]    diff_i,
    input  shadow_t                       shadow_i,
    output logic                          step_valid_o,
    output step_t                         step_o
);

  `include "scp_assert.svh"

  // Distortions
  logic [1:0][1:0][1:0][DIST_W-1:0] distortion_q;
  logic [1:0][DIST_W-1:0] dist0_q;
  logic [1:0][ZC_W-1:0] zc4_q;

  always_ff @(posedge clk_i) begin
    zc4_q <= zc_i;
    for (int lane = 0; lane < 2; lane++) begin
      dist0_q[lane] <= DIST_W'(tap_i.abs[lane] * tap_i.abs[lane]);
      for (int k = 0; k < 2; k++) begin
        for (int r = 0; r < 2; r++) begin
          logic signed [17:0] diff;
          logic [17:0] magnitude;
          diff = $signed(diff_i[lane][k][r]);
          magnitude = (diff < 0) ? 18'(-diff) : 18'(diff);
          distortion_q[lane][k][r] <= DIST_W'(magnitude * magnitude);
        end
      end
    end
  end

  // Group and step positions, tracked where the shadow is read
  logic                   pair_valid;
  logic                   block_first;
  logic [STEP_W-1:0]      step_q;
  logic [7:0][7:0]        group_map_q;
  shadow_t                shadow_q;
  levels_t                level2;

  assign pair_valid = tap_valid_i && tap_i.pair;
  assign block_first = pair_valid && (tap_i.group == tap_i.start_group) && (tap_i.scan[0] == 4'd15);

  // Form the candidate levels again from q*, rather than carry them down the stages
  assign level2 = step_levels(zc_i, tap_i.neg);

  // Register the shadow, so that its lookups start from a flop
  always_ff @(posedge clk_i) begin
    shadow_q <= shadow_i;
  end

  logic [2:0] group_w;
  logic [2:0] group_h;
  logic [2:0] step_in_group;
  logic       cgf_neighbour;
  logic [1:0] cgf_offset;
  logic [7:0] cgf_index;
  logic [7:0] cbf_index;
  logic       chroma;

  assign chroma = (tap_i.comp != 2'd0);
  assign group_w = 3'((4'd1 << ((tap_i.log2w > 3'd5) ? 3'd3 : tap_i.log2w - 3'd2)) - 4'd1);
  assign group_h = 3'((4'd1 << ((tap_i.log2h > 3'd5) ? 3'd3 : tap_i.log2h - 3'd2)) - 4'd1);
  assign step_in_group = 3'((4'd15 - tap_i.scan[0]) >> 1);

  always_comb begin
    logic right;
    logic below;
    right = (tap_i.group_x != group_w) && group_map_q[tap_i.group_y][tap_i.group_x + 3'd1];
    below = (tap_i.group_y != group_h) && group_map_q[tap_i.group_y + 3'd1][tap_i.group_x];
    if (block_first) begin
      right = 1'b0;
      below = 1'b0;
    end
    cgf_neighbour = right || below;
  end

  assign cgf_offset = {chroma, cgf_neighbour};
  assign cgf_index = 8'(SH_CGF) + {6'd0, chroma, 1'b0} + 8'(cgf_neighbour);
  assign cbf_index = 8'(SH_CBF) + 8'(chroma);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      group_map_q  <= '0;
    end else if (pair_valid) begin
      step_q <= block_first ? STEP_W'(1) : step_q + STEP_W'(1);
      if (step_in_group == 3'd0) begin
        group_map_q[tap_i.group_y][tap_i.group_x] <= tap_i.walk_flag;
        if (block_first) begin
          group_map_q <= '0;
          group_map_q[tap_i.group_y][tap_i.group_x] <= tap_i.walk_flag;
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

  // Read the flag contexts from their own slices of the shadow, so that the index cannot leave it
  localparam int unsigned CgfEntries = 4;
  localparam int unsigned CbfEntries = 2;

  typedef logic [CgfEntries-1:0][PQ_W-1:0] cgf_entries_t;
  typedef logic [CbfEntries-1:0][PQ_W-1:0] cbf_entries_t;

  cgf_entries_t cgf_entries;
  cbf_entries_t cbf_entries;

  assign cgf_entries = shadow_q[SH_CGF+:CgfEntries];
  assign cbf_entries = shadow_q[SH_CBF+:CbfEntries];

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
      raster = tap_i.raster[lane];
      x = {tap_i.group_x, raster[1:0]};
      y = {tap_i.group_y, raster[3:2]};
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
      last_rate[lane] = last_coord_rate(shadow_q, x, tap_i.log2w, 8'(SH_LAST_X), chroma)
          + last_coord_rate(shadow_q, y, tap_i.log2h, 8'(SH_LAST_Y), chroma)
          + RATE_W'(bin_cost(cbf_entries[chroma], 1'b1));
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

  // Stage six: context states, last-position rates and the group values
  logic                    s6_valid_q;
  // Only the step fields of the tap are read
  /* verilator lint_off UNUSEDSIGNAL */
  tap_t                    s6_tap_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LAMBDA_W-1:0]     s6_lambda_q;
  logic [LSHIFT_W-1:0]     s6_lambda_shift_q;
  logic [REM_W-1:0]        s6_rem0_q;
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
      s6_valid_q <= pair_valid && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s6_tap_q <= tap_i;
    s6_lambda_q <= lambda_i;
    s6_lambda_shift_q <= lambda_shift_i;
    s6_rem0_q <= rem0_i;
    s6_first_q <= block_first;
    s6_step_in_group_q <= step_in_group;
    s6_step_q <= block_first ? '0 : step_q;
    s6_states_q <= states;
    s6_last_rate_q <= last_rate;
    s6_exit_rate_q <= exit_rate;
    s6_after_rate_q <= after_rate;
    s6_cgf0_q <= bin_cost(cgf_entries[cgf_offset], 1'b0);
    s6_cgf1_q <= bin_cost(cgf_entries[cgf_offset], 1'b1);
    s6_cbf0_q <= bin_cost(cbf_entries[chroma], 1'b0);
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

  levels_t level3;

  assign level3 = step_levels(zc4_q, s6_tap_q.neg);

  // The step register is the first one of the add-compare-select, so the step leaves unregistered
  always_comb begin
    step_o = '0;
    step_o.block_start = s6_first_q;
    step_o.block_last = (s6_tap_q.group == '0) && (s6_step_in_group_q == 3'd7);
    step_o.group_first = (s6_step_in_group_q == 3'd0);
    step_o.group_last = (s6_step_in_group_q == 3'd7);
    step_o.group_inner = (s6_tap_q.group != '0);
    step_o.step_in_group = s6_step_in_group_q;
    step_o.step = s6_step_q;
    step_o.start_group = s6_tap_q.start_group;
    step_o.group_x = s6_tap_q.group_x;
    step_o.group_y = s6_tap_q.group_y;
    step_o.scan = s6_tap_q.scan;
    step_o.neg = s6_tap_q.neg;
    step_o.zc = zc4_q;
    step_o.dist0 = dist0_q;
    for (int lane = 0; lane < 2; lane++) begin
      for (int k = 0; k < 2; k++) begin
        for (int r = 0; r < 2; r++) begin
          step_o.cand[lane][k][r] = level_facts(level3[lane][k][r], k[0]);
          step_o.cand[lane][k][r].distortion = distortion_q[lane][k][r];
        end
      end
    end
    step_o.states = s6_states_q;
    step_o.lambda = s6_lambda_q;
    step_o.lambda_shift = s6_lambda_shift_q;
    step_o.rem0 = s6_rem0_q;
    step_o.cgf0_rate = s6_cgf0_q;
    step_o.cgf1_rate = s6_cgf1_q;
    step_o.cbf0_rate = s6_cbf0_q;
    step_o.group_dist = group_sum;
    for (int lane = 0; lane < 2; lane++) begin
      for (int r = 0; r < 2; r++) begin
        step_o.exit_ok[lane][r] = step_o.cand[lane][0][r].nonzero;
      end
    end
    step_o.last_rate = s6_last_rate_q;
    step_o.exit_rate = s6_exit_rate_q;
    step_o.after_rate = s6_after_rate_q;
  end

  assign step_valid_o = s6_valid_q;

  // The flag contexts of every legal block lie inside the shadow and inside their slices
  `SCP_ASSERT(cgf_index_in_shadow, pair_valid |-> 32'(cgf_index) < SHADOW_ENTRIES
      && cgf_index - 8'(SH_CGF) == 8'(cgf_offset))
  `SCP_ASSERT(cbf_index_in_shadow, pair_valid |-> 32'(cbf_index) < SHADOW_ENTRIES
      && cbf_index - 8'(SH_CBF) == 8'(chroma))
  `SCP_ASSERT(pair_in_order, pair_valid && !block_first |-> step_q != '0)

endmodule
