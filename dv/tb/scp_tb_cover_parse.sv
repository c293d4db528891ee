// Cover points of block headers refused for their transform-skip flag

module scp_tb_cover_parse
  import scp_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input chroma_e        chroma_i,
    input logic           ts_en_i,
    input logic           bad_header_i,
    input block_hdr_raw_t header_i
);

  logic shape_ok;
  logic rest_ok;
  logic flagged;
  logic [15:0] stored;

  // Every rule of a good header but those of flags bit 1
  always_comb begin
    shape_ok = header_i.log2w inside {[2 : 6]} && header_i.log2h inside {[2 : 6]};
    stored = 16'(1) << ((header_i.log2w > 5 ? 5 : header_i.log2w) + (header_i.log2h > 5 ? 5 : header_i.log2h));
    rest_ok = shape_ok && header_i.flags[7:2] == '0 && header_i.stored == stored &&
        (chroma_i == CHROMA_400 ? header_i.comp == 8'd0 : header_i.comp <= 8'd2);
    flagged = bad_header_i && rest_ok && header_i.flags[HDR_FLAG_TS];
  end

  ts_header_dimension_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      flagged && ts_en_i && (header_i.log2w == 8'd6 || header_i.log2h == 8'd6));
  ts_header_without_enable :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      flagged && !ts_en_i && header_i.log2w <= 8'd5 && header_i.log2h <= 8'd5);

endmodule
