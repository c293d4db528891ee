// Transform-skip template

module scp_bin_ts_tmpl (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic             ts_i,
    input  logic             s1_valid_i,
    input  logic             s1_advance_i,
    input  logic [ 2:0]      s1_x_i,
    input  logic [ 2:0]      s1_y_i,
    input  logic             s1_flag_i,
    input  logic [15:0]      s1_nonzero_i,
    input  logic [15:0]      s1_neg_i,
    input  logic [15:0]      s2_nonzero_i,
    input  logic [15:0]      s2_neg_i,
    output logic [ 1:0]      s2_cgf_inc_o,
    output logic [15:0][1:0] s2_u_o,
    output logic [15:0][1:0] s2_v_o
);

  `include "scp_assert.svh"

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

  // Nonzero flags and signs of one column or row of a group
  typedef struct packed {
    logic       valid;
    logic [2:0] tag;
    logic       flag;
    logic [3:0] nonzero;
    logic [3:0] neg;
  } edge_t;

  // In ascending order the newest group of a group row is the left neighbour
  // of the next group in that row, and the newest of a group column the one
  // above the next, however many groups lie between them in scan order
  edge_t [7:0] left_q;
  edge_t [7:0] above_q;
  edge_t left;
  edge_t above;

  always_comb begin
    left = '0;
    if (s1_x_i != '0) begin
      left = left_q[s1_y_i];
    end
    above = '0;
    if (s1_y_i != '0) begin
      above = above_q[s1_x_i];
    end
  end

  // Keep the right column and bottom row of each group as it leaves stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q  <= '0;
      above_q <= '0;
    end else if (start_i) begin
      for (int i = 0; i < 8; i++) begin
        left_q[i].valid  <= 1'b0;
        above_q[i].valid <= 1'b0;
      end
    end else if (s1_valid_i && s1_advance_i && ts_i) begin
      left_q[s1_y_i].valid <= 1'b1;
      left_q[s1_y_i].tag <= s1_x_i;
      left_q[s1_y_i].flag <= s1_flag_i;
      above_q[s1_x_i].valid <= 1'b1;
      above_q[s1_x_i].tag <= s1_y_i;
      above_q[s1_x_i].flag <= s1_flag_i;
      for (int i = 0; i < 4; i++) begin
        left_q[s1_y_i].nonzero[i] <= s1_nonzero_i[4*i+3];
        left_q[s1_y_i].neg[i] <= s1_neg_i[4*i+3];
        above_q[s1_x_i].nonzero[i] <= s1_nonzero_i[12+i];
        above_q[s1_x_i].neg[i] <= s1_neg_i[12+i];
      end
    end
  end

  // Stage 2 edges, beside the group's own levels
  edge_t s2_left_q;
  edge_t s2_above_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_left_q <= '0;
      s2_above_q <= '0;
      s2_cgf_inc_o <= '0;
    end else if (s1_advance_i && s1_valid_i) begin
      s2_left_q <= left;
      s2_above_q <= above;
      s2_cgf_inc_o <= 2'(left.flag) + 2'(above.flag);
    end
  end

  // Sig and gt1 take u, the sign takes v
  always_comb begin
    for (int n = 0; n < 16; n++) begin
      int   px;
      int   py;
      logic left_nz;
      logic left_neg;
      logic above_nz;
      logic above_neg;
      px = int'(RasterOfScan[n][1:0]);
      py = int'(RasterOfScan[n][3:2]);
      if (px != 0) begin
        left_nz  = s2_nonzero_i[4*py+px-1];
        left_neg = s2_neg_i[4*py+px-1];
      end else begin
        left_nz  = s2_left_q.nonzero[py];
        left_neg = s2_left_q.neg[py];
      end
      if (py != 0) begin
        above_nz  = s2_nonzero_i[4*(py-1)+px];
        above_neg = s2_neg_i[4*(py-1)+px];
      end else begin
        above_nz  = s2_above_q.nonzero[px];
        above_neg = s2_above_q.neg[px];
      end
      s2_u_o[n] = 2'(left_nz) + 2'(above_nz);
      if (!left_nz && !above_nz) begin
        s2_v_o[n] = 2'd0;
      end else if (left_nz && above_nz && (left_neg != above_neg)) begin
        s2_v_o[n] = 2'd0;
      end else if (!(left_nz && left_neg) && !(above_nz && above_neg)) begin
        s2_v_o[n] = 2'd1;
      end else begin
        s2_v_o[n] = 2'd2;
      end
    end
  end

  logic unused_tags;
  assign unused_tags = ^{left.valid, left.tag, above.valid, above.tag, s2_left_q.valid,
                         s2_left_q.tag, s2_left_q.flag, s2_above_q.valid, s2_above_q.tag,
                         s2_above_q.flag};

  `SCP_ASSERT(
      ts_left_edge_adjacent,
      s1_valid_i && ts_i && (s1_x_i != '0) |-> left_q[s1_y_i].valid && (left_q[s1_y_i].tag == s1_x_i - 3'd1))
  `SCP_ASSERT(
      ts_above_edge_adjacent,
      s1_valid_i && ts_i && (s1_y_i != '0) |-> above_q[s1_x_i].valid && (above_q[s1_x_i].tag == s1_y_i - 3'd1))
  `SCP_COVER(ts_left_from_far_group,
             s1_valid_i && ts_i && (s1_x_i != '0) && (s1_y_i != '0) && (left.nonzero != '0))

endmodule
