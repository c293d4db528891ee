// Decode error order against read errors and the tile's end

  localparam int ORDER_BLOCKS = 5;
  localparam int ORDER_CASE_BLOCK = 3;
  localparam int ORDER_LL_RICE = 3;
  localparam int ORDER_PAD_MOST = 10;
  // First sig context of the context map
  localparam int ORDER_CTX_SIG = 0;

  typedef enum int {
    ORDER_SIGN,
    ORDER_LW,
    ORDER_LH,
    ORDER_SIZE,
    ORDER_COMP,
    ORDER_COMP_MONO,
    ORDER_LL_LW,
    ORDER_QP_PREFIX,
    ORDER_LEVEL_OVER,
    ORDER_TS_LIMIT,
    ORDER_TS_OVER
  } order_kind_e;

  // Where the substream stops: a bad beat, or the tile's end
  typedef enum int {
    ORDER_AT_EDGE,
    ORDER_BEAT_LATER,
    ORDER_CONTROL,
    ORDER_CUT_EDGE,
    ORDER_CUT_PAST
  } order_place_e;

  // Header bin whose bit position is kept
  typedef enum int {
    ORDER_MARK_NONE,
    ORDER_MARK_LW,
    ORDER_MARK_LH,
    ORDER_MARK_COMP
  } order_mark_e;

  typedef struct {
    order_kind_e kind;
    int value;
    int bank;
    bit negative;
  } order_case_t;

  longint unsigned order_mark;
  longint unsigned order_rem_end[16];
  longint unsigned order_sign_end[16];

  function string order_kind_name(order_case_t c);
    case (c.kind)
      ORDER_SIGN: return "level +32768 and a second sign";
      ORDER_LW: return $sformatf("lw - 2 of %0d", c.value);
      ORDER_LH: return $sformatf("lh - 2 of %0d", c.value);
      ORDER_SIZE: return "8x8 block past the decoded bytes";
      ORDER_COMP: return "component 3";
      ORDER_COMP_MONO: return "component 1 in a 4:0:0 frame";
      ORDER_LL_LW: return "lossless lw - 2 of 4";
      ORDER_QP_PREFIX: return "QP change prefix of six ones";
      ORDER_LEVEL_OVER: return $sformatf("level %0d", c.value);
      ORDER_TS_LIMIT: return "transform-skip level +32768";
      default: return $sformatf("transform-skip level %0d", c.value);
    endcase
  endfunction

  function string order_place_name(order_place_e place);
    case (place)
      ORDER_AT_EDGE: return "deciding bin on the last bit before the bad beat";
      ORDER_BEAT_LATER: return "deciding bin a beat before the bad beat";
      ORDER_CONTROL: return "deciding bin on the first bit of the bad beat";
      ORDER_CUT_EDGE: return "deciding bin on the tile's last bit";
      default: return "deciding bin on the first bit past the tile's end";
    endcase
  endfunction

  function bit order_lossless(order_case_t c);
    return c.kind == ORDER_LL_LW;
  endfunction

  function bit order_ts_frame(order_case_t c);
    return c.kind inside {ORDER_TS_LIMIT, ORDER_TS_OVER};
  endfunction

  // Header of a 4x4 luma block, or of the case's shape, up to cbf and the transform-skip flag
  function void order_header(int lw2, int lh2, int comp, bit coded, bit ts_frame, order_mark_e mark);
    scp_model_coder_term(0);
    craft_ctx(CTX_ROW_START, 1'b0);
    craft_bits(lw2, 3);
    if (mark == ORDER_MARK_LW) order_mark = longint'(scp_model_coder_bitpos());
    craft_bits(lh2, 3);
    if (mark == ORDER_MARK_LH) order_mark = longint'(scp_model_coder_bitpos());
    craft_bits(comp, 2);
    if (mark == ORDER_MARK_COMP) order_mark = longint'(scp_model_coder_bitpos());
    craft_ctx(CTX_QP_DELTA, 1'b0);
    craft_ctx(CTX_CBF + (comp != 0), coded);
    if (coded && ts_frame) craft_ctx(CTX_TS_FLAG + (comp != 0), 1'b0);
  endfunction

  // Lossless 4x4 luma block whose one level, 10 or more, lies at (0,0)
  function void order_ll_block(int unsigned level, int mt);
    order_header(0, 0, 0, 1'b1, 1'b0, ORDER_MARK_NONE);
    craft_ctx(CTX_TS_SIG, 1'b1);
    craft_ctx(CTX_TS_SIGN, 1'b0);
    craft_ctx(CTX_TS_GT1, 1'b1);
    craft_ctx(CTX_TS_PAR, (level - 2) & 1);

    // Positions 1 and 2 neighbour (0,0)
    for (int n = 1; n < 16; n++) craft_ctx(CTX_TS_SIG + ((n < 3) ? 1 : 0), 1'b0);
    craft_ctx(CTX_TS_GT3, 1'b1);
    craft_ctx(CTX_TS_GT5, 1'b1);
    craft_ctx(CTX_TS_GT7, 1'b1);
    craft_ctx(CTX_TS_GT9, 1'b1);
    ts_craft_rice((level - 10) >> 1, mt);
  endfunction

  // Block whose bypass bins grow by pad while its context bins stay the same
  function void order_pad_block(order_case_t c, int pad);
    if (order_lossless(c)) begin
      order_ll_block(10 + 2 * (pad << ORDER_LL_RICE), ORDER_LL_RICE);
    end else begin
      order_header(0, 0, 0, 1'b1, order_ts_frame(c), ORDER_MARK_NONE);
      craft_level(4 + 2 * pad, c.negative, 0);
    end
  endfunction

  function int order_rice_shift(int sum);
    return (sum < 7) ? 0 : (sum < 14) ? 1 : (sum < 28) ? 2 : 3;
  endfunction

  // Residual of a 4x4 luma block with the uniform quantizer, from levels in raster order. The
  // bit positions after each remainder and sign are kept.
  function void order_residual(int levels[16]);
    int sx[16];
    int sy[16];
    int partial[16];
    int last;
    int rem;
    last = -1;
    for (int n = 0; n < 16; n++) begin
      diagonal_position(n, 4, 4, sx[n], sy[n]);
      partial[n] = 0;
      if (levels[4 * sy[n] + sx[n]] != 0) last = n;
    end

    // Last position, truncated unary against 3
    for (int i = 0; i < 3; i++) begin
      craft_ctx(CTX_LAST_X + i, i < sx[last]);
      if (i >= sx[last]) break;
    end
    for (int i = 0; i < 3; i++) begin
      craft_ctx(CTX_LAST_Y + i, i < sy[last]);
      if (i >= sy[last]) break;
    end

    // Pass 1
    rem = 28;
    for (int n = last; n >= 0; n--) begin
      int x;
      int y;
      int d;
      int q;
      int sum;
      int nonzero;
      int offset;
      x = sx[n];
      y = sy[n];
      d = x + y;
      q = ts_abs(levels[4 * y + x]);
      if (rem < 4) $fatal(1, "TEST FAILED %s seed %0d: crafted block ran out of budget", test_name, seed);
      sum = 0;
      nonzero = 0;
      foreach (sx[t]) begin
        int dx;
        int dy;
        dx = sx[t] - x;
        dy = sy[t] - y;
        if ((dx == 1 && dy == 0) || (dx == 2 && dy == 0) || (dx == 0 && dy == 1) || (dx == 0 && dy == 2) ||
            (dx == 1 && dy == 1)) begin
          sum += partial[t];
          nonzero += (partial[t] > 0);
        end
      end
      if (n != last) begin
        craft_ctx(ORDER_CTX_SIG + ((sum + 1) >> 1 < 3 ? (sum + 1) >> 1 : 3) + ((d < 2) ? 8 : (d < 5) ? 4 : 0), q != 0);
        rem--;
      end
      if (q == 0) continue;
      offset = (n == last) ? 0 :
          ((sum - nonzero < 4) ? sum - nonzero : 4) + ((d == 0) ? 16 : (d < 3) ? 11 : (d < 10) ? 6 : 1);
      craft_ctx(CTX_GT1 + offset, q > 1);
      rem--;
      partial[n] = 1;
      if (q > 1) begin
        craft_ctx(CTX_PAR + offset, (q - 2) & 1);
        craft_ctx(CTX_GT3 + offset, q > 3);
        rem -= 2;
        partial[n] = 2 + ((q - 2) & 1) + 2 * (q > 3);
      end
    end

    // Pass 2, with the Rice parameter from the template's whole levels
    for (int n = last; n >= 0; n--) begin
      int q;
      int sum;
      q = ts_abs(levels[4 * sy[n] + sx[n]]);
      if (q <= 3) continue;
      sum = 0;
      foreach (sx[t]) begin
        int dx;
        int dy;
        dx = sx[t] - sx[n];
        dy = sy[t] - sy[n];
        if ((dx == 1 && dy == 0) || (dx == 2 && dy == 0) || (dx == 0 && dy == 1) || (dx == 0 && dy == 2) ||
            (dx == 1 && dy == 1)) begin
          sum += ts_abs(levels[4 * sy[t] + sx[t]]);
        end
      end
      ts_craft_rice((q - 4) >> 1, order_rice_shift(sum - 20));
      order_rem_end[4 * sy[n] + sx[n]] = longint'(scp_model_coder_bitpos());
    end

    // Signs
    for (int n = last; n >= 0; n--) begin
      int level;
      level = levels[4 * sy[n] + sx[n]];
      if (level == 0) continue;
      scp_model_coder_bypass(level < 0);
      order_sign_end[4 * sy[n] + sx[n]] = longint'(scp_model_coder_bitpos());
    end
  endfunction

  function int order_rice_bins(int unsigned value, int m);
    int count;
    int k;
    if ((value >> m) < 6) return int'(value >> m) + 1 + m;
    value -= 6 << m;
    count = 6;
    k = m + 1;
    while (value >= (32'd1 << k)) begin
      value -= 32'd1 << k;
      count++;
      k++;
    end
    return count + 1 + k;
  endfunction

  // Block 3 of the case, which keeps the bit position after its deciding bin
  function void order_case_block(order_case_t c);
    int levels[16];
    ts_block_t block;
    foreach (levels[i]) levels[i] = 0;
    case (c.kind)
      ORDER_SIGN: begin
        // +32768 at scan position 15, then a small level whose sign follows
        levels[15] = 32768;
        levels[5] = c.negative ? -1 : 2;
        order_header(0, 0, 0, 1'b1, 1'b0, ORDER_MARK_NONE);
        order_residual(levels);
        order_mark = order_sign_end[15];
      end
      ORDER_LEVEL_OVER: begin
        levels[15] = c.negative ? -c.value : c.value;
        order_header(0, 0, 0, 1'b1, 1'b0, ORDER_MARK_NONE);
        order_residual(levels);
        order_mark = order_rem_end[15];
      end
      ORDER_LW, ORDER_LL_LW: order_header(c.value, 0, 0, 1'b0, 1'b0, ORDER_MARK_LW);
      ORDER_LH: order_header(0, c.value, 0, 1'b0, 1'b0, ORDER_MARK_LH);
      ORDER_SIZE: order_header(1, 1, 0, 1'b0, 1'b0, ORDER_MARK_LH);
      ORDER_COMP: order_header(0, 0, 3, 1'b0, 1'b0, ORDER_MARK_COMP);
      ORDER_COMP_MONO: order_header(0, 0, 1, 1'b0, 1'b0, ORDER_MARK_COMP);
      ORDER_QP_PREFIX: begin
        scp_model_coder_term(0);
        craft_ctx(CTX_ROW_START, 1'b0);
        craft_bits(0, 8);
        craft_ctx(CTX_QP_DELTA, 1'b1);
        scp_model_coder_bypass(c.negative);
        craft_ones(6);
        order_mark = longint'(scp_model_coder_bitpos());
        craft_bits(5, 4);
      end
      default: begin
        // Pass 2 runs out at (3,3), so its whole level (11 - 2) >> 1 follows the case's remainder
        block.lw = 2;
        block.lh = 2;
        block.comp = 0;
        block.row_start = 1'b0;
        block.force_coded = 1'b0;
        block.levels.delete();
        foreach (levels[i]) block.levels.push_back(0);
        block.levels[0] = (c.kind == ORDER_TS_OVER && c.negative) ? -c.value : c.value;
        block.levels[15] = 11;
        void'(ts_craft_block(block, 1'b1, 1'b0));
        order_mark = longint'(scp_model_coder_bitpos()) - longint'(order_rice_bins((11 - 2) >> 1, 1));
      end
    endcase
  endfunction

  // Substream of five blocks with block 3 the case, and the bit that its deciding bin reads.
  // Blocks 0 and 1 take pad extra bypass bins, which move every later bin by pad bits.
  function longint unsigned order_substream(order_case_t c, int pad, ref byte unsigned data[$]);
    craft_start(c.bank);
    order_pad_block(c, (pad < 5) ? pad : 5);
    order_pad_block(c, (pad < 5) ? 0 : pad - 5);
    order_pad_block(c, 1);
    order_case_block(c);
    order_pad_block(c, 2);
    craft_finish(1'b1, data);
    // The decoder reads 9 bits ahead of the encoder's bit position
    return order_mark + 8;
  endfunction

  // Substream whose deciding bit falls at bit 7 or bit 0 of a byte
  function longint unsigned order_placed(order_case_t c, int unsigned position, ref byte unsigned data[$]);
    longint unsigned decide;
    int pad;
    decide = order_substream(c, 0, data);
    pad = int'((position + 8 - decide % 8) % 8);
    decide = order_substream(c, pad, data);
    if (decide % 8 != position || pad > ORDER_PAD_MOST) begin
      $fatal(1, "TEST FAILED %s seed %0d: %s: deciding bit %0d after %0d pad bins", test_name, seed,
             order_kind_name(c), decide, pad);
    end
    return decide;
  endfunction

  function void order_params(order_case_t c, ref params_t params);
    base_params(params);
    params[P_TILE_COLS] = 1;
    params[P_TILE_ROWS] = 1;
    params[P_BLOCKS] = ORDER_BLOCKS;
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = 2;
    params[P_LH] = 2;
    params[P_BANK] = c.bank;
    params[P_QUANT] = 0;
    params[P_QP] = rng.between(10, 40);
    params[P_CHROMA] = (c.kind == ORDER_COMP_MONO) ? 0 : 1 + int'(rng.below(3));
    if (order_ts_frame(c)) params[P_TS] = 1;
    if (order_lossless(c)) begin
      params[P_QUANT] = LL_QUANT;
      params[P_QP] = 0;
      params[LL_P_RICE] = ORDER_LL_RICE;
    end
  endfunction

  // Decode one placement of a case and check it against the model and the rule's statuses
  task order_run(order_case_t c, order_place_e place);
    params_t params;
    desc_t desc;
    byte unsigned data[$];
    longint unsigned decide;
    longint unsigned offset;
    longint unsigned low;
    longint unsigned stream;
    int unsigned expected;
    int unsigned beat;
    int unsigned frame_expected;
    int unsigned blocks;
    logic [31:0] status;
    beat = beat_bytes;

    // Substream and the byte at which it stops
    decide = order_placed(c, (place inside {ORDER_CONTROL, ORDER_CUT_PAST}) ? 0 : 7, data);
    offset = (decide + 1) / 8;
    if (place == ORDER_CONTROL || place == ORDER_CUT_PAST) offset = decide / 8;
    if (place inside {ORDER_CUT_EDGE, ORDER_CUT_PAST}) begin
      data = data[0:int'(offset)-1];
    end else begin
      while (data.size() < offset + 3 * beat) data.push_back(8'h00);
    end
    expected = (place == ORDER_CONTROL) ? TILE_READ_ERR : TILE_DECODE_ERR;
    frame_expected = (expected << 8) | FRAME_TILE_ERR;

    // Frame of one tile with the crafted substream, placed so that offset starts a beat
    order_params(c, params);
    make_frame(params, 1'b1, desc);
    stream = desc_addr(desc, D_STREAM_LO);
    replace_substream(stream, 0, data);
    align_substream(desc, offset);
    if (!(place inside {ORDER_CUT_EDGE, ORDER_CUT_PAST})) begin
      low = substream_start(desc) + offset + ((place == ORDER_BEAT_LATER) ? longint'(beat) : 0);
      add_error_range(low, low + beat - 1, 1'b1, 1'b0);
      scp_model_add_fault(low, low + beat - 1, 1, 0);
    end
    $display("[tb] %s, %s: deciding bit %0d, %0d substream bytes, %s from byte %0d, expect tile status 0x%02h",
             order_kind_name(c), order_place_name(place), decide, data.size(),
             (place inside {ORDER_CUT_EDGE, ORDER_CUT_PAST}) ? "tile end" : "bad beat",
             (place == ORDER_BEAT_LATER) ? offset + beat : offset, expected);

    // The model against the rule
    void'(scp_model_expect(desc, 0));
    expect_equal($sformatf("%s, %s: model tile status", order_kind_name(c), order_place_name(place)),
                 longint'(scp_model_tile_result(0, T_STATUS)), longint'(expected));
    expect_equal($sformatf("%s, %s: model blocks", order_kind_name(c), order_place_name(place)),
                 longint'(scp_model_tile_result(0, T_BLOCKS)), ORDER_CASE_BLOCK);
    expect_equal($sformatf("%s, %s: model frame status", order_kind_name(c), order_place_name(place)),
                 longint'(scp_model_result(R_FRAME_STATUS)), longint'(frame_expected));

    // The design against both
    run_frame(desc, 1'b1);
    apb_read(REG_LAST_STATUS, status);
    expect_equal($sformatf("%s, %s: LAST_STATUS", order_kind_name(c), order_place_name(place)), status[15:0],
                 frame_expected);
    expect_equal($sformatf("%s, %s: record frame status", order_kind_name(c), order_place_name(place)),
                 longint'(mem_read32(desc_addr(desc, D_RECORD_LO)) & 16'hFFFF), longint'(frame_expected));
    check_tile_status(desc, 0, expected);
    blocks = mem_read32(desc_addr(desc, D_COEF_LO) + 8);
    expect_equal($sformatf("%s, %s: directory block count", order_kind_name(c), order_place_name(place)), blocks,
                 ORDER_CASE_BLOCK);
    clear_faults();
  endtask

  // Every decode error of the coding specification at its deciding bin, against a bad beat
  // right after that bin, a bad beat further on, a bad beat on that bin, and the tile's end
  task test_dec_error_order();
    order_case_t cases[$];
    order_case_t c;
    order_place_e places[$];
    int unsigned failed_before;
    ts_start();
    clear_faults();
    vif.error_per_beat = 1'b1;

    // Cases, each on a random bank and sign
    for (int value = 5; value <= 7; value++) cases.push_back('{ORDER_LW, value, 0, 1'b0});
    for (int value = 5; value <= 7; value++) cases.push_back('{ORDER_LH, value, 0, 1'b0});
    cases.push_back('{ORDER_SIGN, 32768, 0, 1'b0});
    cases.push_back('{ORDER_SIZE, 0, 0, 1'b0});
    cases.push_back('{ORDER_COMP, 3, 0, 1'b0});
    cases.push_back('{ORDER_COMP_MONO, 1, 0, 1'b0});
    cases.push_back('{ORDER_LL_LW, 4, 0, 1'b0});
    cases.push_back('{ORDER_QP_PREFIX, 0, 0, 1'b0});
    cases.push_back('{ORDER_LEVEL_OVER, 32769 + 2 * int'(rng.below(4000)), 0, 1'b0});
    cases.push_back('{ORDER_TS_LIMIT, 32768, 0, 1'b0});
    cases.push_back('{ORDER_TS_OVER, 32769 + int'(rng.below(8000)), 0, 1'b0});
    foreach (cases[i]) begin
      cases[i].bank = int'(rng.below(2));
      cases[i].negative = rng.chance(50);
    end
    places = '{ORDER_AT_EDGE, ORDER_BEAT_LATER, ORDER_CONTROL, ORDER_CUT_EDGE, ORDER_CUT_PAST};

    foreach (cases[i]) begin
      c = cases[i];
      foreach (places[p]) begin
        failed_before = errors;
        order_run(c, places[p]);
        if (errors != failed_before) begin
          $display("[tb] FAILED: %s, %s", order_kind_name(c), order_place_name(places[p]));
        end
      end
    end
    vif.error_per_beat = 1'b0;
  endtask
