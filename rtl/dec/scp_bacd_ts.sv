// Transform-skip residual walk

module scp_bacd_ts
  import scp_pkg::*;
  import scp_bacd_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  bacd_state_e              state_i,
    input  logic                     chroma_i,
    input  logic                     lossless_i,
    input  logic        [       2:0] wg_last_i,
    input  logic        [       2:0] hg_last_i,
    input  logic        [      10:0] stored_i,
    input  logic                     ctx_step_i,
    input  logic                     ctx_bin_i,
    input  logic                     field_step_i,
    input  logic        [FieldW-1:0] field_result_i,
    input  logic        [  FieldW:0] rem_level_i,
    input  logic                     sign_step_i,
    input  logic                     sign_bin_i,
    output bacd_state_e              state_o,
    output logic                     error_o,
    output logic                     field_restart_o,
    output logic                     beat_o,
    output dec_level_t               beat_lvl_o,
    output logic        [      15:0] base_o,
    output logic                     cur_is_ctx_o,
    output ctx_idx_t                 cur_idx_o,
    output logic        [       1:0] cand_en_o,
    output ctx_idx_t    [       1:0] cand_idx_o,
    output logic                     guess_en_o,
    output ctx_idx_t                 guess_idx_o
);

  `include "scp_assert.svh"

  localparam int unsigned GroupSide = 8;
  localparam int unsigned Side = 4;

  // Next step of the walk with the context of its first bin
  typedef struct packed {
    bacd_state_e         state;
    logic [3:0]          n;
    logic [GroupPos-1:0] pass2;
    logic [GroupPos-1:0] pass3;
    logic                advance;
    logic                restart;
    logic                ctx_en;
    ctx_idx_t            ctx_idx;
  } step_t;

  // Walk registers
  logic [GROUP_IDX_W-1:0] g_q, g_d;
  logic [2:0] gx_q, gx_d;
  logic [2:0] gy_q, gy_d;
  logic [3:0] n_q, n_d;
  logic [1:0] gtx_q, gtx_d;
  logic [10:0] budget_q, budget_d;
  logic coded_q, coded_d;
  logic [GroupSide-1:0] cg_row_q, cg_row_d;
  logic [GroupSide-1:0] cg_col_q, cg_col_d;
  logic [GroupPos-1:0] pass2_q, pass2_d;
  logic [GroupPos-1:0] pass3_q, pass3_d;
  logic [4:0] bypass_q, bypass_d;
  logic [GroupPos-1:0][3:0] base_q, base_d;
  logic [15:0] abs_q, abs_d;

  // Sign and significance of the current group and of the edges of the latest groups
  logic [Side-1:0][Side-1:0] own_nz_q, own_nz_d;
  logic [Side-1:0][Side-1:0] own_neg_q, own_neg_d;
  logic [GroupSide-1:0][Side-1:0] row_nz_q, row_nz_d;
  logic [GroupSide-1:0][Side-1:0] row_neg_q, row_neg_d;
  logic [GroupSide-1:0][Side-1:0] row_valid_q, row_valid_d;
  logic [GroupSide-1:0][Side-1:0] col_nz_q, col_nz_d;
  logic [GroupSide-1:0][Side-1:0] col_neg_q, col_neg_d;
  logic [GroupSide-1:0][Side-1:0] col_valid_q, col_valid_d;

  logic [GROUP_IDX_W-1:0] g_last;
  logic [5:0] next_group;
  logic [2:0] next_gx, next_gy;
  logic budget_start;
  logic budget_next;

  assign g_last = GROUP_IDX_W'((stored_i >> 4) - 11'd1);
  assign next_group = group_next(gx_q, gy_q, wg_last_i, hg_last_i);
  assign next_gx = next_group[2:0];
  assign next_gy = next_group[5:3];
  assign budget_start = (budget_q >= 11'd4);
  assign budget_next = (budget_q >= 11'd5);

  // Context indexes
  localparam ctx_idx_t TsSig = ctx_idx_t'(CTX_TS_SIG);
  localparam ctx_idx_t TsCgf = ctx_idx_t'(CTX_TS_CGF);
  localparam ctx_idx_t TsFlag = ctx_idx_t'(CTX_TS_FLAG);
  localparam ctx_idx_t TsSign = ctx_idx_t'(CTX_TS_SIGN);
  localparam ctx_idx_t TsGt1 = ctx_idx_t'(CTX_TS_GT1);
  localparam ctx_idx_t TsPar = ctx_idx_t'(CTX_TS_PAR);
  localparam ctx_idx_t TsGt3 = ctx_idx_t'(CTX_TS_GT3);
  localparam ctx_idx_t TsGt5 = ctx_idx_t'(CTX_TS_GT5);
  localparam ctx_idx_t TsGt7 = ctx_idx_t'(CTX_TS_GT7);
  localparam ctx_idx_t TsGt9 = ctx_idx_t'(CTX_TS_GT9);

  // Chroma contexts follow the luma ones, three on for the rows of three
  function automatic ctx_idx_t chroma_base(input ctx_idx_t base, input logic chroma,
                                           input logic three);
    return base + (chroma ? (three ? ctx_idx_t'(CTX_TS_CHROMA3) : ctx_idx_t'(1)) : ctx_idx_t'(0));
  endfunction

  function automatic ctx_idx_t gtx_index(input logic [1:0] k, input logic chroma);
    case (k)
      2'd0: return chroma_base(TsGt3, chroma, 1'b0);
      2'd1: return chroma_base(TsGt5, chroma, 1'b0);
      2'd2: return chroma_base(TsGt7, chroma, 1'b0);
      default: return chroma_base(TsGt9, chroma, 1'b0);
    endcase
  endfunction

  // Left and above neighbours of a position, as {left nz, left neg, above nz, above neg}
  function automatic logic [3:0] neighbours(
      input logic [3:0] n, input logic [2:0] gx, input logic [2:0] gy,
      input logic [Side-1:0][Side-1:0] own_nz, input logic [Side-1:0][Side-1:0] own_neg,
      input logic [GroupSide-1:0][Side-1:0] row_nz, input logic [GroupSide-1:0][Side-1:0] row_neg,
      input logic [GroupSide-1:0][Side-1:0] col_nz, input logic [GroupSide-1:0][Side-1:0] col_neg);
    logic [3:0] yx;
    logic [1:0] x;
    logic [1:0] y;
    logic [3:0] cells;
    yx = scan_pos(n);
    x = yx[1:0];
    y = yx[3:2];
    cells = '0;
    if (x != '0) begin
      cells[3:2] = {own_nz[y][x-2'd1], own_neg[y][x-2'd1]};
    end else if (gx != '0) begin
      cells[3:2] = {row_nz[gy][y], row_neg[gy][y]};
    end
    if (y != '0) begin
      cells[1:0] = {own_nz[y-2'd1][x], own_neg[y-2'd1][x]};
    end else if (gy != '0) begin
      cells[1:0] = {col_nz[gx][x], col_neg[gx][x]};
    end
    return cells;
  endfunction

  logic [3:0] cur_cells;
  logic [3:0] next_cells;
  logic [1:0] cur_u;
  logic [1:0] next_u;
  logic [1:0] cur_v;

  always_comb begin
    cur_cells =
        neighbours(n_q, gx_q, gy_q, own_nz_q, own_neg_q, row_nz_q, row_neg_q, col_nz_q, col_neg_q);
    next_cells = neighbours(n_q + 4'd1, gx_q, gy_q, own_nz_q, own_neg_q, row_nz_q, row_neg_q,
                            col_nz_q, col_neg_q);
    cur_u = 2'(cur_cells[3]) + 2'(cur_cells[1]);
    next_u = 2'(next_cells[3]) + 2'(next_cells[1]);
    cur_v = ts_sign_offset(cur_cells[3], cur_cells[2], cur_cells[1], cur_cells[0]);
  end

  // Coded-group flag contexts of this group and of the next, the next seen with this
  // group coded or not
  ctx_idx_t cgf_cur_idx;
  ctx_idx_t cgf_next_coded_idx;
  ctx_idx_t cgf_next_empty_idx;

  always_comb begin
    logic left;
    logic above;
    logic [1:0] rest;
    left = (gx_q != '0) && cg_row_q[gy_q];
    above = (gy_q != '0) && cg_col_q[gx_q];
    cgf_cur_idx = chroma_base(TsCgf, chroma_i, 1'b1) + ctx_idx_t'(left) + ctx_idx_t'(above);
    left = (next_gx != '0) && (next_gy != gy_q) && cg_row_q[next_gy];
    above = (next_gy != '0) && (next_gx != gx_q) && cg_col_q[next_gx];
    rest = 2'(left) + 2'(above);
    cgf_next_empty_idx = chroma_base(TsCgf, chroma_i, 1'b1) + ctx_idx_t'(rest);
    left = (next_gx != '0) && (next_gy == gy_q);
    above = (next_gy != '0) && (next_gx == gx_q);
    rest = rest + 2'(left) + 2'(above);
    cgf_next_coded_idx = chroma_base(TsCgf, chroma_i, 1'b1) + ctx_idx_t'(rest);
  end

  // First bin of a block: its group flag, or sig of its only group, inferred coded
  ctx_idx_t first_idx;

  always_comb begin
    if (g_last == '0) begin
      first_idx = chroma_base(TsSig, chroma_i, 1'b1);
    end else begin
      first_idx = chroma_base(TsCgf, chroma_i, 1'b1);
    end
  end

  // End of a coded group: the block ends or the next group's flag follows
  step_t group_end;

  always_comb begin
    group_end   = '0;
    group_end.n = '0;
    if (g_q == g_last) begin
      group_end.state = StCommit;
    end else begin
      group_end.state   = StTsGroupFlag;
      group_end.advance = 1'b1;
      group_end.ctx_en  = 1'b1;
      group_end.ctx_idx = cgf_next_coded_idx;
    end
  end

  // Passes 2 and 3 and the bypass pass, from the pending masks of the group
  function automatic step_t tail(input logic [GroupPos-1:0] pass2, input logic [GroupPos-1:0] pass3,
                                 input logic [4:0] bypass, input logic budget_ok,
                                 input logic chroma, input step_t done);
    step_t s;
    logic [4:0] first;
    logic [GroupPos-1:0] rest;
    s = done;
    s.pass2 = '0;
    s.pass3 = pass3;
    first = first_set(pass2);
    if (!first[4] && budget_ok) begin
      s = '0;
      s.state = StTsGtx;
      s.n = first[3:0];
      s.pass2 = pass2 & ~(GroupPos'(1) << first[3:0]);
      s.pass3 = pass3;
      s.ctx_en = 1'b1;
      s.ctx_idx = gtx_index(2'd0, chroma);
      return s;
    end
    rest  = pass3 | pass2;
    first = first_set(rest);
    if (!first[4]) begin
      s = '0;
      s.state = StTsRem;
      s.n = first[3:0];
      s.pass3 = rest & ~(GroupPos'(1) << first[3:0]);
      s.restart = 1'b1;
    end else if (!bypass[4]) begin
      s = '0;
      s.state = StTsAbs;
      s.n = bypass[3:0];
      s.restart = 1'b1;
    end
    return s;
  endfunction

  // Close a pass-1 position: the next position, or the rest of the group
  step_t close_step;

  always_comb begin
    if (n_q != 4'd15 && budget_next) begin
      close_step = '0;
      close_step.state = StTsSig;
      close_step.n = n_q + 4'd1;
      close_step.pass2 = pass2_q;
      close_step.pass3 = pass3_q;
      close_step.ctx_en = 1'b1;
      close_step.ctx_idx = chroma_base(TsSig, chroma_i, 1'b1) + ctx_idx_t'(next_u);
    end else begin
      close_step = tail(pass2_q, pass3_q, (n_q == 4'd15) ? 5'd16 : 5'(n_q) + 5'd1, budget_next,
                        chroma_i, group_end);
    end
  end

  // Leave a pass-2 position, with or without a pass-3 value still to come
  step_t gtx_done_step;
  step_t gtx_more_step;

  assign gtx_done_step = tail(pass2_q, pass3_q, bypass_q, budget_next, chroma_i, group_end);
  assign gtx_more_step = tail(
      pass2_q, pass3_q | (GroupPos'(1) << n_q), bypass_q, budget_next, chroma_i, group_end
  );

  // Leave a pass-3 or bypass-pass field
  step_t rem_step;
  step_t abs_step;

  assign rem_step = tail('0, pass3_q, bypass_q, 1'b0, chroma_i, group_end);

  always_comb begin
    if (n_q != 4'd15) begin
      abs_step = '0;
      abs_step.state = StTsAbs;
      abs_step.n = n_q + 4'd1;
      abs_step.restart = 1'b1;
    end else begin
      abs_step = group_end;
    end
  end

  // Enter a group in pass 1, or in the bypass pass once the budget is spent
  step_t start_step;
  step_t empty_step;
  logic [3:0] start_cells;
  logic [1:0] start_u;

  always_comb begin
    start_cells =
        neighbours(4'd0, gx_q, gy_q, own_nz_q, own_neg_q, row_nz_q, row_neg_q, col_nz_q, col_neg_q);
    start_u = coded_q ? 2'(start_cells[3]) + 2'(start_cells[1]) : 2'd0;
    start_step = '0;
    if (budget_start) begin
      start_step.state   = StTsSig;
      start_step.ctx_en  = 1'b1;
      start_step.ctx_idx = chroma_base(TsSig, chroma_i, 1'b1) + ctx_idx_t'(start_u);
    end else begin
      start_step.state   = StTsAbs;
      start_step.restart = 1'b1;
    end

    // An empty group is followed by the next flag, or by the last group when it is inferred
    empty_step = '0;
    if (g_q == g_last) begin
      empty_step.state = StCommit;
    end else if (!coded_q && (g_q + GROUP_IDX_W'(1) == g_last)) begin
      empty_step.state   = StTsSig;
      empty_step.advance = 1'b1;
      empty_step.ctx_en  = 1'b1;
      empty_step.ctx_idx = chroma_base(TsSig, chroma_i, 1'b1);
    end else begin
      empty_step.state   = StTsGroupFlag;
      empty_step.advance = 1'b1;
      empty_step.ctx_en  = 1'b1;
      empty_step.ctx_idx = cgf_next_empty_idx;
    end
  end

  // Context of this bin and the candidates of the next
  always_comb begin
    cur_is_ctx_o = 1'b1;
    cur_idx_o = '0;
    cand_en_o = '0;
    cand_idx_o = '0;
    guess_en_o = 1'b0;
    guess_idx_o = '0;
    case (state_i)
      StTsFlag: begin
        cur_idx_o = chroma_base(TsFlag, chroma_i, 1'b0);
        cand_en_o[1] = 1'b1;
        cand_idx_o[1] = first_idx;
      end
      StCbf: begin
        cur_is_ctx_o  = 1'b0;
        cand_en_o[1]  = lossless_i;
        cand_idx_o[1] = first_idx;
      end
      StTsGroupFlag: begin
        cur_idx_o = cgf_cur_idx;
        {cand_en_o[0], cand_idx_o[0]} = {empty_step.ctx_en, empty_step.ctx_idx};
        {cand_en_o[1], cand_idx_o[1]} = {start_step.ctx_en, start_step.ctx_idx};
      end
      StTsSig: begin
        cur_idx_o = chroma_base(TsSig, chroma_i, 1'b1) + ctx_idx_t'(cur_u);
        {cand_en_o[0], cand_idx_o[0]} = {close_step.ctx_en, close_step.ctx_idx};
        cand_en_o[1] = 1'b1;
        cand_idx_o[1] = chroma_base(TsSign, chroma_i, 1'b1) + ctx_idx_t'(cur_v);
      end
      StTsSign: begin
        cur_idx_o = chroma_base(TsSign, chroma_i, 1'b1) + ctx_idx_t'(cur_v);
        cand_en_o = 2'b11;
        cand_idx_o[0] = chroma_base(TsGt1, chroma_i, 1'b1) + ctx_idx_t'(cur_u);
        cand_idx_o[1] = cand_idx_o[0];
      end
      StTsGt1: begin
        cur_idx_o = chroma_base(TsGt1, chroma_i, 1'b1) + ctx_idx_t'(cur_u);
        {cand_en_o[0], cand_idx_o[0]} = {close_step.ctx_en, close_step.ctx_idx};
        cand_en_o[1] = 1'b1;
        cand_idx_o[1] = chroma_base(TsPar, chroma_i, 1'b0);
      end
      StTsPar: begin
        cur_idx_o = chroma_base(TsPar, chroma_i, 1'b0);
        {cand_en_o[0], cand_idx_o[0]} = {close_step.ctx_en, close_step.ctx_idx};
        {cand_en_o[1], cand_idx_o[1]} = {close_step.ctx_en, close_step.ctx_idx};
      end
      StTsGtx: begin
        cur_idx_o = gtx_index(gtx_q, chroma_i);
        {cand_en_o[0], cand_idx_o[0]} = {gtx_done_step.ctx_en, gtx_done_step.ctx_idx};
        if (gtx_q != 2'd3) begin
          cand_en_o[1]  = 1'b1;
          cand_idx_o[1] = gtx_index(gtx_q + 2'd1, chroma_i);
        end else begin
          {cand_en_o[1], cand_idx_o[1]} = {gtx_more_step.ctx_en, gtx_more_step.ctx_idx};
        end
      end
      StTsRem, StTsAbs, StTsAbsSign: begin
        cur_is_ctx_o = 1'b0;
        {guess_en_o, guess_idx_o} = {group_end.ctx_en, group_end.ctx_idx};
      end
      default: cur_is_ctx_o = 1'b0;
    endcase
  end

  // Walk decisions
  step_t step;

  always_comb begin
    logic take;
    logic cell_wr;
    logic cell_nz;
    logic cell_neg;
    logic [3:0] yx;
    logic [16:0] magnitude;
    logic negative;

    state_o = state_i;
    error_o = 1'b0;
    field_restart_o = 1'b0;
    beat_o = 1'b0;
    beat_lvl_o = '0;

    g_d = g_q;
    gx_d = gx_q;
    gy_d = gy_q;
    n_d = n_q;
    gtx_d = gtx_q;
    budget_d = budget_q;
    coded_d = coded_q;
    cg_row_d = cg_row_q;
    cg_col_d = cg_col_q;
    pass2_d = pass2_q;
    pass3_d = pass3_q;
    bypass_d = bypass_q;
    base_d = base_q;
    abs_d = abs_q;
    own_nz_d = own_nz_q;
    own_neg_d = own_neg_q;
    row_nz_d = row_nz_q;
    row_neg_d = row_neg_q;
    row_valid_d = row_valid_q;
    col_nz_d = col_nz_q;
    col_neg_d = col_neg_q;
    col_valid_d = col_valid_q;

    step = '0;
    take = 1'b0;
    cell_wr = 1'b0;
    cell_nz = 1'b0;
    cell_neg = 1'b0;
    yx = scan_pos(n_q);
    magnitude = '0;
    negative = own_neg_q[yx[3:2]][yx[1:0]];

    if (ctx_step_i && (state_i inside {StTsSig, StTsSign, StTsGt1, StTsPar, StTsGtx})) begin
      budget_d = budget_q - 11'd1;
    end

    case (state_i)
      // A lossless frame enters the walk from cbf, with no flag
      StTsFlag, StCbf: begin
        if (ctx_step_i && (state_i == StTsFlag || lossless_i)) begin
          state_o = StLastX;
          if (ctx_bin_i) begin
            g_d = '0;
            gx_d = '0;
            gy_d = '0;
            budget_d = 11'((14'(stored_i) * 14'd7) >> 2);
            coded_d = 1'b0;
            cg_row_d = '0;
            cg_col_d = '0;
            row_valid_d = '0;
            col_valid_d = '0;
            state_o = StTsGroupFlag;
            if (g_last == '0) begin
              // A single group is inferred coded
              coded_d = 1'b1;
              cg_row_d[0] = 1'b1;
              cg_col_d[0] = 1'b1;
              own_nz_d = '0;
              own_neg_d = '0;
              pass2_d = '0;
              pass3_d = '0;
              bypass_d = 5'd16;
              n_d = '0;
              state_o = StTsSig;
            end
          end
        end
      end

      StTsGroupFlag: begin
        if (ctx_step_i) begin
          cg_row_d[gy_q] = ctx_bin_i;
          cg_col_d[gx_q] = ctx_bin_i;
          if (ctx_bin_i) begin
            coded_d = 1'b1;
            step = start_step;
          end else begin
            // An empty group clears the edges that its neighbours read
            row_nz_d[gy_q] = '0;
            row_neg_d[gy_q] = '0;
            row_valid_d[gy_q] = '1;
            col_nz_d[gx_q] = '0;
            col_neg_d[gx_q] = '0;
            col_valid_d[gx_q] = '1;
            step = empty_step;
            if (empty_step.state == StTsSig) begin
              coded_d = 1'b1;
              cg_row_d[next_gy] = 1'b1;
              cg_col_d[next_gx] = 1'b1;
            end
          end
          take = 1'b1;
          own_nz_d = '0;
          own_neg_d = '0;
          pass2_d = '0;
          pass3_d = '0;
          bypass_d = budget_start ? 5'd16 : 5'd0;
        end
      end

      StTsSig: begin
        if (ctx_step_i) begin
          if (ctx_bin_i) begin
            state_o = StTsSign;
          end else begin
            cell_wr = 1'b1;
            step = close_step;
            take = 1'b1;
          end
        end
      end

      StTsSign: begin
        if (ctx_step_i) begin
          cell_wr  = 1'b1;
          cell_nz  = 1'b1;
          cell_neg = ctx_bin_i;
          state_o  = StTsGt1;
        end
      end

      StTsGt1: begin
        if (ctx_step_i) begin
          if (ctx_bin_i) begin
            pass2_d[n_q] = 1'b1;
            base_d[n_q] = 4'd2;
            state_o = StTsPar;
          end else begin
            beat_o = 1'b1;
            beat_lvl_o = make_level(n_q, gx_q, gy_q, 16'd1, negative, 2'd0);
            step = close_step;
            take = 1'b1;
          end
        end
      end

      StTsPar: begin
        if (ctx_step_i) begin
          base_d[n_q] = 4'd2 + 4'(ctx_bin_i);
          step = close_step;
          take = 1'b1;
        end
      end

      StTsGtx: begin
        if (ctx_step_i) begin
          if (ctx_bin_i) begin
            base_d[n_q] = base_q[n_q] + 4'd2;
          end else begin
            beat_o = 1'b1;
            beat_lvl_o = make_level(n_q, gx_q, gy_q, 16'(base_q[n_q]), negative, 2'd0);
          end
          if (ctx_bin_i && gtx_q != 2'd3) begin
            gtx_d = gtx_q + 2'd1;
          end else begin
            step = (ctx_bin_i) ? gtx_more_step : gtx_done_step;
            take = 1'b1;
          end
        end
      end

      StTsRem: begin
        if (field_step_i) begin
          if (rem_level_i > (FieldW + 1)'(LevelMax) ||
              (rem_level_i == (FieldW + 1)'(LevelMax) && !negative)) begin
            error_o = 1'b1;
          end else begin
            beat_o = 1'b1;
            beat_lvl_o = make_level(n_q, gx_q, gy_q, 16'(rem_level_i), negative, 2'd0);
            step = rem_step;
            take = 1'b1;
          end
        end
      end

      StTsAbs: begin
        if (field_step_i) begin
          if (field_result_i > FieldW'(LevelMax)) begin
            error_o = 1'b1;
          end else if (field_result_i == '0) begin
            cell_wr = 1'b1;
            step = abs_step;
            take = 1'b1;
          end else begin
            abs_d   = 16'(field_result_i);
            state_o = StTsAbsSign;
          end
        end
      end

      StTsAbsSign: begin
        if (sign_step_i) begin
          magnitude = 17'(abs_q);
          if (magnitude == 17'(LevelMax) && !sign_bin_i) begin
            error_o = 1'b1;
          end else begin
            cell_wr = 1'b1;
            cell_nz = 1'b1;
            cell_neg = sign_bin_i;
            beat_o = 1'b1;
            beat_lvl_o = make_level(n_q, gx_q, gy_q, abs_q, sign_bin_i, 2'd0);
            step = abs_step;
            take = 1'b1;
          end
        end
      end

      default: ;
    endcase

    // Keep the sign and significance of a decided position, and the group edges
    if (cell_wr) begin
      own_nz_d[yx[3:2]][yx[1:0]]  = cell_nz;
      own_neg_d[yx[3:2]][yx[1:0]] = cell_neg;
      if (yx[1:0] == 2'd3) begin
        row_nz_d[gy_q][yx[3:2]] = cell_nz;
        row_neg_d[gy_q][yx[3:2]] = cell_neg;
        row_valid_d[gy_q][yx[3:2]] = 1'b1;
      end
      if (yx[3:2] == 2'd3) begin
        col_nz_d[gx_q][yx[1:0]] = cell_nz;
        col_neg_d[gx_q][yx[1:0]] = cell_neg;
        col_valid_d[gx_q][yx[1:0]] = 1'b1;
      end
    end

    // Take the next step
    if (take) begin
      state_o = step.state;
      n_d = step.n;
      gtx_d = '0;
      field_restart_o = step.restart && (state_i inside {StTsRem, StTsAbs, StTsAbsSign});
      if (state_i != StTsGroupFlag) begin
        pass2_d = step.pass2;
        pass3_d = step.pass3;
      end
      if (state_i inside {StTsSig, StTsGt1, StTsPar} && step.state != StTsSig && n_q != 4'd15) begin
        bypass_d = 5'(n_q) + 5'd1;
      end
      if (step.advance) begin
        g_d = g_q + GROUP_IDX_W'(1);
        gx_d = next_gx;
        gy_d = next_gy;
        own_nz_d = '0;
        own_neg_d = '0;
        pass2_d = '0;
        pass3_d = '0;
        bypass_d = budget_start ? 5'd16 : 5'd0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_q <= '0;
      gx_q <= '0;
      gy_q <= '0;
      n_q <= '0;
      gtx_q <= '0;
      budget_q <= '0;
      coded_q <= 1'b0;
      cg_row_q <= '0;
      cg_col_q <= '0;
      pass2_q <= '0;
      pass3_q <= '0;
      bypass_q <= 5'd16;
      base_q <= '0;
      abs_q <= '0;
      own_nz_q <= '0;
      own_neg_q <= '0;
      row_nz_q <= '0;
      row_neg_q <= '0;
      row_valid_q <= '0;
      col_nz_q <= '0;
      col_neg_q <= '0;
      col_valid_q <= '0;
    end else begin
      g_q <= g_d;
      gx_q <= gx_d;
      gy_q <= gy_d;
      n_q <= n_d;
      gtx_q <= gtx_d;
      budget_q <= budget_d;
      coded_q <= coded_d;
      cg_row_q <= cg_row_d;
      cg_col_q <= cg_col_d;
      pass2_q <= pass2_d;
      pass3_q <= pass3_d;
      bypass_q <= bypass_d;
      base_q <= base_d;
      abs_q <= abs_d;
      own_nz_q <= own_nz_d;
      own_neg_q <= own_neg_d;
      row_nz_q <= row_nz_d;
      row_neg_q <= row_neg_d;
      row_valid_q <= row_valid_d;
      col_nz_q <= col_nz_d;
      col_neg_q <= col_neg_d;
      col_valid_q <= col_valid_d;
    end
  end

  assign base_o = 16'(base_q[n_q]);

  // The signs of these neighbours and the context of a taken step are not needed here
  logic unused_cells;
  assign unused_cells = ^{next_cells[2], next_cells[0], start_cells[2], start_cells[0],
                          step.ctx_en, step.ctx_idx};

  // Template buffers hold an edge of this block wherever a position reads one
  logic [3:0] cur_yx;
  assign cur_yx = scan_pos(n_q);

  `SCP_ASSERT(
      ts_row_read_valid,
      (state_i inside {StTsSig, StTsSign, StTsGt1}) && cur_yx[1:0] == '0 && gx_q != '0 |-> row_valid_q[gy_q][cur_yx[3:2]])
  `SCP_ASSERT(
      ts_col_read_valid,
      (state_i inside {StTsSig, StTsSign, StTsGt1}) && cur_yx[3:2] == '0 && gy_q != '0 |-> col_valid_q[gx_q][cur_yx[1:0]])
  `SCP_ASSERT(ts_budget_position,
              (state_i == StTsSig || (state_i == StTsGtx && gtx_q == '0)) |-> budget_q >= 11'd4)
  `SCP_ASSERT(ts_budget_kept,
              (state_i inside {StTsSign, StTsGt1, StTsPar, StTsGtx}) |-> budget_q != '0)
  `SCP_ASSERT(ts_group_bound, (state_i inside {[StTsGroupFlag : StTsAbsSign]}) |-> g_q <= g_last)
  `SCP_ASSERT(ts_passes_disjoint, (pass2_q & pass3_q) == '0)
  `SCP_ASSERT(
      ts_one_bank_pair,
      state_i == StTsGroupFlag && cand_en_o == 2'b11 && cand_idx_o[0][CTX_IDX_W-1-:2] == cand_idx_o[1][CTX_IDX_W-1-:2] |-> cand_idx_o[0] == cand_idx_o[1])
  `SCP_COVER(ts_one_bank_pair_met,
             state_i == StTsGroupFlag && cand_en_o == 2'b11 && cand_idx_o[0] == cand_idx_o[1])
  `SCP_COVER(ts_budget_mid_group, state_i == StTsAbs && bypass_q != '0 && !bypass_q[4])

endmodule
