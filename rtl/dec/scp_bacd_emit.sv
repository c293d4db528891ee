// Sign and level emit

module scp_bacd_emit
  import scp_pkg::*;
  import scp_bacd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic       [GroupPos-1:0][15:0] grp_abs_i,
    input  logic       [GroupPos-1:0]       sign_mask_i,
    input  logic       [GroupPos-1:0]       nz_mask_i,
    input  logic       [GroupPos-1:0]       gt3_mask_i,
    output logic       [         3:0]       sign_first_o,
    output logic       [         3:0]       sign_next_o,
    output logic                            sign_two_o,
    output logic                            group_parity_o,
    output logic       [         3:0]       nz_low_o,
    output logic       [         3:0]       nz_high_o,
    output logic       [         3:0]       gt3_high_o,
    output logic       [GroupPos-1:0]       gt3_rest_o,
    input  logic                            beat_i,
    input  logic                            beat_hdr_en_i,
    input  dec_block_t                      beat_hdr_i,
    input  logic       [         1:0]       beat_lvl_en_i,
    input  dec_level_t [         1:0]       beat_lvl_i,
    input  logic                            beat_commit_i,
    input  logic                            beat_drop_i,
    input  logic                            beat_tile_end_i,
    output logic                            out_free_o,
    output logic                            deq_valid_o,
    input  logic                            deq_ready_i,
    output logic                            deq_hdr_en_o,
    output dec_block_t                      deq_hdr_o,
    output logic       [         1:0]       deq_lvl_en_o,
    output dec_level_t [         1:0]       deq_lvl_o,
    output logic                            deq_commit_o,
    output logic                            deq_drop_o,
    output logic                            deq_tile_end_o
);

  `include "scp_assert.svh"

  // Find the next signs, the parity and the remainders
  always_comb begin
    sign_first_o = '0;
    sign_two_o   = 1'b0;
    for (int k = 0; k < GroupPos; k++) begin
      if (sign_mask_i[k]) begin
        sign_two_o   = (sign_mask_i & ((GroupPos'(1) << k) - GroupPos'(1))) != '0;
        sign_first_o = 4'(k);
      end
    end

    group_parity_o = 1'b0;
    nz_low_o = '0;
    nz_high_o = '0;
    for (int k = GroupPos - 1; k >= 0; k--) begin
      if (nz_mask_i[k]) begin
        group_parity_o ^= grp_abs_i[k][0];
        nz_low_o = 4'(k);
      end
    end
    for (int k = 0; k < GroupPos; k++) begin
      if (nz_mask_i[k]) begin
        nz_high_o = 4'(k);
      end
    end

    gt3_high_o = '0;
    for (int k = 0; k < GroupPos; k++) begin
      if (gt3_mask_i[k]) begin
        gt3_high_o = 4'(k);
      end
    end
    gt3_rest_o = gt3_mask_i & ~(GroupPos'(1) << gt3_high_o);
  end


  // Find the second sign position
  always_comb begin
    sign_next_o = '0;
    for (int k = 0; k < GroupPos; k++) begin
      if (sign_mask_i[k] && (4'(k) < sign_first_o)) begin
        sign_next_o = 4'(k);
      end
    end
  end


  // Output beat_i register
  logic out_valid_q;
  logic out_hdr_en_q;
  dec_block_t out_hdr_q;
  logic [1:0] out_lvl_en_q;
  dec_level_t [1:0] out_lvl_q;
  logic out_commit_q;
  logic out_drop_q;
  logic out_tile_end_q;

  assign out_free_o = !out_valid_q || deq_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_hdr_en_q <= 1'b0;
      out_hdr_q <= '0;
      out_lvl_en_q <= '0;
      out_lvl_q <= '0;
      out_commit_q <= 1'b0;
      out_drop_q <= 1'b0;
      out_tile_end_q <= 1'b0;
    end else if (out_free_o) begin
      out_valid_q <= beat_i;
      out_hdr_en_q <= beat_hdr_en_i;
      out_hdr_q <= beat_hdr_i;
      out_lvl_en_q <= beat_lvl_en_i;
      out_lvl_q <= beat_lvl_i;
      out_commit_q <= beat_commit_i;
      out_drop_q <= beat_drop_i;
      out_tile_end_q <= beat_tile_end_i;
    end
  end

  assign deq_valid_o = out_valid_q;
  assign deq_hdr_en_o = out_hdr_en_q;
  assign deq_hdr_o = out_hdr_q;
  assign deq_lvl_en_o = out_lvl_en_q;
  assign deq_lvl_o = out_lvl_q;
  assign deq_commit_o = out_commit_q;
  assign deq_drop_o = out_drop_q;
  assign deq_tile_end_o = out_tile_end_q;

  `SCP_ASSERT_HANDSHAKE(deq_hs, deq_valid_o, deq_ready_i, {deq_hdr_en_o, deq_hdr_o, deq_lvl_en_o,
                                                           deq_lvl_o, deq_commit_o, deq_drop_o,
                                                           deq_tile_end_o})
  `SCP_ASSERT(sign_two_below, sign_two_o |-> sign_next_o < sign_first_o)

endmodule
