// Cover points of a decoder lane's blocks and errors

module scp_tb_cover_dec
  import scp_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input frame_cfg_t       cfg_i,
    input logic             block_valid_i,
    input logic             block_ready_i,
    input logic             block_hdr_en_i,
    input dec_block_t       block_i,
    input logic             block_drop_i,
    input logic       [1:0] level_en_i,
    input dec_level_t [1:0] level_i,
    input logic             block_commit_i,
    input logic             header_error_i,
    input logic             field_error_i,
    input logic             residual_error_i,
    input logic             end_mismatch_i,
    input logic             read_stop_i,
    input logic             write_error_i
);

  // Decoded blocks. Values come in as sample arguments, because a covergroup of a module with
  // several instances reads the variables of another instance in Verilator.
  covergroup decode_block_cg with function sample (dec_block_t block, quant_e quant);
    width: coverpoint block.hdr.log2w {
      bins w4 = {2}; bins w8 = {3}; bins w16 = {4}; bins w32 = {5}; bins w64 = {6};
    }
    height: coverpoint block.hdr.log2h {
      bins h4 = {2}; bins h8 = {3}; bins h16 = {4}; bins h32 = {5}; bins h64 = {6};
    }
    shape: cross width, height;
    component: coverpoint block.hdr.comp {
      bins y = {COMP_Y}; bins cb = {COMP_CB}; bins cr = {COMP_CR};
    }
    qp: coverpoint block.qp {
      bins qp0 = {0};
      bins low = {[1 : 20]};
      bins middle = {[21 : 42]};
      bins high = {[43 : 62]};
      bins qp63 = {63};
    }
    coded: coverpoint block.zero {bins coded_block = {0}; bins zero_block = {1};}
    reconstruction: coverpoint quant {
      bins uniform = {QUANT_UNIFORM, QUANT_SDH}; bins tcq = {QUANT_TCQ};
    }
    transform_skip: coverpoint block.hdr.ts {bins transform = {0}; bins transform_skip = {1};}
  endgroup

  decode_block_cg decode_blocks = new;

  always @(posedge clk_i) begin
    if (rst_ni && block_valid_i && block_ready_i && block_hdr_en_i)
      decode_blocks.sample(block_i, cfg_i.quant);
  end

  // Follow a coded transform-skip block to its commit
  logic beat;
  logic ts_open_q;
  logic ts_nonzero_q;
  logic ts_open;
  logic ts_nonzero;

  assign beat = block_valid_i && block_ready_i;

  always_comb begin
    ts_open = ts_open_q;
    ts_nonzero = ts_nonzero_q;
    if (beat && block_hdr_en_i) begin
      ts_open = block_i.hdr.ts && !block_i.zero;
      ts_nonzero = 1'b0;
    end
    for (int i = 0; i < 2; i++) begin
      if (beat && level_en_i[i] && level_i[i].level != '0) ts_nonzero = 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_open_q <= 1'b0;
      ts_nonzero_q <= 1'b0;
    end else if (beat) begin
      ts_open_q <= ts_open && !block_commit_i && !block_drop_i;
      ts_nonzero_q <= ts_nonzero;
    end
  end

  decode_ts_block_all_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      beat && block_commit_i && ts_open && !ts_nonzero);

  // Kinds of decode error
  decode_error_in_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_error_i && !field_error_i);
  decode_error_in_field :
  cover property (@(posedge clk_i) disable iff (!rst_ni) field_error_i);
  decode_error_in_residual :
  cover property (@(posedge clk_i) disable iff (!rst_ni) residual_error_i);
  decode_error_byte_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni) end_mismatch_i);
  decode_read_error_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_stop_i);
  decode_write_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_error_i);
  decode_block_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_valid_i && block_ready_i && block_drop_i);

endmodule
