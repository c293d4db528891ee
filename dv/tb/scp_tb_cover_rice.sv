// Cover points of Rice parameters and QP fallback in lossless blocks

module scp_tb_cover_rice
  import scp_pkg::*;
  import scp_tb_pkg::diagonal_position;
(
    input logic        clk_i,
    input logic        rst_ni,
    input frame_cfg_t  cfg_i,
    input logic        pool_wr_valid_i,
    input pool_wr_t    pool_wr_i,
    input logic        meta_valid_i,
    input logic        meta_ready_i,
    input block_meta_t meta_i,
    // A block leaves the queue, coded or through the tail escape
    input logic        block_start_i,
    input logic        block_escaped_i
);

  typedef struct {
    bit lossless;
    bit coded;
    bit after_raise;
    int qp;
    int rice;
    bit pass3_escape;
    bit bypass_escape;
  } ll_block_t;

  ll_block_t queue[$];
  ll_block_t current;
  bit raised;

  logic [GROUP_WORD_W-1:0] pool[POOL_WORDS];
  bit written[POOL_WORDS];
  int levels[];

  // Coded blocks of lossless frames. Values come in as sample arguments, because a covergroup
  // of a module with several instances reads the variables of another instance in Verilator.
  covergroup ll_block_cg with function sample (int rice_value, int qp_value);
    rice: coverpoint rice_value {
      bins mt1 = {1};
      bins mt2 = {2};
      bins mt3 = {3};
      bins mt4 = {4};
      bins mt5 = {5};
      bins mt6 = {6};
      bins mt7 = {7};
      bins mt8 = {8};
    }
    qp: coverpoint qp_value {bins at_floor = {LOSSLESS_QP}; bins above_floor = {[LOSSLESS_QP + 1 : 63]};}
  endgroup

  // A block back at QP 4 after a block of its tile above it
  covergroup ll_fallback_cg with function sample (bit raised_before);
    back_to_floor: coverpoint raised_before {bins after_raise = {1};}
  endgroup

  // Rice escapes (v >> mt of 6 or more) with a Rice parameter above 1
  covergroup ll_escape_cg with function sample (int pass);
    rice_escape: coverpoint pass {bins pass3 = {3}; bins bypass_pass = {5};}
  endgroup

  ll_block_cg ll_blocks = new;
  ll_fallback_cg ll_fallbacks = new;
  ll_escape_cg ll_escapes = new;

  // Levels of the block in raster order, from the mirrored pool
  function automatic void block_levels(block_meta_t meta);
    int width;
    int groups_x;
    int groups_y;
    int group_x;
    int group_y;
    int address;
    width = 1 << meta.hdr.log2w;
    groups_x = width / 4;
    groups_y = (1 << meta.hdr.log2h) / 4;
    levels = new[width << meta.hdr.log2h];
    foreach (levels[i]) levels[i] = 0;
    for (int g = 0; g <= int'(meta.last_group) && g < groups_x * groups_y; g++) begin
      address = (int'(meta.base) + int'(meta.last_group) - g) % POOL_WORDS;
      if (!written[address]) continue;
      diagonal_position(g, groups_x, groups_y, group_x, group_y);
      for (int n = 0; n < GROUP_COEFS; n++) begin
        levels[(4*group_y+n/4)*width+4*group_x+n%4] = int'($signed(pool[address][16*n+:16]));
      end
    end
  endfunction

  function automatic int magnitude(int levels[], int width, int x, int y);
    return (levels[y*width+x] < 0) ? -levels[y*width+x] : levels[y*width+x];
  endfunction

  // Walk the passes of the coding specification and note the Rice escapes of passes 3 and bypass
  function automatic void walk(int levels[], int log2w, int log2h, int rice, output bit pass3_escape,
                               output bit bypass_escape);
    int width;
    int groups_x;
    int groups_y;
    int rem;
    int q;
    int gx;
    int gy;
    int dx;
    int dy;
    int flags;
    bit bypass;
    bit stop;
    bit coded;
    bit pass1[16];
    int xs[16];
    int ys[16];
    pass3_escape = 1'b0;
    bypass_escape = 1'b0;
    width = 1 << log2w;
    groups_x = width / 4;
    groups_y = (1 << log2h) / 4;
    rem = (7 << (log2w + log2h)) >> 2;
    bypass = 1'b0;
    for (int g = 0; g < groups_x * groups_y; g++) begin
      diagonal_position(g, groups_x, groups_y, gx, gy);
      coded = 1'b0;
      for (int n = 0; n < 16; n++) begin
        diagonal_position(n, 4, 4, dx, dy);
        xs[n] = 4 * gx + dx;
        ys[n] = 4 * gy + dy;
        if (magnitude(levels, width, xs[n], ys[n]) != 0) coded = 1'b1;
      end
      if (!coded) continue;

      // Pass 1
      for (int n = 0; n < 16; n++) begin
        q = magnitude(levels, width, xs[n], ys[n]);
        pass1[n] = !bypass && rem >= 4;
        if (pass1[n]) rem -= (q == 0) ? 1 : (q == 1) ? 3 : 4;
        else bypass = 1'b1;
      end

      // Pass 2 flags, the pass-3 remainders and the bypass-pass levels
      stop = 1'b0;
      for (int n = 0; n < 16; n++) begin
        q = magnitude(levels, width, xs[n], ys[n]);
        if (!pass1[n]) begin
          if ((q >> rice) >= 6) bypass_escape = 1'b1;
          continue;
        end
        if (q < 2) continue;
        flags = 0;
        if (!stop && rem >= 4) begin
          flags = (q > 7) ? 4 : (q > 5) ? 3 : (q > 3) ? 2 : 1;
          rem -= flags;
        end else begin
          stop = 1'b1;
        end
        if (flags == 0 && (((q - 2) >> 1) >> rice) >= 6) pass3_escape = 1'b1;
        if (flags == 4 && q > 9 && (((q - 10) >> 1) >> rice) >= 6) pass3_escape = 1'b1;
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (written[i]) written[i] = 1'b0;
      queue.delete();
      raised = 1'b0;
    end else begin
      // Mirror the level pool
      if (pool_wr_valid_i) begin
        pool[pool_wr_i.addr] = pool_wr_i.levels;
        written[pool_wr_i.addr] = 1'b1;
      end

      // Describe each block as it enters the queue
      if (meta_valid_i && meta_ready_i && !meta_i.no_block) begin
        ll_block_t block;
        block.lossless = (cfg_i.quant == QUANT_LOSSLESS);
        block.coded = meta_i.cbf;
        block.qp = int'(meta_i.qp);
        block.rice = int'(ts_rice(1'b1, cfg_i.rice, meta_i.qp));
        block.after_raise = block.lossless && raised && block.qp == LOSSLESS_QP;
        block.pass3_escape = 1'b0;
        block.bypass_escape = 1'b0;
        if (block.lossless && block.qp > LOSSLESS_QP) raised = 1'b1;
        if (block.lossless && meta_i.cbf) begin
          block_levels(meta_i);
          walk(levels, int'(meta_i.hdr.log2w), int'(meta_i.hdr.log2h), block.rice, block.pass3_escape,
               block.bypass_escape);
        end
        if (meta_i.cbf) begin
          for (int g = 0; g <= int'(meta_i.last_group); g++) begin
            written[(int'(meta_i.base)+g)%POOL_WORDS] = 1'b0;
          end
        end
        queue.push_back(block);
      end
      if (meta_valid_i && meta_ready_i && meta_i.tile_last) raised = 1'b0;

      // Sample the blocks that are coded, not those of the tail escape
      if (block_start_i && queue.size() != 0) begin
        current = queue.pop_front();
        if (!block_escaped_i && current.lossless) begin
          if (current.coded) ll_blocks.sample(current.rice, current.qp);
          if (current.after_raise) ll_fallbacks.sample(1'b1);
          if (current.rice > 1 && current.pass3_escape) ll_escapes.sample(3);
          if (current.rice > 1 && current.bypass_escape) ll_escapes.sample(5);
        end
      end
    end
  end

endmodule
