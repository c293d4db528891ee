// Reserve, row-start margin and lossless cap check tests

  localparam int unsigned RULE_SEARCH_SEEDS = 20;
  localparam int unsigned RULE_EDGE_TILES = 8;
  localparam int unsigned RULE_EDGE_BLOCKS = 16;
  localparam int unsigned RULE_EDGE_CAP_MOST = 2048;
  localparam int unsigned RULE_LL_QP = 4;

  // Lossless tiles of one block shape and their share of the lossless bits, at which the model
  // keeps every tile lossless (coding specification, Cap check and tail escape)
  localparam int RULE_SHARE_CASES = 2;
  localparam int RuleShareLog2[RULE_SHARE_CASES] = '{2, 3};
  localparam int RuleShareBlocks[RULE_SHARE_CASES] = '{400, 40};
  localparam int RuleSharePercent[RULE_SHARE_CASES] = '{104, 114};

  // Title cards of the model's cap-share figures: seed base, frames, initial QP, and the usage
  // of a tile's cap that counts as about half
  localparam int RULE_TITLE_SEED = 43000;
  localparam int RULE_TITLE_SET = 20;
  localparam int RULE_TITLE_FRAMES = 3;
  localparam int RULE_TITLE_QP = 24;
  localparam real RULE_TITLE_USED_LOW = 0.25;
  localparam real RULE_TITLE_USED_HIGH = 0.75;

  // Lossless shares tried for tiles that wait at the cap check
  localparam int RuleWaitShare[6] = '{100, 110, 90, 120, 80, 130};

  // Helpers

  // Every tile of the stream in memory inside its slot, with the model's status byte and
  // escaped blocks in the index
  function void rule_check_slots(desc_t desc);
    longint unsigned entry;
    longint unsigned bytes;
    byte unsigned status;
    int over;
    void'(scp_model_expect(desc, 0));
    over = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      entry = desc_addr(desc, D_STREAM_LO) + HDR_INDEX + INDEX_ENTRY * t;
      bytes = longint'(mem_read32(entry + 4));
      status = mem_read8(entry + 18);
      if (bytes + 4 > longint'(scp_model_tile_result(t, RULE_T_CAP))) begin
        fail($sformatf("tile %0d: %0d bytes and the length pass its slot of %0d", t, bytes,
                       scp_model_tile_result(t, RULE_T_CAP)));
        over++;
      end
      if (status[TS_CAP_OVERFLOW]) fail($sformatf("tile %0d: cap overflow status", t));
      expect_equal($sformatf("tile %0d status in the index", t), longint'(status),
                   longint'(scp_model_tile_result(t, T_STATUS) & 8'hFF));
      expect_equal($sformatf("tile %0d escaped blocks in the index", t), longint'(mem_read32(entry + 20)),
                   longint'(scp_model_tile_result(t, T_ESCAPED)));
    end
    if (over == 0) $display("[tb] every tile of the stream lies inside its slot");
  endfunction

  // Largest block QP of every tile in the model's last run
  function string rule_max_qps(desc_t desc);
    string text;
    text = "";
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      text = {text, $sformatf(" %0d", scp_model_tile_result(t, LLR_T_MAX_QP))};
    end
    return text;
  endfunction

  // Model run of the earlier reserve, row-start rise and lossless cap check, for comparison
  function void rule_expect_earlier(desc_t desc, bit earlier);
    scp_model_set_option(OPT_CAP_RULE_EARLIER, int'(earlier));
    void'(scp_model_expect(desc, 0));
  endfunction

  // Tiles whose coded block QPs differ between the present and the earlier rule
  function int rule_changed_tiles(desc_t desc);
    int info[8];
    int earlier[int];
    int changed;
    bit differs;
    rule_expect_earlier(desc, 1'b1);
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) begin
        earlier[t*65536+b] = (info[B_ESCAPED] != 0) ? -1 : info[B_QP];
      end
    end
    rule_expect_earlier(desc, 1'b0);
    changed = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      differs = 1'b0;
      for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) begin
        if (!earlier.exists(t * 65536 + b) || earlier[t*65536+b] != ((info[B_ESCAPED] != 0) ? -1 : info[B_QP])) begin
          differs = 1'b1;
        end
      end
      if (differs) changed++;
    end
    return changed;
  endfunction

  // Encode on the design, check the rules, slots and status, then decode the design's stream
  // and compare its block QPs with the model's
  task rule_frame(input desc_t desc, input bit decode = 1'b1);
    desc_t decoded;
    int encode_index;
    int decode_index;
    int faults;
    load_class_table(desc);
    check_rate_rule(desc);

    // Forget the writes of the frame before, which used the same buffers under another cap
    scp_mem_clear_marks(desc_addr(desc, D_STREAM_LO), 2 * (longint'(unsigned'(desc[D_BUDGET])) / 8) + 4096);
    scp_mem_clear_marks(desc_addr(desc, D_RECORD_LO), RECORD_BYTES);
    encode_index = int'(fw_prod);
    run_frame(desc, 1'b0);
    rule_check_slots(desc);
    if (!decode) return;
    decode_of(desc, decoded);
    $display("[tb] decoding the stream just encoded");
    decode_index = int'(fw_prod);
    run_frame(decoded, 1'b1);
    faults = stream_qp_faults(desc, encode_index, decoded, decode_index);
    if (faults != 0) fail($sformatf("%0d block QPs of the stream differ from the model", faults));
  endtask

  // Largest block QP of every tile of the design's stream, which the model decoded last
  function void rule_stream_max_qp(desc_t encoded, int expected);
    int info[8];
    int most;
    for (int t = 0; t < int'(desc_tiles(encoded)); t++) begin
      most = -1;
      for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) if (info[B_QP] > most) most = info[B_QP];
      $display("[tb] design tile %0d: largest block QP %0d in the stream", t, most);
      if (most != expected) fail($sformatf("tile %0d of the design's stream reaches QP %0d, %0d expected", t, most, expected));
    end
  endfunction

  // Tests

  // Uneven 4:2:2 10-bit lossless tiles with caps sized from their lossless bits, at the share
  // from which the model keeps every tile lossless, while the earlier rule leaves tiles lossy.
  // Two tiles, one above the other, keep the run short, each holding the case's full block count.
  task test_ll_cap_share();
    params_t params;
    desc_t desc;
    desc_t decoded;
    int tiles;
    longint earlier_lossy;
    start_tests();
    ts_tables();
    for (int c = 0; c < RULE_SHARE_CASES; c++) begin
      llr_params(params, 10, LLR_UNEVEN, 0);
      params[P_CHROMA] = 2;
      params[P_TILE_COLS] = 1;
      params[P_TILE_ROWS] = 2;
      params[P_ROW_EVERY] = 4;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = RuleShareLog2[c];
      params[P_LH] = RuleShareLog2[c];
      params[P_BLOCKS] = RuleShareBlocks[c];
      params[LLR_P_CAP_MODE] = LLR_CAP_SIZED;
      if (!llr_try(params, RuleSharePercent[c], desc)) begin
        fail($sformatf("the model refuses the frame at %0d%% of the lossless bits", RuleSharePercent[c]));
        continue;
      end
      tiles = int'(desc_tiles(desc));
      $display("[tb] %0d uneven lossless tiles of %0d %0dx%0d blocks, caps sized at %0d%% of their lossless bits",
               tiles, params[P_BLOCKS], 1 << params[P_LW], 1 << params[P_LH], RuleSharePercent[c]);

      // Earlier rule on the same frame
      rule_expect_earlier(desc, 1'b1);
      earlier_lossy = scp_model_result(LLR_R_LOSSY_TILES);
      llr_print_tiles("earlier rule");
      rule_expect_earlier(desc, 1'b0);
      llr_print_tiles("present rule");
      $display("[tb] lossy tiles: %0d under the earlier rule, %0d now, %0d blocks checked again at block k - 1",
               earlier_lossy, scp_model_result(LLR_R_LOSSY_TILES), scp_model_result(R_CAP_WAITS));
      if (scp_model_result(LLR_R_CAP_TABLE) != 1) fail("the model used no cap table");
      if (scp_model_result(LLR_R_LOSSY_TILES) != 0) fail("the model leaves a tile lossy at this share");
      if (earlier_lossy == 0) fail("the earlier rule leaves no tile lossy, so the frame shows no change");
      if (scp_model_result(R_CAP_WAITS) == 0) fail("no block of the frame takes the second form of the cap check");

      // Design run, lossless in every tile and exact
      check_rate_rule(desc);
      run_frame(desc, 1'b0);
      rule_check_slots(desc);
      for (int t = 0; t < tiles; t++) llr_check_frame(desc, t, 1'b0, 1'b0);
      llr_decode(desc, decoded);
      if (scp_model_result(LLR_R_EXACT_TILES) != tiles) begin
        fail($sformatf("%0d of %0d tiles compared exact", scp_model_result(LLR_R_EXACT_TILES), tiles));
      end
    end
  endtask

  // Title cards of the model's cap-share figures, built as ts_title_card builds its frames,
  // whose tiles use about half their cap. No block may rise above QP 4 in the model or in the
  // design's stream, where the earlier rule raises the QP.
  task test_ts_title_qp();
    params_t params;
    desc_t desc;
    desc_t decoded;
    bit drawn[RULE_TITLE_SET];
    int frame;
    int encode_index;
    int decode_index;
    int held;
    real used;
    ts_start();
    foreach (drawn[i]) drawn[i] = 1'b0;
    held = 0;
    for (int f = 0; f < RULE_TITLE_FRAMES; f++) begin
      do frame = int'(rng.below(RULE_TITLE_SET)); while (drawn[frame]);
      drawn[frame] = 1'b1;
      base_params(params);
      params[P_SEED] = RULE_TITLE_SEED + frame;
      params[P_CASE] = CASE_TITLE_CARD;
      params[P_QP] = RULE_TITLE_QP;
      params[P_QUANT] = frame % 3;
      params[P_CHROMA] = frame % 4;
      params[P_BANK] = rng.below(2);
      params[P_TILE_COLS] = 2;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 64;
      params[P_ROW_EVERY] = 8;
      make_frame(params, 1'b0, desc);
      $display("[tb] title card %0d of the cap-share set: %s, chroma %0d, initial QP %0d", frame,
               ts_quant_name(params[P_QUANT]), params[P_CHROMA], desc_qp(desc));

      // Largest QP of each tile under the earlier rule and now
      rule_expect_earlier(desc, 1'b1);
      $display("[tb] earlier rule: largest block QP of each tile%s", rule_max_qps(desc));
      rule_expect_earlier(desc, 1'b0);
      $display("[tb] present rule: largest block QP of each tile%s", rule_max_qps(desc));
      for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
        used = real'(4 + scp_model_tile_result(t, T_BYTES)) / real'(scp_model_tile_result(t, RULE_T_CAP));
        $display("[tb] model tile %0d: %0d of %0d bytes used (%.3f), largest QP %0d, %0d escaped", t,
                 4 + scp_model_tile_result(t, T_BYTES), scp_model_tile_result(t, RULE_T_CAP), used,
                 scp_model_tile_result(t, LLR_T_MAX_QP), scp_model_tile_result(t, T_ESCAPED));
        if (used < RULE_TITLE_USED_LOW || used > RULE_TITLE_USED_HIGH) begin
          fail($sformatf("tile %0d uses %.3f of its cap, not about half", t, used));
        end
        if (scp_model_tile_result(t, LLR_T_MAX_QP) != RULE_LL_QP) begin
          fail($sformatf("tile %0d of the model reaches QP %0d", t, scp_model_tile_result(t, LLR_T_MAX_QP)));
        end
      end
      if (desc_qp(desc) != int'(RULE_LL_QP)) fail($sformatf("the title card starts at QP %0d", desc_qp(desc)));
      check_rate_rule(desc);
      held += rule_margin_held;

      // Design run, then the block QPs of its stream
      encode_index = int'(fw_prod);
      run_frame(desc, 1'b0);
      rule_check_slots(desc);
      decode_of(desc, decoded);
      $display("[tb] decoding the stream just encoded");
      decode_index = int'(fw_prod);
      run_frame(decoded, 1'b1);
      if (stream_qp_faults(desc, encode_index, decoded, decode_index) != 0) begin
        fail("block QPs of the stream differ from the model");
      end
      rule_stream_max_qp(desc, int'(RULE_LL_QP));
    end
    $display("[tb] %0d row-start rises held by the margin over the frames", held);
  endtask

  // Lossless tiles at the second form of the cap check: a coded block whose second sum equals
  // C and an escape one bit over it in tiles of 4x4 blocks, every tile escaping at block 0 at
  // the smallest cap, and a frame at a share of its lossless bits with tiles that wait and
  // fit and tiles that wait and escape
  task test_ll_cap_edge();
    params_t params;
    params_t edge_params[2];
    desc_t desc;
    desc_t decoded;
    int unsigned edge_cap[2];
    bit edge_found[2];
    int blocks;
    int fitted;
    int escaped;
    int share;
    bit found;
    start_tests();
    ts_tables();

    // Exact edges of the second form
    edge_found = '{1'b0, 1'b0};
    for (int s = 0; s < RULE_SEARCH_SEEDS && !(edge_found[0] && edge_found[1]); s++) begin
      llr_params(params, rng.between(8, 14), LLR_RESIDUAL, 0);
      params[P_TILE_COLS] = RULE_EDGE_TILES;
      params[P_TILE_ROWS] = RULE_EDGE_TILES;
      params[P_ROW_EVERY] = rng.between(1, 4);
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 2;
      params[P_LH] = 2;
      params[P_BLOCKS] = RULE_EDGE_BLOCKS;
      make_frame(params, 1'b0, desc);
      for (int unsigned cap = smallest_cap(desc); cap <= RULE_EDGE_CAP_MOST && !(edge_found[0] && edge_found[1]);
           cap += 32) begin
        desc_set_budget(desc, budget_for_cap(desc, cap));
        void'(scp_model_expect(desc, 0));
        if (scp_model_result(R_CAP_WAITS) == 0) continue;
        for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
          cap_walk(t, int'(RULE_EDGE_BLOCKS), 1'b1, 1'b1);
          if (!edge_found[0] && cap_walk_second_least == 0) begin
            edge_found[0] = 1'b1;
            edge_params[0] = params;
            edge_cap[0] = cap;
            $display("[tb] search frame %0d, cap %0d bytes: tile %0d codes a block whose second sum equals C",
                     s, cap, t);
          end
          if (!edge_found[1] && cap_walk_escape_second == -1) begin
            edge_found[1] = 1'b1;
            edge_params[1] = params;
            edge_cap[1] = cap;
            $display("[tb] search frame %0d, cap %0d bytes: tile %0d escapes at block %0d, one bit over C",
                     s, cap, t, cap_walk_escape);
          end
        end
      end
    end
    if (!edge_found[0]) fail("no lossless frame codes a block whose second sum equals C");
    if (!edge_found[1]) fail("no lossless frame escapes one bit over C in the second form");
    for (int e = 0; e < 2; e++) begin
      if (!edge_found[e]) continue;
      if (e == 1 && edge_found[0] && edge_params[1] == edge_params[0] && edge_cap[1] == edge_cap[0]) break;
      $display("[tb] running the %s frame at cap %0d bytes", (e == 0) ? "exactly full" : "one bit over", edge_cap[e]);
      make_frame(edge_params[e], 1'b0, desc);
      desc_set_budget(desc, budget_for_cap(desc, edge_cap[e]));
      void'(scp_model_expect(desc, 0));
      $display("[tb] model: %0d blocks checked again, %0d escaped", scp_model_result(R_CAP_WAITS),
               scp_model_result(R_ESCAPED));
      rule_frame(desc);
    end

    // Block 0 checked again and escaped in every tile
    llr_params(params, rng.between(8, 14), LLR_RESIDUAL, 0);
    params[P_TILE_COLS] = 2;
    params[P_TILE_ROWS] = 1;
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = 2;
    params[P_LH] = 2;
    params[P_BLOCKS] = rng.between(57, 80);
    make_frame(params, 1'b0, desc);
    desc_set_budget(desc, budget_for_cap(desc, smallest_cap(desc)));
    void'(scp_model_expect(desc, 0));
    $display("[tb] smallest accepted cap, %0d bytes, for %0d blocks a tile", scp_model_result(R_CAP), params[P_BLOCKS]);
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      $display("[tb] model tile %0d: escape at block %0d, %0d blocks checked again, status 0x%02h", t,
               first_escape(t), scp_model_tile_result(t, T_CAP_WAITS), scp_model_tile_result(t, T_STATUS));
      if (first_escape(t) != 0) fail($sformatf("tile %0d does not escape at block 0", t));
      if (scp_model_tile_result(t, T_CAP_WAITS) != 1) fail($sformatf("tile %0d: block 0 is not counted as checked again", t));
    end
    rule_frame(desc);

    // Tiles that wait and fit and tiles that wait and escape, in one frame of sized caps
    found = 1'b0;
    for (int s = 0; s < RULE_SEARCH_SEEDS && !found; s++) begin
      llr_params(params, rng.between(8, 14), (s % 2 == 0) ? LLR_RESIDUAL : LLR_MIXED, 0);
      params[P_TILE_COLS] = 2;
      params[P_TILE_ROWS] = 2;
      params[P_ROW_EVERY] = rng.between(1, 8);
      params[P_SHAPE] = SHAPE_RANDOM;
      params[P_BLOCKS] = rng.between(20, 40);
      params[LLR_P_CAP_MODE] = rng.chance(50) ? LLR_CAP_SIZED : LLR_CAP_NONE;
      foreach (RuleWaitShare[i]) begin
        share = RuleWaitShare[i];
        if (!llr_try(params, share, desc)) continue;
        if ((scp_model_result(R_FRAME_STATUS) & LLR_FRAME_ERRORS) != 0) continue;
        fitted = 0;
        escaped = 0;
        for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
          if (scp_model_tile_result(t, T_CAP_WAITS) == 0) continue;
          if (scp_model_tile_result(t, T_ESCAPED) == 0) fitted++;
          else escaped++;
        end
        if (fitted != 0 && escaped != 0) begin
          found = 1'b1;
          break;
        end
      end
    end
    if (!found) begin
      fail("no lossless frame has both a tile that waits and fits and one that waits and escapes");
      return;
    end
    $display("[tb] share frame at %0d%% of the lossless bits, %s: %0d tiles wait and fit, %0d wait and escape",
             share, ll_cap_name(params[LLR_P_CAP_MODE]), fitted, escaped);
    llr_print_tiles("model");
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      $display("[tb] model tile %0d: %0d blocks checked again", t, scp_model_tile_result(t, T_CAP_WAITS));
    end
    check_rate_rule(desc);
    run_frame(desc, 1'b0);
    rule_check_slots(desc);
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      if (llr_tile_bit(t, LLR_TILE_LOSSY)) llr_check_frame(desc, t, 1'b1, llr_tile_bit(t, LLR_TILE_ESCAPED));
    end
    llr_decode(desc, decoded);
  endtask

  // Frame of SHAPE_LAG tiles at QP 4, where the reserve is the sum of the four bounds until the
  // QP rises above 4
  task rule_mixed_make(input int quant, output desc_t desc);
    params_t params;
    base_params(params);
    params[P_QP] = RULE_LL_QP;
    params[P_QUANT] = quant;
    params[P_TILE_COLS] = 2;
    params[P_TILE_ROWS] = 1;
    params[P_BLOCKS] = rng.between(100, 160);
    params[P_SHAPE] = SHAPE_LAG;
    params[P_ROW_EVERY] = rng.between(2, 6);
    params[P_AMPLITUDE] = rng.between(400, 2000);
    rate_make(params, desc);
  endtask

  // Lossy tiles of mixed block sizes at the cap edge: the largest cap at which a tile escapes
  // and the next, at which none does. On both sides the rate decisions take the sum of four
  // unequal bounds at QP 4 or below and four times the largest above it, and the block QPs
  // differ from those of the earlier rule. One frame of each quantizer.
  task test_rate_reserve_edge();
    desc_t desc;
    int unsigned cap;
    int unsigned edge_cap;
    int unsigned low;
    int unsigned high;
    int unsigned middle;
    longint unsigned need;
    int changed[2];
    bit both;
    int escape_tile;
    bit found;
    rate_options(1'b1);
    start_tests();
    for (int quant = 0; quant < 3; quant++) begin
      found = 1'b0;
      for (int s = 0; s < int'(LAG_SEARCH_SEEDS) && !found; s++) begin
        rule_mixed_make(quant, desc);
        need = need_bytes(desc);

        // Bisect for a cap without an escape whose next smaller cap escapes, from the need at the
        // initial QP doubled until no tile escapes
        low = smallest_cap(desc) / 32;
        high = int'((need + 63) / 32);
        desc_set_budget(desc, budget_for_cap(desc, 32 * low));
        void'(scp_model_expect(desc, 0));
        if (scp_model_result(R_ESCAPED) == 0) continue;
        for (int step = 0; step < 4; step++) begin
          desc_set_budget(desc, budget_for_cap(desc, 32 * high));
          void'(scp_model_expect(desc, 0));
          if (scp_model_result(R_ESCAPED) == 0) break;
          high *= 2;
        end
        if (scp_model_result(R_ESCAPED) != 0) continue;
        while (high - low > 1) begin
          middle = (low + high) / 2;
          desc_set_budget(desc, budget_for_cap(desc, 32 * middle));
          void'(scp_model_expect(desc, 0));
          if (scp_model_result(R_ESCAPED) != 0) low = middle;
          else high = middle;
        end
        edge_cap = 32 * high;

        // Both reserves on both sides of the edge
        both = 1'b1;
        for (int side = 0; side < 2; side++) begin
          desc_set_budget(desc, budget_for_cap(desc, edge_cap - 32 * (1 - side)));
          changed[side] = rule_changed_tiles(desc);
          void'(rate_rule_faults(desc));
          if (rule_sum_reserves == 0 || rule_max_reserves == 0) both = 1'b0;
          if ($test$plusargs("rule_scan")) $display("[tb] scan side %0d: %0d sums, %0d largest", side, rule_sum_reserves, rule_max_reserves);
        end
        if ($test$plusargs("rule_scan")) begin
          $display("[tb] scan quantizer %0d frame %0d: edge at %0d bytes, %0d and %0d tiles changed, both reserves %0d",
                   quant, s, edge_cap, changed[0], changed[1], both);
        end
        if (both && changed[0] != 0 && changed[1] != 0) found = 1'b1;
      end
      if (!found) begin
        fail($sformatf("no quantizer %0d frame reaches the cap edge with QPs changed by the reserve", quant));
        continue;
      end
      for (int side = 0; side < 2; side++) begin
        cap = edge_cap - 32 * (1 - side);
        desc_set_budget(desc, budget_for_cap(desc, cap));
        void'(scp_model_expect(desc, 0));
        escape_tile = -1;
        for (int t = 0; t < int'(desc_tiles(desc)) && escape_tile < 0; t++) if (first_escape(t) >= 0) escape_tile = t;
        void'(rate_rule_faults(desc));
        $display("[tb] quantizer %0d, cap %0d bytes: %0d blocks escaped%s, %0d tiles with QPs other than the earlier rule's",
                 quant, cap, scp_model_result(R_ESCAPED),
                 (escape_tile < 0) ? "" : $sformatf(" from tile %0d block %0d", escape_tile, first_escape(escape_tile)),
                 changed[side]);
        $display("[tb] reserve: %0d decisions on the sum of four unequal bounds, %0d on four times the largest",
                 rule_sum_reserves, rule_max_reserves);
        if ((side == 0) != (scp_model_result(R_ESCAPED) != 0)) fail("the escape does not follow the cap edge");
        print_rate_model(desc);
        rule_frame(desc, 1'b0);
      end
    end
  endtask

  // Frames at QP 4 in which a row-start rise is held by the margin and a later one at QP 4 or
  // below passes it, at the largest cap below the need at QP 4 or the largest share of the
  // lossless bits that shows both, in lossy and in lossless tiles
  task test_rate_qp4_margin();
    params_t params;
    desc_t desc;
    longint unsigned need;
    int unsigned low;
    int unsigned high;
    bit found;
    rate_options(1'b1);
    start_tests();
    ts_tables();

    // Lossy
    found = 1'b0;
    for (int s = 0; s < RULE_SEARCH_SEEDS && !found; s++) begin
      base_params(params);
      params[P_QP] = RULE_LL_QP;
      params[P_QUANT] = rng.below(3);
      params[P_TILE_COLS] = 2;
      params[P_BLOCKS] = rng.between(48, 96);
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = rng.between(2, 3);
      params[P_LH] = rng.between(2, 3);
      params[P_ROW_EVERY] = rng.between(2, 4);
      params[P_AMPLITUDE] = rng.between(20, 400);
      rate_make(params, desc);
      need = need_bytes(desc) / desc_tiles(desc);
      low = int'((need * 6 / 10) / 32 * 32);
      high = int'(need / 32 * 32);
      if (low < smallest_cap(desc)) low = smallest_cap(desc);
      for (int unsigned cap = high; cap >= low && !found; cap -= 32) begin
        desc_set_budget(desc, budget_for_cap(desc, cap));
        void'(scp_model_expect(desc, 0));
        if ($test$plusargs("rule_scan")) begin
          void'(rate_rule_faults(desc));
          $display("[tb] scan frame %0d cap %0d of need %0d: %0d escaped, %0d held, %0d past, %0d tiles, %0d row rises, %0d mark, %0d falls",
                   s, cap, need, scp_model_result(R_ESCAPED), rule_margin_held, rule_margin_rises, rule_margin_tiles,
                   rule_row_rises, rule_mark_rises, rule_falls);
        end
        if (scp_model_result(R_ESCAPED) != 0) continue;
        if (rate_rule_faults(desc) != 0 || rule_margin_tiles == 0) continue;
        found = 1'b1;
        $display("[tb] lossy frame, quantizer %0d, cap %0d bytes: %0d rises held by the margin, %0d past it, %0d tiles with both",
                 params[P_QUANT], cap, rule_margin_held, rule_margin_rises, rule_margin_tiles);
      end
    end
    if (!found) fail("no lossy frame at QP 4 holds a rise by the margin and passes it later");
    else rule_frame(desc);

    // Lossless
    found = 1'b0;
    for (int s = 0; s < RULE_SEARCH_SEEDS && !found; s++) begin
      llr_params(params, rng.between(8, 14), (s % 2 == 0) ? LLR_RESIDUAL : LLR_BURST, 0);
      params[P_TILE_COLS] = 2;
      params[P_TILE_ROWS] = 1;
      params[P_ROW_EVERY] = rng.between(2, 8);
      llr_4x4_blocks(params, LLR_TILE_BLOCKS_LOW, LLR_TILE_BLOCKS_HIGH);
      for (int share = 130; share >= 90 && !found; share -= 4) begin
        if (!llr_try(params, share, desc)) continue;
        if (rate_rule_faults(desc) != 0 || rule_margin_tiles == 0) continue;
        found = 1'b1;
        $display("[tb] lossless frame at %0d%% of its lossless bits: %0d rises held by the margin, %0d past it, %0d tiles with both",
                 share, rule_margin_held, rule_margin_rises, rule_margin_tiles);
      end
    end
    if (!found) begin
      fail("no lossless frame holds a rise by the margin and passes it later");
      return;
    end
    llr_print_tiles("model");
    rule_frame(desc);
  endtask
