// Cover points of transform-skip blocks in the encoder

module scp_tb_cover_ts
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

  // Events of the budget walk and the template, from the coding specification
  typedef enum int {
    WalkPassOneFirst,
    WalkPassOneMiddle,
    WalkPassOneLast,
    WalkPassTwo,
    WalkRiceEscape,
    WalkInferredLast,
    WalkLeftFar,
    WalkAbove
  } walk_event_e;

  typedef struct {
    bit          eligible;
    bit          flag;
    bit          chroma;
    int          log2w;
    int          log2h;
    int          qp;
    int          bit_depth;
    quant_e      quant;
    walk_event_e events[$];
  } ts_block_t;

  ts_block_t queue[$];
  ts_block_t current;

  logic [GROUP_WORD_W-1:0] pool[POOL_WORDS];
  bit written[POOL_WORDS];

  // Blocks coded with ts_flag 1. Values come in as sample arguments, because a covergroup of a
  // module with several instances reads the variables of another instance in Verilator.
  covergroup ts_block_cg with function sample (
      int log2w, int log2h, int depth, int qp, quant_e quant
  );
    width: coverpoint log2w {bins w4 = {2}; bins w8 = {3}; bins w16 = {4}; bins w32 = {5};}
    height: coverpoint log2h {bins h4 = {2}; bins h8 = {3}; bins h16 = {4}; bins h32 = {5};}
    shape: cross width, height;
    bit_depth: coverpoint depth {
      bins d8 = {8};
      bins d9 = {9};
      bins d10 = {10};
      bins d11 = {11};
      bins d12 = {12};
      bins d13 = {13};
      bins d14 = {14};
      bins d15 = {15};
    }
    qp_below_floor: coverpoint qp {bins qp0 = {0}; bins qp1 = {1}; bins qp2 = {2}; bins qp3 = {3};}
    quantizer: coverpoint quant {
      bins uniform = {QUANT_UNIFORM}; bins sign_hiding = {QUANT_SDH}; bins tcq = {QUANT_TCQ};
    }
  endgroup

  // Blocks that code ts_flag, with either value
  covergroup ts_flag_cg with function sample (bit ts_flag, bit chroma_block);
    flag: coverpoint ts_flag {bins transform = {0}; bins transform_skip = {1};}
    component: coverpoint chroma_block {bins luma = {0}; bins chroma = {1};}
    flag_component: cross flag, component;
  endgroup

  covergroup ts_walk_cg with function sample (walk_event_e walk_event);
    walk: coverpoint walk_event {
      bins pass1_out_at_first = {WalkPassOneFirst};
      bins pass1_out_in_middle = {WalkPassOneMiddle};
      bins pass1_out_at_last = {WalkPassOneLast};
      bins pass2_out = {WalkPassTwo};
      bins bypass_rice_escape = {WalkRiceEscape};
      bins inferred_last_group = {WalkInferredLast};
      bins left_from_far_group = {WalkLeftFar};
      bins above_from_group_above = {WalkAbove};
    }
  endgroup

  ts_block_cg ts_blocks = new;
  ts_flag_cg ts_flags = new;
  ts_walk_cg ts_walks = new;

  int levels[];

  // Levels of the block in raster order, as the level monitor rebuilds them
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

  function automatic int magnitude(int levels[], int width, int height, int x, int y);
    if (x < 0 || y < 0 || x >= width || y >= height) return 0;
    return (levels[y*width+x] < 0) ? -levels[y*width+x] : levels[y*width+x];
  endfunction

  // Walk the groups in ascending scan order with the budget of 1.75 N context-coded bins
  function automatic void walk(int levels[], int log2w, int log2h, output walk_event_e events[$]);
    int width;
    int height;
    int groups_x;
    int groups_y;
    int group_scan[8][8];
    int xs[16];
    int ys[16];
    int rem;
    int q;
    int gx;
    int gy;
    int dx;
    int dy;
    bit bypass;
    bit any_coded;
    bit stop;
    bit pass1[16];
    events = {};
    width = 1 << log2w;
    height = 1 << log2h;
    groups_x = width / 4;
    groups_y = height / 4;
    for (int g = 0; g < groups_x * groups_y; g++) begin
      diagonal_position(g, groups_x, groups_y, gx, gy);
      group_scan[gx][gy] = g;
    end
    rem = (7 * width * height) >> 2;
    bypass = 1'b0;
    any_coded = 1'b0;
    for (int g = 0; g < groups_x * groups_y; g++) begin
      bit coded;
      diagonal_position(g, groups_x, groups_y, gx, gy);
      coded = 1'b0;
      for (int n = 0; n < 16; n++) begin
        diagonal_position(n, 4, 4, dx, dy);
        xs[n] = 4 * gx + dx;
        ys[n] = 4 * gy + dy;
        if (magnitude(levels, width, height, xs[n], ys[n]) != 0) coded = 1'b1;
      end
      if (g == groups_x * groups_y - 1 && g != 0 && !any_coded) events.push_back(WalkInferredLast);
      if (!coded) continue;
      any_coded = 1'b1;

      // Pass 1, and the neighbours that its contexts read across group edges
      for (int n = 0; n < 16; n++) begin
        q = magnitude(levels, width, height, xs[n], ys[n]);
        pass1[n] = 1'b0;
        if (!bypass && rem >= 4) begin
          pass1[n] = 1'b1;
          rem -= (q == 0) ? 1 : (q == 1) ? 3 : 4;
          if (xs[n] % 4 == 0 && xs[n] > 0 && group_scan[gx-1][gy] <= g - 2 && magnitude(
                  levels, width, height, xs[n] - 1, ys[n]
              ) != 0) begin
            events.push_back(WalkLeftFar);
          end
          if (ys[n] % 4 == 0 && ys[n] > 0 && magnitude(
                  levels, width, height, xs[n], ys[n] - 1
              ) != 0) begin
            events.push_back(WalkAbove);
          end
        end else if (!bypass) begin
          bypass = 1'b1;
          events.push_back(
              (n == 0) ? WalkPassOneFirst : (n == 15) ? WalkPassOneLast : WalkPassOneMiddle);
        end
      end

      // Pass 2 flags, then the levels of the bypass pass
      stop = 1'b0;
      for (int n = 0; n < 16; n++) begin
        q = magnitude(levels, width, height, xs[n], ys[n]);
        if (!pass1[n]) begin
          if (q >= 12) events.push_back(WalkRiceEscape);
          continue;
        end
        if (q < 2) continue;
        if (stop || rem < 4) begin
          if (!stop) events.push_back(WalkPassTwo);
          stop = 1'b1;
          continue;
        end
        rem -= (q > 7) ? 4 : (q > 5) ? 3 : (q > 3) ? 2 : 1;
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (written[i]) written[i] = 1'b0;
      queue.delete();
    end else begin
      // Mirror the level pool
      if (pool_wr_valid_i) begin
        pool[pool_wr_i.addr] = pool_wr_i.levels;
        written[pool_wr_i.addr] = 1'b1;
      end

      // Describe each block as it enters the queue
      if (meta_valid_i && meta_ready_i && !meta_i.no_block) begin
        ts_block_t block;
        block.eligible = meta_i.cbf && cfg_i.ts_en && meta_i.hdr.log2w <= 5 && meta_i.hdr.log2h <= 5;
        block.flag = block.eligible && meta_i.hdr.ts;
        block.chroma = (meta_i.hdr.comp != COMP_Y);
        block.log2w = int'(meta_i.hdr.log2w);
        block.log2h = int'(meta_i.hdr.log2h);
        block.qp = int'(meta_i.qp);
        block.bit_depth = int'(cfg_i.bit_depth);
        block.quant = cfg_i.quant;
        block.events = {};
        if (block.flag) begin
          block_levels(meta_i);
          walk(levels, block.log2w, block.log2h, block.events);
        end
        if (meta_i.cbf) begin
          for (int g = 0; g <= int'(meta_i.last_group); g++) begin
            written[(int'(meta_i.base)+g)%POOL_WORDS] = 1'b0;
          end
        end
        queue.push_back(block);
      end

      // Sample the blocks that are coded, not those of the tail escape
      if (block_start_i && queue.size() != 0) begin
        current = queue.pop_front();
        if (!block_escaped_i && current.eligible) begin
          ts_flags.sample(current.flag, current.chroma);
          if (current.flag) begin
            ts_blocks.sample(current.log2w, current.log2h, current.bit_depth, current.qp,
                             current.quant);
            foreach (current.events[i]) ts_walks.sample(current.events[i]);
          end
        end
      end
    end
  end

endmodule
