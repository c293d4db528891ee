// Trellis quantizer definitions

package scp_tcq_trellis_pkg;

  import scp_pkg::*;
  import scp_tcq_cost_pkg::*;

  localparam int unsigned METRIC_W = 42;
  localparam int unsigned DIST_W = 31;
  localparam int unsigned RATE_W = 13;
  localparam int unsigned COST_W = 38;
  localparam int unsigned LAMBDA_W = 14;
  localparam int unsigned LSHIFT_W = 5;
  localparam int unsigned REM_W = 12;
  localparam int unsigned STEP_W = 9;
  localparam int unsigned ZC_W = 16;
  localparam int unsigned RICE_LEN_W = 6;
  localparam int unsigned SURV_WORDS = 1024;
  localparam int unsigned SURV_ADDR_W = 10;

  // Survivor decisions
  localparam logic [2:0] DEC_U_FIRST = 3'd4;
  localparam logic [2:0] DEC_U_SECOND = 3'd5;
  localparam logic [2:0] DEC_GROUP_ZERO = 3'd6;
  localparam logic [2:0] END_ZERO_BLOCK = 3'd4;

  // Shadow entries of the context groups
  localparam int unsigned SH_SIG = 0;
  localparam int unsigned SH_GT1 = 60;
  localparam int unsigned SH_PAR = 60 + 32;
  localparam int unsigned SH_GT3 = 60 + 64;
  localparam int unsigned SH_LAST_X = 156;
  localparam int unsigned SH_LAST_Y = 156 + 23;
  localparam int unsigned SH_CGF = 156 + 46;
  localparam int unsigned SH_CBF = 156 + 50;

  // Quantizer pipeline tap, one step of two positions
  typedef struct packed {
    logic                         pair;
    logic                         solo;
    logic                         final_item;
    logic                         block_end;
    logic [GROUP_IDX_W-1:0]       group;
    logic [2:0]                   group_x;
    logic [2:0]                   group_y;
    logic                         walk_flag;
    logic [2:0]                   log2w;
    logic [2:0]                   log2h;
    logic [1:0]                   comp;
    logic [QP_W-1:0]              qp;
    logic [GROUP_IDX_W-1:0]       start_group;
    logic [10:0]                  stored;
    logic [1:0][3:0]              raster;
    logic [1:0][3:0]              scan;
    logic [1:0]                   neg;
    logic [1:0][COEF_W-1:0]       abs;
    logic [1:0][WEIGHT_W-1:0]     weight;
    logic [1:0][31:0]             scaled;
  } tap_t;

  // Per-level facts that the rate needs
  typedef struct packed {
    logic                  nonzero;
    logic                  gt1;
    logic                  par;
    logic                  gt3;
    logic [3:0][RICE_LEN_W-1:0] rice1;
    logic [3:0][RICE_LEN_W-1:0] rice3;
    logic [DIST_W-1:0]     distortion;
  } cand_t;

  // Candidate levels of both positions, by quantizer and parity
  typedef logic [1:0][1:0][1:0][ZC_W-1:0] levels_t;

  // Context costs of one position
  typedef struct packed {
    logic [2:0][3:0][1:0][7:0] sig;
    logic [4:0][1:0][7:0]      gt1;
    logic [4:0][1:0][7:0]      par;
    logic [4:0][1:0][7:0]      gt3;
  } pos_costs_t;

  // Context states of one position, from which its costs are looked up
  typedef struct packed {
    logic [2:0][3:0][PQ_W-1:0] sig;
    logic [4:0][PQ_W-1:0]      gt1;
    logic [4:0][PQ_W-1:0]      par;
    logic [4:0][PQ_W-1:0]      gt3;
  } pos_states_t;

  // One step leaving the front end
  typedef struct packed {
    logic                         block_start;
    logic                         block_last;
    logic                         group_first;
    logic                         group_last;
    logic                         group_inner;
    logic [2:0]                   step_in_group;
    logic [STEP_W-1:0]            step;
    logic [GROUP_IDX_W-1:0]       start_group;
    logic [2:0]                   group_x;
    logic [2:0]                   group_y;
    logic [1:0][3:0]              scan;
    logic [1:0]                   neg;
    logic [1:0][ZC_W-1:0]         zc;
    logic [1:0][DIST_W-1:0]       dist0;
    cand_t [1:0][1:0][1:0]        cand;
    pos_states_t [1:0]            states;
    logic [LAMBDA_W-1:0]          lambda;
    logic [LSHIFT_W-1:0]          lambda_shift;
    logic [REM_W-1:0]             rem0;
    logic [7:0]                   cgf0_rate;
    logic [7:0]                   cgf1_rate;
    logic [7:0]                   cbf0_rate;
    logic [DIST_W+4:0]            group_dist;
    logic [1:0][1:0]              exit_ok;
    logic [1:0][RATE_W-1:0]       last_rate;
    logic [1:0][1:0][RATE_W-1:0]  exit_rate;
    logic [1:0][2:0][RATE_W-1:0]  after_rate;
  } step_t;

  // Step costs that do not depend on a survivor, formed by the rate stage
  typedef struct packed {
    logic [COST_W-1:0]            cgf1_cost;
    logic [COST_W+4:0]            zero_group_cost;
    logic [COST_W-1:0]            cbf0_cost;
    logic [1:0][1:0][COST_W-1:0]  exit_cost;
    logic [1:0][1:0][COST_W-1:0]  after_exit_cost;
    logic [1:0]                   after_exit_even;
  } exit_costs_t;

  // Coded-state window of one survivor
  typedef struct packed {
    logic [15:0][2:0] partial;
    logic [15:0][3:0] capped;
  } window_t;

  // Survivor memory word
  typedef struct packed {
    logic [1:0][ZC_W-1:0]   zc;
    logic [1:0]             neg;
    logic [2:0]             group_x;
    logic [2:0]             group_y;
    logic [3:0][2:0]        decision;
    logic [3:0][1:0]        even;
  } surv_word_t;

  // Forward pass result handed to the traceback
  typedef struct packed {
    logic [STEP_W-1:0]      last_step;
    logic [GROUP_IDX_W-1:0] start_group;
    logic [2:0]             end_choice;
    logic [SURV_ADDR_W-1:0] base;
  } fwd_done_t;

  // Traceback result handed to the output
  typedef struct packed {
    logic                   cbf;
    logic [GROUP_IDX_W-1:0] last_group;
    logic [3:0]             last_n;
    logic [POS_W-1:0]       last_x;
    logic [POS_W-1:0]       last_y;
    logic [MAX_GROUPS-1:0]  cg_flags;
    logic [POOL_ADDR_W-1:0] level_base;
    logic [GROUP_IDX_W:0]   level_words;
  } trace_done_t;

  localparam logic [15:0][3:0] RASTER_OF_SCAN = {
    4'd15, 4'd11, 4'd14, 4'd7, 4'd10, 4'd13, 4'd3, 4'd6,
    4'd9, 4'd12, 4'd2, 4'd5, 4'd8, 4'd1, 4'd4, 4'd0
  };

  // Helpers take whole fields and use only some of their bits
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [1:0] tcq_next(input logic [1:0] state, input logic parity);
    logic [1:0] next;
    unique case (state)
      2'd0: next = parity ? 2'd2 : 2'd0;
      2'd1: next = parity ? 2'd0 : 2'd2;
      2'd2: next = parity ? 2'd3 : 2'd1;
      default: next = parity ? 2'd1 : 2'd3;
    endcase
    return next;
  endfunction

  // Parity of the first position that leads from one state to another in a step
  function automatic logic [1:0] step_parities(input logic [1:0] from, input logic [1:0] to);
    logic [1:0] parities;
    parities = '0;
    for (int p = 0; p < 4; p++) begin
      if (tcq_next(tcq_next(from, p[1]), p[0]) == to) begin
        parities = 2'(p);
      end
    end
    return parities;
  endfunction

  // Template membership inside a group: position other lies in the template of pos
  function automatic logic in_template(input logic [3:0] pos, input logic [3:0] other);
    logic [3:0] a;
    logic [3:0] b;
    logic signed [3:0] dx;
    logic signed [3:0] dy;
    a = RASTER_OF_SCAN[pos];
    b = RASTER_OF_SCAN[other];
    dx = $signed({2'b00, b[1:0]}) - $signed({2'b00, a[1:0]});
    dy = $signed({2'b00, b[3:2]}) - $signed({2'b00, a[3:2]});
    return (dx == 4'sd1 && dy == 4'sd0) || (dx == 4'sd2 && dy == 4'sd0)
        || (dx == 4'sd0 && dy == 4'sd1) || (dx == 4'sd0 && dy == 4'sd2)
        || (dx == 4'sd1 && dy == 4'sd1);
  endfunction

  function automatic logic [1:0] rice_param(input logic signed [8:0] sum);
    logic [1:0] param;
    if (sum < 9'sd7) begin
      param = 2'd0;
    end else if (sum < 9'sd14) begin
      param = 2'd1;
    end else if (sum < 9'sd28) begin
      param = 2'd2;
    end else begin
      param = 2'd3;
    end
    return param;
  endfunction

  // Bins of the Rice code of a value, with the Exp-Golomb escape
  function automatic logic [RICE_LEN_W-1:0] rice_length(input logic [16:0] value,
                                                        input logic [1:0] param);
    logic [16:0] prefix;
    logic [16:0] rest;
    logic [16:0] quotient;
    logic [4:0] ones;
    prefix = value >> param;
    if (prefix < 17'd6) begin
      return RICE_LEN_W'(prefix) + RICE_LEN_W'(param) + RICE_LEN_W'(1);
    end
    rest = value - (17'd6 << param);
    quotient = (rest >> (3'(param) + 3'd1)) + 17'd1;
    ones = '0;
    // Find the leading one, which is the count of Exp-Golomb prefix ones
    for (int i = 1; i < 17; i++) begin
      if (quotient[i]) begin
        ones = 5'(i);
      end
    end
    return RICE_LEN_W'(6) + RICE_LEN_W'({ones, 1'b0}) + RICE_LEN_W'(1) + RICE_LEN_W'(param)
        + RICE_LEN_W'(1);
  endfunction

  // Candidate levels of one position around q*, for both quantizers and both parities
  function automatic logic [1:0][1:0][ZC_W-1:0] candidates(input logic [ZC_W-1:0] zc,
                                                           input logic neg);
    logic [1:0][1:0][ZC_W-1:0] levels;
    logic [ZC_W-1:0] cap;
    cap = neg ? 16'd32767 : 16'd32766;
    for (int k = 0; k < 2; k++) begin
      logic [ZC_W:0] half;
      logic [ZC_W-1:0] base;
      half = ({1'b0, zc} + 17'(k)) >> 1;
      base = (half > 17'(cap)) ? cap : half[15:0];
      for (int r = 0; r < 2; r++) begin
        levels[k][r] = (base[0] == r[0]) ? base : base + 16'd1;
      end
    end
    return levels;
  endfunction

  function automatic levels_t step_levels(input logic [1:0][ZC_W-1:0] zc, input logic [1:0] neg);
    levels_t levels;
    for (int lane = 0; lane < 2; lane++) begin
      levels[lane] = candidates(zc[lane], neg[lane]);
    end
    return levels;
  endfunction

  // Rate facts of a level of quantizer k, without its distortion
  function automatic cand_t level_facts(input logic [ZC_W-1:0] level, input logic k);
    cand_t facts;
    facts = '0;
    facts.nonzero = (level != '0);
    facts.gt1 = (level > 16'd1);
    facts.par = level[0];
    facts.gt3 = (level > 16'd3);
    for (int m = 0; m < 4; m++) begin
      logic [16:0] pos0;
      logic [16:0] dec;
      pos0 = 17'({1'b0, k} + 2'd1) << m;
      dec = (17'(level) <= pos0) ? 17'(level) - 17'd1 : 17'(level);
      facts.rice1[m] = rice_length(17'((level - 16'd4) >> 1), 2'(m));
      facts.rice3[m] = rice_length(dec, 2'(m));
    end
    return facts;
  endfunction

  function automatic pos_costs_t costs_of(input pos_states_t states);
    pos_costs_t costs;
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < 3; t++) begin
        for (int fs = 0; fs < 4; fs++) begin
          costs.sig[t][fs][b] = bin_cost(states.sig[t][fs], b[0]);
        end
      end
      for (int fg = 0; fg < 5; fg++) begin
        costs.gt1[fg][b] = bin_cost(states.gt1[fg], b[0]);
        costs.par[fg][b] = bin_cost(states.par[fg], b[0]);
        costs.gt3[fg][b] = bin_cost(states.gt3[fg], b[0]);
      end
    end
    return costs;
  endfunction

  // Lambda times a rate, in the units of the distortion
  function automatic logic [COST_W-1:0] rate_cost(input logic [LAMBDA_W-1:0] lambda,
                                                  input logic [LSHIFT_W-1:0] shift,
                                                  input logic [RATE_W-1:0] rate);
    logic [LAMBDA_W+RATE_W-1:0] product;
    logic [LAMBDA_W+RATE_W+20-1:0] scaled;
    product = lambda * rate;
    scaled = (LAMBDA_W + RATE_W + 20)'(product) << shift;
    return COST_W'(scaled >> 10);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
