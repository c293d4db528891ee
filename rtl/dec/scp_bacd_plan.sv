// Context read planner

module scp_bacd_plan
  import scp_pkg::*;
  import scp_bacd_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  bacd_state_e                  state_i,
    input  logic                         chroma_i,
    input  logic                         tcq_on_i,
    input  logic                         ts_on_i,
    input  logic                         lossless_i,
    input  logic        [           2:0] lw_i,
    input  logic        [           2:0] lh_i,
    input  logic        [           3:0] cmax_x_i,
    input  logic        [           3:0] cmax_y_i,
    input  logic        [           2:0] wg_last_i,
    input  logic        [           2:0] hg_last_i,
    input  logic        [           3:0] prefix_i,
    input  logic        [           3:0] prefix_x_i,
    input  logic        [           2:0] gx_i,
    input  logic        [           2:0] gy_i,
    input  logic        [MAX_GROUPS-1:0] cg_i,
    input  logic        [           3:0] n_i,
    input  logic        [          10:0] budget_i,
    input  logic                         first_group_i,
    input  logic                         group_origin_i,
    input  logic                         sig_seen_i,
    input  logic                         is_last_i,
    input  logic                         pass1_done_i,
    input  logic        [           1:0] tcq_i,
    input  logic        [           2:0] partial_i,
    input  logic        [           4:0] cur_psum_i,
    input  logic        [           4:0] cur_excess_i,
    input  logic        [           5:0] cur_diag_i,
    input  logic                         sums_valid_i,
    input  logic        [           4:0] here_psum_i,
    input  logic        [           4:0] here_excess_i,
    input  logic        [           4:0] ahead_psum_i,
    input  logic        [           4:0] ahead_excess_i,
    input  logic        [           5:0] next_diag_i,
    input  logic                         fire_i,
    input  logic                         error_i,
    input  logic                         ctx_bin_i,
    input  logic                         ts_cur_is_ctx_i,
    input  ctx_idx_t                     ts_cur_idx_i,
    input  logic        [           1:0] ts_cand_en_i,
    input  ctx_idx_t    [           1:0] ts_cand_idx_i,
    input  logic                         ts_guess_en_i,
    input  ctx_idx_t                     ts_guess_idx_i,
    output logic                         entry_ok_o,
    output ctx_entry_t                   entry_o,
    output logic        [           1:0] ctx_rd_en_o,
    output ctx_idx_t    [           1:0] ctx_rd_idx_o,
    input  ctx_entry_t  [           1:0] ctx_rd_entry_i,
    output logic                         ctx_wr_en_o,
    output ctx_idx_t                     ctx_wr_idx_o,
    output ctx_entry_t                   ctx_wr_entry_o
);

  `include "scp_assert.svh"

  // Planned reads, per hypothesis of the current bin
  logic [1:0] plan_en_q, plan_en_d;
  ctx_idx_t [1:0] plan_idx_q, plan_idx_d;
  logic [1:0] plan_port_q, plan_port_d;
  logic bin_q, bin_d;
  logic [1:0] fwd_q, fwd_d;
  logic hold_q, hold_d;
  ctx_entry_t hold_entry_q, hold_entry_d;
  logic upd_valid_q, upd_valid_d;
  ctx_idx_t upd_idx_q, upd_idx_d;
  ctx_entry_t upd_entry_q, upd_entry_d;
  ctx_entry_t entry;

  // Neighbour group flags
  logic cg_right;
  logic cg_below;

  always_comb begin
    cg_right = (gx_i != wg_last_i) && cg_i[{gy_i, gx_i+3'd1}];
    cg_below = (gy_i != hg_last_i) && cg_i[{gy_i+3'd1, gx_i}];
  end

  // Context of this bin and candidates for the next
  ctx_idx_t cur_idx;
  logic cur_is_ctx;
  ctx_idx_t gt1_last_idx;

  assign gt1_last_idx = gt_index(ctx_idx_t'(CTX_GT1), chroma_i, 1'b1, '0, '0);

  always_comb begin
    cur_is_ctx = 1'b1;
    case (state_i)
      StTsFlag, StTsGroupFlag, StTsSig, StTsSign, StTsGt1, StTsPar, StTsGtx, StTsRem, StTsAbs,
          StTsAbsSign: begin
        cur_is_ctx = ts_cur_is_ctx_i;
        cur_idx = ts_cur_idx_i;
      end
      StRow: cur_idx = ctx_idx_t'(CTX_ROW_START);
      StQpFlag: cur_idx = ctx_idx_t'(CTX_QP_DELTA);
      StCbf: cur_idx = ctx_idx_t'(CTX_CBF) + ctx_idx_t'(chroma_i);
      StLastX: cur_idx = last_index(ctx_idx_t'(CTX_LAST_X), chroma_i, lw_i, prefix_i);
      StLastY: cur_idx = last_index(ctx_idx_t'(CTX_LAST_Y), chroma_i, lh_i, prefix_i);
      StGroupFlag:
      cur_idx = ctx_idx_t'(CTX_CGF) + ctx_idx_t'({chroma_i, 1'b0}) + ctx_idx_t'({cg_right | cg_below});
      StSig: cur_idx = sig_index(chroma_i, tcq_i, 6'(cur_psum_i), cur_diag_i);
      StGt1:
      cur_idx = gt_index(ctx_idx_t'(CTX_GT1), chroma_i, is_last_i, 6'(cur_excess_i), cur_diag_i);
      StPar:
      cur_idx = gt_index(ctx_idx_t'(CTX_PAR), chroma_i, is_last_i, 6'(cur_excess_i), cur_diag_i);
      StGt3:
      cur_idx = gt_index(ctx_idx_t'(CTX_GT3), chroma_i, is_last_i, 6'(cur_excess_i), cur_diag_i);
      default: begin
        cur_idx = '0;
        cur_is_ctx = 1'b0;
      end
    endcase
  end

  // Context of the next pass-1 position, given the final partial level here. Only positions 1
  // and 15 lie in the template of the position after them.
  function automatic logic [CTX_IDX_W:0] next_position(
      input logic [2:0] partial, input logic [3:0] n, input logic [10:0] budget,
      input logic first_group, input logic origin, input logic sig_seen, input logic tcq,
      input logic [1:0] s, input logic chroma_c, input logic [4:0] psum, input logic [4:0] excess,
      input logic [5:0] diag);
    logic [5:0] p;
    logic [5:0] e;
    logic [1:0] s_next;
    if (n == '0 || budget < 11'd5) begin
      return '0;
    end
    p = 6'(psum);
    e = 6'(excess);
    if (in_template(n, n - 4'd1)) begin
      p = p + 6'(partial);
      e = e + ((partial > 3'd1) ? 6'(partial - 3'd1) : 6'd0);
    end
    s_next = tcq ? tcq_next(s, partial[0]) : 2'd0;
    if (n == 4'd1 && !first_group && !origin && !sig_seen && partial == '0) begin
      return {1'b1, gt_index(ctx_idx_t'(CTX_GT1), chroma_c, 1'b0, e, diag)};
    end
    return {1'b1, sig_index(chroma_c, s_next, p, diag)};
  endfunction

  logic [1:0] cand_en;
  ctx_idx_t [1:0] cand_idx;
  logic guess_en;
  ctx_idx_t guess_idx;

  always_comb begin
    logic [CTX_IDX_W:0] np0;
    logic [CTX_IDX_W:0] np1;
    logic [2:0] p0;
    logic [2:0] p1;
    cand_en = '0;
    cand_idx = '0;
    guess_en = 1'b0;
    guess_idx = '0;
    p0 = '0;
    p1 = '0;
    case (state_i)
      StSig: begin
        p0 = 3'd0;
      end
      StGt1: begin
        p0 = 3'd1;
      end
      default: begin
        p0 = partial_i;
        p1 = partial_i + 3'd2;
      end
    endcase
    np0 = next_position(
      p0,
      n_i,
      budget_i,
      first_group_i,
      group_origin_i,
      sig_seen_i,
      tcq_on_i,
      tcq_i,
      chroma_i,
      ahead_psum_i,
      ahead_excess_i,
      next_diag_i
    );
    np1 = next_position(
      p1,
      n_i,
      budget_i,
      first_group_i,
      group_origin_i,
      sig_seen_i,
      tcq_on_i,
      tcq_i,
      chroma_i,
      ahead_psum_i,
      ahead_excess_i,
      next_diag_i
    );
    case (state_i)
      StSig: begin
        {cand_en[0], cand_idx[0]} = np0;
        cand_en[1] = 1'b1;
        cand_idx[1] = gt_index(ctx_idx_t'(CTX_GT1), chroma_i, 1'b0, 6'(here_excess_i), cur_diag_i);
      end
      StGt1: begin
        {cand_en[0], cand_idx[0]} = np0;
        cand_en[1] = 1'b1;
        cand_idx[1] =
            gt_index(ctx_idx_t'(CTX_PAR), chroma_i, is_last_i, 6'(here_excess_i), cur_diag_i);
      end
      StPar: begin
        cand_en = 2'b11;
        cand_idx[0] =
            gt_index(ctx_idx_t'(CTX_GT3), chroma_i, is_last_i, 6'(here_excess_i), cur_diag_i);
        cand_idx[1] = cand_idx[0];
      end
      StGt3: begin
        {cand_en[0], cand_idx[0]} = np0;
        {cand_en[1], cand_idx[1]} = np1;
      end
      StGroupFlag: begin
        cand_en[1]  = !pass1_done_i;
        cand_idx[1] = sig_index(chroma_i, tcq_i, 6'(here_psum_i), next_diag_i);
      end
      StCbf: begin
        cand_en[1] = 1'b1;
        if (lossless_i) begin
          cand_idx[1] = ts_cand_idx_i[1];
        end else begin
          cand_idx[1] = (ts_on_i && ts_shape_ok(lw_i, lh_i)) ? ctx_idx_t'(CTX_TS_FLAG) +
              ctx_idx_t'(chroma_i) : last_index(ctx_idx_t'(CTX_LAST_X), chroma_i, lw_i, '0);
        end
      end
      StTsFlag: begin
        cand_en = ts_cand_en_i | 2'b01;
        cand_idx[0] = last_index(ctx_idx_t'(CTX_LAST_X), chroma_i, lw_i, '0);
        cand_idx[1] = ts_cand_idx_i[1];
      end
      StTsGroupFlag, StTsSig, StTsSign, StTsGt1, StTsPar, StTsGtx: begin
        cand_en  = ts_cand_en_i;
        cand_idx = ts_cand_idx_i;
      end
      StTsRem, StTsAbs, StTsAbsSign: begin
        guess_en  = ts_guess_en_i;
        guess_idx = ts_guess_idx_i;
      end
      StQpFlag: begin
        cand_en[0]  = 1'b1;
        cand_idx[0] = ctx_idx_t'(CTX_CBF) + ctx_idx_t'(chroma_i);
      end
      StLastX: begin
        cand_en = 2'b11;
        cand_idx[0] = last_index(ctx_idx_t'(CTX_LAST_Y), chroma_i, lh_i, '0);
        cand_idx[1] = (prefix_i + 4'd1 < cmax_x_i) ?
            last_index(ctx_idx_t'(CTX_LAST_X), chroma_i, lw_i, prefix_i + 4'd1) : cand_idx[0];
      end
      StLastY: begin
        cand_en[0]  = (prefix_x_i <= 4'd3) && (prefix_i <= 4'd3);
        cand_idx[0] = gt1_last_idx;
        if (prefix_i + 4'd1 < cmax_y_i) begin
          cand_en[1]  = 1'b1;
          cand_idx[1] = last_index(ctx_idx_t'(CTX_LAST_Y), chroma_i, lh_i, prefix_i + 4'd1);
        end else begin
          cand_en[1]  = (prefix_x_i <= 4'd3) && (cmax_y_i <= 4'd3);
          cand_idx[1] = gt1_last_idx;
        end
      end
      StTail: begin
        guess_en  = 1'b1;
        guess_idx = ctx_idx_t'(CTX_ROW_START);
      end
      StShapeLow: begin
        guess_en  = 1'b1;
        guess_idx = ctx_idx_t'(CTX_QP_DELTA);
      end
      StQpValue: begin
        guess_en  = 1'b1;
        guess_idx = ctx_idx_t'(CTX_CBF) + ctx_idx_t'(chroma_i);
      end
      StLastXSuffix, StLastYSuffix: begin
        guess_en  = 1'b1;
        guess_idx = gt1_last_idx;
      end
      default: ;
    endcase

    // Template sums are rebuilt in the cycle after a group is entered
    if (!sums_valid_i && (state_i inside {StGroupFlag, StSig, StGt1, StPar, StGt3})) begin
      cand_en = '0;
    end
  end

  // Select the entry planned for the decoded hypothesis. Every select is registered: the
  // forward of the previous bin's update is decided when the plan is made, and a bin that
  // waits keeps its entry in the hold register.
  logic entry_ok;

  always_comb begin
    entry_ok = cur_is_ctx && plan_en_q[bin_q];
    if (hold_q) begin
      entry = hold_entry_q;
    end else if (fwd_q[bin_q]) begin
      entry = upd_entry_q;
    end else begin
      entry = ctx_rd_entry_i[plan_port_q[bin_q]];
    end
  end

  // Read from the registered state alone, so that no read waits for the bin
  logic reads_allowed;
  logic [1:0] read_plan_en;
  logic [1:0] read_port;

  assign reads_allowed = (state_i inside {[StTail : StRaw]});

  always_comb begin
    ctx_rd_en_o = '0;
    ctx_rd_idx_o = '0;
    read_plan_en = cand_en;
    read_port = 2'b10;
    if (cand_en == 2'b11 && cand_idx[0] == cand_idx[1]) begin
      read_port = 2'b00;
    end else if (cand_en == 2'b11 &&
                 cand_idx[0][CTX_IDX_W-1-:2] == cand_idx[1][CTX_IDX_W-1-:2]) begin
      // Two candidates in one bank cannot both be read. Read the one for a bin of 1 and
      // let the other take a fetch cycle.
      read_plan_en = 2'b10;
    end
    if (reads_allowed) begin
      if (entry_ok) begin
        if (cand_en == 2'b11 && cand_idx[0] == cand_idx[1]) begin
          ctx_rd_en_o = 2'b01;
          ctx_rd_idx_o[0] = cand_idx[0];
        end else begin
          ctx_rd_en_o  = read_plan_en;
          ctx_rd_idx_o = cand_idx;
        end
      end else if (cur_is_ctx) begin
        ctx_rd_en_o = 2'b01;
        ctx_rd_idx_o[0] = cur_idx;
      end else if (guess_en) begin
        ctx_rd_en_o = 2'b01;
        ctx_rd_idx_o[0] = guess_idx;
      end
    end
  end

  // Update the entry for both outcomes of every source, then pick the source and the bin. The
  // source select is registered, so only the bin select follows the arithmetic.
  ctx_entry_t [1:0] port_zero;
  ctx_entry_t [1:0] port_one;
  ctx_entry_t entry_zero;
  ctx_entry_t entry_one;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      port_zero[k] = ctx_update(ctx_rd_entry_i[k], 1'b0);
      port_one[k]  = ctx_update(ctx_rd_entry_i[k], 1'b1);
    end
    if (hold_q) begin
      entry_zero = ctx_update(hold_entry_q, 1'b0);
      entry_one  = ctx_update(hold_entry_q, 1'b1);
    end else if (fwd_q[bin_q]) begin
      entry_zero = ctx_update(upd_entry_q, 1'b0);
      entry_one  = ctx_update(upd_entry_q, 1'b1);
    end else begin
      entry_zero = port_zero[plan_port_q[bin_q]];
      entry_one  = port_one[plan_port_q[bin_q]];
    end
  end

  // Plan the next bin
  always_comb begin
    plan_en_d = '0;
    plan_idx_d = plan_idx_q;
    plan_port_d = '0;
    bin_d = 1'b0;
    fwd_d = '0;
    hold_d = 1'b0;
    hold_entry_d = hold_entry_q;
    upd_valid_d = 1'b0;
    upd_idx_d = upd_idx_q;
    upd_entry_d = upd_entry_q;

    if (reads_allowed && !error_i) begin
      if (entry_ok && fire_i) begin
        bin_d = ctx_bin_i;
        upd_valid_d = 1'b1;
        upd_idx_d = plan_idx_q[bin_q];
        upd_entry_d = ctx_bin_i ? entry_one : entry_zero;
        plan_idx_d = cand_idx;
        plan_en_d = read_plan_en;
        plan_port_d = read_port;
        fwd_d[0] = (cand_idx[0] == plan_idx_q[bin_q]);
        fwd_d[1] = (cand_idx[1] == plan_idx_q[bin_q]);
      end else if (entry_ok) begin
        plan_en_d = plan_en_q;
        plan_port_d = plan_port_q;
        bin_d = bin_q;
        hold_d = 1'b1;
        hold_entry_d = entry;
      end else if (cur_is_ctx) begin
        plan_en_d  = 2'b11;
        plan_idx_d = {cur_idx, cur_idx};
      end else if (guess_en) begin
        plan_en_d  = 2'b11;
        plan_idx_d = {guess_idx, guess_idx};
      end
    end
  end

  assign ctx_wr_en_o = upd_valid_q;
  assign ctx_wr_idx_o = upd_idx_q;
  assign ctx_wr_entry_o = upd_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_en_q <= '0;
      plan_idx_q <= '0;
      plan_port_q <= '0;
      bin_q <= 1'b0;
      fwd_q <= '0;
      hold_q <= 1'b0;
      hold_entry_q <= '0;
      upd_valid_q <= 1'b0;
      upd_idx_q <= '0;
      upd_entry_q <= '0;
    end else begin
      plan_en_q <= plan_en_d;
      plan_idx_q <= plan_idx_d;
      plan_port_q <= plan_port_d;
      bin_q <= bin_d;
      fwd_q <= fwd_d;
      hold_q <= hold_d;
      hold_entry_q <= hold_entry_d;
      upd_valid_q <= upd_valid_d;
      upd_idx_q <= upd_idx_d;
      upd_entry_q <= upd_entry_d;
    end
  end

  assign entry_ok_o = entry_ok;
  assign entry_o = entry;

  `SCP_ASSERT(
      ctx_rd_banks,
      ctx_rd_en_o == 2'b11 |-> (ctx_rd_idx_o[0][CTX_IDX_W-1-:2] != ctx_rd_idx_o[1][CTX_IDX_W-1-:2]) || (ctx_rd_idx_o[0] == ctx_rd_idx_o[1]))
  `SCP_ASSERT(plan_exact, entry_ok |-> plan_idx_q[bin_q] == cur_idx)
  `SCP_ASSERT(ts_bin_planned, (state_i inside {[StTsFlag : StTsGtx]}) |-> entry_ok)
  `SCP_COVER(fetch_cycle, cur_is_ctx && !entry_ok)
  `SCP_COVER(held_bin, hold_q && entry_ok)
  `SCP_COVER(two_reads, ctx_rd_en_o == 2'b11)

endmodule
