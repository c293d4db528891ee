// Level pool and group preparation

module scp_bin_prep
  import scp_pkg::*;
  import scp_bin_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    pool_wr_valid_i,
    input  pool_wr_t                                pool_wr_i,
    output logic                                    pool_release_valid_o,
    output logic     [  POOL_ADDR_W:0]              pool_release_words_o,
    input  logic                                    start_i,
    input  logic     [POOL_ADDR_W-1:0]              base_i,
    input  logic     [GROUP_IDX_W-1:0]              last_group_i,
    input  logic     [            3:0]              last_n_i,
    input  logic     [      POS_W-1:0]              last_x_i,
    input  logic     [      POS_W-1:0]              last_y_i,
    input  logic     [            1:0]              groups_w_log2_i,
    input  logic     [            1:0]              groups_h_log2_i,
    input  logic     [ MAX_GROUPS-1:0]              cg_flags_i,
    input  logic                                    chroma_i,
    input  logic                                    hide_signs_i,
    input  logic                                    ts_i,
    output logic                                    record_valid_o,
    input  logic                                    record_ready_i,
    output logic     [GROUP_IDX_W-1:0]              record_group_o,
    output logic                                    record_final_o,
    output logic                                    record_flag_o,
    output logic                                    record_cgf_inc_o,
    output logic                                    record_last_group_o,
    output logic     [            3:0]              record_start_n_o,
    output logic                                    record_zero_above_o,
    output logic     [           15:0]              record_nonzero_o,
    output logic     [           15:0][LEVEL_W-1:0] record_abs_o,
    output logic     [           15:0][        1:0] record_rice_pass2_o,
    output logic     [           15:0][        1:0] record_rice_pass3_o,
    output logic     [           15:0][        3:0] record_sig_off_o,
    output logic     [           15:0][        4:0] record_gtx_off_o,
    output logic     [           15:0]              record_sign_code_o,
    output logic     [            4:0]              record_sign_len_o,
    output logic     [           15:0]              record_neg_o,
    output logic     [            1:0]              record_ts_cgf_inc_o,
    output logic     [           15:0][        1:0] record_ts_u_o,
    output logic     [           15:0][        1:0] record_ts_v_o
);

  `include "scp_assert.svh"

  localparam int unsigned ClipW = 6;
  localparam int unsigned PartW = 3;
  localparam logic [LEVEL_W-1:0] ClipMax = LEVEL_W'(48);
  localparam logic [3:0] RasterOfScan[16] = '{
      4'd0,
      4'd4,
      4'd1,
      4'd8,
      4'd5,
      4'd2,
      4'd12,
      4'd9,
      4'd6,
      4'd3,
      4'd13,
      4'd10,
      4'd7,
      4'd14,
      4'd11,
      4'd15
  };

  // Template value of one position: clipped level and pass-1 partial level
  typedef struct packed {
    logic [ClipW-1:0] clip;
    logic [PartW-1:0] part;
  } cell_t;

  typedef struct packed {
    logic             valid;
    logic [2:0]       tag;
    logic             flag;
    cell_t [3:0][1:0] cells;
  } edge_t;

  typedef struct packed {
    logic valid;
    logic [2:0] tag;
    cell_t value;
  } corner_t;

  function automatic cell_t cell_of(input logic [LEVEL_W-1:0] magnitude);
    cell_t c;
    c.clip = ClipW'((magnitude > ClipMax) ? ClipMax : magnitude);
    if (magnitude < LEVEL_W'(4)) begin
      c.part = PartW'(magnitude);
    end else begin
      c.part = PartW'(4) + PartW'(magnitude[0]);
    end
    return c;
  endfunction

  function automatic logic [1:0] rice_of(input logic [8:0] sum);
    if (sum < 9'd7) begin
      return 2'd0;
    end else if (sum < 9'd14) begin
      return 2'd1;
    end else if (sum < 9'd28) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // Pool
  logic pool_re;
  logic [POOL_ADDR_W-1:0] pool_raddr;
  logic [GROUP_WORD_W-1:0] pool_rdata;

  scp_ram_1r1w #(
      .DEPTH(POOL_WORDS),
      .WIDTH(GROUP_WORD_W)
  ) u_pool (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (pool_wr_valid_i),
      .waddr_i(pool_wr_i.addr),
      .wdata_i(pool_wr_i.levels),
      .re_i   (pool_re),
      .raddr_i(pool_raddr),
      .rdata_o(pool_rdata)
  );

  // Walk the groups in coding order
  logic walk_q;
  logic [GROUP_IDX_W-1:0] walk_group_q;
  logic [2:0] walk_x_q;
  logic [2:0] walk_y_q;
  logic [2:0] groups_w_last;
  logic [2:0] groups_h_last;
  logic [3:0] walk_diag;
  logic [3:0] prev_diag;
  logic [2:0] prev_x;
  logic [2:0] prev_y;
  logic [3:0] next_diag;
  logic [2:0] fwd_x;
  logic [2:0] fwd_y;
  logic [GROUP_IDX_W-1:0] groups_last;
  logic [GROUP_IDX_W-1:0] walk_end;
  logic [GROUP_IDX_W-1:0] top_q;
  logic s1_valid_q;
  logic s1_advance;
  logic walk_advance;

  assign groups_w_last = (3'd1 << groups_w_log2_i) - 3'd1;
  assign groups_h_last = (3'd1 << groups_h_log2_i) - 3'd1;
  assign groups_last = GROUP_IDX_W'((7'd1 << (3'(groups_w_log2_i) + 3'(groups_h_log2_i))) - 7'd1);
  assign walk_end = ts_i ? top_q : '0;
  assign walk_diag = 4'(walk_x_q) + 4'(walk_y_q);
  assign prev_diag = walk_diag - 4'd1;
  assign next_diag = walk_diag + 4'd1;

  // Step back one place in the diagonal scan of the group array
  always_comb begin
    if (walk_x_q != '0 && walk_y_q != groups_h_last) begin
      prev_x = walk_x_q - 3'd1;
      prev_y = walk_y_q + 3'd1;
    end else begin
      prev_x = (prev_diag > 4'(groups_w_last)) ? groups_w_last : prev_diag[2:0];
      prev_y = 3'(prev_diag - 4'(prev_x));
    end
  end

  // Step on one place, for the ascending order of transform-skip groups
  always_comb begin
    if (walk_y_q != '0 && walk_x_q != groups_w_last) begin
      fwd_x = walk_x_q + 3'd1;
      fwd_y = walk_y_q - 3'd1;
    end else begin
      fwd_x = (next_diag > 4'(groups_h_last)) ? 3'(next_diag - 4'(groups_h_last)) : 3'd0;
      fwd_y = 3'(next_diag - 4'(fwd_x));
    end
  end

  assign walk_advance = walk_q && (!s1_valid_q || s1_advance);
  assign pool_re = walk_advance;
  assign pool_raddr = base_i + POOL_ADDR_W'(top_q - walk_group_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      walk_group_q <= '0;
      top_q <= '0;
      walk_x_q <= '0;
      walk_y_q <= '0;
    end else if (start_i) begin
      walk_q <= 1'b1;
      top_q <= ts_i ? groups_last : last_group_i;
      walk_group_q <= ts_i ? '0 : last_group_i;
      walk_x_q <= ts_i ? '0 : 3'(last_x_i >> 2);
      walk_y_q <= ts_i ? '0 : 3'(last_y_i >> 2);
    end else if (walk_advance) begin
      walk_q <= (walk_group_q != walk_end);
      walk_group_q <= ts_i ? walk_group_q + 1'b1 : walk_group_q - 1'b1;
      walk_x_q <= ts_i ? fwd_x : prev_x;
      walk_y_q <= ts_i ? fwd_y : prev_y;
    end
  end

  // Stage 1: pool word, neighbours and group flags
  logic [GROUP_IDX_W-1:0] s1_group_q;
  logic [2:0] s1_x_q;
  logic [2:0] s1_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_group_q <= '0;
      s1_x_q <= '0;
      s1_y_q <= '0;
    end else if (start_i) begin
      s1_valid_q <= 1'b0;
    end else if (walk_advance) begin
      s1_valid_q <= 1'b1;
      s1_group_q <= walk_group_q;
      s1_x_q <= walk_x_q;
      s1_y_q <= walk_y_q;
    end else if (s1_advance) begin
      s1_valid_q <= 1'b0;
    end
  end

  edge_t [7:0] right_q;
  edge_t [7:0] below_q;
  corner_t [7:0] corner_q;
  logic [15:0][LEVEL_W-1:0] s1_abs;
  logic [15:0] s1_neg;
  logic [15:0] s1_nonzero;
  cell_t [15:0] s1_cells;
  logic s1_flag;
  logic s1_final;
  edge_t right;
  edge_t below;
  cell_t below_right;
  logic [2:0] next_x;
  logic [2:0] next_y;

  assign next_x = s1_x_q + 3'd1;
  assign next_y = s1_y_q + 3'd1;

  always_comb begin
    for (int r = 0; r < 16; r++) begin
      logic [LEVEL_W-1:0] level;
      level = pool_rdata[r*LEVEL_W+:LEVEL_W];
      s1_neg[r] = level[LEVEL_W-1];
      s1_nonzero[r] = (level != '0);
      s1_abs[r] = level[LEVEL_W-1] ? LEVEL_W'(-level) : level;
      s1_cells[r] = cell_of(s1_abs[r]);
    end
    if (ts_i) begin
      s1_flag = (s1_nonzero != '0);
    end else begin
      s1_flag = (s1_group_q == last_group_i) || (s1_group_q == '0) || cg_flags_i[s1_group_q];
    end
    s1_final = (s1_group_q == walk_end);

    // Keep a neighbour only when it is the group next to this one
    right = '0;
    if (right_q[s1_y_q].valid && right_q[s1_y_q].tag == next_x && s1_x_q != 3'd7) begin
      right = right_q[s1_y_q];
    end
    below = '0;
    if (below_q[s1_x_q].valid && below_q[s1_x_q].tag == next_y && s1_y_q != 3'd7) begin
      below = below_q[s1_x_q];
    end
    below_right = '0;
    if (s1_x_q != 3'd7 && s1_y_q != 3'd7) begin
      if (right_q[next_y].valid && right_q[next_y].tag == next_x) begin
        below_right = right_q[next_y].cells[0][0];
      end else if (corner_q[next_y].valid && corner_q[next_y].tag == next_x) begin
        below_right = corner_q[next_y].value;
      end
    end
  end

  logic unused_edge_tags;
  assign unused_edge_tags = ^{right.valid, right.tag, below.valid, below.tag};

  // Record the edges of this group for the groups coded after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_q  <= '0;
      below_q  <= '0;
      corner_q <= '0;
    end else if (start_i) begin
      for (int i = 0; i < 8; i++) begin
        right_q[i].valid  <= 1'b0;
        below_q[i].valid  <= 1'b0;
        corner_q[i].valid <= 1'b0;
      end
    end else if (s1_valid_q && s1_advance) begin
      corner_q[s1_y_q].valid <= right_q[s1_y_q].valid;
      corner_q[s1_y_q].tag <= right_q[s1_y_q].tag;
      corner_q[s1_y_q].value <= right_q[s1_y_q].cells[0][0];
      right_q[s1_y_q].valid <= 1'b1;
      right_q[s1_y_q].tag <= s1_x_q;
      right_q[s1_y_q].flag <= s1_flag;
      below_q[s1_x_q].valid <= 1'b1;
      below_q[s1_x_q].tag <= s1_y_q;
      below_q[s1_x_q].flag <= s1_flag;
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 2; col++) begin
          right_q[s1_y_q].cells[row][col] <= s1_cells[4*row+col];
        end
      end
      for (int row = 0; row < 2; row++) begin
        for (int col = 0; col < 4; col++) begin
          below_q[s1_x_q].cells[col][row] <= s1_cells[4*row+col];
        end
      end
    end
  end

  // Release the block's words once its group 0 has been read
  logic release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= s1_valid_q && s1_advance && s1_final;
    end
  end

  assign pool_release_valid_o = release_q;
  assign pool_release_words_o = (POOL_ADDR_W + 1)'(top_q) + 1'b1;

  // Stage 2: neighbourhood of 6x6 cells around the group
  logic s2_valid_q;
  logic s2_advance;
  logic [GROUP_IDX_W-1:0] s2_group_q;
  logic [2:0] s2_x_q;
  logic [2:0] s2_y_q;
  logic s2_flag_q;
  logic s2_cgf_inc_q;
  logic [15:0][LEVEL_W-1:0] s2_abs_q;
  logic [15:0] s2_neg_q;
  logic [15:0] s2_nonzero_q;
  logic s2_final_q;
  cell_t [5:0][5:0] area_q;

  assign s1_advance = !s2_valid_q || s2_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_group_q <= '0;
      s2_x_q <= '0;
      s2_y_q <= '0;
      s2_flag_q <= 1'b0;
      s2_cgf_inc_q <= 1'b0;
      s2_abs_q <= '0;
      s2_neg_q <= '0;
      s2_nonzero_q <= '0;
      s2_final_q <= 1'b0;
      area_q <= '0;
    end else if (start_i) begin
      s2_valid_q <= 1'b0;
    end else if (s1_advance) begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_group_q <= s1_group_q;
        s2_x_q <= s1_x_q;
        s2_y_q <= s1_y_q;
        s2_flag_q <= s1_flag;
        s2_cgf_inc_q <= right.flag || below.flag;
        s2_abs_q <= s1_abs;
        s2_neg_q <= s1_neg;
        s2_nonzero_q <= s1_nonzero;
        s2_final_q <= s1_final;
        area_q <= '0;
        for (int row = 0; row < 4; row++) begin
          for (int col = 0; col < 4; col++) begin
            area_q[row][col] <= s1_cells[4*row+col];
          end
          area_q[row][4] <= right.cells[row][0];
          area_q[row][5] <= right.cells[row][1];
        end
        for (int col = 0; col < 4; col++) begin
          area_q[4][col] <= below.cells[col][0];
          area_q[5][col] <= below.cells[col][1];
        end
        area_q[4][4] <= below_right;
      end
    end
  end

  // Per-position template sums, Rice parameters and context offsets
  logic [15:0][LEVEL_W-1:0] abs_scan;
  logic [15:0] neg_scan;
  logic [15:0] nonzero;
  logic [15:0][1:0] rice_pass2;
  logic [15:0][1:0] rice_pass3;
  logic [15:0][3:0] sig_off;
  logic [15:0][4:0] gtx_off;
  logic last_group;
  logic [3:0] start_n;

  assign last_group = (s2_group_q == last_group_i);
  assign start_n = last_group ? last_n_i : 4'd15;

  always_comb begin
    for (int n = 0; n < 16; n++) begin
      int px;
      int py;
      logic [8:0] sum_clip;
      logic [5:0] sum_part;
      logic [2:0] count;
      logic [5:0] diag;
      logic [2:0] fs;
      logic [5:0] excess;
      logic [2:0] fg;
      cell_t t0;
      cell_t t1;
      cell_t t2;
      cell_t t3;
      cell_t t4;
      px = int'(RasterOfScan[n][1:0]);
      py = int'(RasterOfScan[n][3:2]);
      abs_scan[n] = s2_abs_q[RasterOfScan[n]];
      neg_scan[n] = s2_neg_q[RasterOfScan[n]];
      nonzero[n] = (abs_scan[n] != '0);

      t0 = area_q[py][px+1];
      t1 = area_q[py][px+2];
      t2 = area_q[py+1][px];
      t3 = area_q[py+2][px];
      t4 = area_q[py+1][px+1];
      sum_clip = 9'(t0.clip) + 9'(t1.clip) + 9'(t2.clip) + 9'(t3.clip) + 9'(t4.clip);
      sum_part = 6'(t0.part) + 6'(t1.part) + 6'(t2.part) + 6'(t3.part) + 6'(t4.part);
      count = 3'(t0.part != '0) + 3'(t1.part != '0) + 3'(t2.part != '0) + 3'(t3.part != '0) +
          3'(t4.part != '0);
      rice_pass3[n] = rice_of(sum_clip);
      rice_pass2[n] = (sum_clip < 9'd20) ? 2'd0 : rice_of(sum_clip - 9'd20);

      diag = 6'({s2_x_q, 2'b00}) + 6'({s2_y_q, 2'b00}) + 6'(px) + 6'(py);
      fs = (sum_part >= 6'd5) ? 3'd3 : 3'((sum_part + 6'd1) >> 1);
      excess = sum_part - 6'(count);
      fg = (excess >= 6'd4) ? 3'd4 : 3'(excess);
      if (!chroma_i) begin
        sig_off[n] = 4'(fs) + ((diag < 6'd2) ? 4'd8 : (diag < 6'd5) ? 4'd4 : 4'd0);
        gtx_off[n] = 5'(fg) + ((diag == 6'd0) ? 5'd16 : (diag < 6'd3) ? 5'd11 :
            (diag < 6'd10) ? 5'd6 : 5'd1);
      end else begin
        sig_off[n] = 4'(fs) + ((diag < 6'd2) ? 4'd4 : 4'd0);
        gtx_off[n] = 5'(fg) + ((diag == 6'd0) ? 5'd6 : 5'd1);
      end
      if (last_group && 4'(n) == last_n_i) begin
        gtx_off[n] = '0;
      end
    end
  end

  // Sign bins in coding order, with the hidden sign left out
  logic [3:0] first_nz;
  logic [3:0] last_nz;
  logic hidden;
  logic [15:0] sign_code;
  logic [4:0] sign_len;

  always_comb begin
    first_nz = '0;
    last_nz  = '0;
    for (int n = 15; n >= 0; n--) begin
      if (nonzero[n]) begin
        first_nz = 4'(n);
      end
    end
    for (int n = 0; n < 16; n++) begin
      if (nonzero[n]) begin
        last_nz = 4'(n);
      end
    end
    hidden = hide_signs_i && (nonzero != '0) && (last_nz - first_nz > 4'd3);
    sign_code = '0;
    sign_len = '0;
    for (int n = 15; n >= 0; n--) begin
      if (nonzero[n] && !(hidden && 4'(n) == first_nz)) begin
        sign_code = {sign_code[14:0], neg_scan[n]};
        sign_len  = sign_len + 5'd1;
      end
    end
  end

  // Transform-skip contexts from the left and above neighbours
  logic [1:0] ts_cgf_inc;
  logic [15:0][1:0] ts_u;
  logic [15:0][1:0] ts_v;

  scp_bin_ts_tmpl u_ts_tmpl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .ts_i        (ts_i),
      .s1_valid_i  (s1_valid_q),
      .s1_advance_i(s1_advance),
      .s1_x_i      (s1_x_q),
      .s1_y_i      (s1_y_q),
      .s1_flag_i   (s1_flag),
      .s1_nonzero_i(s1_nonzero),
      .s1_neg_i    (s1_neg),
      .s2_nonzero_i(s2_nonzero_q),
      .s2_neg_i    (s2_neg_q),
      .s2_cgf_inc_o(ts_cgf_inc),
      .s2_u_o      (ts_u),
      .s2_v_o      (ts_v)
  );

  // Group record
  logic record_valid_q;

  assign s2_advance = !record_valid_q || record_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_group_o <= '0;
      record_final_o <= 1'b0;
      record_flag_o <= 1'b0;
      record_cgf_inc_o <= 1'b0;
      record_last_group_o <= 1'b0;
      record_start_n_o <= '0;
      record_zero_above_o <= 1'b0;
      record_nonzero_o <= '0;
      record_abs_o <= '0;
      record_rice_pass2_o <= '0;
      record_rice_pass3_o <= '0;
      record_sig_off_o <= '0;
      record_gtx_off_o <= '0;
      record_sign_code_o <= '0;
      record_sign_len_o <= '0;
      record_neg_o <= '0;
      record_ts_cgf_inc_o <= '0;
      record_ts_u_o <= '0;
      record_ts_v_o <= '0;
    end else if (start_i) begin
      record_valid_q <= 1'b0;
    end else if (s2_advance) begin
      record_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        record_group_o <= s2_group_q;
        record_final_o <= s2_final_q;
        record_flag_o <= s2_flag_q;
        record_cgf_inc_o <= s2_cgf_inc_q;
        record_last_group_o <= last_group;
        record_start_n_o <= start_n;
        record_zero_above_o <= (nonzero[15:1] == '0);
        record_nonzero_o <= nonzero;
        record_abs_o <= abs_scan;
        record_rice_pass2_o <= rice_pass2;
        record_rice_pass3_o <= rice_pass3;
        record_sig_off_o <= sig_off;
        record_gtx_off_o <= gtx_off;
        record_sign_code_o <= sign_code;
        record_sign_len_o <= sign_len;
        record_neg_o <= neg_scan;
        record_ts_cgf_inc_o <= ts_cgf_inc;
        record_ts_u_o <= ts_u;
        record_ts_v_o <= ts_v;
      end
    end
  end

  assign record_valid_o = record_valid_q;

  `SCP_ASSERT(start_when_idle, start_i |-> !walk_q && !s1_valid_q && !s2_valid_q && !record_valid_q)
  `SCP_ASSERT(walk_in_block, walk_q |-> (walk_x_q <= groups_w_last) && (walk_y_q <= groups_h_last))
  `SCP_ASSERT(uncoded_group_zero, s2_valid_q && !s2_flag_q |-> (s2_abs_q == '0))
  `SCP_ASSERT(
      walk_ends_at_origin,
      walk_advance && !ts_i && (walk_group_q == '0) |-> (walk_x_q == '0) && (walk_y_q == '0))
  `SCP_ASSERT(
      ts_walk_ends_at_corner,
      walk_advance && ts_i && (walk_group_q == groups_last) |-> (walk_x_q == groups_w_last) && (walk_y_q == groups_h_last))
  `SCP_COVER(corner_used, s1_valid_q && corner_q[next_y].valid && corner_q[next_y].tag == next_x)

endmodule
