// Decode error order at bad beats

  localparam int SWEEP_KINDS = 9;
  localparam int SWEEP_ROUNDS = 6;
  localparam int SWEEP_STEER_TRIES = 64;
  localparam int SWEEP_PLACEMENTS = 3;
  localparam int unsigned SWEEP_LIMIT = 32768;
  localparam int unsigned SWEEP_LEVEL_MOST = 65535;

  // Context map of the coding specification
  localparam int SWEEP_CTX_SIG = 0;
  localparam int SWEEP_CTX_GT1 = 128;
  localparam int SWEEP_CTX_PAR = 160;
  localparam int SWEEP_CTX_GT3 = 192;
  localparam int SWEEP_CTX_LAST_X = 256;
  localparam int SWEEP_CTX_LAST_Y = 279;
  localparam int SWEEP_CTX_CGF = 302;
  localparam int SWEEP_CTX_CBF = 306;
  localparam int SWEEP_CTX_ROW_START = 308;
  localparam int SWEEP_CTX_QP_DELTA = 309;

  localparam int SweepGroupIdx[32] = '{0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
                                       8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9};
  localparam int SweepMinInGroup[10] = '{0, 1, 2, 3, 4, 6, 8, 12, 16, 24};
  localparam int SweepLastOffset[5] = '{0, 3, 6, 10, 15};
  localparam int SweepLastShift[5] = '{0, 1, 1, 1, 1};

  // Decode errors of the coding specification, one of them in each frame
  typedef enum int {
    SWEEP_LEVEL_LIMIT,
    SWEEP_LEVEL_HIDDEN,
    SWEEP_LEVEL_OVER,
    SWEEP_WIDTH,
    SWEEP_HEIGHT,
    SWEEP_SIZE,
    SWEEP_COMPONENT,
    SWEEP_QP_PREFIX,
    SWEEP_QP_RANGE
  } sweep_kind_e;

  typedef struct {
    int lw;
    int lh;
    int comp;
    bit row_start;
    int qp;
    int levels[$];
  } sweep_block_t;

  // Error of the frame being built, and the encoder bit positions that place it
  sweep_kind_e sweep_kind;
  int sweep_position;
  int sweep_group;
  int sweep_field;
  bit sweep_armed;
  longint sweep_deciding;
  longint sweep_ends[$];

  // Outcomes of every case, as the rule gives them and as the design gave them
  int sweep_cases;
  int sweep_rule_decode;
  int sweep_rule_read;
  int sweep_seen_decode;
  int sweep_seen_read;
  int sweep_seen_other;
  int sweep_model_wrong;
  int sweep_design_wrong;

  function string sweep_kind_name(sweep_kind_e kind);
    case (kind)
      SWEEP_LEVEL_LIMIT: return "level 32768 with sign bin 0";
      SWEEP_LEVEL_HIDDEN: return "level 32768 with a hidden positive sign";
      SWEEP_LEVEL_OVER: return "level above 32768";
      SWEEP_WIDTH: return "lw - 2 above 4";
      SWEEP_HEIGHT: return "lh - 2 above 4";
      SWEEP_SIZE: return "block larger than the remaining decoded bytes";
      SWEEP_COMPONENT: return "bad component";
      SWEEP_QP_PREFIX: return "QP change prefix of six ones";
      default: return "block QP out of range";
    endcase
  endfunction

  // Record the deciding bin once, in the block that carries the error
  function void sweep_mark();
    if (sweep_armed && sweep_deciding < 0) sweep_deciding = scp_model_coder_bitpos();
  endfunction

  function int sweep_abs(int value);
    return (value < 0) ? -value : value;
  endfunction

  function int sweep_tcq_next(int state, int parity);
    case (state)
      0: return parity[0] ? 2 : 0;
      1: return parity[0] ? 0 : 2;
      2: return parity[0] ? 3 : 1;
      default: return parity[0] ? 1 : 3;
    endcase
  endfunction

  function int sweep_rice_param(int sum);
    if (sum < 7) return 0;
    if (sum < 14) return 1;
    if (sum < 28) return 2;
    return 3;
  endfunction

  // Partial level of pass 1, sig + gt1 + par + 2 gt3
  function int sweep_partial(int magnitude);
    return (magnitude <= 3) ? magnitude : 4 + (magnitude & 1);
  endfunction

  // Rice code whose Exp-Golomb part keeps to 14 ones
  function void sweep_rice(int unsigned value, int m);
    int unsigned rest;
    int k;
    int ones;
    if ((value >> m) < 6) begin
      craft_ones(int'(value >> m));
      scp_model_coder_bypass(0);
      craft_bits(value & ((32'd1 << m) - 1), m);
      return;
    end
    craft_ones(6);
    rest = value - (32'd6 << m);
    k = m + 1;
    ones = 0;
    while (rest >= (32'd1 << k)) begin
      rest -= 32'd1 << k;
      k++;
      ones++;
    end
    if (ones > 14) begin
      $fatal(1, "TEST FAILED %s seed %0d: Rice value %0d needs %0d ones", test_name, seed, value,
             ones);
    end
    craft_eg(value - (32'd6 << m), m + 1);
  endfunction

  function void sweep_last_prefix(int value, int dim, int l, int base, bit chroma);
    int c_max;
    int prefix;
    int offset;
    int shift;
    c_max = SweepGroupIdx[dim-1];
    prefix = SweepGroupIdx[value];
    offset = chroma ? 20 : SweepLastOffset[l-2];
    shift = chroma ? ((l - 2 < 2) ? l - 2 : 2) : SweepLastShift[l-2];
    for (int i = 0; i < prefix; i++) craft_ctx(base + offset + (i >> shift), 1'b1);
    if (prefix < c_max) craft_ctx(base + offset + (prefix >> shift), 1'b0);
  endfunction

  function void sweep_last_suffix(int value);
    int prefix;
    prefix = SweepGroupIdx[value];
    if (prefix > 3) craft_bits(value - SweepMinInGroup[prefix], (prefix >> 1) - 1);
  endfunction

  // Template sums of a position: partial levels, their nonzero count and full magnitudes
  function void sweep_template(sweep_block_t block, int x, int y, output int partial,
                               output int nonzero, output int total);
    int dx[5] = '{1, 2, 0, 0, 1};
    int dy[5] = '{0, 0, 1, 2, 1};
    int ws;
    int hs;
    int magnitude;
    ws = 1 << block.lw;
    hs = 1 << block.lh;
    partial = 0;
    nonzero = 0;
    total = 0;
    for (int i = 0; i < 5; i++) begin
      if (x + dx[i] >= ws || y + dy[i] >= hs) continue;
      magnitude = sweep_abs(block.levels[(y+dy[i])*ws+x+dx[i]]);
      partial += sweep_partial(magnitude);
      nonzero += (magnitude != 0);
      total += magnitude;
    end
  endfunction

  // Raster index of every scan index of a block
  function void sweep_scan(int lw, int lh, ref int raster[$]);
    int inner_x[16];
    int inner_y[16];
    int gx;
    int gy;
    raster.delete();
    for (int n = 0; n < 16; n++) diagonal_position(n, 4, 4, inner_x[n], inner_y[n]);
    for (int g = 0; g < (1 << (lw + lh - 4)); g++) begin
      diagonal_position(g, 1 << (lw - 2), 1 << (lh - 2), gx, gy);
      for (int n = 0; n < 16; n++) begin
        raster.push_back((4 * gy + inner_y[n]) * (1 << lw) + 4 * gx + inner_x[n]);
      end
    end
  endfunction

  // Residual groups of a transform block, from the coding specification
  function void sweep_residual(sweep_block_t block, int quant);
    int raster[$];
    bit coded_group[int];
    int pass1[$];
    int pass3[$];
    int ws;
    int groups;
    int last;
    int rem;
    int state;
    bit in_pass3;
    bit chroma;
    int start;
    int gx;
    int gy;
    int first_nonzero;
    int last_nonzero;
    bit sig_seen;
    int index;
    int magnitude;
    int x;
    int y;
    int d;
    int partial;
    int nonzero;
    int total;
    int offset;
    int m;
    int pos0;
    bit any;
    ws = 1 << block.lw;
    chroma = (block.comp != 0);
    sweep_scan(block.lw, block.lh, raster);
    groups = raster.size() / 16;
    last = -1;
    foreach (raster[s]) if (block.levels[raster[s]] != 0) last = s;

    // Last position
    x = raster[last] % ws;
    y = raster[last] / ws;
    sweep_last_prefix(x, ws, block.lw, SWEEP_CTX_LAST_X, chroma);
    sweep_last_prefix(y, 1 << block.lh, block.lh, SWEEP_CTX_LAST_Y, chroma);
    sweep_last_suffix(x);
    sweep_last_suffix(y);

    rem = (7 * raster.size()) >> 2;
    state = 0;
    in_pass3 = 1'b0;
    for (int g = last / 16; g >= 0; g--) begin
      start = (g == last / 16) ? last % 16 : 15;
      gx = (raster[16*g] % ws) / 4;
      gy = (raster[16*g] / ws) / 4;

      // Coded-group flag
      any = 1'b0;
      for (int n = 0; n < 16; n++) any |= (block.levels[raster[16*g+n]] != 0);
      if (g > 0 && g < last / 16) begin
        offset = int'((coded_group.exists(64 * (gx + 1) + gy) && coded_group[64*(gx+1)+gy]) ||
                      (coded_group.exists(64 * gx + gy + 1) && coded_group[64*gx+gy+1]));
        craft_ctx(SWEEP_CTX_CGF + 2 * chroma + offset, any);
      end else begin
        any = 1'b1;
      end
      coded_group[64*gx+gy] = any;
      if (!any) begin
        if (quant == 2) repeat (16) state = sweep_tcq_next(state, 0);
        continue;
      end

      // Pass 1
      pass1.delete();
      pass3.delete();
      sig_seen = 1'b0;
      for (int n = start; n >= 0; n--) begin
        index = raster[16*g+n];
        magnitude = sweep_abs(block.levels[index]);
        if (in_pass3 || rem < 4) begin
          in_pass3 = 1'b1;
          pass3.push_back(n);
          continue;
        end
        x = index % ws;
        y = index / ws;
        d = x + y;
        sweep_template(block, x, y, partial, nonzero, total);
        if (16 * g + n != last && !(n == 0 && g > 0 && g < last / 16 && !sig_seen)) begin
          offset = (partial + 1) >> 1;
          if (offset > 3) offset = 3;
          if (chroma) begin
            offset = 36 + 8 * ((state > 1) ? state - 1 : 0) + offset + ((d < 2) ? 4 : 0);
          end else begin
            offset = 12 * ((state > 1) ? state - 1 : 0) + offset + ((d < 2) ? 8 : (d < 5) ? 4 : 0);
          end
          craft_ctx(SWEEP_CTX_SIG + offset, magnitude != 0);
          rem--;
        end
        sig_seen |= (magnitude != 0);
        if (magnitude != 0) begin
          offset = partial - nonzero;
          if (offset > 4) offset = 4;
          if (16 * g + n == last) offset = 0;
          else if (chroma) offset += (d == 0) ? 6 : 1;
          else offset += (d == 0) ? 16 : (d < 3) ? 11 : (d < 10) ? 6 : 1;
          if (chroma) offset += 21;
          craft_ctx(SWEEP_CTX_GT1 + offset, magnitude > 1);
          rem--;
          if (magnitude > 1) begin
            craft_ctx(SWEEP_CTX_PAR + offset, magnitude[0]);
            craft_ctx(SWEEP_CTX_GT3 + offset, magnitude > 3);
            rem -= 2;
          end
        end
        if (quant == 2) state = sweep_tcq_next(state, magnitude & 1);
        pass1.push_back(n);
      end

      // Pass 2
      foreach (pass1[i]) begin
        index = raster[16*g+pass1[i]];
        magnitude = sweep_abs(block.levels[index]);
        if (magnitude < 4) continue;
        sweep_template(block, index % ws, index / ws, partial, nonzero, total);
        sweep_rice((magnitude - 4) >> 1, sweep_rice_param(total - 20));
        if (sweep_kind == SWEEP_LEVEL_OVER && index == sweep_position) sweep_mark();
      end

      // Pass 3
      foreach (pass3[i]) begin
        index = raster[16*g+pass3[i]];
        magnitude = sweep_abs(block.levels[index]);
        sweep_template(block, index % ws, index / ws, partial, nonzero, total);
        m = sweep_rice_param(total);
        pos0 = ((state < 2) ? 1 : 2) << m;
        sweep_rice((magnitude == 0) ? pos0 : (magnitude <= pos0) ? magnitude - 1 : magnitude, m);
        if (sweep_kind == SWEEP_LEVEL_OVER && index == sweep_position) sweep_mark();
        if (quant == 2) state = sweep_tcq_next(state, magnitude & 1);
      end

      // Signs, with the hidden one of sign hiding left out
      first_nonzero = -1;
      last_nonzero = -1;
      for (int n = 0; n < 16; n++) begin
        if (block.levels[raster[16*g+n]] == 0) continue;
        if (first_nonzero < 0) first_nonzero = n;
        last_nonzero = n;
      end
      for (int n = start; n >= 0; n--) begin
        index = raster[16*g+n];
        if (block.levels[index] == 0) continue;
        if (quant == 1 && last_nonzero - first_nonzero > 3 && n == first_nonzero) continue;
        scp_model_coder_bypass(int'(block.levels[index] < 0));
        if (sweep_kind == SWEEP_LEVEL_LIMIT && index == sweep_position) sweep_mark();
      end
      if (sweep_kind == SWEEP_LEVEL_HIDDEN && g == sweep_group) sweep_mark();
    end
  endfunction

  // One block, with the frame's error when armed
  function void sweep_code_block(sweep_block_t block, int previous_qp, int quant, bit armed);
    int field;
    int delta;
    bit coded;
    sweep_armed = armed;

    // Header fields
    scp_model_coder_term(0);
    craft_ctx(SWEEP_CTX_ROW_START, block.row_start);
    field = (armed && sweep_kind == SWEEP_WIDTH) ? sweep_field : block.lw - 2;
    craft_bits(field, 3);
    if (sweep_kind == SWEEP_WIDTH) sweep_mark();
    field = (armed && sweep_kind == SWEEP_HEIGHT) ? sweep_field : block.lh - 2;
    craft_bits(field, 3);
    if (sweep_kind inside {SWEEP_HEIGHT, SWEEP_SIZE}) sweep_mark();
    field = (armed && sweep_kind == SWEEP_COMPONENT) ? sweep_field : block.comp;
    craft_bits(field, 2);
    if (sweep_kind == SWEEP_COMPONENT) sweep_mark();

    // QP change
    if (armed && sweep_kind == SWEEP_QP_PREFIX) begin
      craft_ctx(SWEEP_CTX_QP_DELTA, 1'b1);
      scp_model_coder_bypass(sweep_field);
      craft_ones(6);
      sweep_mark();
      scp_model_coder_bypass(0);
      craft_bits(0, 6);
    end else begin
      delta = (armed && sweep_kind == SWEEP_QP_RANGE) ? sweep_field : block.qp - previous_qp;
      craft_ctx(SWEEP_CTX_QP_DELTA, delta != 0);
      if (delta != 0) begin
        scp_model_coder_bypass(int'(delta < 0));
        craft_eg(sweep_abs(delta) - 1, 0);
        if (sweep_kind == SWEEP_QP_RANGE) sweep_mark();
      end
    end

    // Residual
    coded = 1'b0;
    foreach (block.levels[i]) coded |= (block.levels[i] != 0);
    craft_ctx(SWEEP_CTX_CBF + (block.comp != 0), coded);
    if (coded) sweep_residual(block, quant);
    sweep_armed = 1'b0;
  endfunction

  // Substream of a tile whose block error_block carries the error (none when -1)
  function void sweep_code_tile(sweep_block_t blocks[$], int initial_qp, int quant, int bank,
                                int error_block, ref byte unsigned data[$]);
    int previous_qp;
    craft_start(bank);
    sweep_deciding = -1;
    sweep_ends.delete();
    previous_qp = initial_qp;
    foreach (blocks[k]) begin
      sweep_code_block(blocks[k], previous_qp, quant, k == error_block);
      sweep_ends.push_back(scp_model_coder_bitpos());
      previous_qp = blocks[k].qp;
    end
    scp_model_coder_term(1);
    scp_model_coder_flush();
    data.delete();
    for (int i = 0; i < scp_model_coder_bytes(); i++) data.push_back(8'(scp_model_coder_byte(i)));
  endfunction

  // Blocks of 4x4 to 16x16 quantized by the model from random coefficients
  function void sweep_make_blocks(int count, int quant, int chroma, int initial_qp, int bit_depth,
                                  ref sweep_block_t blocks[$]);
    int cfg[8];
    int weights[64];
    int coefs[1024];
    int levels[1024];
    int residuals[1024];
    int qp;
    int amplitude;
    int density;
    int limit;
    int x;
    int y;
    sweep_block_t block;
    foreach (weights[i]) weights[i] = 16;
    blocks.delete();
    qp = initial_qp;
    for (int k = 0; k < count; k++) begin
      block.lw = rng.between(2, 4);
      block.lh = rng.between(2, 4);
      block.comp = (chroma == 0 || rng.chance(50)) ? 0 : rng.between(1, 2);
      block.row_start = rng.chance(25);
      if (rng.chance(40)) begin
        qp = qp + int'(rng.between(0, 16)) - 8;
        qp = (qp < 0) ? 0 : (qp > 63) ? 63 : qp;
      end
      block.qp = qp;

      // Coefficients falling off away from DC
      amplitude = 1 << rng.between(3, 12);
      density = rng.between(20, 100);
      for (int i = 0; i < (1 << (block.lw + block.lh)); i++) begin
        x = i % (1 << block.lw);
        y = i / (1 << block.lw);
        limit = amplitude >> ((x + y) / 2);
        coefs[i] = (limit > 0 && rng.chance(density)) ? int'(rng.below(2 * limit + 1)) - limit : 0;
      end
      cfg = '{block.lw, block.lh, qp, bit_depth, quant, 0, block.comp, int'(block.row_start)};
      if (scp_model_quantize(cfg, weights, coefs, levels, residuals) == -2) begin
        $fatal(1, "TEST FAILED %s seed %0d: the model refused a quantizer setting", test_name,
               seed);
      end
      block.levels.delete();
      for (int i = 0; i < (1 << (block.lw + block.lh)); i++) block.levels.push_back(levels[i]);
      blocks.push_back(block);
    end
  endfunction

  // Sign of a level at a raster index is hidden by sign hiding
  function bit sweep_hidden(sweep_block_t block, int index);
    int raster[$];
    int first_nonzero;
    int last_nonzero;
    int at;
    sweep_scan(block.lw, block.lh, raster);
    foreach (raster[s]) if (raster[s] == index) at = s;
    first_nonzero = -1;
    last_nonzero = -1;
    for (int n = 0; n < 16; n++) begin
      if (block.levels[raster[16*(at/16)+n]] == 0) continue;
      if (first_nonzero < 0) first_nonzero = n;
      last_nonzero = n;
    end
    return last_nonzero - first_nonzero > 3 && at % 16 == first_nonzero;
  endfunction

  // Nonzero level of the block at random, or any position when there is none
  function int sweep_pick(sweep_block_t block);
    int nonzero[$];
    foreach (block.levels[i]) if (block.levels[i] != 0) nonzero.push_back(i);
    if (nonzero.size() == 0) return int'(rng.below(block.levels.size()));
    return nonzero[rng.below(nonzero.size())];
  endfunction

  // Put the frame's error into its block
  function void sweep_inject(ref sweep_block_t block, input int quant, input int chroma,
                             input int previous_qp);
    int raster[$];
    int first;
    int last;
    int sum;
    int at;
    sweep_position = -1;
    sweep_group = -1;
    sweep_field = 0;
    case (sweep_kind)
      SWEEP_LEVEL_LIMIT: begin
        sweep_position = sweep_pick(block);
        sum = block.levels[sweep_position];
        block.levels[sweep_position] = SWEEP_LIMIT;

        // Move a hidden sign to the largest position of its group, whose sign is coded
        if (quant == 1 && sweep_hidden(block, sweep_position)) begin
          sweep_scan(block.lw, block.lh, raster);
          foreach (raster[s]) if (raster[s] == sweep_position) at = s;
          block.levels[sweep_position] = sum;
          for (int n = 0; n < 16; n++) begin
            if (block.levels[raster[16*(at/16)+n]] != 0) sweep_position = raster[16*(at/16)+n];
          end
          block.levels[sweep_position] = SWEEP_LIMIT;
        end
      end
      SWEEP_LEVEL_HIDDEN: begin
        // Clear the group below f, put 32768 at f and make the group's sum even
        sweep_scan(block.lw, block.lh, raster);
        sweep_group = rng.below(raster.size() / 16);
        first = rng.between(0, 11);
        last = rng.between(first + 4, 15);
        for (int n = 0; n < first; n++) block.levels[raster[16*sweep_group+n]] = 0;
        sweep_position = raster[16*sweep_group+first];
        block.levels[sweep_position] = SWEEP_LIMIT;
        at = raster[16*sweep_group+last];
        if (block.levels[at] == 0) begin
          block.levels[at] = rng.chance(50) ? rng.between(1, 3) : -rng.between(1, 3);
        end
        sum = 0;
        for (int n = 0; n < 16; n++) sum += sweep_abs(block.levels[raster[16*sweep_group+n]]);
        if (sum % 2 != 0) block.levels[at] += (block.levels[at] < 0) ? -1 : 1;
      end
      SWEEP_LEVEL_OVER: begin
        sweep_position = sweep_pick(block);
        block.levels[sweep_position] = rng.between(SWEEP_LIMIT + 1, SWEEP_LEVEL_MOST);
        if (rng.chance(50)) block.levels[sweep_position] = -block.levels[sweep_position];
      end
      SWEEP_WIDTH, SWEEP_HEIGHT: sweep_field = rng.between(5, 7);
      SWEEP_COMPONENT: sweep_field = (chroma == 0) ? rng.between(1, 3) : 3;
      SWEEP_QP_PREFIX: sweep_field = rng.below(2);
      SWEEP_QP_RANGE: begin
        // Above 63 or below 0, with the magnitude that five ones allow
        if (previous_qp >= 1 && (previous_qp > 62 || rng.chance(50))) begin
          sweep_field = rng.between(64 - previous_qp, 63);
        end else begin
          sweep_field = -int'(rng.between(previous_qp + 1, 63));
        end
      end
      default: ;
    endcase
  endfunction

  function int unsigned sweep_bytes(sweep_block_t block);
    return 8 + 2 * block.levels.size();
  endfunction

  // Substream in tile 0's slot, with the index's block count and decoded bytes
  function void sweep_place(ref desc_t desc, input byte unsigned data[$], input int blocks,
                            input int unsigned decoded);
    longint unsigned stream;
    longint unsigned end_offset;
    stream = desc_addr(desc, D_STREAM_LO);
    replace_substream(stream, 0, data);
    poke32(stream + HDR_INDEX + 8, blocks);
    poke32(stream + HDR_INDEX + 12, decoded);
    end_offset = longint'(mem_read32(stream + HDR_INDEX)) + 4 + longint'(data.size());
    if (end_offset > longint'(desc[D_STREAM_SIZE])) desc[D_STREAM_SIZE] = int'(end_offset);
    if (16 + decoded > desc[D_COEF_SIZE]) desc[D_COEF_SIZE] = 16 + decoded;
  endfunction

  // Model run of the tile as it lies in memory, expected to give these blocks and this status
  function void sweep_expect_model(desc_t desc, sweep_block_t blocks[$], int count,
                                   int unsigned status, string what);
    int levels[1024];
    int stored;
    scp_model_clear_faults();
    void'(scp_model_expect(desc, 0));
    expect_equal($sformatf("%s: model tile status", what),
                 scp_model_tile_result(0, T_STATUS) & 64'hFF, longint'(status));
    expect_equal($sformatf("%s: model blocks", what), scp_model_tile_result(0, T_BLOCKS),
                 longint'(count));
    for (int k = 0; k < count; k++) begin
      stored = scp_model_block_levels(0, k, levels);
      if (stored != blocks[k].levels.size()) begin
        fail($sformatf("%s: block %0d decodes to %0d levels, %0d coded", what, k, stored,
                       blocks[k].levels.size()));
        continue;
      end
      foreach (blocks[k].levels[i]) begin
        if (levels[i] != blocks[k].levels[i]) begin
          fail($sformatf("%s: block %0d level %0d decodes as %0d, coded as %0d", what, k, i,
                         levels[i], blocks[k].levels[i]));
          break;
        end
      end
    end
  endfunction

  // One decode of the tile with a bad beat at substream byte offset, or none when the offset is
  // negative, checked against the rule, the model and the design
  task sweep_case(desc_t desc, int frame, int offset, bit rule_read, int rule_blocks, string what);
    desc_t run;
    longint unsigned low;
    int unsigned model_status;
    int unsigned model_blocks;
    int unsigned rule_status;
    int unsigned seen_status;
    int unsigned seen_blocks;
    string name;
    string outcome;
    clear_faults();
    align_substream(desc, (offset < 0) ? 0 : longint'(offset));
    if (offset >= 0) begin
      low = substream_start(desc) + longint'(offset);
      add_error_range(low, low + longint'(beat_bytes) - 1, 1'b1, 1'b0);
      scp_model_add_fault(low, low + longint'(beat_bytes) - 1, 1, 0);
    end
    name = $sformatf("frame %0d, %s", frame, what);
    rule_status = rule_read ? TILE_READ_ERR : TILE_DECODE_ERR;
    outcome = rule_read ? "the read error" : "the decode error";
    sweep_cases++;
    if (rule_read) sweep_rule_read++;
    else sweep_rule_decode++;

    // Model against the rule
    decode_copy(desc, run);
    void'(scp_model_expect(run, 0));
    model_status = int'(scp_model_tile_result(0, T_STATUS) & 64'hFF);
    model_blocks = int'(scp_model_tile_result(0, T_BLOCKS));
    $display("[tb] %s: the rule gives %s and %0d blocks, the model 0x%02h and %0d blocks", name,
             outcome, rule_blocks, model_status, model_blocks);
    if (model_status != rule_status || model_blocks != rule_blocks) sweep_model_wrong++;
    expect_equal($sformatf("%s: model tile status against the rule", name), longint'(model_status),
                 longint'(rule_status));
    expect_equal($sformatf("%s: model blocks against the rule", name), longint'(model_blocks),
                 longint'(rule_blocks));

    // Design against the model
    run_frame(run, 1'b1);
    seen_blocks = mem_read32(desc_addr(run, D_COEF_LO) + 8);
    seen_status = int'(mem_read8(desc_addr(run, D_RECORD_LO) + REC_TILES + 5));
    expect_equal($sformatf("%s: directory block count", name), longint'(seen_blocks),
                 longint'(model_blocks));
    check_tile_status(run, 0, model_status);
    $display("[tb] %s: tile status 0x%02h and %0d blocks seen", name, seen_status, seen_blocks);

    // Design against the rule
    if (seen_status != rule_status || seen_blocks != rule_blocks) sweep_design_wrong++;
    expect_equal($sformatf("%s: tile status against the rule", name), longint'(seen_status),
                 longint'(rule_status));
    expect_equal($sformatf("%s: blocks against the rule", name), longint'(seen_blocks),
                 longint'(rule_blocks));
    if (seen_status == TILE_DECODE_ERR) sweep_seen_decode++;
    else if (seen_status == TILE_READ_ERR) sweep_seen_read++;
    else sweep_seen_other++;
    clear_faults();
  endtask

  // Random decode frames of one tile whose blocks carry one decode error each, decoded with a bad
  // beat around the error's deciding bin and truncated after it
  task test_dec_error_sweep();
    params_t params;
    desc_t desc;
    sweep_block_t clean[$];
    sweep_block_t blocks[$];
    byte unsigned data[$];
    int count;
    int error_block;
    int quant;
    int chroma;
    int previous_qp;
    int unsigned decoded;
    int unsigned decoded_before;
    longint deciding_bit;
    longint first_byte;
    longint bad_bit;
    int rule_blocks;
    int tries;
    bit steer;
    int frame;
    start_tests();
    clear_faults();
    sweep_cases = 0;
    sweep_rule_decode = 0;
    sweep_rule_read = 0;
    sweep_seen_decode = 0;
    sweep_seen_read = 0;
    sweep_seen_other = 0;
    sweep_model_wrong = 0;
    sweep_design_wrong = 0;
    frame = 0;
    for (int round = 0; round < SWEEP_ROUNDS; round++) begin
      for (int kind = 0; kind < SWEEP_KINDS; kind++) begin
        sweep_kind = sweep_kind_e'(kind);
        steer = (round % 2 == 0);

        // Frame header and buffers from the model, one tile
        base_params(params);
        quant = (sweep_kind == SWEEP_LEVEL_HIDDEN) ? 1 : int'(rng.below(3));
        chroma = rng.below(4);
        count = rng.between(3, 6);
        params[P_QUANT] = quant;
        params[P_CHROMA] = chroma;
        params[P_QP] = rng.between(4, 51);
        params[P_BANK] = rng.below(2);
        params[P_BLOCKS] = count;
        params[P_SHAPE] = SHAPE_FIXED;
        params[P_LW] = 2;
        params[P_LH] = 2;
        make_frame(params, 1'b1, desc);
        error_block = rng.below(count);

        // Draw blocks until the deciding bin reads the last bit of a byte, on steered frames
        tries = 0;
        do begin
          sweep_make_blocks(count, quant, chroma, params[P_QP], params[P_BIT_DEPTH], clean);
          blocks = clean;
          previous_qp = (error_block == 0) ? params[P_QP] : clean[error_block-1].qp;
          sweep_inject(blocks[error_block], quant, chroma, previous_qp);
          sweep_code_tile(blocks, params[P_QP], quant, params[P_BANK], error_block, data);
          if (sweep_deciding < 0) begin
            $fatal(1, "TEST FAILED %s seed %0d: no deciding bin coded", test_name, seed);
          end
          // The decoder holds 9 bits before its first bin, so the bin that ends at encoder bit
          // position P reads substream bit P + 8
          deciding_bit = 8 + sweep_deciding;
          tries++;
        end while (steer && deciding_bit % 8 != 7 && tries < SWEEP_STEER_TRIES);

        decoded = 0;
        foreach (clean[k]) decoded += sweep_bytes(clean[k]);
        decoded_before = 0;
        for (int k = 0; k < error_block; k++) decoded_before += sweep_bytes(clean[k]);
        $display("[tb] frame %0d: %s in block %0d of %0d (%0dx%0d), quantizer %0d, chroma %0d, QP %0d",
                 frame, sweep_kind_name(sweep_kind), error_block, count,
                 1 << blocks[error_block].lw, 1 << blocks[error_block].lh, quant, chroma,
                 params[P_QP]);
        $display("[tb] frame %0d: deciding bin reads substream bit %0d (bit %0d of byte %0d), %0d draws",
                 frame, deciding_bit, deciding_bit % 8, deciding_bit / 8, tries);

        // The clean tile must decode to every block as coded
        begin
          byte unsigned clean_data[$];
          sweep_code_tile(clean, params[P_QP], quant, params[P_BANK], -1, clean_data);
          sweep_place(desc, clean_data, count, decoded);
          sweep_expect_model(desc, clean, count, 0, $sformatf("frame %0d clean tile", frame));
        end

        // The tile with the error, padded so that every placed beat lies inside it
        sweep_code_tile(blocks, params[P_QP], quant, params[P_BANK], error_block, data);
        repeat (2 * beat_bytes) data.push_back(8'(rng.below(256)));
        if (sweep_kind == SWEEP_SIZE) begin
          decoded = decoded_before + 8 * rng.below(sweep_bytes(clean[error_block]) / 8);
        end
        sweep_place(desc, data, count, decoded);
        sweep_expect_model(desc, blocks, error_block, TILE_DECODE_ERR,
                           $sformatf("frame %0d tile with the error", frame));

        // A bad beat from every byte that holds a bit within 8 of the deciding bin
        first_byte = (deciding_bit - 8) / 8;
        for (int p = 0; p < SWEEP_PLACEMENTS; p++) begin
          bad_bit = 8 * (first_byte + longint'(p));

          // Count the blocks whose last needed bit lies before the bad beat
          rule_blocks = 0;
          for (int k = 0; k < error_block; k++) if (8 + sweep_ends[k] < bad_bit) rule_blocks++;
          if (bad_bit > deciding_bit) rule_blocks = error_block;
          sweep_case(desc, frame, int'(first_byte) + p, bad_bit <= deciding_bit, rule_blocks,
                     $sformatf("%s, bad beat from bit %0d, deciding bin at bit %0d",
                               sweep_kind_name(sweep_kind), bad_bit, deciding_bit));
        end

        // The tile cut after the deciding bin's byte, last because it shortens the tile
        poke32(desc_addr(desc, D_STREAM_LO) + HDR_INDEX + 4, int'(deciding_bit / 8) + 1);
        sweep_case(desc, frame, -1, 1'b0, error_block,
                   $sformatf("%s, tile cut after byte %0d, deciding bin at bit %0d",
                             sweep_kind_name(sweep_kind), deciding_bit / 8, deciding_bit));
        frame++;
      end
    end

    $display("[tb] %0d cases: %0d took the decode error and %0d the read error, %0d neither",
             sweep_cases, sweep_seen_decode, sweep_seen_read, sweep_seen_other);
    $display("[tb] the rule gives the decode error in %0d cases and the read error in %0d",
             sweep_rule_decode, sweep_rule_read);
    $display("[tb] %0d cases where the model differs from the rule, %0d where the design does",
             sweep_model_wrong, sweep_design_wrong);
  endtask
