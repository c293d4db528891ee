// Encoder level monitor

module scp_tb_enc_monitor
  import scp_pkg::*;
  import scp_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        job_valid_i,
    input logic        job_ready_i,
    input tile_job_t   job_i,
    input logic        pool_wr_valid_i,
    input pool_wr_t    pool_wr_i,
    input logic        meta_valid_i,
    input logic        meta_ready_i,
    input block_meta_t meta_i
);

  logic [GROUP_WORD_W-1:0] pool[POOL_WORDS];
  bit written[POOL_WORDS];
  longint unsigned tile_addr;
  int tile;
  int block;

  // Rebuild one block in raster order. Groups sit in coding order from the base, so group 0
  // is at base plus the last group. A block with cbf 0 takes no pool word, and the word at its
  // base may already belong to the next block.
  function automatic void record_block(block_meta_t meta);
    int size_x;
    int size_y;
    int groups_x;
    int groups_y;
    int group_x;
    int group_y;
    int address;
    int levels[];
    longint key;
    size_x   = 1 << ((meta.hdr.log2w > 5) ? 5 : meta.hdr.log2w);
    size_y   = 1 << ((meta.hdr.log2h > 5) ? 5 : meta.hdr.log2h);
    groups_x = size_x / 4;
    groups_y = size_y / 4;
    levels   = new[size_x * size_y];
    foreach (levels[i]) levels[i] = 0;
    for (int g = 0; meta.cbf && g <= int'(meta.last_group) && g < groups_x * groups_y; g++) begin
      address = (int'(meta.base) + int'(meta.last_group) - g) % POOL_WORDS;
      if (written[address]) begin
        diagonal_position(g, groups_x, groups_y, group_x, group_y);
        for (int n = 0; n < GROUP_COEFS; n++) begin
          levels[(4*group_y+n/4)*size_x+4*group_x+n%4] = int'($signed(pool[address][16*n+:16]));
        end
        written[address] = 1'b0;
      end
    end
    key = block_key(tile_addr, tile, block);
    enc_levels[key] = {};
    foreach (levels[i]) enc_levels[key].push_back(levels[i]);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (written[i]) written[i] = 1'b0;
      block = 0;
    end else begin
      // Take the tile
      if (job_valid_i && job_ready_i) begin
        tile_addr = longint'(job_i.src_addr);
        tile = int'(job_i.tile);
        block = 0;
      end

      // Store pool writes, then close a block whose metadata is taken
      if (pool_wr_valid_i) begin
        pool[pool_wr_i.addr] = pool_wr_i.levels;
        written[pool_wr_i.addr] = 1'b1;
      end
      if (meta_valid_i && meta_ready_i && !meta_i.no_block) begin
        record_block(meta_i);
        block++;
      end
    end
  end

endmodule
