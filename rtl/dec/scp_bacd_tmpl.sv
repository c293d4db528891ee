// Decoder template window

module scp_bacd_tmpl
  import scp_pkg::*;
  import scp_bacd_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic [      2:0] width_log_i,
    input  logic [      2:0] height_log_i,
    input  logic             enter_i,
    input  logic             wr_i,
    input  logic [      2:0] wr_partial_i,
    input  logic [      6:0] wr_abs_i,
    input  logic [POS_W-1:0] cur_x_i,
    input  logic [POS_W-1:0] cur_y_i,
    input  logic [      3:0] cur_n_i,
    output logic [      4:0] cur_partial_sum_o,
    output logic [      4:0] cur_excess_sum_o,
    output logic [      1:0] cur_rice_rem_o,
    output logic [      1:0] cur_rice_abs_o,
    input  logic             rice_rem_i,
    input  logic [      3:0] rice_n_i,
    input  logic             rice_follow_i,
    input  logic             rice_hold_i,
    input  logic [ FieldW:0] rice_level_i,
    output logic [      1:0] rice_o,
    input  logic             close_i,
    input  logic             keep_i,
    output logic             ahead_valid_o,
    output logic [      4:0] here_partial_sum_o,
    output logic [      4:0] here_excess_sum_o,
    output logic [      4:0] ahead_partial_sum_o,
    output logic [      4:0] ahead_excess_sum_o
);

  `include "scp_assert.svh"

  localparam int unsigned GroupSide = 8;
  localparam int unsigned Side = 4;
  localparam int unsigned Grid = 6;
  localparam int unsigned Taps = 5;
  localparam int unsigned EdgeCells = 13;

  // Partial level (pass 1) and saturated absolute level
  typedef struct packed {
    logic [2:0] partial;
    logic [6:0] abs_level;
  } cell_t;

  // Columns 0 and 1, the rest of rows 0 and 1, then the corner below and right
  typedef cell_t [EdgeCells-1:0] edge_t;

  logic [2:0] gx, gy;
  logic [2:0] wg_last, hg_last;
  logic [3:0] diag;
  logic [5:0] prev;
  logic [2:0] prev_gx, prev_gy;
  logic [3:0] prev_diag;

  assign gx = cur_x_i[POS_W-1:2];
  assign gy = cur_y_i[POS_W-1:2];
  assign wg_last = 3'((4'd1 << (width_log_i - 3'd2)) - 4'd1);
  assign hg_last = 3'((4'd1 << (height_log_i - 3'd2)) - 4'd1);
  assign diag = 4'(gx) + 4'(gy);
  assign prev = group_prev(gx, gy, wg_last, hg_last);
  assign prev_gx = prev[2:0];
  assign prev_gy = prev[5:3];
  assign prev_diag = 4'(prev_gx) + 4'(prev_gy);

  // Current group and its neighbours
  cell_t [Side-1:0][Side-1:0] own_q, own_d;
  cell_t [Side-1:0][1:0] right_q, right_d;
  cell_t [1:0][Side-1:0] below_q, below_d;
  cell_t corner_q, corner_d;
  logic active_q;

  // Edges of the groups on the last two diagonals, one bank per diagonal parity
  edge_t [1:0][GroupSide-1:0] edge_q;
  logic [1:0][GroupSide-1:0] edge_valid_q;

  // Apply this cycle's write to the current group
  always_comb begin
    own_d = own_q;
    if (wr_i) begin
      own_d[cur_y_i[1:0]][cur_x_i[1:0]] = '{partial: wr_partial_i, abs_level: wr_abs_i};
    end
  end

  // Edge of the group being left, which takes no write in the cycle it is left
  edge_t leave_edge;

  always_comb begin
    for (int y = 0; y < Side; y++) begin
      leave_edge[2*y]   = own_q[y][0];
      leave_edge[2*y+1] = own_q[y][1];
    end
    leave_edge[8]  = own_q[0][2];
    leave_edge[9]  = own_q[0][3];
    leave_edge[10] = own_q[1][2];
    leave_edge[11] = own_q[1][3];
    leave_edge[12] = below_q[0][0];
  end

  // Fetch the neighbours of the group to enter. The group being left can itself be one of
  // them, so its edge is forwarded ahead of the bank.
  logic right_hit, below_hit;
  logic right_valid, below_valid;
  edge_t right_edge, below_edge;

  always_comb begin
    logic [2:0] right_gx;
    logic bank;
    right_gx = prev_gx + 3'd1;
    bank = !prev_diag[0];
    right_hit = (right_gx == gx) && (prev_gy == gy) && (prev_gx != 3'(GroupSide - 1));
    below_hit = (prev_gx == gx) && (prev_gy + 3'd1 == gy) && (prev_gy != 3'(GroupSide - 1));
    right_valid = (prev_gx != 3'(GroupSide - 1)) && edge_valid_q[bank][right_gx];
    below_valid = (prev_gy != 3'(GroupSide - 1)) && edge_valid_q[bank][prev_gx];
    right_edge = right_valid ? edge_q[bank][right_gx] : '0;
    below_edge = below_valid ? edge_q[bank][prev_gx] : '0;
    if (right_hit) begin
      right_edge = leave_edge;
    end
    if (below_hit) begin
      below_edge = leave_edge;
    end
  end

  always_comb begin
    right_d  = right_q;
    below_d  = below_q;
    corner_d = corner_q;
    if (enter_i) begin
      for (int y = 0; y < Side; y++) begin
        right_d[y][0] = active_q ? right_edge[2*y] : '0;
        right_d[y][1] = active_q ? right_edge[2*y+1] : '0;
      end
      for (int x = 0; x < 2; x++) begin
        below_d[0][x] = active_q ? below_edge[x] : '0;
        below_d[1][x] = active_q ? below_edge[2+x] : '0;
      end
      below_d[0][2] = active_q ? below_edge[8] : '0;
      below_d[0][3] = active_q ? below_edge[9] : '0;
      below_d[1][2] = active_q ? below_edge[10] : '0;
      below_d[1][3] = active_q ? below_edge[11] : '0;
      corner_d = active_q ? right_edge[12] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q <= '0;
      right_q <= '0;
      below_q <= '0;
      corner_q <= '0;
      active_q <= 1'b0;
    end else begin
      own_q <= enter_i ? '0 : own_d;
      right_q <= right_d;
      below_q <= below_d;
      corner_q <= corner_d;
      if (clear_i) begin
        active_q <= 1'b0;
      end else if (enter_i) begin
        active_q <= 1'b1;
      end
    end
  end

  // Store the edge of a group on leaving it. Entering a new diagonal frees the bank that
  // held the diagonal two steps back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q <= '0;
      edge_valid_q <= '0;
    end else if (clear_i) begin
      edge_valid_q <= '0;
    end else if (enter_i && active_q) begin
      edge_q[diag[0]][gx] <= leave_edge;
      edge_valid_q[diag[0]][gx] <= 1'b1;
      if (prev_diag != diag) begin
        edge_valid_q[prev_diag[0]] <= '0;
      end
    end
  end

  // Window of the current group, zero where nothing was decoded
  cell_t [Grid-1:0][Grid-1:0] grid;

  always_comb begin
    grid = '0;
    for (int y = 0; y < Side; y++) begin
      for (int x = 0; x < Side; x++) begin
        grid[y][x] = own_q[y][x];
      end
      grid[y][4] = right_q[y][0];
      grid[y][5] = right_q[y][1];
    end
    for (int x = 0; x < Side; x++) begin
      grid[4][x] = below_q[0][x];
      grid[5][x] = below_q[1][x];
    end
    grid[4][4] = corner_q;
  end

  function automatic logic [4:0] excess(input logic [2:0] partial);
    return (partial > 3'd1) ? 5'(partial - 3'd1) : '0;
  endfunction

  // Sum the template of every position of the group
  logic [GroupPos-1:0][4:0] partial_sum;
  logic [GroupPos-1:0][4:0] excess_sum;
  logic [GroupPos-1:0][9:0] abs_sum;

  always_comb begin
    for (int n = 0; n < GroupPos; n++) begin
      logic [3:0] yx;
      logic [2:0] x;
      logic [2:0] y;
      cell_t [Taps-1:0] taps;
      yx = scan_pos(4'(n));
      x = 3'(yx[1:0]);
      y = 3'(yx[3:2]);
      taps[0] = grid[y][x+3'd1];
      taps[1] = grid[y][x+3'd2];
      taps[2] = grid[y+3'd1][x];
      taps[3] = grid[y+3'd2][x];
      taps[4] = grid[y+3'd1][x+3'd1];
      partial_sum[n] = '0;
      excess_sum[n] = '0;
      abs_sum[n] = '0;
      for (int k = 0; k < Taps; k++) begin
        partial_sum[n] += 5'(taps[k].partial);
        excess_sum[n] += excess(taps[k].partial);
        abs_sum[n] += 10'(taps[k].abs_level);
      end
    end
  end

  // Pick the current position
  assign cur_partial_sum_o = partial_sum[cur_n_i];
  assign cur_excess_sum_o  = excess_sum[cur_n_i];

  // Rice parameters of every position, ahead of the position select. A remainder takes the
  // parameter of its sum less 20, so its thresholds are those of the absolute level plus 20.
  logic [GroupPos-1:0][1:0] rice_rem;
  logic [GroupPos-1:0][1:0] rice_abs;

  always_comb begin
    for (int n = 0; n < GroupPos; n++) begin
      rice_abs[n] = rice_param(abs_sum[n]);
      rice_rem[n] = (abs_sum[n] < 10'd27) ? 2'd0 : (abs_sum[n] < 10'd34) ? 2'd1 :
          (abs_sum[n] < 10'd48) ? 2'd2 : 2'd3;
    end
  end

  assign cur_rice_rem_o = rice_rem[cur_n_i];
  assign cur_rice_abs_o = rice_abs[cur_n_i];

  // Rice parameter of the next field position, formed a cycle ahead so that the
  // field decode starts from a register. The template of the next position holds
  // the current one only in some cases (n - 1 after n = 1 or 15, or a later
  // remainder), and then the level being decoded is added against thresholds
  // taken off the rest of the sum in advance.
  localparam int unsigned Limits = 3;

  logic [1:0] rice_q;
  logic [1:0] rice_d;
  logic rice_hit;
  logic [9:0] rice_rest;
  logic [Limits-1:0][5:0] rice_limit;
  logic [Limits-1:0] rest_below;
  logic [Limits-1:0][5:0] rice_room;
  logic [Limits-1:0] level_below;
  logic level_small;

  always_comb begin
    rice_hit  = rice_follow_i && in_template(cur_n_i, rice_n_i);
    rice_rest = abs_sum[rice_n_i];
    if (rice_hit) begin
      rice_rest = rice_rest - 10'(own_q[cur_y_i[1:0]][cur_x_i[1:0]].abs_level);
    end
    rice_limit  = rice_rem_i ? {6'd48, 6'd34, 6'd27} : {6'd28, 6'd14, 6'd7};
    level_small = (rice_level_i[FieldW:6] == '0);
    for (int k = 0; k < Limits; k++) begin
      rest_below[k] = (rice_rest < 10'(rice_limit[k]));
      rice_room[k] = rice_limit[k] - rice_rest[5:0];
      level_below[k] = rest_below[k] && (!rice_hit || (level_small && rice_level_i[5:0] < rice_room[k]));
    end
    rice_d = level_below[0] ? 2'd0 : level_below[1] ? 2'd1 : level_below[2] ? 2'd2 : 2'd3;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rice_q <= '0;
    end else if (!rice_hold_i) begin
      rice_q <= rice_d;
    end
  end

  assign rice_o = rice_q;

  logic [GroupPos-1:0] skip_in_template;
  logic [GroupPos-1:0] prev_in_template;

  always_comb begin
    for (int n = 0; n < GroupPos; n++) begin
      skip_in_template[n] = (n >= 2) && in_template(4'(n), 4'(n - 2));
      prev_in_template[n] = (n >= 1) && in_template(4'(n), 4'(n - 1));
    end
  end

  // Sums of the current position and the one after it, formed a cycle ahead. On closing
  // position n the sums of n - 1 and n - 2 are taken from the window before the write, plus
  // the level being written where n lies in their template. The template of n - 1 holds n
  // only at positions 1 and 15.
  logic ahead_valid_q, ahead_valid_d;
  logic [4:0] here_psum_q, here_psum_d;
  logic [4:0] here_excess_q, here_excess_d;
  logic [4:0] ahead_psum_q, ahead_psum_d;
  logic [4:0] ahead_excess_q, ahead_excess_d;

  always_comb begin
    logic [3:0] n_prev;
    logic [3:0] n_skip;
    logic [4:0] wr_excess;
    n_prev = cur_n_i - 4'd1;
    n_skip = cur_n_i - 4'd2;
    wr_excess = excess(wr_partial_i);
    ahead_valid_d = keep_i && !enter_i && !close_i;
    here_psum_d = partial_sum[cur_n_i];
    here_excess_d = excess_sum[cur_n_i];
    ahead_psum_d = partial_sum[n_prev];
    ahead_excess_d = excess_sum[n_prev];
    if (enter_i && !active_q) begin
      ahead_valid_d = 1'b1;
      here_psum_d = '0;
      here_excess_d = '0;
      ahead_psum_d = '0;
      ahead_excess_d = '0;
    end else if (close_i && !keep_i) begin
      ahead_valid_d = 1'b1;
      here_psum_d   = partial_sum[n_prev];
      here_excess_d = excess_sum[n_prev];
      if (prev_in_template[cur_n_i]) begin
        here_psum_d   = here_psum_d + 5'(wr_partial_i);
        here_excess_d = here_excess_d + wr_excess;
      end
      ahead_psum_d   = partial_sum[n_skip];
      ahead_excess_d = excess_sum[n_skip];
      if (skip_in_template[cur_n_i]) begin
        ahead_psum_d   = ahead_psum_d + 5'(wr_partial_i);
        ahead_excess_d = ahead_excess_d + wr_excess;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_valid_q <= 1'b0;
      here_psum_q <= '0;
      here_excess_q <= '0;
      ahead_psum_q <= '0;
      ahead_excess_q <= '0;
    end else begin
      ahead_valid_q <= ahead_valid_d;
      here_psum_q <= here_psum_d;
      here_excess_q <= here_excess_d;
      ahead_psum_q <= ahead_psum_d;
      ahead_excess_q <= ahead_excess_d;
    end
  end

  assign ahead_valid_o = ahead_valid_q;
  assign here_partial_sum_o = here_psum_q;
  assign here_excess_sum_o = here_excess_q;
  assign ahead_partial_sum_o = ahead_psum_q;
  assign ahead_excess_sum_o = ahead_excess_q;

  `SCP_ASSERT(single_update, !(enter_i && wr_i))
  `SCP_ASSERT(partial_range, wr_i |-> wr_partial_i <= 3'd5)
  `SCP_ASSERT(close_writes, close_i |-> wr_i)
  `SCP_ASSERT(
      here_exact,
      ahead_valid_q |-> here_psum_q == partial_sum[cur_n_i] && here_excess_q == excess_sum[cur_n_i])
  `SCP_ASSERT(
      ahead_exact,
      ahead_valid_q && cur_n_i != '0 |-> ahead_psum_q == partial_sum[cur_n_i-4'd1] && ahead_excess_q == excess_sum[cur_n_i-4'd1])

endmodule
