// Transform-skip tests

  localparam int unsigned CTRL_TS_BIT = 7;
  localparam int unsigned TILE_BAD_HEADER = 8'h02;
  localparam int unsigned HDR_VERSION_OFFSET = 4;
  localparam int unsigned HDR_QP_OFFSET = 16;
  localparam int unsigned HDR_ID_OFFSET = 20;
  localparam int unsigned TS_BYTES_PER_SAMPLE = 8;
  localparam int unsigned TS_TABLE_VERSION = 1;

  // Levels of a crafted tile, block by block
  typedef struct {
    int lw;
    int lh;
    int comp;
    bit row_start;
    bit force_coded;
    int levels[$];
  } ts_block_t;
  typedef ts_block_t ts_tile_t[$];

  // Bins of the substream being crafted
  longint unsigned ts_ctx_bins;
  longint unsigned ts_other_bins;

  // Per shape, the block position of every scan index
  int ts_scan_x[int][$];
  int ts_scan_y[int][$];

  // Scan of a transform-skip block, groups and positions both in ascending diagonal order
  function void ts_scan(int lw, int lh, output int key);
    int gx;
    int gy;
    int dx;
    int dy;
    key = 8 * lw + lh;
    if (ts_scan_x.exists(key)) return;
    for (int g = 0; g < (1 << (lw + lh - 4)); g++) begin
      diagonal_position(g, 1 << (lw - 2), 1 << (lh - 2), gx, gy);
      for (int n = 0; n < 16; n++) begin
        diagonal_position(n, 4, 4, dx, dy);
        ts_scan_x[key].push_back(4 * gx + dx);
        ts_scan_y[key].push_back(4 * gy + dy);
      end
    end
  endfunction

  function int ts_level(int levels[$], int lw, int lh, int x, int y);
    if (x < 0 || y < 0 || x >= (1 << lw) || y >= (1 << lh)) return 0;
    return levels[y * (1 << lw) + x];
  endfunction

  function int ts_sign(int value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  function int ts_abs(int value);
    return (value < 0) ? -value : value;
  endfunction

  // Budget walk of one block: context-coded bins that count against the budget, and the
  // scan index of the first bypass-pass position (-1 when there is none)
  function void ts_walk(int levels[$], int lw, int lh, output int budget_bins,
                        output int first_bypass);
    int key;
    int n_all;
    int rem;
    bit bypass;
    bit pass1[16];
    bit stop;
    int q;
    int s;
    ts_scan(lw, lh, key);
    n_all = 1 << (lw + lh);
    rem = (7 * n_all) >> 2;
    bypass = 1'b0;
    budget_bins = 0;
    first_bypass = -1;
    for (int g = 0; g < n_all / 16; g++) begin
      bit coded;
      coded = 1'b0;
      for (int n = 0; n < 16; n++) begin
        s = 16 * g + n;
        if (ts_level(levels, lw, lh, ts_scan_x[key][s], ts_scan_y[key][s]) != 0) coded = 1'b1;
      end
      if (!coded) continue;

      // Pass 1
      for (int n = 0; n < 16; n++) begin
        s = 16 * g + n;
        q = ts_abs(ts_level(levels, lw, lh, ts_scan_x[key][s], ts_scan_y[key][s]));
        pass1[n] = 1'b0;
        if (!bypass && rem >= 4) begin
          pass1[n] = 1'b1;
          rem -= (q == 0) ? 1 : (q == 1) ? 3 : 4;
        end else if (!bypass) begin
          bypass = 1'b1;
          first_bypass = s;
        end
      end

      // Pass 2
      stop = 1'b0;
      for (int n = 0; n < 16; n++) begin
        s = 16 * g + n;
        q = ts_abs(ts_level(levels, lw, lh, ts_scan_x[key][s], ts_scan_y[key][s]));
        if (!pass1[n] || q < 2) continue;
        if (stop || rem < 4) begin
          stop = 1'b1;
          continue;
        end
        rem -= (q > 7) ? 4 : (q > 5) ? 3 : (q > 3) ? 2 : 1;
      end
    end
    budget_bins = ((7 * n_all) >> 2) - rem;
  endfunction

  // Crafted substreams

  function void ts_craft_ctx(int ctx, bit bin);
    craft_ctx(ctx, bin);
    ts_ctx_bins++;
  endfunction

  function void ts_craft_bypass(int bin);
    scp_model_coder_bypass(bin);
    ts_other_bins++;
  endfunction

  function void ts_craft_bits(int unsigned value, int count);
    for (int b = count - 1; b >= 0; b--) ts_craft_bypass(int'((value >> b) & 1));
  endfunction

  function void ts_craft_eg(int unsigned value, int k);
    while (value >= (32'd1 << k)) begin
      ts_craft_bypass(1);
      value -= 32'd1 << k;
      k++;
    end
    ts_craft_bypass(0);
    ts_craft_bits(value, k);
  endfunction

  function void ts_craft_rice(int unsigned value, int m);
    if ((value >> m) < 6) begin
      repeat (value >> m) ts_craft_bypass(1);
      ts_craft_bypass(0);
      ts_craft_bits(value & ((32'd1 << m) - 1), m);
    end else begin
      repeat (6) ts_craft_bypass(1);
      ts_craft_eg(value - (6 << m), m + 1);
    end
  endfunction

  // One block of the transform-skip syntax. A poisoned block writes six Rice ones and 15
  // Exp-Golomb ones at its first pass-3 remainder and stops there; it returns 1 when it did.
  function bit ts_craft_block(ts_block_t block, bit ts_on, bit poison);
    int key;
    int n_all;
    int chroma;
    int rem;
    bit bypass;
    bit any_coded;
    bit coded;
    bit cg[int];
    bit pass1[16];
    int flags[16];
    bit ended[16];
    bit stop;
    int q;
    int s;
    int x;
    int y;
    int gx;
    int gy;
    int u;
    int a;
    int b;
    int v;
    int contexts[4];
    ts_scan(block.lw, block.lh, key);
    n_all = 1 << (block.lw + block.lh);
    chroma = (block.comp != 0);
    contexts = '{CTX_TS_GT3, CTX_TS_GT5, CTX_TS_GT7, CTX_TS_GT9};

    // Header
    scp_model_coder_term(0);
    ts_other_bins++;
    ts_craft_ctx(CTX_ROW_START, block.row_start);
    ts_craft_bits(block.lw - 2, 3);
    ts_craft_bits(block.lh - 2, 3);
    ts_craft_bits(block.comp, 2);
    ts_craft_ctx(CTX_QP_DELTA, 1'b0);
    coded = block.force_coded;
    foreach (block.levels[i]) if (block.levels[i] != 0) coded = 1'b1;
    ts_craft_ctx(CTX_CBF + chroma, coded);
    if (!coded) return 1'b0;
    if (!ts_on || block.lw > 5 || block.lh > 5) begin
      $fatal(1, "TEST FAILED %s seed %0d: a crafted coded block must be a transform-skip block",
             test_name, seed);
    end
    ts_craft_ctx(CTX_TS_FLAG + chroma, 1'b1);

    rem = (7 * n_all) >> 2;
    bypass = 1'b0;
    any_coded = 1'b0;
    for (int g = 0; g < n_all / 16; g++) begin
      diagonal_position(g, 1 << (block.lw - 2), 1 << (block.lh - 2), gx, gy);

      // Coded-group flag
      coded = 1'b0;
      for (int n = 0; n < 16; n++) begin
        s = 16 * g + n;
        if (ts_level(block.levels, block.lw, block.lh, ts_scan_x[key][s], ts_scan_y[key][s]) != 0)
          coded = 1'b1;
      end
      if (g != n_all / 16 - 1 || any_coded) begin
        u = ((gx > 0) ? int'(cg[(gx-1)*64+gy]) : 0) + ((gy > 0) ? int'(cg[gx*64+gy-1]) : 0);
        ts_craft_ctx(CTX_TS_CGF + 3 * chroma + u, coded);
      end else begin
        // The inferred last group is coded even when its levels are all zero
        coded = 1'b1;
      end
      cg[gx*64+gy] = coded;
      any_coded |= coded;
      if (!coded) continue;

      // Pass 1
      for (int n = 0; n < 16; n++) begin
        s = 16 * g + n;
        x = ts_scan_x[key][s];
        y = ts_scan_y[key][s];
        q = ts_level(block.levels, block.lw, block.lh, x, y);
        pass1[n] = 1'b0;
        flags[n] = 0;
        ended[n] = 1'b0;
        if (bypass || rem < 4) begin
          bypass = 1'b1;
          continue;
        end
        pass1[n] = 1'b1;
        a = ts_level(block.levels, block.lw, block.lh, x - 1, y);
        b = ts_level(block.levels, block.lw, block.lh, x, y - 1);
        u = (a != 0) + (b != 0);
        ts_craft_ctx(CTX_TS_SIG + 3 * chroma + u, q != 0);
        rem--;
        if (q == 0) continue;
        a = ts_sign(a);
        b = ts_sign(b);
        v = (a == -b) ? 0 : (a >= 0 && b >= 0) ? 1 : 2;
        ts_craft_ctx(CTX_TS_SIGN + 3 * chroma + v, q < 0);
        ts_craft_ctx(CTX_TS_GT1 + 3 * chroma + u, ts_abs(q) > 1);
        rem -= 2;
        if (ts_abs(q) > 1) begin
          ts_craft_ctx(CTX_TS_PAR + chroma, (ts_abs(q) - 2) & 1);
          rem--;
        end
      end

      // Pass 2
      stop = 1'b0;
      for (int n = 0; n < 16; n++) begin
        s = 16 * g + n;
        q = ts_abs(ts_level(block.levels, block.lw, block.lh, ts_scan_x[key][s], ts_scan_y[key][s]));
        if (!pass1[n] || q < 2) continue;
        if (stop || rem < 4) begin
          stop = 1'b1;
          continue;
        end
        for (int j = 0; j < 4; j++) begin
          bit greater;
          greater = q > 3 + 2 * j;
          ts_craft_ctx(contexts[j] + chroma, greater);
          rem--;
          flags[n] = j + 1;
          if (!greater) begin
            ended[n] = 1'b1;
            break;
          end
        end
      end

      // Pass 3
      for (int n = 0; n < 16; n++) begin
        s = 16 * g + n;
        q = ts_abs(ts_level(block.levels, block.lw, block.lh, ts_scan_x[key][s], ts_scan_y[key][s]));
        if (!pass1[n] || q < 2 || ended[n]) continue;
        if (poison) begin
          repeat (6 + 15) ts_craft_bypass(1);
          return 1'b1;
        end
        ts_craft_rice((q - 2 - 2 * flags[n]) >> 1, 1);
      end

      // Bypass pass
      for (int n = 0; n < 16; n++) begin
        s = 16 * g + n;
        if (pass1[n]) continue;
        q = ts_level(block.levels, block.lw, block.lh, ts_scan_x[key][s], ts_scan_y[key][s]);
        ts_craft_rice(ts_abs(q), 1);
        if (q != 0) ts_craft_bypass(q < 0);
      end
    end
    return 1'b0;
  endfunction

  // Substream of a tile, poisoned at one block or none (-1)
  function void ts_craft_tile(ts_tile_t tile, int bank, int poison_at, ref byte unsigned data[$]);
    bit stopped;
    craft_start(bank);
    stopped = 1'b0;
    foreach (tile[k]) begin
      stopped = ts_craft_block(tile[k], 1'b1, k == poison_at);
      if (stopped) break;
    end
    if (!stopped) ts_other_bins++;
    craft_finish(!stopped, data);
  endfunction

  // Levels of crafted blocks
  typedef enum int {
    TS_LEVELS_OVERLAY,
    TS_LEVELS_SPARSE_ONES,
    TS_LEVELS_DENSE_ONES,
    TS_LEVELS_RANDOM,
    TS_LEVELS_LARGE,
    TS_LEVELS_POISON
  } ts_levels_e;

  function void ts_make_levels(ref int levels[$], input int lw, input int lh, input ts_levels_e kind);
    int width;
    int height;
    int key;
    int palette[4];
    int split;
    bit vertical;
    width = 1 << lw;
    height = 1 << lh;
    levels.delete();
    repeat (width * height) levels.push_back(0);
    ts_scan(lw, lh, key);
    case (kind)
      TS_LEVELS_SPARSE_ONES, TS_LEVELS_DENSE_ONES: begin
        // One or five levels of +-1 in every group
        for (int s = 0; s < width * height; s++) begin
          if ((kind == TS_LEVELS_SPARSE_ONES) ? (s % 16 == 0) : (s % 16 inside {0, 3, 6, 9, 12}))
            levels[ts_scan_y[key][s]*width+ts_scan_x[key][s]] = rng.chance(50) ? 1 : -1;
        end
      end
      TS_LEVELS_RANDOM: begin
        foreach (levels[i]) levels[i] = rng.chance(40) ? int'(rng.between(0, 12)) - 6 : 0;
      end
      TS_LEVELS_LARGE: begin
        foreach (levels[i]) levels[i] = int'(rng.between(0, 65534)) - 32767;
      end
      TS_LEVELS_POISON: begin
        levels[0] = 40;
      end
      default: begin
        // Flat areas and one sharp edge, from a palette of few levels
        foreach (palette[i]) palette[i] = rng.chance(30) ? 0 : int'(rng.between(0, 400)) - 200;
        vertical = rng.chance(50);
        split = rng.below(vertical ? width : height);
        for (int y = 0; y < height; y++) begin
          for (int x = 0; x < width; x++) begin
            levels[y*width+x] = palette[((vertical ? x : y) >= split) ? 1 : 0];
            if (rng.chance(5)) levels[y*width+x] = palette[2+rng.below(2)];
          end
        end
      end
    endcase
  endfunction

  function void ts_add_block(ref ts_tile_t tile, input int lw, input int lh, input int chroma,
                             input ts_levels_e kind);
    ts_block_t block;
    int k;
    k = tile.size();
    block.lw = lw;
    block.lh = lh;
    block.comp = (chroma == 0) ? 0 : (k % 4 < 2) ? 0 : k % 4 - 1;
    block.row_start = (k == 0);
    block.force_coded = 1'b0;
    ts_make_levels(block.levels, lw, lh, kind);
    tile.push_back(block);
  endfunction

  // Tables whose identifiers carry content version 1
  function int unsigned ts_table_id(int bank, int version);
    return (scp_model_table_id(bank) & ~32'h0F00) | (32'(version) << TABLE_VERSION_LSB);
  endfunction

  task ts_tables();
    table_load(0, ts_table_id(0, TS_TABLE_VERSION), 1'b0);
    table_load(1, ts_table_id(1, TS_TABLE_VERSION), 1'b0);
  endtask

  task ts_start();
    fw_start();
    ts_tables();
  endtask

  // Coefficient buffers

  function longint unsigned ts_tile_entry(longint unsigned base, int tile);
    return base + 16 * longint'(tile);
  endfunction

  // Address of every block header of a tile, by walking its data
  function void ts_tile_blocks(longint unsigned base, int tile, ref longint unsigned blocks[$]);
    longint unsigned address;
    int count;
    blocks.delete();
    address = base + longint'(mem_read32(ts_tile_entry(base, tile)));
    count = int'(mem_read32(ts_tile_entry(base, tile) + 8));
    for (int b = 0; b < count; b++) begin
      blocks.push_back(address);
      address += 8 + 2 * longint'(mem_read8(address + 4) | (mem_read8(address + 5) << 8));
    end
  endfunction

  function int ts_read16(longint unsigned address);
    return int'(shortint'({mem_read8(address + 1), mem_read8(address)}));
  endfunction

  function void ts_write16(longint unsigned address, int value);
    poke8(address, 8'(value));
    poke8(address + 1, 8'(value >> 8));
  endfunction

  function void ts_set_flag(longint unsigned header, bit on);
    byte unsigned flags;
    flags = mem_read8(header + 3);
    poke8(header + 3, on ? (flags | 8'h02) : (flags & ~8'h02));
  endfunction

  // Residual samples of one block, in raster order
  function void ts_write_block(longint unsigned header, int samples[$]);
    foreach (samples[i]) ts_write16(header + 8 + 2 * i, samples[i]);
  endfunction

  function int ts_residual_limit(int bit_depth);
    return (bit_depth >= 16) ? 32767 : (1 << bit_depth) - 1;
  endfunction

  // Overlay content: flat areas, sharp edges and few distinct levels, in residual units
  function void ts_overlay_samples(ref int samples[$], input int lw, input int lh,
                                   input int bit_depth);
    int width;
    int height;
    int limit;
    int palette[4];
    int shape;
    int x0;
    int y0;
    int x1;
    int y1;
    int value;
    width = 1 << lw;
    height = 1 << lh;
    limit = ts_residual_limit(bit_depth);
    foreach (palette[i]) begin
      case (rng.below(4))
        0: palette[i] = 0;
        1: palette[i] = int'(rng.between(0, 16)) - 8;
        2: palette[i] = int'(rng.between(0, 2 * (limit >> 2))) - (limit >> 2);
        default: palette[i] = rng.chance(50) ? limit : -limit;
      endcase
    end
    shape = rng.below(4);
    x0 = rng.below(width);
    y0 = rng.below(height);
    x1 = x0 + rng.between(1, width);
    y1 = y0 + rng.between(1, height);
    samples.delete();
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        case (shape)
          0: value = palette[(x >= x0) ? 1 : 0];
          1: value = palette[(y >= y0) ? 1 : 0];
          2: value = palette[(x >= x0 && x < x1 && y >= y0 && y < y1) ? 1 : 0];
          default: value = palette[((x + y) % 5 == 0 || x == x0) ? 2 : 0];
        endcase
        if (rng.chance(3)) value = palette[3];
        samples.push_back(value);
      end
    end
  endfunction

  // Mark a share of the eligible blocks of an encode frame as transform-skip blocks, with
  // overlay content. Returns the number marked.
  function int ts_paint(desc_t desc, int percent, int bit_depth);
    longint unsigned base;
    longint unsigned blocks[$];
    int samples[$];
    int lw;
    int lh;
    int marked;
    base = desc_addr(desc, D_COEF_LO);
    marked = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      ts_tile_blocks(base, t, blocks);
      foreach (blocks[b]) begin
        lw = mem_read8(blocks[b]);
        lh = mem_read8(blocks[b] + 1);
        if (lw > 5 || lh > 5 || !rng.chance(percent)) continue;
        ts_overlay_samples(samples, lw, lh, bit_depth);
        ts_write_block(blocks[b], samples);
        ts_set_flag(blocks[b], 1'b1);
        marked++;
      end
    end
    return marked;
  endfunction

  // A budget of TS_BYTES_PER_SAMPLE bytes a sample for the largest tile, so that no tile
  // escapes on content that the frame generator did not size
  function void ts_budget(ref desc_t desc);
    longint unsigned base;
    longint unsigned need;
    longint unsigned largest;
    int unsigned tiles;
    base = desc_addr(desc, D_COEF_LO);
    tiles = desc_tiles(desc);
    largest = 0;
    for (int t = 0; t < int'(tiles); t++) begin
      need = TS_BYTES_PER_SAMPLE * longint'(mem_read32(ts_tile_entry(base, t) + 12)) +
          64 * longint'(mem_read32(ts_tile_entry(base, t) + 8)) + 256;
      if (need > largest) largest = need;
    end
    largest = (largest + 31) & ~64'd31;
    if (tiles * largest > 64'h0030_0000) largest = (64'h0030_0000 / tiles) & ~64'd31;
    desc[D_BUDGET] = int'(8 * (STREAM_HDR_BYTES + tiles * largest));
  endfunction

  function void ts_enable(ref desc_t desc, input bit on);
    desc[D_CTRL][CTRL_TS_BIT] = on;
  endfunction

  function bit ts_flagged(longint unsigned header);
    byte unsigned flags;
    flags = mem_read8(header + 3);
    return flags[1];
  endfunction

  function int ts_count_flagged(desc_t desc);
    longint unsigned blocks[$];
    int count;
    count = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      ts_tile_blocks(desc_addr(desc, D_COEF_LO), t, blocks);
      foreach (blocks[b]) count += ts_flagged(blocks[b]);
    end
    return count;
  endfunction

  // Blocks that the model codes with ts_flag 1, for a frame not yet run
  function int ts_model_blocks(desc_t desc);
    void'(scp_model_expect(desc, 0));
    return int'(scp_model_result(R_TS_BLOCKS));
  endfunction

  function void ts_expect_coded(desc_t desc);
    int coded;
    coded = ts_model_blocks(desc);
    $display("[tb] the model codes %0d blocks of the frame with ts_flag 1", coded);
    if (coded == 0) fail("the frame has no block coded with ts_flag 1");
  endfunction

  // Overlay frame of the model, with transform skip on. A nonzero percent also flags that share
  // of the remaining eligible blocks with the testbench's own overlay content.
  task ts_frame(input params_t params, input int percent, output desc_t desc, output int marked);
    make_frame(params, 1'b0, desc);
    ts_enable(desc, 1'b1);
    if (percent != 0) begin
      void'(ts_paint(desc, percent, params[P_BIT_DEPTH]));
      ts_budget(desc);
    end
    marked = ts_count_flagged(desc);
  endtask

  function void ts_params(ref params_t params, input int quant, input int chroma);
    base_params(params);
    params[P_QUANT] = quant;
    params[P_CHROMA] = chroma;
    params[P_BIT_DEPTH] = rng.between(8, 15);
    params[P_QP] = rng.chance(80) ? rng.below(48) : rng.between(48, 63);
    params[P_SCALING] = rng.chance(30);
    params[P_BANK] = rng.below(2);
    params[P_ROW_EVERY] = rng.below(3);
    params[P_AMPLITUDE] = rng.chance(70) ? 0 : rng.between(64, 4095);
    pick_tiles(params, 24);
    params[P_SHAPE] = SHAPE_OVERLAY;
    params[P_TS] = 1;
    params[P_TS_SHARE] = rng.between(20, 100);
    params[P_TS_CONTENT] = rng.below(5);
  endfunction

  // Draw overlay frames until the model codes a block of one with ts_flag 1, because at a high
  // QP the few flagged blocks of a small frame can all quantize to zero
  task ts_coded_frame(ref params_t params, input int quant, input int chroma, input int percent,
                      output desc_t desc, output int marked);
    for (int attempt = 0; attempt < 8; attempt++) begin
      ts_params(params, quant, chroma);
      ts_frame(params, percent, desc, marked);
      if (ts_model_blocks(desc) != 0) break;
      $display("[tb] overlay frame at QP %0d codes no block with ts_flag 1, drawn again",
               params[P_QP]);
    end
  endtask

  // Directed content on fixed shapes: the model's frame with transform skip on, whose blocks the
  // test then fills
  function void ts_fixed_params(ref params_t params, input int lw, input int lh, input int tiles,
                                input int blocks);
    ts_params(params, rng.below(3), rng.below(4));
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = lw;
    params[P_LH] = lh;
    params[P_TILE_COLS] = tiles;
    params[P_TILE_ROWS] = 1;
    params[P_BLOCKS] = blocks;
  endfunction

  // Flags a decoded block must carry: its input block was flagged and it has a nonzero level
  function int ts_check_flags(desc_t encoded, desc_t decoded);
    longint unsigned in_blocks[$];
    longint unsigned out_blocks[$];
    int levels[1024];
    int count;
    int reported;
    bit nonzero;
    bit expected;
    bit seen;
    reported = 0;
    for (int t = 0; t < int'(desc_tiles(encoded)); t++) begin
      ts_tile_blocks(desc_addr(encoded, D_COEF_LO), t, in_blocks);
      ts_tile_blocks(desc_addr(decoded, D_COEF_LO), t, out_blocks);
      foreach (out_blocks[b]) begin
        count = scp_model_block_levels(t, b, levels);
        nonzero = 1'b0;
        for (int n = 0; n < count; n++) if (levels[n] != 0) nonzero = 1'b1;
        expected = (b < in_blocks.size()) && ts_flagged(in_blocks[b]) && nonzero;
        seen = ts_flagged(out_blocks[b]);
        if (seen != expected) begin
          report_block(reported, $sformatf(
                       "tile %0d block %0d: decoded header flags bit 1 is %0d, expected %0d", t, b,
                       seen, expected));
        end
        if (scp_model_block_ts(t, b) != int'(expected)) begin
          report_block(reported, $sformatf("tile %0d block %0d: the model's decoded flag is %0d, expected %0d",
                                           t, b, scp_model_block_ts(t, b), expected));
        end
      end
    end
    if (reported == 0) $display("[tb] every decoded block header carries the expected transform-skip flag");
    return reported;
  endfunction

  // Encode on the design, check against the model, decode the design's stream and check the
  // levels, the coefficients and the flags
  task ts_round_trip(input desc_t encoded);
    desc_t decoded;
    logic [31:0] bytes;
    int encode_index;
    int decode_index;
    int unsigned errors_before;
    errors_before = errors;
    encode_index = int'(fw_prod);
    run_frame(encoded, 1'b0);
    ts_check_header(encoded);
    apb_read(REG_LAST_BYTES, bytes);
    decode_of(encoded, decoded);
    $display("[tb] decoding the transform-skip stream just encoded, %0d bytes", bytes);
    decode_index = int'(fw_prod);
    run_frame(decoded, 1'b1);
    errors += check_round_trip(encoded, decoded);
    errors += ts_check_flags(encoded, decoded);
    if (errors != errors_before) report_block_divergence(encoded, encode_index, decoded, decode_index);
  endtask

  // Version and enable byte of an encoded stream's header
  function void ts_check_header(desc_t desc);
    longint unsigned stream;
    bit on;
    stream = desc_addr(desc, D_STREAM_LO);
    on = desc[D_CTRL][CTRL_TS_BIT];
    expect_equal("header version", mem_read8(stream + HDR_VERSION_OFFSET) |
                 (mem_read8(stream + HDR_VERSION_OFFSET + 1) << 8), on ? STREAM_VERSION_TS : STREAM_VERSION);
    expect_equal("header transform-skip byte", mem_read8(stream + HDR_TS_BYTE), on);
  endfunction

  function string ts_quant_name(int quant);
    return (quant == 0) ? string'("uniform") : (quant == 1) ? string'("sign hiding") : string'("TCQ");
  endfunction

  // Tests

  // Overlay frames of every quantizer and chroma format, four to a batch
  task test_ts_enc_frames();
    params_t params;
    desc_t desc;
    desc_t descs[$];
    bit decodes[$];
    int marked;
    ts_start();
    for (int quant = 0; quant < 3; quant++) begin
      for (int chroma = 0; chroma < 4; chroma++) begin
        ts_coded_frame(params, quant, chroma, (chroma == 3) ? 50 : 0, desc, marked);
        $display("[tb] overlay frame: %s, chroma %0d, depth %0d, QP %0d, %0d tiles, %0d blocks flagged",
                 ts_quant_name(quant), chroma, params[P_BIT_DEPTH], params[P_QP], desc_tiles(desc),
                 marked);
        ts_expect_coded(desc);
        descs.push_back(desc);
        decodes.push_back(1'b0);
        if (descs.size() == RING_DEPTH) begin
          run_batch(descs, decodes);
          foreach (descs[i]) ts_check_header(descs[i]);
          descs.delete();
          decodes.delete();
        end
      end
    end

    // The enable with no flagged block
    ts_params(params, rng.below(3), rng.below(4));
    params[P_SHAPE] = SHAPE_RANDOM;
    ts_frame(params, 0, desc, marked);
    $display("[tb] transform skip on, no block flagged");
    run_frame(desc, 1'b0);
    ts_check_header(desc);
  endtask

  // Overlay frames encoded and decoded on the design
  task test_ts_enc_dec();
    params_t params;
    desc_t desc;
    int marked;
    ts_start();
    for (int quant = 0; quant < 3; quant++) begin
      for (int chroma = 0; chroma < 4; chroma++) begin
        ts_coded_frame(params, quant, chroma, 0, desc, marked);
        $display("[tb] overlay round trip: %s, chroma %0d, depth %0d, QP %0d, %0d blocks flagged",
                 ts_quant_name(quant), chroma, params[P_BIT_DEPTH], params[P_QP], marked);
        ts_expect_coded(desc);
        ts_round_trip(desc);
      end
    end
  endtask

  // Overlay streams of the model decoded on the design, with the flag of every block header
  task test_ts_dec_frames();
    params_t params;
    desc_t desc;
    desc_t descs[$];
    bit decodes[$];
    ts_start();
    for (int quant = 0; quant < 3; quant++) begin
      for (int chroma = 0; chroma < 4; chroma++) begin
        ts_params(params, quant, chroma);
        params[P_QP_MODE] = rng.below(2);
        make_frame(params, 1'b1, desc);
        $display("[tb] overlay decode: %s, chroma %0d, depth %0d, QP %0d, %0d tiles", ts_quant_name(quant),
                 chroma, params[P_BIT_DEPTH], params[P_QP], mem_read8(desc_addr(desc, D_STREAM_LO) + 19));
        ts_expect_coded(desc);
        descs.push_back(desc);
        decodes.push_back(1'b1);
        if (descs.size() == RING_DEPTH) begin
          run_batch(descs, decodes);
          descs.delete();
          decodes.delete();
        end
      end
    end

    // The flags of the last frame, against the model's own
    errors += ts_check_model_flags(desc);
  endtask

  // Flags bit 1 of every decoded header against the model's ts_flag of the block
  function int ts_check_model_flags(desc_t desc);
    longint unsigned blocks[$];
    int reported;
    reported = 0;
    for (int t = 0; t < int'(scp_model_result(R_TILES)); t++) begin
      ts_tile_blocks(desc_addr(desc, D_COEF_LO), t, blocks);
      foreach (blocks[b]) begin
        if (int'(ts_flagged(blocks[b])) != scp_model_block_ts(t, b)) begin
          report_block(reported, $sformatf("tile %0d block %0d: flags bit 1 is %0d, the model's ts_flag %0d",
                                           t, b, ts_flagged(blocks[b]), scp_model_block_ts(t, b)));
        end
      end
    end
    if (reported == 0) $display("[tb] %0d transform-skip blocks decoded, every flag as the model's",
                                scp_model_result(R_TS_BLOCKS));
    return reported;
  endfunction

  // Decode frame whose tiles are replaced by crafted transform-skip substreams
  task ts_crafted_frame(input params_t params, input ts_tile_t tiles[$], input int poison_tile,
                        input int poison_block, output desc_t desc);
    longint unsigned stream;
    longint unsigned entry;
    byte unsigned data[$];
    int unsigned cap;
    int unsigned decoded;
    int qp;
    make_frame(params, 1'b1, desc);
    stream = desc_addr(desc, D_STREAM_LO);
    cap = mem_read32(stream + STREAM_CAP_OFFSET);
    qp = mem_read8(stream + HDR_QP_OFFSET);
    poke8(stream + HDR_VERSION_OFFSET, 8'(STREAM_VERSION_TS));
    poke8(stream + HDR_VERSION_OFFSET + 1, 8'(STREAM_VERSION_TS >> 8));
    poke8(stream + HDR_TS_BYTE, 8'd1);
    ts_ctx_bins = 0;
    ts_other_bins = 0;
    foreach (tiles[t]) begin
      ts_craft_tile(tiles[t], params[P_BANK], (t == poison_tile) ? poison_block : -1, data);
      if (data.size() + 4 > cap) begin
        $fatal(1, "TEST FAILED %s seed %0d: %0d crafted bytes do not fit a %0d-byte slot",
               test_name, seed, data.size(), cap);
      end
      replace_substream(stream, t, data);
      decoded = 0;
      foreach (tiles[t][k]) decoded += 8 + 2 * tiles[t][k].levels.size();
      entry = stream + STREAM_INDEX_OFFSET + 32 * t;
      poke32(entry + 8, tiles[t].size());
      poke32(entry + 12, decoded);
      poke8(entry + 16, 8'(qp));
      poke8(entry + 17, 8'(qp));
      poke8(entry + 18, 8'd0);
      poke32(entry + 20, 0);
    end
    desc[D_STREAM_SIZE] = STREAM_HDR_BYTES + mem_read8(stream + 19) * cap;
  endtask

  // Parameters of a crafted frame, whose fixed shapes match the crafted blocks
  function void ts_crafted_params(ref params_t params, input int lw, input int lh, input int tiles,
                                  input int blocks);
    base_params(params);
    params[P_QUANT] = rng.below(3);
    params[P_CHROMA] = rng.below(4);
    params[P_BIT_DEPTH] = rng.between(8, 15);
    params[P_QP] = rng.below(64);
    params[P_SCALING] = rng.chance(50);
    params[P_BANK] = rng.below(2);
    params[P_TILE_COLS] = tiles;
    params[P_TILE_ROWS] = 1;
    params[P_BLOCKS] = blocks;
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = lw;
    params[P_LH] = lh;
    params[P_BUDGET] = 8 * (STREAM_HDR_BYTES + tiles * (blocks * TS_BYTES_PER_SAMPLE * (1 << (lw + lh)) + 512));
  endfunction

  // Equation (5) and the clip, from the coding specification
  function int ts_dequant(int level, int qp);
    int scale[6] = '{40, 45, 51, 57, 64, 72};
    int qp_floor;
    longint value;
    qp_floor = (qp < 4) ? 4 : qp;
    value = ((longint'(scale[qp_floor%6]) << (qp_floor / 6 + 4)) * longint'(level) + 512) >>> 10;
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return int'(value);
  endfunction

  // Compare a decode frame's output with the crafted levels: the blocks a tile wrote, their
  // headers with the flags, and the coefficients of equation (5)
  function int ts_check_crafted(desc_t desc, ts_tile_t tiles[$], int written[$], int qp);
    longint unsigned base;
    longint unsigned blocks[$];
    int reported;
    int value;
    bit coded;
    byte unsigned flags;
    base = desc_addr(desc, D_COEF_LO);
    reported = 0;
    foreach (tiles[t]) begin
      ts_tile_blocks(base, t, blocks);
      if (blocks.size() != written[t]) begin
        report_block(reported, $sformatf("tile %0d: %0d blocks written, expected %0d", t,
                                         blocks.size(), written[t]));
        continue;
      end
      foreach (blocks[b]) begin
        coded = 1'b0;
        foreach (tiles[t][b].levels[n]) if (tiles[t][b].levels[n] != 0) coded = 1'b1;
        flags = {6'd0, coded, tiles[t][b].row_start};
        if (mem_read8(blocks[b]) != tiles[t][b].lw || mem_read8(blocks[b] + 1) != tiles[t][b].lh ||
            mem_read8(blocks[b] + 2) != tiles[t][b].comp || mem_read8(blocks[b] + 3) != flags) begin
          report_block(reported, $sformatf(
                       "tile %0d block %0d: header %0d %0d %0d flags 0x%0h, expected %0d %0d %0d 0x%0h",
                       t, b, mem_read8(blocks[b]), mem_read8(blocks[b] + 1),
                       mem_read8(blocks[b] + 2), mem_read8(blocks[b] + 3), tiles[t][b].lw,
                       tiles[t][b].lh, tiles[t][b].comp, flags));
          continue;
        end
        foreach (tiles[t][b].levels[n]) begin
          value = ts_read16(blocks[b] + 8 + 2 * n);
          if (value != ts_dequant(tiles[t][b].levels[n], qp)) begin
            report_block(reported, $sformatf(
                         "tile %0d block %0d: coefficient %0d is %0d, expected %0d from level %0d",
                         t, b, n, value, ts_dequant(tiles[t][b].levels[n], qp),
                         tiles[t][b].levels[n]));
            break;
          end
        end
      end
    end
    if (reported == 0) $display("[tb] every crafted block decodes to its equation (5) coefficients");
    return reported;
  endfunction

  // The model's decode of a crafted frame against the crafted levels, so that the model and
  // the testbench's coder check each other before the design is compared with either
  function int ts_check_model_crafted(ts_tile_t tiles[$], int written[$], int qp);
    int coefs[1024];
    int count;
    int reported;
    bit coded;
    reported = 0;
    foreach (tiles[t]) begin
      if (scp_model_tile_result(t, T_BLOCKS) != written[t]) begin
        report_block(reported, $sformatf("tile %0d: the model writes %0d blocks, expected %0d", t,
                                         scp_model_tile_result(t, T_BLOCKS), written[t]));
        continue;
      end
      for (int b = 0; b < written[t]; b++) begin
        count = scp_model_block_coefs(t, b, coefs);
        coded = 1'b0;
        foreach (tiles[t][b].levels[n]) if (tiles[t][b].levels[n] != 0) coded = 1'b1;
        if (count != tiles[t][b].levels.size() || scp_model_block_ts(t, b) != int'(coded)) begin
          report_block(reported, $sformatf("tile %0d block %0d: the model decodes %0d coefficients, ts_flag %0d",
                                           t, b, count, scp_model_block_ts(t, b)));
          continue;
        end
        for (int n = 0; n < count; n++) begin
          if (coefs[n] != ts_dequant(tiles[t][b].levels[n], qp)) begin
            report_block(reported, $sformatf(
                         "tile %0d block %0d: the model decodes coefficient %0d as %0d, expected %0d",
                         t, b, n, coefs[n], ts_dequant(tiles[t][b].levels[n], qp)));
            break;
          end
        end
      end
    end
    if (reported == 0) $display("[tb] the model decodes every crafted block as the testbench coded it");
    return reported;
  endfunction

  // Run a crafted decode frame against the model and against the crafted levels
  task ts_crafted_run(input desc_t desc, input ts_tile_t tiles[$], input int written[$]);
    int qp;
    qp = mem_read8(desc_addr(desc, D_STREAM_LO) + HDR_QP_OFFSET);
    run_frame(desc, 1'b1);
    errors += ts_check_model_crafted(tiles, written, qp);
    errors += ts_check_crafted(desc, tiles, written, qp);
  endtask

  // Streams written by the testbench's own transform-skip coder, every shape and several kinds
  // of levels, against equation (5)
  task test_ts_dec_crafted();
    params_t params;
    desc_t desc;
    ts_tile_t tiles[$];
    ts_tile_t tile;
    int written[$];
    ts_levels_e kinds[5] = '{TS_LEVELS_OVERLAY, TS_LEVELS_RANDOM, TS_LEVELS_SPARSE_ONES,
                             TS_LEVELS_DENSE_ONES, TS_LEVELS_LARGE};
    ts_start();
    for (int lw = 2; lw <= 5; lw++) begin
      for (int lh = 2; lh <= 5; lh++) begin
        ts_crafted_params(params, lw, lh, 2, 3);
        tiles.delete();
        written.delete();
        for (int t = 0; t < 2; t++) begin
          tile.delete();
          for (int k = 0; k < 3; k++) ts_add_block(tile, lw, lh, params[P_CHROMA], kinds[rng.below(5)]);

          // Code block 1 of tile 1 with ts_flag 1 and every level 0, which no encoder writes
          if (t == 1) begin
            foreach (tile[1].levels[i]) tile[1].levels[i] = 0;
            tile[1].force_coded = 1'b1;
          end
          tiles.push_back(tile);
          written.push_back(3);
        end
        ts_crafted_frame(params, tiles, -1, -1, desc);
        $display("[tb] crafted transform-skip decode: %0dx%0d, chroma %0d, QP %0d", 1 << lw,
                 1 << lh, params[P_CHROMA], params[P_QP]);
        ts_crafted_run(desc, tiles, written);
      end
    end
  endtask

  // Every transform-skip shape, encoded and decoded on the design
  task test_ts_shapes();
    params_t params;
    desc_t desc;
    int marked;
    ts_start();
    for (int lw = 2; lw <= 5; lw++) begin
      for (int lh = 2; lh <= 5; lh++) begin
        ts_params(params, rng.below(3), rng.below(4));
        params[P_TS_SHARE] = 100;
        params[P_TS_LW] = lw;
        params[P_TS_LH] = lh;
        params[P_TILE_COLS] = 2;
        params[P_TILE_ROWS] = 1;
        params[P_BLOCKS] = 6;
        ts_frame(params, 0, desc, marked);
        $display("[tb] transform-skip shape %0dx%0d: %s, chroma %0d, QP %0d, %0d blocks flagged",
                 1 << lw, 1 << lh, ts_quant_name(params[P_QUANT]), params[P_CHROMA], params[P_QP],
                 marked);
        if (ts_count_shape(desc, lw, lh) == 0) fail($sformatf("no flagged %0dx%0d block", 1 << lw, 1 << lh));
        ts_round_trip(desc);
      end
    end
  endtask

  function int ts_count_shape(desc_t desc, int lw, int lh);
    longint unsigned blocks[$];
    int count;
    count = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      ts_tile_blocks(desc_addr(desc, D_COEF_LO), t, blocks);
      foreach (blocks[b]) begin
        if (ts_flagged(blocks[b]) && mem_read8(blocks[b]) == lw && mem_read8(blocks[b] + 1) == lh) count++;
      end
    end
    return count;
  endfunction

  // Budget out in mid-group: blocks whose budget walk reaches the bypass pass at a position
  // other than the first of a group
  task test_ts_budget_mid();
    params_t params;
    desc_t desc;
    longint unsigned blocks[$];
    int samples[$];
    int budget_bins;
    int first_bypass;
    int mid;
    int shapes[4][2] = '{'{2, 2}, '{3, 3}, '{5, 2}, '{5, 5}};
    ts_tile_t tiles[$];
    ts_tile_t tile;
    int written[$];
    ts_start();
    foreach (shapes[i]) begin
      ts_fixed_params(params, shapes[i][0], shapes[i][1], 1, 6);
      params[P_QP] = rng.below(5);
      params[P_BIT_DEPTH] = 10;
      make_frame(params, 1'b0, desc);

      // At QP 0 to 4 a level equals its sample, so the walk runs on the samples
      ts_tile_blocks(desc_addr(desc, D_COEF_LO), 0, blocks);
      mid = 0;
      foreach (blocks[b]) begin
        for (int attempt = 0; attempt < 200; attempt++) begin
          samples.delete();
          for (int n = 0; n < (1 << (shapes[i][0] + shapes[i][1])); n++) begin
            samples.push_back(rng.chance(70) ? int'(rng.between(0, 6)) - 3 : 0);
          end
          ts_walk(samples, shapes[i][0], shapes[i][1], budget_bins, first_bypass);
          if (first_bypass > 0 && first_bypass % 16 != 0) break;
        end
        if (first_bypass > 0 && first_bypass % 16 != 0) mid++;
        ts_write_block(blocks[b], samples);
        ts_set_flag(blocks[b], 1'b1);
        $display("[tb] block %0d, %0dx%0d: budget out at scan %0d (group %0d, position %0d)", b,
                 1 << shapes[i][0], 1 << shapes[i][1], first_bypass, first_bypass / 16,
                 first_bypass % 16);
      end
      if (mid == 0) fail("no block of the frame runs out of budget in mid-group");
      ts_enable(desc, 1'b1);
      ts_budget(desc);
      ts_round_trip(desc);
      ts_check_mid(desc, shapes[i][0], shapes[i][1]);
    end

    // The same case in a crafted decode stream, against equation (5)
    ts_crafted_params(params, 3, 3, 1, 4);
    tile.delete();
    for (int k = 0; k < 4; k++) begin
      ts_add_block(tile, 3, 3, params[P_CHROMA], TS_LEVELS_RANDOM);
      for (int attempt = 0; attempt < 200; attempt++) begin
        ts_walk(tile[k].levels, 3, 3, budget_bins, first_bypass);
        if (first_bypass > 0 && first_bypass % 16 != 0) break;
        foreach (tile[k].levels[n]) tile[k].levels[n] = rng.chance(80) ? int'(rng.between(0, 8)) - 4 : 0;
      end
      $display("[tb] crafted block %0d: budget out at scan %0d", k, first_bypass);
      if (first_bypass <= 0 || first_bypass % 16 == 0) fail($sformatf("crafted block %0d is not a mid-group case", k));
    end
    tiles.push_back(tile);
    written.push_back(4);
    ts_crafted_frame(params, tiles, -1, -1, desc);
    ts_crafted_run(desc, tiles, written);
  endtask

  // Walk the budget of the model's levels, in case rate control moved a block's QP
  function void ts_check_mid(desc_t desc, int lw, int lh);
    int levels[1024];
    int values[$];
    int count;
    int budget_bins;
    int first_bypass;
    int mid;
    void'(scp_model_expect(desc, 0));
    mid = 0;
    for (int b = 0; b < 65536; b++) begin
      count = scp_model_block_levels(0, b, levels);
      if (count < 0) break;
      values.delete();
      for (int n = 0; n < count; n++) values.push_back(levels[n]);
      ts_walk(values, lw, lh, budget_bins, first_bypass);
      if (first_bypass > 0 && first_bypass % 16 != 0) mid++;
    end
    $display("[tb] %0d blocks of the model's frame run out of budget in mid-group", mid);
    if (mid == 0) fail("no block of the model's frame runs out of budget in mid-group");
  endfunction

  // Bit depth 15 with residual edges at full scale, at QP 0 to 4 and at QP 63
  task test_ts_depth15();
    params_t params;
    desc_t desc;
    longint unsigned in_blocks[$];
    int samples[$];
    int qps[6] = '{0, 1, 2, 3, 4, 63};
    int limit;
    int lw;
    int lh;
    int reported;
    int value;
    int marked;
    ts_start();
    limit = ts_residual_limit(15);
    foreach (qps[i]) begin
      ts_params(params, i % 3, 1 + i % 3);
      params[P_BIT_DEPTH] = 15;
      params[P_QP] = qps[i];
      params[P_SHAPE] = SHAPE_RANDOM;
      params[P_TILE_COLS] = 2;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 6;
      make_frame(params, 1'b0, desc);

      // Edges between +limit and -limit, vertical, horizontal and diagonal
      for (int t = 0; t < 2; t++) begin
        ts_tile_blocks(desc_addr(desc, D_COEF_LO), t, in_blocks);
        foreach (in_blocks[b]) begin
          lw = mem_read8(in_blocks[b]);
          lh = mem_read8(in_blocks[b] + 1);
          if (lw > 5 || lh > 5) continue;
          samples.delete();
          for (int y = 0; y < (1 << lh); y++) begin
            for (int x = 0; x < (1 << lw); x++) begin
              case (b % 3)
                0: value = (x < (1 << lw) / 2) ? limit : -limit;
                1: value = (y < (1 << lh) / 2) ? -limit : limit;
                default: value = (x > y) ? limit : -limit;
              endcase
              samples.push_back(value);
            end
          end
          ts_write_block(in_blocks[b], samples);
          ts_set_flag(in_blocks[b], 1'b1);
        end
      end
      ts_enable(desc, 1'b1);
      ts_budget(desc);
      $display("[tb] bit depth 15, QP %0d, %s: edges of +-%0d", qps[i], ts_quant_name(params[P_QUANT]),
               limit);
      ts_round_trip(desc);

      // At QP 0 to 4 the step is 1, so the decoder must return every sample exactly
      if (qps[i] > 4) continue;
      reported = 0;
      ts_lossless_check(desc, reported);
      if (reported == 0) $display("[tb] every flagged sample decodes to itself at QP %0d", qps[i]);
      errors += reported;
    end

    // The model's case, edges between 32767 and -32768 in every block
    for (int qp = 0; qp < 64; qp += 63) begin
      ts_params(params, rng.below(3), rng.below(4));
      params[P_CASE] = CASE_TS_FULL;
      params[P_QP] = qp;
      ts_frame(params, 0, desc, marked);
      $display("[tb] model case: full-scale edges at bit depth 15, QP %0d, %0d blocks flagged", qp, marked);
      ts_round_trip(desc);
      if (qp != 0) continue;
      reported = 0;
      ts_lossless_check(desc, reported);
      errors += reported;
    end
  endtask

  // Decoded coefficients of the last decode against the samples of the flagged input blocks.
  // Rate control may move a block's QP, so only blocks that the model codes at QP 0 to 4 are
  // compared.
  function void ts_lossless_check(desc_t encoded, ref int reported);
    longint unsigned in_blocks[$];
    longint unsigned out_blocks[$];
    longint unsigned out_base;
    int info[8];
    int stored;
    int checked;
    out_base = REGION_BASE + REGION_BYTES * ((region_next - 1) % NUM_REGIONS);
    checked = 0;
    void'(scp_model_expect(encoded, 0));
    for (int t = 0; t < int'(desc_tiles(encoded)); t++) begin
      ts_tile_blocks(desc_addr(encoded, D_COEF_LO), t, in_blocks);
      ts_tile_blocks(out_base, t, out_blocks);
      if (out_blocks.size() != in_blocks.size()) begin
        report_block(reported, $sformatf("tile %0d: %0d blocks decoded of %0d", t, out_blocks.size(),
                                         in_blocks.size()));
        continue;
      end
      foreach (in_blocks[b]) begin
        if (!ts_flagged(in_blocks[b])) continue;
        if (scp_model_block_info(t, b, info) < 0 || info[B_QP] > 4) continue;
        checked++;
        stored = mem_read8(in_blocks[b] + 4) | (mem_read8(in_blocks[b] + 5) << 8);
        for (int n = 0; n < stored; n++) begin
          if (ts_read16(out_blocks[b] + 8 + 2 * n) != ts_read16(in_blocks[b] + 8 + 2 * n)) begin
            report_block(reported, $sformatf("tile %0d block %0d: sample %0d decodes as %0d, was %0d",
                                             t, b, n, ts_read16(out_blocks[b] + 8 + 2 * n),
                                             ts_read16(in_blocks[b] + 8 + 2 * n)));
            break;
          end
        end
      end
    end
    if (checked == 0 && reported == 0) report_block(reported, "no flagged block is coded at QP 0 to 4");
  endfunction

  // The enable is refused at bit depth 16 and on a bank of content version 0
  task test_ts_desc_errors();
    params_t params;
    desc_t desc;
    logic [31:0] status;
    int marked;
    ts_start();
    for (int k = 0; k < 6; k++) begin
      ts_params(params, rng.below(3), rng.below(4));
      params[P_BANK] = k % 2;
      params[P_TILE_COLS] = 2;
      params[P_TILE_ROWS] = 1;
      case (k)
        0, 1: params[P_BIT_DEPTH] = 16;
        4: params[P_BIT_DEPTH] = 15;
        default: ;
      endcase
      if (k inside {2, 3}) begin
        table_load(k % 2, ts_table_id(k % 2, 0) ^ (rng.below(256) << 12), 1'b0);
      end else if (k == 5) begin
        table_load(1, ts_table_id(1, 15), 1'b0);
      end
      ts_frame(params, 0, desc, marked);
      $display("[tb] transform skip on, bit depth %0d, bank %0d identifier 0x%08h: %s",
               params[P_BIT_DEPTH], params[P_BANK], scp_model_table_id(params[P_BANK]),
               (k < 4) ? string'("descriptor error") : string'("accepted"));
      run_frame(desc, 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("descriptor error bit", status[0], k < 4);
      if (k inside {2, 3}) table_load(k % 2, ts_table_id(k % 2, TS_TABLE_VERSION), 1'b0);
    end

    // The same descriptors without the enable run
    ts_params(params, rng.below(3), rng.below(4));
    params[P_TS] = 0;
    params[P_BIT_DEPTH] = 16;
    make_frame(params, 1'b0, desc);
    $display("[tb] transform skip off at bit depth 16");
    run_frame(desc, 1'b0);
    table_load(0, ts_table_id(0, 0), 1'b0);
    ts_params(params, rng.below(3), rng.below(4));
    params[P_TS] = 0;
    params[P_BANK] = 0;
    make_frame(params, 1'b0, desc);
    $display("[tb] transform skip off on a bank of content version 0");
    run_frame(desc, 1'b0);
    ts_check_header(desc);
  endtask

  // Flagged blocks that are bad headers: a dimension of 64, and the flag without the enable
  task test_ts_bad_header();
    params_t params;
    desc_t desc;
    longint unsigned blocks[$];
    longint unsigned entry;
    int shapes[3][2] = '{'{6, 3}, '{2, 6}, '{6, 6}};
    int bad;
    ts_start();
    for (int k = 0; k < 4; k++) begin
      ts_fixed_params(params, (k < 3) ? shapes[k%3][0] : 3, (k < 3) ? shapes[k%3][1] : 4, 2, 8);
      params[P_TS] = (k < 3);
      make_frame(params, 1'b0, desc);
      bad = rng.between(1, 6);
      ts_tile_blocks(desc_addr(desc, D_COEF_LO), 0, blocks);
      ts_set_flag(blocks[bad], 1'b1);
      ts_enable(desc, k < 3);
      $display("[tb] flagged %0dx%0d block %0d of 8 in tile 0, transform skip %s", 1 << params[P_LW],
               1 << params[P_LH], bad, (k < 3) ? string'("on") : string'("off"));
      ts_budget(desc);
      run_frame(desc, 1'b0);
      ts_check_bad_tile(desc, bad);
    end

    // The model's own cases
    for (int k = 0; k < 2; k++) begin
      ts_params(params, rng.below(3), rng.below(4));
      params[P_CASE] = (k == 0) ? CASE_TS_64 : CASE_TS_OFF;
      make_frame(params, 1'b0, desc);
      $display("[tb] model case: flagged block %s", (k == 0) ? string'("with a 64 dimension") : string'("without the enable"));
      run_frame(desc, 1'b0);
      expect_equal("model tile 0 bad header", scp_model_tile_result(0, T_STATUS) & TILE_BAD_HEADER,
                   TILE_BAD_HEADER);
    end
  endtask

  // Tile 0 ends after its last good block, with the bad header status and no escape
  function void ts_check_bad_tile(desc_t desc, int bad);
    longint unsigned entry;
    entry = desc_addr(desc, D_STREAM_LO) + STREAM_INDEX_OFFSET;
    expect_equal("tile 0 blocks coded", mem_read32(entry + 8), bad);
    expect_equal("tile 0 bad header status", mem_read8(entry + 18) & TILE_BAD_HEADER, TILE_BAD_HEADER);
    expect_equal("tile 0 escaped blocks", mem_read32(entry + 20), 0);
    expect_equal("tile 1 blocks coded", mem_read32(entry + 32 + 8), 8);
  endfunction

  // Finding 15: the left neighbour of a group's first column lies several groups back
  task test_ts_left_neighbour();
    params_t params;
    desc_t desc;
    longint unsigned blocks[$];
    int samples[$];
    int lw;
    ts_start();
    for (int f = 0; f < 4; f++) begin
      lw = (f < 2) ? 3 : 5;
      ts_fixed_params(params, lw, lw, 1, 4);
      params[P_CHROMA] = 1 + rng.below(3);
      params[P_QP] = rng.below(5);
      params[P_BIT_DEPTH] = 10;
      make_frame(params, 1'b0, desc);
      ts_tile_blocks(desc_addr(desc, D_COEF_LO), 0, blocks);

      // Columns on either side of every group edge carry levels that differ by row, so a
      // neighbour taken from another row or group changes the contexts of the edge column
      foreach (blocks[b]) begin
        samples.delete();
        for (int y = 0; y < (1 << lw); y++) begin
          for (int x = 0; x < (1 << lw); x++) begin
            if (f % 2 == 0) samples.push_back((x % 4 == 3) ? (((y * 7 + x + b) % 3) - 1) : 0);
            else samples.push_back((x % 4 == 3 || x % 4 == 0) ? int'(rng.between(0, 2)) - 1 : 0);
          end
        end
        ts_write_block(blocks[b], samples);
        ts_set_flag(blocks[b], 1'b1);
      end
      ts_enable(desc, 1'b1);
      ts_budget(desc);
      $display("[tb] %0dx%0d blocks, levels on the group edge columns, %s pattern", 1 << lw, 1 << lw,
               (f % 2 == 0) ? string'("row-varying") : string'("random"));
      ts_round_trip(desc);
    end
  endtask

  // Decode setup checks of a version 2 stream
  task test_ts_dec_version();
    params_t params;
    desc_t desc;
    ts_tile_t tiles[$];
    ts_tile_t tile;
    int written[$];
    logic [31:0] status;
    longint unsigned stream;
    int unsigned id;
    int expected;
    int corrupts[4] = '{CORRUPT_TS_TABLE, CORRUPT_TS_BYTE, CORRUPT_TS_VERSION, CORRUPT_TS_DEPTH};
    int codes[4] = '{3, 2, 1, 2};
    ts_start();
    for (int k = 0; k < 5; k++) begin
      ts_crafted_params(params, 3, 2, 1, 3);
      if (k == 4) params[P_BIT_DEPTH] = 16;
      tiles.delete();
      written.delete();
      tile.delete();
      for (int b = 0; b < 3; b++) ts_add_block(tile, 3, 2, params[P_CHROMA], TS_LEVELS_OVERLAY);
      tiles.push_back(tile);
      written.push_back((k == 0) ? 3 : 0);
      ts_crafted_frame(params, tiles, -1, -1, desc);
      stream = desc_addr(desc, D_STREAM_LO);
      expected = (k == 0) ? 0 : (k == 1) ? 3 : (k == 3) ? 1 : 2;
      case (k)
        0: $display("[tb] crafted version 2 stream, bank of content version %0d: decodes", TS_TABLE_VERSION);
        1: begin
          // The identifiers agree, and the table has no transform-skip entries
          id = ts_table_id(params[P_BANK], 0) ^ (rng.below(256) << 12);
          table_load(params[P_BANK], id, 1'b0);
          poke32(stream + HDR_ID_OFFSET, id);
          $display("[tb] crafted version 2 stream, identifier 0x%08h of content version 0: check code 3", id);
        end
        2: begin
          poke8(stream + HDR_TS_BYTE, 8'd0);
          $display("[tb] crafted version 2 stream with the enable byte 0: check code 2");
        end
        3: begin
          poke8(stream + HDR_VERSION_OFFSET, 8'd4);
          $display("[tb] crafted version 4 stream: check code 1");
        end
        default: $display("[tb] crafted version 2 stream at bit depth 16: check code 2");
      endcase
      run_frame(desc, 1'b1);
      apb_read(REG_STATUS, status);
      expect_equal("STATUS check code", status[5:2], expected);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("setup check error bit", status[3], k != 0);
      if (k == 0) errors += ts_check_crafted(desc, tiles, written, mem_read8(stream + HDR_QP_OFFSET));
      if (k == 1) table_load(params[P_BANK], ts_table_id(params[P_BANK], TS_TABLE_VERSION), 1'b0);
    end

    // The model's overlay streams with the same faults
    foreach (corrupts[i]) begin
      ts_params(params, rng.below(3), rng.below(4));
      params[P_CORRUPT] = corrupts[i];
      params[P_CORRUPT_SEED] = int'(rng.next());
      make_frame(params, 1'b1, desc);
      if (corrupts[i] == CORRUPT_TS_TABLE) begin
        apb_write((params[P_BANK] == 0) ? REG_TABLE_ID0 : REG_TABLE_ID1, scp_model_table_id(params[P_BANK]));
      end
      $display("[tb] model overlay stream, corruption %0d: check code %0d", corrupts[i], codes[i]);
      run_frame(desc, 1'b1);
      apb_read(REG_STATUS, status);
      expect_equal("STATUS check code", status[5:2], codes[i]);
      if (corrupts[i] == CORRUPT_TS_TABLE) ts_tables();
    end
  endtask

  // A reload of the idle bank while overlay tiles drain, then an overlay frame on it
  task test_ts_busy_bank();
    params_t params;
    desc_t first;
    desc_t second;
    int first_index;
    int second_index;
    int marked;
    int mismatches;
    logic [31:0] value;
    logic [31:0] previous;
    ts_start();
    vif.min_latency = 100;
    ts_params(params, rng.below(3), 2);
    params[P_BANK] = 0;
    params[P_TILE_COLS] = num_lanes;
    params[P_TILE_ROWS] = 2;
    params[P_BLOCKS] = 12;
    params[P_TS_SHARE] = 100;
    params[P_TS_LW] = 5;
    params[P_TS_LH] = 4;
    ts_frame(params, 0, first, marked);
    fw_submit(first, first_index);
    print_frame("encode", first, first_index);

    // Bank 0 belongs to the running frame
    apb_read(REG_TABLE0 + 13'(4 * CTX_TS_SIGN), previous);
    apb_write_expect(REG_TABLE0 + 13'(4 * CTX_TS_SIGN), ~previous, 1'b1);
    apb_read_check(REG_TABLE0 + 13'(4 * CTX_TS_SIGN), previous);

    // Reload bank 1 with random words while the tiles drain
    table_load(1, ts_table_id(1, rng.between(1, 15)) ^ (seed << 12), 1'b1);
    apb_read(REG_STATUS, value);
    if (!value[0]) fail("the first frame ended before the reload finished, so no tile drained during it");

    ts_params(params, rng.below(3), rng.below(4));
    params[P_BANK] = 1;
    params[P_TILE_COLS] = 2;
    ts_frame(params, 0, second, marked);
    fw_submit(second, second_index);
    print_frame("encode", second, second_index);
    fw_wait_complete(2);
    mismatches = check_frame(first, first_index, 1'b0);
    if (mismatches != 0) fail($sformatf("first frame: %0d mismatches", mismatches));
    mismatches = check_frame(second, second_index, 1'b0);
    if (mismatches != 0) fail($sformatf("second frame: %0d mismatches", mismatches));
    check_last_registers(1'b0);
    vif.min_latency = 1;

    // The reloaded table through a full round trip
    ts_params(params, rng.below(3), rng.below(4));
    params[P_BANK] = 1;
    ts_frame(params, 0, second, marked);
    ts_round_trip(second);
  endtask

  // Reset in mid overlay frame, an access in the first cycle after reset, then clean frames
  task test_ts_reset_mid();
    params_t params;
    desc_t desc;
    desc_t decoded;
    int index;
    int marked;
    logic [31:0] data;
    bit slverr;
    int unsigned id;
    ts_start();
    for (int r = 0; r < 3; r++) begin
      ts_params(params, r, rng.below(4));
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 8;
      params[P_TS_SHARE] = 100;
      ts_frame(params, 0, desc, marked);
      if (r == 2) begin
        // The design's own stream is the decode frame that the reset cuts
        run_frame(desc, 1'b0);
        decode_of(desc, decoded);
        desc = decoded;
      end
      vif.min_latency = 100;
      fw_submit(desc, index);
      print_frame((r == 2) ? string'("decode") : string'("encode"), desc, index);
      repeat (rng.between(100, 600)) @(posedge vif.clk);
      for (int c = 0; c < 20000 && vif.outstanding < 3 && !vif.irq; c++) @(posedge vif.clk);
      if (vif.irq) fail("the frame completed before the reset");
      $display("[tb] reset with %0d AXI transactions outstanding", vif.outstanding);

      // The first access starts in the first cycle after the release
      reset_assert();
      repeat (rng.between(1, 6)) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      id = ts_table_id(0, TS_TABLE_VERSION) ^ (r << 12);
      apb_access(1'b1, REG_TABLE_ID0, id, 4'hF, data, slverr);
      expect_equal("PSLVERR of the first access after reset", slverr, 0);
      scp_model_set_table_id(0, id);
      apb_read_check(REG_TABLE_ID0, id);
      fw_prod = 0;
      fw_complete = 0;
      fw_irq_seen = '0;
      vif.min_latency = 1;
      apb_read_check(REG_COMPLETE, 32'h0);
      apb_read_check(REG_RING_PROD, 32'h0);
      apb_read_check(REG_IRQ_ENABLE, 32'h0);
      fw_start();
      ts_tables();

      ts_params(params, rng.below(3), rng.below(4));
      ts_frame(params, 0, desc, marked);
      $display("[tb] clean overlay frame after the reset");
      ts_round_trip(desc);
    end
  endtask

  // A corrupt and a truncated transform-skip substream stop their tiles, and the blocks before
  // them are written
  task test_ts_dec_corrupt();
    params_t params;
    desc_t desc;
    ts_tile_t tiles[$];
    ts_tile_t tile;
    int written[$];
    int bad;
    longint unsigned entry;
    int unsigned bytes;
    ts_start();
    for (int f = 0; f < 4; f++) begin
      ts_crafted_params(params, 4, 4, 3, 6);
      bad = rng.between(1, 4);
      tiles.delete();
      written.delete();
      for (int t = 0; t < 3; t++) begin
        tile.delete();
        for (int k = 0; k < 6; k++) begin
          ts_add_block(tile, 4, 4, params[P_CHROMA],
                       (t == 1 && k == bad && f % 2 == 0) ? TS_LEVELS_POISON : TS_LEVELS_RANDOM);
        end
        tiles.push_back(tile);
        written.push_back((t == 1) ? bad : 6);
      end
      ts_crafted_frame(params, tiles, (f % 2 == 0) ? 1 : -1, bad, desc);
      entry = desc_addr(desc, D_STREAM_LO) + STREAM_INDEX_OFFSET + 32;
      if (f % 2 == 1) begin
        // Cut tile 1 inside block 'bad', well before its end
        bytes = mem_read32(entry + 4);
        poke32(entry + 4, ts_cut_point(tiles[1], params[P_BANK], bad));
        $display("[tb] tile 1 cut from %0d to %0d bytes, inside block %0d", bytes,
                 mem_read32(entry + 4), bad);
      end else begin
        $display("[tb] tile 1 block %0d has a Rice escape with 15 Exp-Golomb ones", bad);
      end

      void'(scp_model_expect(desc, 0));
      expect_equal("model tile 1 decode error", scp_model_tile_result(1, T_STATUS) & TILE_DECODE_ERR,
                   TILE_DECODE_ERR);
      expect_equal("model tile 1 blocks written", scp_model_tile_result(1, T_BLOCKS), bad);
      ts_crafted_run(desc, tiles, written);
      check_tile_status(desc, 1, TILE_DECODE_ERR);
    end

    // The model's byte flips and truncations on overlay streams
    for (int f = 0; f < 4; f++) begin
      ts_params(params, rng.below(3), rng.below(4));
      params[P_CORRUPT] = (f % 2 == 0) ? CORRUPT_FLIP : CORRUPT_TRUNCATE;
      params[P_CORRUPT_SEED] = int'(rng.next());
      make_frame(params, 1'b1, desc);
      $display("[tb] model overlay stream, corruption %0d", params[P_CORRUPT]);
      run_frame(desc, 1'b1);
    end
  endtask

  // Substream bytes that end inside a block: the bytes emitted by the end of the block before
  // it, plus half the bytes of the block itself
  function int unsigned ts_cut_point(ts_tile_t tile, int bank, int block);
    int unsigned emitted;
    craft_start(bank);
    for (int k = 0; k < block; k++) void'(ts_craft_block(tile[k], 1'b1, 1'b0));
    emitted = scp_model_coder_bytes();
    void'(ts_craft_block(tile[block], 1'b1, 1'b0));
    return emitted + (scp_model_coder_bytes() - emitted) / 2;
  endfunction

  // Rates on the dense transform-skip frame, reported and not held to a target
  task test_ts_throughput();
    params_t params;
    desc_t encoded;
    desc_t decoded;
    ts_start();
    vif.min_latency = 150;
    vif.max_latency = 150;
    vif.ready_percent = 100;
    vif.gap_percent = 0;
    base_params(params);
    params[P_SHAPE] = SHAPE_TS_DENSE;
    params[P_TS] = 1;
    params[P_TILE_COLS] = num_lanes;
    params[P_TILE_ROWS] = 1;
    params[P_BLOCKS] = THROUGHPUT_BLOCKS;
    make_frame(params, 1'b0, encoded);
    clear_perf();
    $display("[tb] %0d tiles of %0d dense transform-skip blocks (%0d flagged), AXI latency %0d cycles",
             num_lanes, THROUGHPUT_BLOCKS, ts_count_flagged(encoded), vif.min_latency);
    run_frame(encoded, 1'b0);
    decode_of(encoded, decoded);
    run_frame(decoded, 1'b1);
    $display("[tb] the model decodes %0d context-coded and %0d bypass bins", scp_model_result(R_CTX_BINS),
             scp_model_result(R_BYPASS_BINS));
    errors += check_round_trip(encoded, decoded);
    ts_report_rates();
  endtask

  // Rates of every lane, with the bins of its tile in the model's decode
  function void ts_report_rates();
    $display("[tb] lane  quantizer coefs/counted  coder bins/counted  decoder bins/counted (no targets)  tile bins: all, context-coded, bypass, ts blocks");
    for (int i = 0; i < int'(num_lanes); i++) begin
      $display("[tb] %4d %22.3f %19.3f %21.3f %14d %8d %8d %6d", i, ratio(vif.q_stored[i], vif.q_counted[i]),
               ratio(vif.c_bins[i], vif.c_counted[i]), ratio(vif.d_bins[i], vif.d_counted[i]),
               scp_model_tile_result(i, T_BINS), scp_model_tile_result(i, T_CTX_BINS),
               scp_model_tile_result(i, T_BYPASS_BINS), scp_model_tile_result(i, T_TS_BLOCKS));
      if (vif.q_stored[i] == 0 || vif.c_bins[i] == 0 || vif.d_bins[i] == 0) begin
        fail($sformatf("lane %0d did no work, so not every lane was busy", i));
      end
    end
    if (!vif.counted_present) fail("the design has no counted-cycle ports, so no rate can be measured");
  endfunction

  // Quantizer rate of every lane over its counted cycles and over its tile time, from its first
  // coefficient to its last, against the target. Lanes left idle by a small frame are named.
  function void ts_quant_rates(string label);
    longint unsigned span;
    real counted;
    real tile;
    $display("[tb] %s: lane  coefficients  counted  coefs/counted  tile cycles  coefs/tile cycle", label);
    for (int i = 0; i < int'(num_lanes); i++) begin
      if (vif.q_stored[i] == 0 || vif.q_first[i] == 0) begin
        $display("[tb] %s: %4d idle", label, i);
        continue;
      end
      span = vif.q_last[i] - vif.q_first[i] + 1;
      counted = ratio(vif.q_stored[i], vif.q_counted[i]);
      tile = ratio(vif.q_stored[i], span);
      $display("[tb] %s: %4d %13d %8d %14.3f %12d %17.3f  %s", label, i, vif.q_stored[i],
               vif.q_counted[i], counted, span, tile,
               (counted >= TARGET_QUANT && tile >= TARGET_QUANT) ? "1.8 met"
               : (counted >= TARGET_QUANT) ? "1.8 met counted, missed in tile time" : "1.8 missed");
    end
  endfunction

  // Dense QP-4 TCQ frame of one tile a lane, with every other block flagged as a transform-skip
  // block when alternate is set. A flagged block keeps its coefficients as residual samples.
  task ts_tcq_dense_frame(input bit alternate, input bit light, output desc_t desc,
                          output int flagged);
    params_t params;
    longint unsigned blocks[$];
    base_params(params);
    params[P_SHAPE] = SHAPE_DENSE;
    params[P_QP] = 4;
    params[P_BIT_DEPTH] = 10;
    params[P_CHROMA] = 2;
    params[P_QUANT] = QUANT_TCQ;
    params[P_TILE_COLS] = num_lanes;
    params[P_TILE_ROWS] = 1;
    params[P_BLOCKS] = THROUGHPUT_BLOCKS;
    make_frame(params, 1'b0, desc);
    desc[D_CTRL][5:4] = 2'(QUANT_TCQ);
    flagged = 0;
    ts_enable(desc, alternate);
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      ts_tile_blocks(desc_addr(desc, D_COEF_LO), t, blocks);
      foreach (blocks[b]) begin
        bit ts;
        ts = alternate && b % 2 == 0 && mem_read8(blocks[b]) <= 5 && mem_read8(blocks[b] + 1) <= 5;
        if (light) ts_light_block(blocks[b], ts);
        if (!ts) continue;
        ts_set_flag(blocks[b], 1'b1);
        flagged++;
      end
    end
    ts_budget(desc);
  endtask

  // Light content, so that the coder keeps up with the quantizer: a trellis block holds one
  // coefficient at the end of its stored area, which makes it walk every group, and a
  // transform-skip block one small sample a group, which codes every group
  function void ts_light_block(longint unsigned header, bit ts);
    int width;
    int height;
    int samples[$];
    width = 1 << mem_read8(header);
    height = 1 << mem_read8(header + 1);
    if (width > 32) width = 32;
    if (height > 32) height = 32;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        if (ts) samples.push_back((x % 4 == 0 && y % 4 == 0) ? 3 : 0);
        else samples.push_back((x == width - 1 && y == height - 1) ? 2000 : 0);
      end
    end
    ts_write_block(header, samples);
  endfunction

  // Quantizer rate of TCQ tiles with transform-skip blocks: the TCQ overlay frames of
  // ts_enc_frames one at a time, then dense tiles of trellis blocks alone and alternating with
  // transform-skip blocks. Only a stream that differs from the model fails the test.
  task test_ts_tcq_rate();
    params_t params;
    desc_t desc;
    int marked;
    int flagged;
    ts_start();
    vif.min_latency = 150;
    vif.max_latency = 150;
    vif.ready_percent = 100;
    vif.gap_percent = 0;
    $display("[tb] target: %.1f coefficients a cycle for the quantizer of every lane", TARGET_QUANT);

    // Overlay frames
    for (int chroma = 0; chroma < 4; chroma++) begin
      ts_coded_frame(params, QUANT_TCQ, chroma, (chroma == 3) ? 50 : 0, desc, marked);
      $display("[tb] TCQ overlay frame: chroma %0d, depth %0d, QP %0d, %0d tiles, %0d blocks flagged",
               chroma, params[P_BIT_DEPTH], params[P_QP], desc_tiles(desc), marked);
      ts_expect_coded(desc);
      clear_perf();
      run_frame(desc, 1'b0);
      ts_check_header(desc);
      ts_quant_rates($sformatf("overlay chroma %0d", chroma));
    end

    // Tiles of the dense frame's shapes
    for (int light = 0; light < 2; light++) begin
      for (int alternate = 0; alternate < 2; alternate++) begin
        string label;
        label = {light ? "light " : "dense ", alternate ? "alternating" : "trellis alone"};
        ts_tcq_dense_frame(alternate, light, desc, flagged);
        $display("[tb] %s: %0d TCQ tiles of %0d blocks, %0d flagged as transform-skip blocks",
                 label, num_lanes, THROUGHPUT_BLOCKS, flagged);
        if (alternate) ts_expect_coded(desc);
        clear_perf();
        run_frame(desc, 1'b0);
        $display("[tb] escaped blocks: %0d", scp_model_result(R_ESCAPED));
        ts_quant_rates(label);
        for (int i = 0; i < int'(num_lanes); i++) begin
          $display("[tb] %s: lane %0d coder %.3f bins a counted cycle", label, i,
                   ratio(vif.c_bins[i], vif.c_counted[i]));
        end
      end
    end
  endtask

  // One context-coded bin a cycle on transform-skip bins. Two crafted frames differ only in
  // the number of +-1 levels of their groups, so every bin they add is a context-coded
  // transform-skip bin (sign and gt1), and neither has a bypass-pass position or a pass-3
  // remainder. The decoder's counted cycles may grow by at most one cycle per added bin, plus
  // 1/32 of them for the reads of the longer substream.
  task test_ts_dec_bin_rate();
    params_t params;
    desc_t desc;
    ts_tile_t tiles[$];
    ts_tile_t tile;
    int written[$];
    int budget_bins;
    int first_bypass;
    longint unsigned ctx[2];
    longint unsigned other[2];
    longint unsigned cycles[2];
    longint unsigned decoded_bins[2];
    longint unsigned added;
    longint unsigned allowed;
    int frame_seed;
    ts_start();
    vif.min_latency = 150;
    vif.max_latency = 150;
    vif.ready_percent = 100;
    vif.gap_percent = 0;
    frame_seed = int'(rng.next() | 1);
    for (int f = 0; f < 2; f++) begin
      ts_crafted_params(params, 5, 5, num_lanes, 4);
      params[P_SEED] = frame_seed;
      params[P_CHROMA] = 2;
      params[P_QP] = 30;
      params[P_BANK] = 0;
      tiles.delete();
      written.delete();
      for (int t = 0; t < int'(num_lanes); t++) begin
        tile.delete();
        for (int k = 0; k < 4; k++) begin
          ts_add_block(tile, 5, 5, 2, (f == 0) ? TS_LEVELS_SPARSE_ONES : TS_LEVELS_DENSE_ONES);
          ts_walk(tile[k].levels, 5, 5, budget_bins, first_bypass);
          if (first_bypass >= 0) fail($sformatf("tile %0d block %0d has bypass-pass positions", t, k));
        end
        tiles.push_back(tile);
        written.push_back(4);
      end
      ts_crafted_frame(params, tiles, -1, -1, desc);
      ctx[f] = ts_ctx_bins;
      other[f] = ts_other_bins;
      clear_perf();
      ts_crafted_run(desc, tiles, written);
      cycles[f] = 0;
      decoded_bins[f] = 0;
      for (int i = 0; i < int'(num_lanes); i++) begin
        cycles[f] += vif.d_counted[i];
        decoded_bins[f] += vif.d_bins[i];
      end
      $display("[tb] %s frame: %0d context-coded and %0d other bins crafted, %0d bins decoded in %0d counted cycles",
               (f == 0) ? string'("sparse") : string'("dense"), ctx[f], other[f], decoded_bins[f],
               cycles[f]);
      expect_equal("model context-coded bins", scp_model_result(R_CTX_BINS), ctx[f]);
      if (decoded_bins[f] < ctx[f]) begin
        fail($sformatf("the decoder lanes count %0d bins, fewer than the %0d context-coded bins of the frame",
                       decoded_bins[f], ctx[f]));
      end
    end
    if (!vif.counted_present) fail("the design has no perf_d_counted, so the decoder cannot be timed");
    expect_equal("bypass and terminate bins of both frames", other[1], other[0]);
    added = ctx[1] - ctx[0];
    allowed = added + added / 32;
    $display("[tb] %0d context-coded bins added, %0d counted cycles added, at most %0d allowed",
             added, longint'(cycles[1]) - longint'(cycles[0]), allowed);
    if (cycles[1] > cycles[0] + allowed) begin
      fail($sformatf("the decoder took %0d cycles for %0d added context-coded transform-skip bins",
                     cycles[1] - cycles[0], added));
    end
  endtask

  // Title card

  // Content bits of every tile against its samples, with neither rate control nor cap check
  function void ts_title_rate(desc_t desc);
    real rate;
    scp_model_set_option(OPT_RATE_CONTROL, 0);
    scp_model_set_option(OPT_CAP_CHECK, 0);
    void'(scp_model_expect(desc, 0));
    for (int t = 0; t < int'(scp_model_result(R_TILES)); t++) begin
      rate = 8.0 * real'(scp_model_tile_result(t, T_BYTES)) / real'(scp_model_tile_result(t, T_COEFS));
      $display("[tb] tile %0d: %0d samples, content at %.3f bits a sample", t,
               scp_model_tile_result(t, T_COEFS), rate);
      if (rate < 0.25 || rate > 0.75) fail($sformatf("tile %0d content is not about half a bit a sample", t));
    end
    scp_model_set_option(OPT_RATE_CONTROL, 1);
    scp_model_set_option(OPT_CAP_CHECK, 1);
  endfunction

  // Bits of every coded transform-skip block of the model's last frame against its bound, and
  // the shapes seen
  function void ts_title_bounds(desc_t desc, ref int small_blocks, ref int large_blocks);
    int info[8];
    longint previous;
    longint bits;
    real worst;
    int over;
    worst = 0.0;
    over = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      previous = 0;
      for (int b = 0; scp_model_block_info(t, b, info) >= 0 && info[B_ESCAPED] == 0; b++) begin
        bits = longint'(info[B_BITPOS]) - previous;
        previous = longint'(info[B_BITPOS]);
        if (scp_model_block_ts(t, b) == 0) continue;
        if (info[B_LW] == 5 && info[B_LH] == 5) large_blocks++;
        else small_blocks++;
        if (real'(bits) / real'(info[B_WBOUND]) > worst) worst = real'(bits) / real'(info[B_WBOUND]);
        if (bits > longint'(info[B_WBOUND])) begin
          over++;
          fail($sformatf("tile %0d block %0d codes %0d bits, above its bound %0d", t, b, bits,
                         info[B_WBOUND]));
        end
      end
    end
    $display("[tb] %0d transform-skip blocks of 32x32 and %0d smaller, largest bits/W %.3f, %0d above W",
             large_blocks, small_blocks, worst, over);
  endfunction

  // 1080p-like overlay tiles: 32x32 blocks of zero residual, stray samples and rules, and lines
  // of text in 16x16 and 8x8 blocks, at about half a bit a sample with a cap of one bit a
  // sample. No tile may escape, while the bound over all groups makes the model escape.
  task test_ts_title_card();
    params_t params;
    desc_t desc;
    int small_blocks;
    int large_blocks;
    longint unsigned escaped;
    ts_start();
    for (int frame = 0; frame < 2; frame++) begin
      base_params(params);
      params[P_CASE] = CASE_TITLE_CARD;
      params[P_QUANT] = rng.below(3);
      params[P_CHROMA] = rng.below(4);
      params[P_BANK] = rng.below(2);
      params[P_TILE_COLS] = 2;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 64;
      params[P_ROW_EVERY] = 8;
      make_frame(params, 1'b0, desc);
      ts_title_rate(desc);
      $display("[tb] title card %0d: %s, chroma %0d, cap %0d bytes a tile", frame,
               ts_quant_name(params[P_QUANT]), params[P_CHROMA], scp_model_result(R_CAP));

      // The bound over all groups escapes on this frame
      scp_model_set_option(OPT_TS_BOUND_ALL, 1);
      void'(scp_model_expect(desc, 0));
      escaped = longint'(scp_model_result(R_ESCAPED));
      scp_model_set_option(OPT_TS_BOUND_ALL, 0);
      $display("[tb] with the bound over all groups, %0d blocks escape", escaped);
      if (escaped == 0) fail("the bound over all groups lets every block of the frame through");

      // The bound over coded groups does not
      void'(scp_model_expect(desc, 0));
      if (scp_model_result(R_ESCAPED) != 0) begin
        fail($sformatf("%0d blocks escape with the bound over coded groups", scp_model_result(R_ESCAPED)));
      end
      small_blocks = 0;
      large_blocks = 0;
      ts_title_bounds(desc, small_blocks, large_blocks);
      if (small_blocks == 0 || large_blocks == 0) fail("the frame lacks 32x32 or smaller transform-skip blocks");

      ts_round_trip(desc);
    end
  endtask

  // Tail escape among transform-skip blocks

  localparam int unsigned TS_ESCAPE_ATTEMPTS = 8;
  localparam int unsigned TS_ESCAPE_SHARES = 6;
  localparam int TsEscapeShare[TS_ESCAPE_SHARES] = '{8, 6, 10, 4, 12, 3};

  // Blocks of each tile that the model codes with ts_flag 1, with neither rate control nor the
  // cap check, and the coded size of each tile in that run
  function void ts_open_run(desc_t desc, ref bit open_ts[int][int], ref longint unsigned sizes[$]);
    desc_t open_desc;
    open_desc = desc;
    desc_set_budget(open_desc, BUDGET_LIMIT);
    rate_options(1'b0);
    void'(scp_model_expect(open_desc, 0));
    open_ts.delete();
    sizes.delete();
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      sizes.push_back(longint'(scp_model_tile_result(t, T_BYTES)));
      for (int b = 0; scp_model_block_ts(t, b) >= 0; b++) open_ts[t][b] = (scp_model_block_ts(t, b) == 1);
    end
    rate_options(1'b1);
  endfunction

  // First tile of the model's last run that escapes after a block coded with ts_flag 1 and
  // before a flagged block that holds a nonzero level when coded in full, or -1
  function int ts_escape_tile(desc_t desc, bit open_ts[int][int], output int first, output int coded_before,
                              output int flagged_after);
    longint unsigned blocks[$];
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      first = first_escape(t);
      if (first <= 0) continue;
      ts_tile_blocks(desc_addr(desc, D_COEF_LO), t, blocks);
      coded_before = 0;
      flagged_after = 0;
      foreach (blocks[b]) begin
        if (b < first && scp_model_block_ts(t, b) == 1) coded_before++;
        if (b >= first && ts_flagged(blocks[b]) && open_ts[t].exists(b) && open_ts[t][b]) flagged_after++;
      end
      if (coded_before != 0 && flagged_after != 0) return t;
    end
    return -1;
  endfunction

  // Decoded header of every escaped flagged block has flags bit 1 clear
  function int ts_check_escaped_flags(desc_t encoded, desc_t decoded, int encode_index);
    longint unsigned in_blocks[$];
    longint unsigned out_blocks[$];
    int info[8];
    int flagged;
    int faults;
    void'(scp_model_expect(encoded, encode_index));
    flagged = 0;
    faults = 0;
    for (int t = 0; t < int'(desc_tiles(encoded)); t++) begin
      ts_tile_blocks(desc_addr(encoded, D_COEF_LO), t, in_blocks);
      ts_tile_blocks(desc_addr(decoded, D_COEF_LO), t, out_blocks);
      foreach (in_blocks[b]) begin
        if (scp_model_block_info(t, b, info) < 0 || info[B_ESCAPED] == 0 || !ts_flagged(in_blocks[b])) continue;
        flagged++;
        if (b >= out_blocks.size()) begin
          fail($sformatf("tile %0d block %0d: escaped block not written", t, b));
          faults++;
        end else if (ts_flagged(out_blocks[b])) begin
          fail($sformatf("tile %0d block %0d: escaped block decoded with flags bit 1 set", t, b));
          faults++;
        end
      end
    end
    $display("[tb] %0d flagged blocks escaped, %0d decoded with a wrong header", flagged, faults);
    if (flagged == 0) fail("no flagged block escaped");
    return faults;
  endfunction

  // Overlay tiles whose cap is a share of their coded size, so that they escape between
  // transform-skip blocks, in each quantizer mode
  task test_ts_escape();
    params_t params;
    desc_t desc;
    desc_t decoded;
    bit open_ts[int][int];
    longint unsigned sizes[$];
    int unsigned cap;
    int encode_index;
    int tile;
    int first;
    int coded_before;
    int flagged_after;
    bit found;
    rate_options(1'b1);
    ts_start();
    for (int quant = 0; quant < 3; quant++) begin
      found = 1'b0;
      for (int attempt = 0; attempt < TS_ESCAPE_ATTEMPTS && !found; attempt++) begin
        ts_params(params, quant, rng.below(4));
        params[P_QP] = rng.between(4, 30);
        params[P_TILE_COLS] = rng.between(1, 3);
        params[P_TILE_ROWS] = 1;
        params[P_BLOCKS] = rng.between(24, 40);
        params[P_TS_SHARE] = rng.between(40, 70);
        params[P_ROW_EVERY] = rng.between(1, 4);
        make_frame(params, 1'b0, desc);
        ts_enable(desc, 1'b1);
        ts_open_run(desc, open_ts, sizes);

        // Try caps at shares of each tile's coded size, in sixteenths
        for (int s = 0; s < TS_ESCAPE_SHARES && !found; s++) begin
          for (int t = 0; t < sizes.size() && !found; t++) begin
            cap = int'(((longint'(TsEscapeShare[s]) * (sizes[t] + 4)) / 16) & ~64'd31);
            if (cap < smallest_cap(desc)) cap = smallest_cap(desc);
            desc_set_budget(desc, budget_for_cap(desc, cap));
            void'(scp_model_expect(desc, 0));
            tile = ts_escape_tile(desc, open_ts, first, coded_before, flagged_after);
            found = (tile >= 0);
          end
        end
      end
      if (!found) begin
        fail($sformatf("%s: no frame escapes between transform-skip blocks", ts_quant_name(quant)));
        continue;
      end
      $display("[tb] %s, depth %0d, QP %0d: cap %0d bytes, tile %0d of %0d escapes at block %0d of %0d, %0d coded transform-skip blocks before, %0d flagged after",
               ts_quant_name(quant), params[P_BIT_DEPTH], params[P_QP], cap, tile, desc_tiles(desc), first,
               scp_model_tile_result(tile, T_BLOCKS), coded_before, flagged_after);
      $display("[tb] tile %0d: %0d bytes with its length in a cap of %0d, %0d bytes when coded in full",
               tile, scp_model_tile_result(tile, T_BYTES) + 4, cap, sizes[tile] + 4);

      // Encode, check the limits and decode on the design
      encode_index = int'(fw_prod);
      run_frame(desc, 1'b0);
      ts_check_header(desc);
      check_rate_limits(desc, encode_index);
      decode_of(desc, decoded);
      $display("[tb] decoding the stream just encoded");
      run_frame(decoded, 1'b1);
      errors += check_escaped_zero(desc, encode_index, decoded);
      errors += ts_check_escaped_flags(desc, decoded, encode_index);
      errors += ts_check_flags(desc, decoded);
    end
  endtask
