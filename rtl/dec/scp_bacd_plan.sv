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
    input  logic        [           4:0] next_psum_i,
    input  logic        [           4:0] next_excess_i,
    input  logic        [           5:0] next_diag_i,
    input  logic                         fire_i,
    input  logic                         error_i,
    input  logic                         ctx_bin_i,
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

  // Context of the next pass-1 position, given the final partial level here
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
    if (n == 4'd1) begin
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
      next_psum_i,
      next_excess_i,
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
      next_psum_i,
      next_excess_i,
      next_diag_i
    );
    case (state_i)
      StSig: begin
        {cand_en[0], cand_idx[0]} = np0;
        cand_en[1] = 1'b1;
        cand_idx[1] = gt_index(ctx_idx_t'(CTX_GT1), chroma_i, 1'b0, 6'(cur_excess_i), cur_diag_i);
      end
      StGt1: begin
        {cand_en[0], cand_idx[0]} = np0;
        cand_en[1] = 1'b1;
        cand_idx[1] =
            gt_index(ctx_idx_t'(CTX_PAR), chroma_i, is_last_i, 6'(cur_excess_i), cur_diag_i);
      end
      StPar: begin
        cand_en = 2'b11;
        cand_idx[0] =
            gt_index(ctx_idx_t'(CTX_GT3), chroma_i, is_last_i, 6'(cur_excess_i), cur_diag_i);
        cand_idx[1] = cand_idx[0];
      end
      StGt3: begin
        {cand_en[0], cand_idx[0]} = np0;
        {cand_en[1], cand_idx[1]} = np1;
      end
      StGroupFlag: begin
        cand_en[1]  = !pass1_done_i;
        cand_idx[1] = sig_index(chroma_i, tcq_i, 6'(next_psum_i), next_diag_i);
      end
      StCbf: begin
        cand_en[1]  = 1'b1;
        cand_idx[1] = last_index(ctx_idx_t'(CTX_LAST_X), chroma_i, lw_i, '0);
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
  end

  // Select the entry planned for the decoded hypothesis. The previous bin's update is written
  // one cycle late, so a read of that same context takes the update register instead.
  logic entry_ok;
  logic plan_hit;

  always_comb begin
    plan_hit = plan_en_q[bin_q] && (plan_idx_q[bin_q] == cur_idx);
    entry_ok = cur_is_ctx && plan_hit;
    if (upd_valid_q && (upd_idx_q == plan_idx_q[bin_q])) begin
      entry = upd_entry_q;
    end else begin
      entry = ctx_rd_entry_i[plan_port_q[bin_q]];
    end
  end

  // Plan the context reads
  logic reads_allowed;
  assign reads_allowed = (state_i inside {[StTail : StRaw]});

  always_comb begin
    ctx_rd_en_o = '0;
    ctx_rd_idx_o = '0;
    plan_en_d = '0;
    plan_idx_d = plan_idx_q;
    plan_port_d = '0;
    bin_d = 1'b0;
    upd_valid_d = 1'b0;
    upd_idx_d = upd_idx_q;
    upd_entry_d = upd_entry_q;

    if (reads_allowed && !error_i) begin
      if (cur_is_ctx && fire_i) begin
        bin_d = ctx_bin_i;
        upd_valid_d = 1'b1;
        upd_idx_d = cur_idx;
        upd_entry_d = ctx_update(entry, ctx_bin_i);
        plan_idx_d = cand_idx;
        if (cand_en == 2'b11 && cand_idx[0] == cand_idx[1]) begin
          ctx_rd_en_o = 2'b01;
          ctx_rd_idx_o[0] = cand_idx[0];
          plan_en_d = 2'b11;
          plan_port_d = 2'b00;
        end else if (cand_en == 2'b11 &&
                     cand_idx[0][CTX_IDX_W-1-:2] == cand_idx[1][CTX_IDX_W-1-:2]) begin
          // Two candidates in one bank cannot both be read. Read the one for a bin of 1 and
          // let the other take a fetch cycle.
          ctx_rd_en_o = 2'b10;
          ctx_rd_idx_o[1] = cand_idx[1];
          plan_en_d = 2'b10;
          plan_port_d = 2'b10;
        end else begin
          ctx_rd_en_o = cand_en;
          ctx_rd_idx_o = cand_idx;
          plan_en_d = cand_en;
          plan_port_d = 2'b10;
        end
      end else if (cur_is_ctx) begin
        ctx_rd_en_o = 2'b01;
        ctx_rd_idx_o[0] = cur_idx;
        plan_en_d = 2'b11;
        plan_idx_d = {cur_idx, cur_idx};
      end else if (guess_en) begin
        ctx_rd_en_o = 2'b01;
        ctx_rd_idx_o[0] = guess_idx;
        plan_en_d = 2'b11;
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
      upd_valid_q <= 1'b0;
      upd_idx_q <= '0;
      upd_entry_q <= '0;
    end else begin
      plan_en_q <= plan_en_d;
      plan_idx_q <= plan_idx_d;
      plan_port_q <= plan_port_d;
      bin_q <= bin_d;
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
  `SCP_COVER(fetch_cycle, cur_is_ctx && !plan_hit)
  `SCP_COVER(two_reads, ctx_rd_en_o == 2'b11)

endmodule
