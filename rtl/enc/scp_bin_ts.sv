// Transform-skip residual passes

module scp_bin_ts
  import scp_pkg::*;
  import scp_bin_pkg::*;
#(
    parameter int unsigned BUDGET_W = 11
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     start_i,
    input  logic         [BUDGET_W-1:0]              budget_i,
    input  bin_state_e                               state_i,
    input  logic                                     item_free_i,
    input  logic                                     chroma_i,
    input  logic         [  RICE_W-1:0]              rice_i,
    input  logic                                     record_valid_i,
    input  logic                                     record_final_i,
    input  logic                                     record_flag_i,
    input  logic         [         1:0]              record_cgf_inc_i,
    input  logic         [        15:0][LEVEL_W-1:0] record_abs_i,
    input  logic         [        15:0]              record_neg_i,
    input  logic         [        15:0][        1:0] record_u_i,
    input  logic         [        15:0][        1:0] record_v_i,
    output bin_ts_item_t                             item_o,
    output bin_state_e                               state_o,
    output logic                                     record_pop_o
);

  `include "scp_assert.svh"

  localparam logic [BUDGET_W-1:0] PassOneMin = BUDGET_W'(4);

  function automatic logic [3:0] lowest(input logic [15:0] mask);
    logic [3:0] pos;
    pos = '0;
    for (int n = 15; n >= 0; n--) begin
      if (mask[n]) begin
        pos = 4'(n);
      end
    end
    return pos;
  endfunction

  // Block and group state
  logic [BUDGET_W-1:0] rem_q;
  logic [BUDGET_W-1:0] rem_d;
  logic bypass_q;
  logic bypass_d;
  logic any_flag_q;
  logic any_flag_d;
  logic [3:0] pos_q;
  logic [3:0] pos_d;
  logic [1:0] step_q;
  logic [1:0] step_d;
  logic [15:0] pass2_mask_q;
  logic [15:0] pass2_mask_d;
  logic [1:0] pass2_step_q;
  logic [1:0] pass2_step_d;
  logic [15:0] pass3_mask_q;
  logic [15:0] pass3_mask_d;
  logic [15:0] coded_q;
  logic [15:0] coded_d;
  logic bypass_here_q;
  logic bypass_here_d;
  logic [3:0] bypass_pos_q;
  logic [3:0] bypass_pos_d;

  // Operands of the current position of each pass
  logic [CTX_IDX_W-1:0] chroma3;
  logic [CTX_IDX_W-1:0] chroma1;
  logic [15:0] nonzero_at;
  logic [15:0] above_one_at;
  logic [15:0][3:0] above_odd_at;
  logic odd;
  logic nonzero;
  logic above_one;
  logic [3:0] pass2_pos;
  logic pass2_bin;
  logic [15:0] pass2_rest;
  logic [3:0] pass3_pos;
  logic [LEVEL_W-1:0] pass3_level;
  logic [LEVEL_W-1:0] pass3_base;
  logic [LEVEL_W-1:0] pass3_value;
  logic [15:0] pass3_rest;
  logic [LEVEL_W-1:0] bypass_level;

  assign chroma3 = chroma_i ? CTX_IDX_W'(CTX_TS_CHROMA3) : '0;
  assign chroma1 = CTX_IDX_W'(chroma_i);

  // Compare every level before the position is chosen, to keep the compares
  // off the path from the pass state to the record pop
  always_comb begin
    for (int n = 0; n < 16; n++) begin
      nonzero_at[n]   = (record_abs_i[n] != '0);
      above_one_at[n] = (record_abs_i[n] > LEVEL_W'(1));
      for (int k = 0; k < 4; k++) begin
        above_odd_at[n][k] = (record_abs_i[n] > LEVEL_W'(3 + 2 * k));
      end
    end
  end

  assign odd = record_abs_i[pos_q][0];
  assign nonzero = nonzero_at[pos_q];
  assign above_one = above_one_at[pos_q];

  assign pass2_pos = lowest(pass2_mask_q);
  assign pass2_bin = above_odd_at[pass2_pos][pass2_step_q];
  assign pass2_rest = pass2_mask_q & ~(16'd1 << pass2_pos);

  assign pass3_pos = lowest(pass3_mask_q);
  assign pass3_level = record_abs_i[pass3_pos];
  assign pass3_rest = pass3_mask_q & ~(16'd1 << pass3_pos);
  assign pass3_base = coded_q[pass3_pos] ? LEVEL_W'(10) : LEVEL_W'(2);
  assign pass3_value = (pass3_level - pass3_base) >> 1;

  assign bypass_level = record_abs_i[bypass_pos_q];

  always_comb begin
    item_o = '0;
    state_o = state_i;
    record_pop_o = 1'b0;
    rem_d = rem_q;
    bypass_d = bypass_q;
    any_flag_d = any_flag_q;
    pos_d = pos_q;
    step_d = step_q;
    pass2_mask_d = pass2_mask_q;
    pass2_step_d = pass2_step_q;
    pass3_mask_d = pass3_mask_q;
    coded_d = coded_q;
    bypass_here_d = bypass_here_q;
    bypass_pos_d = bypass_pos_q;

    unique case (state_i)
      // Coded-group flag, inferred for the last group after flags of 0
      StTsGroup: begin
        if (record_valid_i && item_free_i) begin
          item_o.valid = !(record_final_i && !any_flag_q);
          item_o.ctx_valid = 1'b1;
          item_o.ctx_idx = CTX_IDX_W'(CTX_TS_CGF) + chroma3 + CTX_IDX_W'(record_cgf_inc_i);
          item_o.ctx_bin = record_flag_i;
          any_flag_d = any_flag_q || record_flag_i;
          pass2_mask_d = '0;
          pass2_step_d = '0;
          pass3_mask_d = '0;
          coded_d = '0;
          bypass_here_d = 1'b0;
          if (!record_flag_i) begin
            record_pop_o = 1'b1;
          end else if (bypass_q || rem_q < PassOneMin) begin
            bypass_d = 1'b1;
            bypass_here_d = 1'b1;
            bypass_pos_d = '0;
            state_o = StTsBypass;
          end else begin
            pos_d   = '0;
            step_d  = '0;
            state_o = StTsPass1;
          end
        end
      end

      // Pass 1: sig, sign, gt1 and par of one position, one bin a cycle
      StTsPass1: begin
        logic done;
        item_o.valid = item_free_i;
        item_o.ctx_valid = 1'b1;
        unique case (step_q)
          2'd0: begin
            item_o.ctx_idx = CTX_IDX_W'(CTX_TS_SIG) + chroma3 + CTX_IDX_W'(record_u_i[pos_q]);
            item_o.ctx_bin = nonzero;
          end
          2'd1: begin
            item_o.ctx_idx = CTX_IDX_W'(CTX_TS_SIGN) + chroma3 + CTX_IDX_W'(record_v_i[pos_q]);
            item_o.ctx_bin = record_neg_i[pos_q];
          end
          2'd2: begin
            item_o.ctx_idx = CTX_IDX_W'(CTX_TS_GT1) + chroma3 + CTX_IDX_W'(record_u_i[pos_q]);
            item_o.ctx_bin = above_one;
          end
          default: begin
            item_o.ctx_idx = CTX_IDX_W'(CTX_TS_PAR) + chroma1;
            item_o.ctx_bin = odd;
          end
        endcase
        done = (step_q == 2'd0 && !nonzero) || (step_q == 2'd2 && !above_one) || (step_q == 2'd3);
        if (item_free_i) begin
          rem_d = rem_q - 1'b1;
          if (!done) begin
            step_d = step_q + 1'b1;
          end else begin
            if (above_one) begin
              pass2_mask_d = pass2_mask_q | (16'd1 << pos_q);
            end
            if (pos_q != 4'd15 && rem_d >= PassOneMin) begin
              pos_d  = pos_q + 1'b1;
              step_d = '0;
            end else begin
              if (pos_q != 4'd15) begin
                bypass_d = 1'b1;
                bypass_here_d = 1'b1;
                bypass_pos_d = pos_q + 1'b1;
              end

              // Pass 2 codes nothing once the budget is below four
              if (pass2_mask_d == '0) begin
                state_o = bypass_here_d ? StTsBypass : StTsGroup;
              end else if (rem_d >= PassOneMin) begin
                state_o = StTsPass2;
              end else begin
                pass3_mask_d = pass2_mask_d;
                state_o = StTsPass3;
              end
            end
          end
        end
      end

      // Pass 2: gt3 to gt9 of the positions above one
      StTsPass2: begin
        item_o.valid = item_free_i;
        item_o.ctx_valid = 1'b1;
        item_o.ctx_idx = (pass2_step_q == 2'd0) ? CTX_IDX_W'(CTX_TS_GT3) + chroma1 :
            CTX_IDX_W'(CTX_TS_GT5) + CTX_IDX_W'({pass2_step_q - 2'd1, 1'b0}) + chroma1;
        item_o.ctx_bin = pass2_bin;
        if (item_free_i) begin
          rem_d = rem_q - 1'b1;
          if (pass2_bin && pass2_step_q != 2'd3) begin
            pass2_step_d = pass2_step_q + 1'b1;
          end else begin
            coded_d = coded_q | (16'd1 << pass2_pos);
            if (pass2_bin) begin
              pass3_mask_d = pass3_mask_q | (16'd1 << pass2_pos);
            end
            pass2_mask_d = pass2_rest;
            pass2_step_d = '0;
            if (pass2_rest != '0 && rem_d < PassOneMin) begin
              pass3_mask_d = pass3_mask_d | pass2_rest;
              pass2_mask_d = '0;
              state_o = StTsPass3;
            end else if (pass2_rest == '0) begin
              state_o = (pass3_mask_d != '0) ? StTsPass3 : bypass_here_q ? StTsBypass : StTsGroup;
            end
          end
        end
      end

      // Pass 3: remainders after four flags or none
      StTsPass3: begin
        item_o.valid  = item_free_i;
        item_o.rice   = 1'b1;
        item_o.rice_m = RICE_M_W'(rice_i);
        item_o.value  = 17'(pass3_value);
        if (item_free_i) begin
          pass3_mask_d = pass3_rest;
          if (pass3_rest == '0) begin
            state_o = bypass_here_q ? StTsBypass : StTsGroup;
          end
        end
      end

      // Bypass pass: Rice m of the level, then its sign. Both together are
      // exactly Rice m + 1 of twice the level plus the sign, escape included.
      StTsBypass: begin
        item_o.valid = item_free_i;
        item_o.rice  = 1'b1;
        if (bypass_level != '0) begin
          item_o.rice_m = RICE_M_W'(rice_i) + 1'b1;
          item_o.value  = {bypass_level, record_neg_i[bypass_pos_q]};
        end else begin
          item_o.rice_m = RICE_M_W'(rice_i);
        end
        if (item_free_i) begin
          bypass_pos_d = bypass_pos_q + 1'b1;
          if (bypass_pos_q == 4'd15) begin
            state_o = StTsGroup;
          end
        end
      end

      default: ;
    endcase

    // A group ends when its last pass returns to the group state
    if (state_i != StTsGroup && state_o == StTsGroup) begin
      record_pop_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q <= '0;
      bypass_q <= 1'b0;
      any_flag_q <= 1'b0;
      pos_q <= '0;
      step_q <= '0;
      pass2_mask_q <= '0;
      pass2_step_q <= '0;
      pass3_mask_q <= '0;
      coded_q <= '0;
      bypass_here_q <= 1'b0;
      bypass_pos_q <= '0;
    end else if (start_i) begin
      rem_q <= budget_i;
      bypass_q <= 1'b0;
      any_flag_q <= 1'b0;
    end else begin
      rem_q <= rem_d;
      bypass_q <= bypass_d;
      any_flag_q <= any_flag_d;
      pos_q <= pos_d;
      step_q <= step_d;
      pass2_mask_q <= pass2_mask_d;
      pass2_step_q <= pass2_step_d;
      pass3_mask_q <= pass3_mask_d;
      coded_q <= coded_d;
      bypass_here_q <= bypass_here_d;
      bypass_pos_q <= bypass_pos_d;
    end
  end

  // Context-coded bins of the block against its budget
  logic counted;
  logic [BUDGET_W-1:0] budget_q;
  logic [BUDGET_W:0] counted_bins_q;

  assign counted = item_o.valid && (state_i == StTsPass1 || state_i == StTsPass2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
      counted_bins_q <= '0;
    end else if (start_i) begin
      budget_q <= budget_i;
      counted_bins_q <= '0;
    end else if (counted) begin
      counted_bins_q <= counted_bins_q + 1'b1;
    end
  end

  logic unused_budget;
  assign unused_budget = ^{budget_q, counted_bins_q};

  `SCP_ASSERT(ts_budget_kept, counted |-> (rem_q != '0))
  `SCP_ASSERT(
      ts_rice_in_range,
      state_i inside {StTsPass3, StTsBypass} |-> (rice_i >= RICE_W'(RICE_MIN)) && (rice_i <= RICE_W'(RICE_MAX)))
  `SCP_ASSERT(ts_budget_count, counted_bins_q <= (BUDGET_W + 1)'(budget_q))
  `SCP_ASSERT(
      ts_budget_balance,
      state_i == StTsGroup |-> (BUDGET_W + 1)'(rem_q) + counted_bins_q == (BUDGET_W + 1)'(budget_q))
  `SCP_ASSERT(
      ts_inferred_flag_set,
      state_i == StTsGroup && record_valid_i && record_final_i && !any_flag_q |-> record_flag_i)
  `SCP_ASSERT(ts_pass2_marked, state_i == StTsPass2 |-> (pass2_mask_q != '0))
  `SCP_ASSERT(ts_pass3_marked, state_i == StTsPass3 |-> (pass3_mask_q != '0))
  `SCP_ASSERT(ts_pass3_above_one, state_i == StTsPass3 |-> (pass3_level > LEVEL_W'(1)))
  `SCP_ASSERT(ts_pass3_after_four,
              state_i == StTsPass3 && coded_q[pass3_pos] |-> (pass3_level > LEVEL_W'(9)))
  `SCP_ASSERT(ts_record_held,
              state_i inside {StTsPass1, StTsPass2, StTsPass3, StTsBypass} |-> record_valid_i)
  `SCP_COVER(ts_budget_mid_group,
             state_i == StTsPass1 && item_o.valid && bypass_here_d && (pos_q != 4'd15))
  `SCP_COVER(ts_pass2_cut,
             state_i == StTsPass2 && item_o.valid && state_o == StTsPass3 && pass2_rest != '0)
  `SCP_COVER(ts_bypass_wide_rice,
             state_i == StTsBypass && item_o.valid && rice_i == RICE_W'(RICE_MAX))
  `SCP_COVER(ts_pass3_wide_rice,
             state_i == StTsPass3 && item_o.valid && rice_i == RICE_W'(RICE_MAX))
  `SCP_COVER(ts_gt9_coded, state_i == StTsPass2 && item_o.valid && pass2_step_q == 2'd3)
  `SCP_COVER(ts_inferred_last,
             state_i == StTsGroup && record_valid_i && item_free_i && record_final_i && !any_flag_q)

endmodule
