// Residual walk and pass control

module scp_bacd_walk
  import scp_pkg::*;
  import scp_bacd_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  bacd_state_e                        state_i,
    input  logic                               tcq_on_i,
    input  logic                               sdh_on_i,
    input  logic        [           2:0]       wg_last_i,
    input  logic        [           2:0]       hg_last_i,
    input  logic        [          10:0]       stored_i,
    input  logic                               clear_i,
    input  logic                               start_i,
    input  logic        [     POS_W-1:0]       last_x_i,
    input  logic        [     POS_W-1:0]       last_y_i,
    input  logic                               ctx_step_i,
    input  logic                               ctx_bin_i,
    input  logic                               field_step_i,
    input  logic        [      FieldW:0]       rem_level_i,
    input  logic        [    FieldW-1:0]       abs_level_i,
    input  logic                               bits_ok_i,
    input  logic        [           7:0]       bit_count_i,
    input  logic                               out_free_i,
    input  logic        [           1:0]       sign_bins_i,
    input  logic        [           3:0]       sign_first_i,
    input  logic        [           3:0]       sign_next_i,
    input  logic                               sign_two_i,
    input  logic                               group_parity_i,
    input  logic        [           3:0]       nz_low_i,
    input  logic        [           3:0]       nz_high_i,
    input  logic        [           3:0]       gt3_high_i,
    input  logic        [  GroupPos-1:0]       gt3_rest_i,
    output bacd_state_e                        state_o,
    output logic                               fire_o,
    output logic                               error_o,
    output logic                               bits_missing_o,
    output logic        [           2:0]       sign_count_o,
    output logic                               field_restart_o,
    output logic                               beat_o,
    output logic        [           1:0]       beat_lvl_en_o,
    output dec_level_t  [           1:0]       beat_lvl_o,
    output logic                               tmpl_wr_o,
    output logic        [           2:0]       tmpl_wr_partial_o,
    output logic        [           6:0]       tmpl_wr_abs_o,
    output logic                               tmpl_enter_o,
    output logic                               tmpl_close_o,
    output logic                               tmpl_keep_o,
    output logic        [           2:0]       gx_o,
    output logic        [           2:0]       gy_o,
    output logic        [           3:0]       n_o,
    output logic        [MAX_GROUPS-1:0]       cg_o,
    output logic        [          10:0]       budget_o,
    output logic                               first_group_o,
    output logic                               is_last_o,
    output logic                               pass1_done_o,
    output logic                               sig_seen_o,
    output logic        [           1:0]       tcq_o,
    output logic        [           2:0]       partial_o,
    output logic        [  GroupPos-1:0][15:0] grp_abs_o,
    output logic        [  GroupPos-1:0]       sign_mask_o,
    output logic        [  GroupPos-1:0]       nz_mask_o,
    output logic        [  GroupPos-1:0]       gt3_mask_o,
    output logic                               rice_rem_o,
    output logic        [           3:0]       rice_n_o
);

  `include "scp_assert.svh"

  logic [2:0] gx_q, gx_d;
  logic [2:0] gy_q, gy_d;
  logic [3:0] n_q, n_d;
  logic first_group_q, first_group_d;
  logic is_last_q, is_last_d;
  logic [MAX_GROUPS-1:0] cg_q, cg_d;
  logic [10:0] budget_q, budget_d;
  logic pass1_done_q, pass1_done_d;
  logic [1:0] tcq_q, tcq_d;
  logic [2:0] partial_q, partial_d;
  logic sig_seen_q, sig_seen_d;
  logic [GroupPos-1:0][15:0] grp_abs_q, grp_abs_d;
  logic [GroupPos-1:0][1:0] grp_state_q, grp_state_d;
  logic [GroupPos-1:0] gt3_mask_q, gt3_mask_d;
  logic [GroupPos-1:0] nz_mask_q, nz_mask_d;
  logic [GroupPos-1:0] sign_mask_q, sign_mask_d;
  logic pass3_q, pass3_d;
  logic [3:0] pass3_start_q, pass3_start_d;
  logic hidden_q, hidden_d;
  logic [3:0] hidden_n_q, hidden_n_d;

  logic group_origin;
  assign group_origin = (gx_q == '0) && (gy_q == '0);

  // Signs that make a positive 32768, in substream order
  logic sign_first_bad;
  logic sign_next_bad;
  assign sign_first_bad = (grp_abs_q[sign_first_i] == 16'h8000) && !sign_bins_i[0];
  assign sign_next_bad  = sign_two_i && (grp_abs_q[sign_next_i] == 16'h8000) && !sign_bins_i[1];

  always_comb begin
    logic [5:0] prev;
    logic [2:0] partial_new;
    logic [15:0] magnitude;
    logic negative;
    logic group_end;
    logic group_begin;

    state_o = state_i;
    fire_o = 1'b0;
    error_o = 1'b0;
    bits_missing_o = 1'b0;
    sign_count_o = '0;
    field_restart_o = 1'b0;
    beat_o = 1'b0;
    beat_lvl_en_o = '0;
    beat_lvl_o = '0;
    tmpl_wr_o = 1'b0;
    tmpl_wr_partial_o = '0;
    tmpl_wr_abs_o = '0;
    tmpl_enter_o = 1'b0;
    tmpl_close_o = 1'b0;

    gx_d = gx_q;
    gy_d = gy_q;
    n_d = n_q;
    first_group_d = first_group_q;
    is_last_d = is_last_q;
    cg_d = cg_q;
    budget_d = budget_q;
    pass1_done_d = pass1_done_q;
    tcq_d = tcq_q;
    partial_d = partial_q;
    sig_seen_d = sig_seen_q;
    grp_abs_d = grp_abs_q;
    grp_state_d = grp_state_q;
    gt3_mask_d = gt3_mask_q;
    nz_mask_d = nz_mask_q;
    sign_mask_d = sign_mask_q;
    pass3_d = pass3_q;
    pass3_start_d = pass3_start_q;
    hidden_d = hidden_q;
    hidden_n_d = hidden_n_q;

    prev = '0;
    partial_new = '0;
    magnitude = '0;
    negative = 1'b0;

    if (clear_i) begin
      cg_d = '0;
    end

    // Context bins of the walk
    if (ctx_step_i) begin
      if (state_i inside {StSig, StGt1, StPar, StGt3}) begin
        budget_d = budget_q - 11'd1;
      end
      case (state_i)
        StGroupFlag: begin
          if (ctx_bin_i) begin
            cg_d[{gy_q, gx_q}] = 1'b1;
          end
        end
        StSig: begin
          if (ctx_bin_i) begin
            partial_d = 3'd1;
            sig_seen_d = 1'b1;
            state_o = StGt1;
          end
        end
        StGt1: begin
          if (ctx_bin_i) begin
            partial_d = 3'd2;
            state_o   = StPar;
          end
        end
        StPar: begin
          partial_d = partial_q + 3'(ctx_bin_i);
          state_o   = StGt3;
        end
        StGt3: begin
          if (ctx_bin_i) begin
            gt3_mask_d[n_q] = 1'b1;
          end
        end
        default: ;
      endcase
    end

    // Finished remainders and absolute levels
    if (field_step_i && state_i == StRemainder) begin
      if (rem_level_i > (FieldW + 1)'(LevelMax)) begin
        error_o = 1'b1;
      end else begin
        grp_abs_d[n_q] = 16'(rem_level_i);
        tmpl_wr_o = 1'b1;
        tmpl_wr_partial_o = 3'(grp_abs_q[n_q]);
        tmpl_wr_abs_o = (rem_level_i > (FieldW + 1)'(AbsSat)) ? 7'(AbsSat) : 7'(rem_level_i);
        gt3_mask_d = gt3_rest_i;
        if (gt3_rest_i != '0) begin
          n_d = '0;
          for (int k = 0; k < GroupPos; k++) begin
            if (gt3_rest_i[k]) begin
              n_d = 4'(k);
            end
          end
          field_restart_o = 1'b1;
        end else begin
          state_o = StPass;
        end
      end
    end else if (field_step_i && state_i == StAbs) begin
      if (abs_level_i > FieldW'(LevelMax)) begin
        error_o = 1'b1;
      end else begin
        grp_abs_d[n_q] = 16'(abs_level_i);
        grp_state_d[n_q] = tcq_q;
        nz_mask_d[n_q] = (abs_level_i != '0);
        tcq_d = tcq_on_i ? tcq_next(tcq_q, abs_level_i[0]) : 2'd0;
        tmpl_wr_o = 1'b1;
        tmpl_wr_abs_o = (abs_level_i > FieldW'(AbsSat)) ? 7'(AbsSat) : 7'(abs_level_i);
        if (n_q == '0) begin
          state_o = StPass;
        end else begin
          n_d = n_q - 4'd1;
          field_restart_o = 1'b1;
        end
      end
    end

    case (state_i)
      StPass: begin
        if (gt3_mask_q != '0) begin
          n_d = gt3_high_i;
          field_restart_o = 1'b1;
          state_o = StRemainder;
        end else if (pass3_q) begin
          pass3_d = 1'b0;
          n_d = pass3_start_q;
          field_restart_o = 1'b1;
          state_o = StAbs;
        end else begin
          hidden_d = sdh_on_i && (nz_mask_q != '0) && (nz_high_i - nz_low_i > 4'd3);
          hidden_n_d = nz_low_i;
          sign_mask_d = nz_mask_q & ~((hidden_d ? GroupPos'(1) : GroupPos'(0)) << nz_low_i);
          if (sign_mask_d != '0) begin
            state_o = StSign;
          end else if (hidden_d) begin
            state_o = StHidden;
          end else begin
            state_o = StCommit;
            fire_o  = 1'b1;
          end
        end
      end

      StSign: begin
        if (bits_ok_i && out_free_i) begin
          fire_o = 1'b1;
          sign_count_o = sign_two_i ? 3'd2 : 3'd1;
          // A first sign inside the window that gives a positive 32768 stops the tile with a
          // decode error, even with the second sign past the window
          if (8'(sign_count_o) > bit_count_i || sign_first_bad || sign_next_bad) begin
            error_o = 1'b1;
            bits_missing_o = (bit_count_i == '0) || (8'(sign_count_o) > bit_count_i && !sign_first_bad);
          end else begin
            beat_o = 1'b1;
            beat_lvl_en_o = {sign_two_i, 1'b1};
            beat_lvl_o[0] = make_level(
              sign_first_i,
              gx_q,
              gy_q,
              grp_abs_q[sign_first_i],
              sign_bins_i[0],
              grp_state_q[sign_first_i]
            );
            beat_lvl_o[1] = make_level(
              sign_next_i,
              gx_q,
              gy_q,
              grp_abs_q[sign_next_i],
              sign_bins_i[1],
              grp_state_q[sign_next_i]
            );
            sign_mask_d = sign_mask_q & ~(GroupPos'(1) << sign_first_i);
            if (sign_two_i) begin
              sign_mask_d = sign_mask_d & ~(GroupPos'(1) << sign_next_i);
            end
            if (sign_mask_d == '0) begin
              state_o = hidden_q ? StHidden : StCommit;
              fire_o  = !hidden_q;
            end
          end
        end
      end

      StHidden: begin
        if (out_free_i) begin
          magnitude = grp_abs_q[hidden_n_q];
          negative  = group_parity_i;
          if (magnitude == 16'h8000 && !negative) begin
            error_o = 1'b1;
          end else begin
            beat_o = 1'b1;
            beat_lvl_en_o = 2'b01;
            beat_lvl_o[0] =
                make_level(hidden_n_q, gx_q, gy_q, magnitude, negative, grp_state_q[hidden_n_q]);
            state_o = StCommit;
            fire_o = 1'b1;
          end
        end
      end

      default: ;
    endcase

    // Close a pass-1 position
    if (ctx_step_i && ((state_i == StSig && !ctx_bin_i) || (state_i == StGt1 && !ctx_bin_i) ||
                       state_i == StGt3)) begin
      partial_new = (state_i == StGt3) ? partial_q + {ctx_bin_i, 1'b0} : (state_i == StGt1) ?
          3'd1 : 3'd0;
      tmpl_wr_o = 1'b1;
      tmpl_close_o = 1'b1;
      tmpl_wr_partial_o = partial_new;
      tmpl_wr_abs_o = 7'(partial_new);
      grp_abs_d[n_q] = 16'(partial_new);
      grp_state_d[n_q] = tcq_q;
      nz_mask_d[n_q] = (partial_new != '0);
      tcq_d = tcq_on_i ? tcq_next(tcq_q, partial_new[0]) : 2'd0;
      is_last_d = 1'b0;
      if (n_q == '0) begin
        pass1_done_d = (budget_d < 11'd4);
        state_o = StPass;
      end else if (budget_d < 11'd4) begin
        pass1_done_d = 1'b1;
        pass3_d = 1'b1;
        pass3_start_d = n_q - 4'd1;
        state_o = StPass;
      end else begin
        n_d = n_q - 4'd1;
        if (n_q == 4'd1 && !first_group_q && !group_origin && !sig_seen_d) begin
          partial_d = 3'd1;
          sig_seen_d = 1'b1;
          state_o = StGt1;
        end else begin
          partial_d = '0;
          state_o   = StSig;
        end
      end
    end

    // Enter the last group at the last position
    if (start_i) begin
      gx_d = last_x_i[4:2];
      gy_d = last_y_i[4:2];
      n_d = scan_index(last_x_i[1:0], last_y_i[1:0]);
      tmpl_enter_o = 1'b1;
      cg_d[{gy_d, gx_d}] = 1'b1;
      budget_d = 11'((14'(stored_i) * 14'd7) >> 2);
      pass1_done_d = 1'b0;
      tcq_d = '0;
      first_group_d = 1'b1;
      is_last_d = 1'b1;
      partial_d = 3'd1;
      sig_seen_d = 1'b1;
      gt3_mask_d = '0;
      nz_mask_d = '0;
      pass3_d = 1'b0;
    end

    // Move to the previous group or finish the block. An uncoded group steps the TCQ state
    // sixteen times with parity 0, which leaves it unchanged.
    group_end = (ctx_step_i && state_i == StGroupFlag && !ctx_bin_i) ||
        (fire_o && !error_o && state_o == StCommit && state_i != StCommit);
    group_begin = ctx_step_i && (state_i == StGroupFlag) && ctx_bin_i;
    if (group_end) begin
      if (group_origin) begin
        state_o = StCommit;
      end else begin
        prev = group_prev(gx_q, gy_q, wg_last_i, hg_last_i);
        gx_d = prev[2:0];
        gy_d = prev[5:3];
        tmpl_enter_o = 1'b1;
        first_group_d = 1'b0;
        sig_seen_d = 1'b0;
        gt3_mask_d = '0;
        nz_mask_d = '0;
        pass3_d = 1'b0;
        n_d = 4'd15;
        state_o = StGroupFlag;

        // Group 0 is always coded, so its flag is inferred
        if (prev == '0) begin
          cg_d[0] = 1'b1;
          group_begin = 1'b1;
        end
      end
    end

    // Start the group in pass 1, or in pass 3 once the budget is spent
    if (group_begin) begin
      n_d = 4'd15;
      partial_d = '0;
      if (!pass1_done_q) begin
        state_o = StSig;
      end else begin
        pass3_d = 1'b1;
        pass3_start_d = 4'd15;
        state_o = StPass;
      end
    end

    tmpl_keep_o = (n_d == n_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gx_q <= '0;
      gy_q <= '0;
      n_q <= '0;
      first_group_q <= 1'b0;
      is_last_q <= 1'b0;
      cg_q <= '0;
      budget_q <= '0;
      pass1_done_q <= 1'b0;
      tcq_q <= '0;
      partial_q <= '0;
      sig_seen_q <= 1'b0;
      grp_abs_q <= '0;
      grp_state_q <= '0;
      gt3_mask_q <= '0;
      nz_mask_q <= '0;
      sign_mask_q <= '0;
      pass3_q <= 1'b0;
      pass3_start_q <= '0;
      hidden_q <= 1'b0;
      hidden_n_q <= '0;
    end else begin
      gx_q <= gx_d;
      gy_q <= gy_d;
      n_q <= n_d;
      first_group_q <= first_group_d;
      is_last_q <= is_last_d;
      cg_q <= cg_d;
      budget_q <= budget_d;
      pass1_done_q <= pass1_done_d;
      tcq_q <= tcq_d;
      partial_q <= partial_d;
      sig_seen_q <= sig_seen_d;
      grp_abs_q <= grp_abs_d;
      grp_state_q <= grp_state_d;
      gt3_mask_q <= gt3_mask_d;
      nz_mask_q <= nz_mask_d;
      sign_mask_q <= sign_mask_d;
      pass3_q <= pass3_d;
      pass3_start_q <= pass3_start_d;
      hidden_q <= hidden_d;
      hidden_n_q <= hidden_n_d;
    end
  end

  // Position and kind of the next field, for its Rice parameter a cycle ahead
  always_comb begin
    logic [3:0] gt3_next;
    gt3_next = '0;
    for (int k = 0; k < GroupPos; k++) begin
      if (gt3_rest_i[k]) begin
        gt3_next = 4'(k);
      end
    end
    rice_rem_o = 1'b0;
    rice_n_o   = n_q - 4'd1;
    if (state_i == StPass) begin
      rice_rem_o = (gt3_mask_q != '0);
      rice_n_o   = (gt3_mask_q != '0) ? gt3_high_i : pass3_start_q;
    end else if (state_i == StRemainder) begin
      rice_rem_o = 1'b1;
      rice_n_o   = gt3_next;
    end
  end

  assign gx_o = gx_q;
  assign gy_o = gy_q;
  assign n_o = n_q;
  assign cg_o = cg_q;
  assign budget_o = budget_q;
  assign first_group_o = first_group_q;
  assign is_last_o = is_last_q;
  assign pass1_done_o = pass1_done_q;
  assign sig_seen_o = sig_seen_q;
  assign tcq_o = tcq_q;
  assign partial_o = partial_q;
  assign grp_abs_o = grp_abs_q;
  assign sign_mask_o = sign_mask_q;
  assign nz_mask_o = nz_mask_q;
  assign gt3_mask_o = gt3_mask_q;

  `SCP_ASSERT(budget_kept, (state_i inside {StSig, StGt1, StPar, StGt3}) |-> budget_q != '0)
  `SCP_ASSERT(
      start_alone,
      start_i |-> !ctx_step_i || !(state_i inside {StGroupFlag, StSig, StGt1, StPar, StGt3}))

  // Sign errors against the window
  logic sign_step;
  assign sign_step = (state_i == StSign) && bits_ok_i && out_free_i;

  `SCP_ASSERT(sign_first_decided,
              sign_step && sign_first_bad && bit_count_i != '0 |-> error_o && !bits_missing_o)
  `SCP_ASSERT(sign_missing_past_window,
              sign_step && bits_missing_o |-> 8'(sign_count_o) > bit_count_i)
  `SCP_ASSERT(sign_error_decided,
              sign_step && error_o && !bits_missing_o |-> sign_first_bad || sign_next_bad)
  `SCP_COVER(sign_error_next_missing,
             sign_step && sign_two_i && sign_first_bad && bit_count_i == 8'd1)

endmodule
