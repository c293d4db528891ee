// Trellis rate stage and add-compare-select

module scp_tcq_trellis_acs
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   tile_start_i,
    input  logic                   step_valid_i,
    input  step_t                  step_i,
    output logic                   surv_we_o,
    output logic [SURV_ADDR_W-1:0] surv_waddr_o,
    output surv_word_t             surv_wdata_o,
    output logic                   done_valid_o,
    output fwd_done_t              done_o
);

  `include "scp_assert.svh"

  localparam int unsigned States = 4;

  typedef logic [METRIC_W-1:0] metric_t;

  // Context indices of one position from its lagged template
  typedef struct packed {
    logic [1:0] fs;
    logic [2:0] fg;
    logic [1:0] rice_rem;
    logic [1:0] rice_abs;
  } index_t;

  typedef index_t [1:0] sums_t;

  // Raw template sums, before the indices are formed
  typedef struct packed {
    logic [4:0] partial;
    logic [2:0] nonzero;
    logic [6:0] capped;
  } raw_t;

  // Survivor registers after the last step, and one step before it for the lag
  metric_t [States-1:0]              metric_q;
  logic    [States-1:0]              live_q;
  metric_t                           uncoded_q;
  logic    [States-1:0][REM_W-1:0]   rem_q;
  window_t [States-1:0]              window_q;
  logic    [States-1:0]              lag_live_q;
  logic    [States-1:0][REM_W-1:0]   lag_rem_q;
  sums_t   [States-1:0]              sums_q;
  sums_t   [States-1:0]              lag_sums_q;
  metric_t [States-1:0]              start_metric_q;
  logic    [States-1:0]              start_live_q;
  logic    [States-1:0][REM_W-1:0]   start_rem_q;
  logic    [SURV_ADDR_W-1:0]         base_q;

  // Step register
  logic                              step_valid_q;
  step_t                             step_q;

  // Rate stage
  logic                              a_valid_q;
  logic                              a_lag_q;
  // The add-compare-select reads only some of the step fields
  /* verilator lint_off UNUSEDSIGNAL */
  step_t                             a_step_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [States-1:0][1:0][COST_W-1:0] a_first_q;
  logic    [States-1:0]              a_first_even_q;
  logic    [States-1:0][1:0][1:0][COST_W-1:0] a_second_q;
  logic    [States-1:0][1:0]         a_second_even_q;
  levels_t                           a_level_q;
  exit_costs_t                       a_exit_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RATE_W-1:0] position_rate(input logic zero, input cand_t cand,
                                                      input pos_costs_t costs,
                                                      input logic [1:0] band,
                                                      input logic [1:0] fs,
                                                      input logic [2:0] fg,
                                                      input logic [1:0] rice_rem,
                                                      input logic [1:0] rice_abs,
                                                      input logic pass3, input logic cls);
    logic [RATE_W-1:0] rate;
    logic [2:0] fg_index;

    // Clamp the class to the table, which the template sums never leave
    fg_index = (fg > 3'd4) ? 3'd4 : fg;
    if (pass3) begin
      if (zero) begin
        rate = RATE_W'({3'(rice_abs) + 3'd2 + 3'(cls), 5'd0});
      end else begin
        rate = RATE_W'({cand.rice3[rice_abs], 5'd0}) + RATE_W'(32);
      end
    end else if (zero) begin
      rate = RATE_W'(costs.sig[band][fs][0]);
    end else begin
      rate = RATE_W'(costs.sig[band][fs][1]) + RATE_W'(costs.gt1[fg_index][cand.gt1]) + RATE_W'(32);
      if (cand.gt1) begin
        rate += RATE_W'(costs.par[fg_index][cand.par]) + RATE_W'(costs.gt3[fg_index][cand.gt3]);
      end
      if (cand.gt3) begin
        rate += RATE_W'({cand.rice1[rice_rem], 5'd0});
      end
    end
    return rate;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Template positions of a position that lie in a step before the limit
  function automatic raw_t window_sums(input window_t window, input logic [3:0] pos,
                                       input logic [2:0] limit);
    raw_t sums;
    sums = '0;
    for (int other = 0; other < 16; other++) begin
      if (in_template(pos, 4'(other)) && (3'((15 - other) >> 1) < limit)) begin
        sums.partial += 5'(window.partial[other]);
        sums.nonzero += 3'(window.partial[other] != '0);
        sums.capped += 7'(window.capped[other]);
      end
    end
    return sums;
  endfunction

  function automatic index_t indices_of(input raw_t sums);
    index_t index;
    index.fs = ((5'd1 + sums.partial) >> 1 > 5'd3) ? 2'd3 : 2'(((5'd1 + sums.partial) >> 1));
    index.fg = (sums.partial - 5'(sums.nonzero) > 5'd4) ? 3'd4
        : 3'(sums.partial - 5'(sums.nonzero));
    index.rice_rem = rice_param($signed({2'b0, sums.capped}) - 9'sd20);
    index.rice_abs = rice_param($signed({2'b0, sums.capped}));
    return index;
  endfunction

  // Add a level placed in this step when it lies in the template
  function automatic raw_t add_level(input raw_t sums, input logic hit,
                                     input logic [ZC_W-1:0] level);
    raw_t total;
    total = sums;
    if (hit) begin
      total.partial += 5'(partial_of(level));
      total.nonzero += 3'(level != '0);
      total.capped += 7'(capped_of(level));
    end
    return total;
  endfunction

  // Even level beats 0: the sign of one difference, so that a single carry chain decides
  function automatic logic even_wins(input logic [DIST_W-1:0] even_dist,
                                     input logic [COST_W-1:0] even_charge,
                                     input logic [DIST_W-1:0] zero_dist,
                                     input logic [COST_W-1:0] zero_charge);
    logic [COST_W+1:0] difference;
    difference = (COST_W + 2)'(even_dist) + (COST_W + 2)'(even_charge) - (COST_W + 2)'(zero_dist)
        - (COST_W + 2)'(zero_charge);
    return difference[COST_W+1];
  endfunction

  // Register the step at the inputs, so that the rate stage starts from a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= step_valid_i && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    step_q <= step_i;
  end

  // Look up the context costs of both positions
  pos_costs_t [1:0] costs;

  assign costs[0] = costs_of(step_q.states[0]);
  assign costs[1] = costs_of(step_q.states[1]);

  // Branch costs of every coded source state
  logic [States-1:0][1:0][COST_W-1:0] first_cost;
  logic [States-1:0] first_even;
  logic [States-1:0][1:0][1:0][COST_W-1:0] second_cost;
  logic [States-1:0][1:0] second_even;
  logic lag_from_current;

  assign lag_from_current = a_lag_q;

  always_comb begin
    for (int s = 0; s < States; s++) begin
      sums_t sums;
      logic [REM_W-1:0] rem;
      logic pass3_first;
      logic pass3_second;
      logic [1:0] fs;
      logic [2:0] fg;
      logic [1:0] rice_rem;
      logic [1:0] rice_abs;
      logic [1:0] band;
      logic k;
      logic [COST_W-1:0] zero_charge;
      logic [COST_W-1:0] even_charge;

      logic early;
      sums_t current_sums;
      sums_t lag_sums;
      logic [REM_W-1:0] current_rem;
      logic [REM_W-1:0] lag_rem;

      // Clear both sources before the lag select, which then comes last on the path
      early = step_q.step < STEP_W'(2);
      current_sums = (live_q[s] && !early) ? sums_q[s] : '0;
      current_rem = (live_q[s] && !early) ? rem_q[s] : step_q.rem0;
      lag_sums = (lag_live_q[s] && !early) ? lag_sums_q[s] : '0;
      lag_rem = (lag_live_q[s] && !early) ? lag_rem_q[s] : step_q.rem0;
      sums = lag_from_current ? current_sums : lag_sums;
      rem = lag_from_current ? current_rem : lag_rem;
      // Compare the budget itself: base = rem - 8 goes negative, and base < 4 holds there
      pass3_first = (rem < REM_W'(12));
      pass3_second = (rem < REM_W'(16));

      // First position in state s
      k = s[1];
      band = (s == 0) ? 2'd0 : 2'(s - 1);
      {fs, fg, rice_rem, rice_abs} = sums[0];
      zero_charge = rate_cost(step_q.lambda, step_q.lambda_shift,
          position_rate(1'b1, step_q.cand[0][k][0], costs[0], band, fs, fg, rice_rem,
                        rice_abs, pass3_first, k));
      even_charge = rate_cost(step_q.lambda, step_q.lambda_shift,
          position_rate(1'b0, step_q.cand[0][k][0], costs[0], band, fs, fg, rice_rem,
                        rice_abs, pass3_first, k));
      first_even[s] = step_q.cand[0][k][0].nonzero && even_wins(step_q.cand[0][k][0].distortion,
          even_charge, step_q.dist0[0], zero_charge);
      first_cost[s][0] = first_even[s] ? COST_W'(step_q.cand[0][k][0].distortion) + even_charge
          : COST_W'(step_q.dist0[0]) + zero_charge;
      first_cost[s][1] = COST_W'(step_q.cand[0][k][1].distortion) + rate_cost(step_q.lambda,
          step_q.lambda_shift, position_rate(1'b0, step_q.cand[0][k][1], costs[0], band,
                                             fs, fg, rice_rem, rice_abs, pass3_first, k));

      // Second position in the state after the first
      {fs, fg, rice_rem, rice_abs} = sums[1];
      for (int r1 = 0; r1 < 2; r1++) begin
        logic [1:0] middle;
        middle = tcq_next(2'(s), r1[0]);
        k = middle[1];
        band = (middle == 2'd0) ? 2'd0 : middle - 2'd1;
        zero_charge = rate_cost(step_q.lambda, step_q.lambda_shift,
            position_rate(1'b1, step_q.cand[1][k][0], costs[1], band, fs, fg, rice_rem,
                          rice_abs, pass3_second, k));
        even_charge = rate_cost(step_q.lambda, step_q.lambda_shift,
            position_rate(1'b0, step_q.cand[1][k][0], costs[1], band, fs, fg, rice_rem,
                          rice_abs, pass3_second, k));
        second_even[s][r1] = step_q.cand[1][k][0].nonzero && even_wins(
            step_q.cand[1][k][0].distortion, even_charge, step_q.dist0[1], zero_charge);
        second_cost[s][r1][0] = second_even[s][r1]
            ? COST_W'(step_q.cand[1][k][0].distortion) + even_charge
            : COST_W'(step_q.dist0[1]) + zero_charge;
        second_cost[s][r1][1] = COST_W'(step_q.cand[1][k][1].distortion) + rate_cost(step_q.lambda,
            step_q.lambda_shift, position_rate(1'b0, step_q.cand[1][k][1], costs[1],
                                               band, fs, fg, rice_rem, rice_abs, pass3_second,
                                               k));
      end
    end
  end

  // Costs of the uncoded exits, the group flags and the block flag
  exit_costs_t exit_costs;

  always_comb begin
    logic [LAMBDA_W-1:0] lambda;
    logic [LSHIFT_W-1:0] lambda_shift;
    lambda = step_q.lambda;
    lambda_shift = step_q.lambda_shift;
    exit_costs.cgf1_cost = rate_cost(lambda, lambda_shift, RATE_W'(step_q.cgf1_rate));
    exit_costs.zero_group_cost = (COST_W + 5)'(step_q.group_dist)
        + (COST_W + 5)'(rate_cost(lambda, lambda_shift, RATE_W'(step_q.cgf0_rate)));
    exit_costs.cbf0_cost = rate_cost(lambda, lambda_shift, RATE_W'(step_q.cbf0_rate));
    for (int lane = 0; lane < 2; lane++) begin
      for (int r = 0; r < 2; r++) begin
        exit_costs.exit_cost[lane][r] = COST_W'(step_q.cand[lane][0][r].distortion)
            + rate_cost(lambda, lambda_shift, step_q.exit_rate[lane][r])
            + rate_cost(lambda, lambda_shift, step_q.last_rate[lane]);
      end
    end

    // Choose 0 or the even level by the sign of one difference, to keep a single carry chain
    for (int k = 0; k < 2; k++) begin
      logic [COST_W-1:0] zero_rate_cost;
      logic [COST_W-1:0] even_rate_cost;
      zero_rate_cost = rate_cost(lambda, lambda_shift, step_q.after_rate[k][0]);
      even_rate_cost = rate_cost(lambda, lambda_shift, step_q.after_rate[k][1]);
      exit_costs.after_exit_even[k] = step_q.cand[1][k][0].nonzero && even_wins(
          step_q.cand[1][k][0].distortion, even_rate_cost, step_q.dist0[1], zero_rate_cost);
      exit_costs.after_exit_cost[k][0] = exit_costs.after_exit_even[k]
          ? COST_W'(step_q.cand[1][k][0].distortion) + even_rate_cost
          : COST_W'(step_q.dist0[1]) + zero_rate_cost;
      exit_costs.after_exit_cost[k][1] = COST_W'(step_q.cand[1][k][1].distortion)
          + rate_cost(lambda, lambda_shift, step_q.after_rate[k][2]);
    end
  end

  // Drive the lag select from a flop of its own, away from the enables of the survivor
  // registers. It may differ from a_valid_q only after a tile start, when both lag sources are
  // cleared, and it is not a copy of a_valid_q, which synthesis would merge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_lag_q   <= 1'b0;
    end else begin
      a_valid_q <= step_valid_q && !tile_start_i;
      a_lag_q   <= step_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a_step_q <= step_q;
    a_first_q <= first_cost;
    a_first_even_q <= first_even;
    a_second_q <= second_cost;
    a_second_even_q <= second_even;
    a_level_q <= step_levels(step_q.zc, step_q.neg);
    a_exit_q <= exit_costs;
  end

  // Add, compare and select
  localparam int unsigned Cands = 7;

  metric_t    [States-1:0]              pred_metric;
  logic       [States-1:0]              pred_live;
  metric_t                              pred_uncoded;
  metric_t    [States-1:0][Cands-1:0]   cand_value;
  logic       [States-1:0][Cands-1:0]   cand_valid;
  logic       [States-1:0][Cands-1:0][REM_W-1:0] cand_rem;
  logic       [States-1:0][Cands-1:0][1:0][ZC_W-1:0] cand_level;
  logic       [States-1:0][Cands-1:0][1:0] cand_even;
  logic       [States-1:0][Cands-1:0]   win;
  metric_t    [States-1:0]              new_metric;
  logic       [States-1:0]              new_live;
  logic       [States-1:0][REM_W-1:0]   new_rem;
  window_t    [States-1:0]              new_window;
  sums_t      [States-1:0][Cands-1:0]   cand_sums;
  sums_t      [States-1:0]              new_sums;
  logic       [States-1:0][2:0]         new_decision;
  logic       [States-1:0][1:0]         new_even;
  metric_t                              new_uncoded;

  function automatic logic [REM_W-1:0] rem_after(input logic [REM_W-1:0] rem,
                                                 input logic [ZC_W-1:0] level,
                                                 input logic last);
    logic [REM_W-1:0] used;
    used = (last ? '0 : REM_W'(1)) + ((level != '0) ? REM_W'(1) : '0)
        + ((level > 16'd1) ? REM_W'(2) : '0);
    return (rem >= REM_W'(4)) ? rem - used : rem;
  endfunction

  always_comb begin
    pred_metric = a_step_q.block_start ? '0 : metric_q;
    pred_live = a_step_q.block_start ? '0 : live_q;
    pred_uncoded = a_step_q.block_start ? '0 : uncoded_q;
    new_uncoded = pred_uncoded + metric_t'(a_step_q.dist0[0]) + metric_t'(a_step_q.dist0[1]);
    cand_value = '0;
    cand_valid = '0;
    cand_rem = '0;
    cand_level = '0;
    cand_even = '0;
    for (int e = 0; e < States; e++) begin
      // Coded predecessors
      for (int s = 0; s < States; s++) begin
        logic [1:0] par;
        /* verilator lint_off UNUSEDSIGNAL */
        logic [1:0] middle;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [REM_W-1:0] rem;
        par = step_parities(2'(s), 2'(e));
        middle = tcq_next(2'(s), par[1]);
        cand_valid[e][s] = pred_live[s];
        cand_value[e][s] = pred_metric[s] + metric_t'(a_first_q[s][par[1]])
            + metric_t'(a_second_q[s][par[1]][par[0]])
            + ((a_step_q.group_first && a_step_q.group_inner) ? metric_t'(a_exit_q.cgf1_cost) : '0);
        cand_even[e][s] = {a_first_even_q[s] && !par[1], a_second_even_q[s][par[1]] && !par[0]};
        cand_level[e][s][0] = (par[1] || cand_even[e][s][1]) ? a_level_q[0][s>>1][par[1]] : '0;
        cand_level[e][s][1] = (par[0] || cand_even[e][s][0]) ?
            a_level_q[1][middle[1]][par[0]] : '0;
        rem = rem_after(rem_q[s], cand_level[e][s][0], 1'b0);
        cand_rem[e][s] = rem_after(rem, cand_level[e][s][1], 1'b0);
      end

      // Leave the uncoded state at the first position
      begin
        logic r1;
        logic r2;
        logic [REM_W-1:0] rem;
        r1 = e[0];
        r2 = e[1];
        cand_valid[e][4] = a_step_q.exit_ok[0][r1];
        cand_value[e][4] = pred_uncoded + metric_t'(a_exit_q.exit_cost[0][r1])
            + metric_t'(a_exit_q.after_exit_cost[r1][r2]);
        cand_even[e][4] = {1'b0, a_exit_q.after_exit_even[r1] && !r2};
        cand_level[e][4][0] = a_level_q[0][0][r1];
        cand_level[e][4][1] = (r2 || cand_even[e][4][0]) ? a_level_q[1][r1][r2] : '0;
        rem = rem_after(a_step_q.rem0, cand_level[e][4][0], 1'b1);
        cand_rem[e][4] = rem_after(rem, cand_level[e][4][1], 1'b0);
      end

      // Leave the uncoded state at the second position
      if (e == 0 || e == 2) begin
        cand_valid[e][5] = a_step_q.exit_ok[1][e>>1];
        cand_value[e][5] = pred_uncoded + metric_t'(a_step_q.dist0[0])
            + metric_t'(a_exit_q.exit_cost[1][e>>1]);
        cand_level[e][5][1] = a_level_q[1][0][e>>1];
        cand_rem[e][5] = rem_after(a_step_q.rem0, cand_level[e][5][1], 1'b1);
      end

      // Zero the whole group
      cand_valid[e][6] = a_step_q.group_last && a_step_q.group_inner && start_live_q[e];
      cand_value[e][6] = start_metric_q[e] + metric_t'(a_exit_q.zero_group_cost);
      cand_rem[e][6] = start_rem_q[e];
    end

    // Indices of the step two ahead, from each candidate's window
    for (int p = 0; p < 2; p++) begin
      logic [3:0] target;
      logic hit_first;
      logic hit_second;
      raw_t [4:0] base;
      target = a_step_q.scan[p] - 4'd4;
      hit_first = in_template(target, a_step_q.scan[0]);
      hit_second = in_template(target, a_step_q.scan[1]);
      for (int i = 0; i < 5; i++) begin
        base[i] = (i < States) ? window_sums(window_q[i], target, a_step_q.step_in_group) : '0;
      end
      for (int e = 0; e < States; e++) begin
        for (int i = 0; i < Cands; i++) begin
          raw_t sums;
          sums = add_level(base[(i < States) ? i : 4], hit_first, cand_level[e][i][0]);
          sums = add_level(sums, hit_second, cand_level[e][i][1]);
          cand_sums[e][i][p] = (a_step_q.step_in_group < 3'd6) ? indices_of(sums) : '0;
        end
      end
    end

    // First candidate of least value wins
    for (int e = 0; e < States; e++) begin
      for (int i = 0; i < Cands; i++) begin
        logic beaten;
        beaten = 1'b0;
        for (int j = 0; j < Cands; j++) begin
          logic signed [METRIC_W-1:0] diff;
          diff = $signed(cand_value[e][j] - cand_value[e][i]);
          if (cand_valid[e][j] && j < i && diff <= 0) begin
            beaten = 1'b1;
          end
          if (cand_valid[e][j] && j > i && diff < 0) begin
            beaten = 1'b1;
          end
        end
        win[e][i] = cand_valid[e][i] && !beaten;
      end
    end

    for (int e = 0; e < States; e++) begin
      new_metric[e] = '0;
      new_rem[e] = '0;
      new_window[e] = '0;
      new_sums[e] = '0;
      new_decision[e] = '0;
      new_even[e] = '0;
      new_live[e] = |cand_valid[e];
      for (int i = 0; i < Cands; i++) begin
        if (win[e][i]) begin
          new_metric[e] = cand_value[e][i];
          new_rem[e] = cand_rem[e][i];
          new_decision[e] = 3'(i);
          new_even[e] = cand_even[e][i];
          new_sums[e] = cand_sums[e][i];
          if (i < States) begin
            new_window[e] = window_q[i];
          end
          if (i < 6) begin
            new_window[e].partial[a_step_q.scan[0]] = partial_of(cand_level[e][i][0]);
            new_window[e].capped[a_step_q.scan[0]] = capped_of(cand_level[e][i][0]);
            new_window[e].partial[a_step_q.scan[1]] = partial_of(cand_level[e][i][1]);
            new_window[e].capped[a_step_q.scan[1]] = capped_of(cand_level[e][i][1]);
          end
        end
      end
    end
  end

  function automatic logic [2:0] partial_of(input logic [ZC_W-1:0] level);
    return (level > 16'd3) ? {2'b10, level[0]} : 3'(level);
  endfunction

  function automatic logic [3:0] capped_of(input logic [ZC_W-1:0] level);
    return (level > 16'd15) ? 4'd15 : level[3:0];
  endfunction

  // State update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_q       <= '0;
      live_q         <= '0;
      uncoded_q      <= '0;
      rem_q          <= '0;
      window_q       <= '0;
      lag_live_q     <= '0;
      lag_rem_q      <= '0;
      sums_q         <= '0;
      lag_sums_q     <= '0;
      start_metric_q <= '0;
      start_live_q   <= '0;
      start_rem_q    <= '0;
      base_q         <= '0;
    end else if (tile_start_i) begin
      live_q     <= '0;
      lag_live_q <= '0;
      base_q     <= '0;
    end else if (a_valid_q) begin
      metric_q     <= new_metric;
      live_q       <= new_live;
      uncoded_q    <= new_uncoded;
      rem_q        <= new_rem;
      window_q     <= new_window;
      lag_live_q   <= pred_live;
      lag_rem_q    <= rem_q;
      sums_q       <= new_sums;
      lag_sums_q   <= sums_q;
      if (a_step_q.group_first) begin
        start_metric_q <= pred_metric;
        start_live_q   <= pred_live;
        start_rem_q    <= rem_q;
      end
      if (a_step_q.block_last) begin
        base_q <= base_q + SURV_ADDR_W'(a_step_q.step) + SURV_ADDR_W'(1);
      end
    end
  end

  // Survivor word of the step, from the top of the block's words down. The traceback then
  // reads upwards, in the order of allocation, and frees each word as soon as it has read it.
  surv_word_t surv_word;

  always_comb begin
    surv_word = '0;
    surv_word.zc = a_step_q.zc;
    surv_word.neg = a_step_q.neg;
    surv_word.group_x = a_step_q.group_x;
    surv_word.group_y = a_step_q.group_y;
    surv_word.decision = new_decision;
    surv_word.even = new_even;
  end

  // Register the survivor write, which takes the decisions straight from the compare
  logic                   surv_we_q;
  logic [SURV_ADDR_W-1:0] surv_waddr_q;
  surv_word_t             surv_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      surv_we_q <= 1'b0;
    end else begin
      surv_we_q <= a_valid_q && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    surv_waddr_q <= base_q + SURV_ADDR_W'({a_step_q.start_group, 3'b111} - a_step_q.step);
    surv_wdata_q <= surv_word;
  end

  assign surv_we_o = surv_we_q;
  assign surv_waddr_o = surv_waddr_q;
  assign surv_wdata_o = surv_wdata_q;

  // Block end: the coded end states, then the all-zero block
  logic                        end_valid_q;
  metric_t    [States-1:0]     end_metric_q;
  logic       [States-1:0]     end_live_q;
  metric_t                     end_zero_q;
  fwd_done_t                   end_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
    end else begin
      end_valid_q <= a_valid_q && a_step_q.block_last && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    end_metric_q <= new_metric;
    end_live_q <= new_live;
    end_zero_q <= new_uncoded + metric_t'(a_exit_q.cbf0_cost);
    end_info_q.last_step <= a_step_q.step;
    end_info_q.start_group <= a_step_q.start_group;
    end_info_q.base <= base_q;
    end_info_q.end_choice <= '0;
  end

  fwd_done_t end_done;

  always_comb begin
    logic [2:0] choice;
    logic found;
    metric_t best;
    choice = END_ZERO_BLOCK;
    found = 1'b0;
    best = '0;
    for (int e = 0; e < States; e++) begin
      if (end_live_q[e] && (!found || $signed(end_metric_q[e] - best) < 0)) begin
        choice = 3'(e);
        best = end_metric_q[e];
        found = 1'b1;
      end
    end
    if (found && $signed(end_zero_q - best) < 0) begin
      choice = END_ZERO_BLOCK;
    end
    end_done = end_info_q;
    end_done.end_choice = choice;
  end

  // Register the block end after its compare, one cycle behind the last survivor write as before
  logic      done_valid_q;
  fwd_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= end_valid_q && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    done_q <= end_done;
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  `SCP_ASSERT(step_in_block, a_valid_q |-> a_step_q.step <= STEP_W'({a_step_q.start_group, 3'b111}))
  `SCP_ASSERT(lag_select, a_lag_q != a_valid_q |-> live_q == '0 && lag_live_q == '0)
  `SCP_ASSERT(start_first, step_valid_i && step_i.block_start |-> step_i.group_first)
  `SCP_ASSERT(one_winner, a_valid_q |-> ($countones(win[0]) <= 1 && $countones(win[1]) <= 1
      && $countones(win[2]) <= 1 && $countones(win[3]) <= 1))
  `SCP_ASSERT(odd_states_live, a_valid_q && !a_step_q.block_start |-> new_live[1] || new_live[3]
      || !a_step_q.exit_ok[0][1])

endmodule
