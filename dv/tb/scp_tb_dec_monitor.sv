// Decoder output monitor

module scp_tb_dec_monitor
  import scp_pkg::*;
  import scp_tb_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      job_valid_i,
    input logic      job_ready_i,
    input tile_job_t job_i,
    input logic      bw_item_valid_i,
    input logic      bw_item_ready_i,
    input bw_item_t  bw_item_i
);

  longint unsigned tile_addr;
  int tile;
  int block;
  longint key;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block = -1;
    end else begin
      // Take the tile
      if (job_valid_i && job_ready_i) begin
        tile_addr = longint'(job_i.dst_addr);
        tile = int'(job_i.tile);
        block = -1;
      end

      // Start a block at its header and collect four coefficients a data item
      if (bw_item_valid_i && bw_item_ready_i) begin
        case (bw_item_i.kind)
          BW_ITEM_HEADER: begin
            block++;
            key = block_key(tile_addr, tile, block);
            dec_coefs[key] = {};
          end
          BW_ITEM_DATA: begin
            if (block >= 0) begin
              for (int k = 0; k < 4; k++) begin
                dec_coefs[key].push_back(int'($signed(bw_item_i.data[16*k+:16])));
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

endmodule
