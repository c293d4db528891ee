// Cover points of an encoder lane's blocks

module scp_tb_cover_enc
  import scp_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input frame_cfg_t  cfg_i,
    input logic        tile_start_i,
    input logic        meta_valid_i,
    input logic        meta_ready_i,
    input block_meta_t meta_i
);

  logic block_taken;
  assign block_taken = meta_valid_i && meta_ready_i && !meta_i.no_block;

  // Coded blocks. Values come in as sample arguments, because a covergroup of a module with
  // several instances reads the variables of another instance in Verilator.
  covergroup encode_block_cg with function sample (block_meta_t meta, quant_e quant);
    width: coverpoint meta.hdr.log2w {
      bins w4 = {2}; bins w8 = {3}; bins w16 = {4}; bins w32 = {5}; bins w64 = {6};
    }
    height: coverpoint meta.hdr.log2h {
      bins h4 = {2}; bins h8 = {3}; bins h16 = {4}; bins h32 = {5}; bins h64 = {6};
    }
    shape: cross width, height;
    component: coverpoint meta.hdr.comp {
      bins y = {COMP_Y}; bins cb = {COMP_CB}; bins cr = {COMP_CR};
    }
    qp: coverpoint meta.qp {
      bins qp0 = {0};
      bins low = {[1 : 20]};
      bins middle = {[21 : 42]};
      bins high = {[43 : 62]};
      bins qp63 = {63};
    }
    coded: coverpoint meta.cbf {bins zero_block = {0}; bins coded_block = {1};}
    quantizer: coverpoint quant {
      bins uniform = {QUANT_UNIFORM}; bins sign_hiding = {QUANT_SDH}; bins tcq = {QUANT_TCQ};
    }
    quantizer_shape: cross quantizer, width, height;
  endgroup

  encode_block_cg encode_blocks = new;

  // Follow the block QP inside a tile
  logic first_block_q;
  logic [QP_W-1:0] last_qp_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_block_q <= 1'b1;
      last_qp_q <= '0;
    end else if (tile_start_i) begin
      first_block_q <= 1'b1;
    end else if (block_taken) begin
      encode_blocks.sample(meta_i, cfg_i.quant);
      first_block_q <= 1'b0;
      last_qp_q <= meta_i.qp;
    end
  end

  qp_held_at_63 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_taken && !first_block_q && last_qp_q == 6'd63 && meta_i.qp == 6'd63);
  qp_reaches_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_taken && !first_block_q && last_qp_q != 6'd0 && meta_i.qp == 6'd0);
  qp_held_at_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_taken && !first_block_q && last_qp_q == 6'd0 && meta_i.qp == 6'd0);
  qp_rises :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_taken && !first_block_q && meta_i.qp > last_qp_q);
  qp_falls :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_taken && !first_block_q && meta_i.qp < last_qp_q);
  row_start_block :
  cover property (@(posedge clk_i) disable iff (!rst_ni) block_taken && meta_i.hdr.row_start);

endmodule
