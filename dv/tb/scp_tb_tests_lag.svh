// Retirement lag tests

  localparam int unsigned LAG_FRAMES = 3;
  localparam int unsigned LAG_SEARCH_SEEDS = 12;
  localparam int unsigned LAG_TILES = 4;

  // Lags of the coded blocks of the frame the model ran last
  int lag_seen[9];
  int lag_floor_held;
  int lag_double_steps;

  // Count the lags of the coded blocks, those held by the floor d(k-1) - 1 above d*(k), and the
  // blocks whose j(k) moves on by two
  function void count_lags(desc_t desc);
    int info[8];
    int lags[$];
    int stored[$];
    int sum;
    int fit;
    foreach (lag_seen[d]) lag_seen[d] = 0;
    lag_floor_held = 0;
    lag_double_steps = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      tile_lags(t, lags);
      stored.delete();
      foreach (lags[b]) begin
        stored.push_back(scp_model_block_info(t, b, info));
        if (info[B_ESCAPED] != 0) break;
        lag_seen[lags[b]]++;
        if (b == 0) continue;

        // Window alone, without the floor
        sum = 0;
        fit = int'(LAG_MAX);
        for (int d = 1; d <= int'(LAG_MAX); d++) begin
          sum += (b - d + 1 >= 0) ? stored[b-d+1] : int'(LAG_COEFS);
          if (d >= int'(LAG_MIN) && sum >= int'(LAG_COEFS)) begin
            fit = d;
            break;
          end
        end
        if (fit < lags[b]) lag_floor_held++;
        if (lags[b] == lags[b-1] - 1) lag_double_steps++;
      end
    end
  endfunction

  function bit every_lag_seen();
    for (int d = int'(LAG_MIN); d <= int'(LAG_MAX); d++) if (lag_seen[d] == 0) return 1'b0;
    return 1'b1;
  endfunction

  function string lag_counts();
    string text;
    text = "";
    for (int d = int'(LAG_MIN); d <= int'(LAG_MAX); d++) text = {text, $sformatf(" d=%0d:%0d", d, lag_seen[d])};
    return text;
  endfunction

  // Frame of SHAPE_LAG tiles, with the class table of its QP in the model
  task lag_make(input int quant, input int blocks, input int row_every, output desc_t desc);
    params_t params;
    base_params(params);
    params[P_QP] = rng.between(16, 36);
    params[P_QUANT] = quant;
    params[P_TILE_COLS] = LAG_TILES / 2;
    params[P_TILE_ROWS] = 2;
    params[P_BLOCKS] = blocks;
    params[P_SHAPE] = SHAPE_LAG;
    params[P_ROW_EVERY] = row_every;
    params[P_AMPLITUDE] = rng.between(100, 2000);
    rate_make(params, desc);
  endtask

  // Need of the cap check at block k had it read the retirement of block k - d(k) and added the
  // bounds of blocks k - d(k) + 1 to k, a rule that escapes tiles of 4x4 blocks early
  function longint lag_rule_need(int tile, int k);
    int info[8];
    longint need;
    int blocks;
    int back;
    blocks = int'(scp_model_tile_result(tile, T_BLOCKS));
    back = k - scp_model_block_lag(tile, k);
    need = 32 + 8 * longint'(blocks - k - 1);
    if (back >= 0) begin
      void'(scp_model_block_info(tile, back, info));
      need += longint'(unsigned'(info[B_BITPOS]));
    end
    for (int j = back + 1; j <= k; j++) begin
      if (j < 0) continue;
      void'(scp_model_block_info(tile, j, info));
      need += longint'(info[B_WBOUND]);
    end
    return need;
  endfunction

  // Coded blocks of a tile that the rule by d(k) would have escaped
  function int lag_rule_escapes(int tile, int unsigned cap);
    int info[8];
    int count;
    count = 0;
    for (int b = 0; scp_model_block_info(tile, b, info) >= 0; b++) begin
      if (info[B_ESCAPED] != 0) break;
      if (lag_rule_need(tile, b) > 8 * (longint'(cap) - 4)) count++;
    end
    return count;
  endfunction

  // Coded blocks of a tile at the longest lag
  function int longest_lag_coded(int tile);
    int info[8];
    int count;
    count = 0;
    for (int b = 0; scp_model_block_info(tile, b, info) >= 0; b++) begin
      if (info[B_ESCAPED] != 0) break;
      if (scp_model_block_lag(tile, b) == int'(LAG_MAX)) count++;
    end
    return count;
  endfunction

  // Cap decisions of the model against the rule: every coded block fits, the escape does not
  function int cap_rule_faults(desc_t desc, int unsigned cap);
    longint coded_margin;
    longint escape_margin;
    int faults;
    faults = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      cap_margins(t, cap, coded_margin, escape_margin);
      if (coded_margin < 0 || (first_escape(t) >= 0 && escape_margin >= 0)) begin
        $display("[tb] tile %0d: escape at block %0d, least coded margin %0d, escape margin %0d", t,
                 first_escape(t), coded_margin, escape_margin);
        faults++;
      end
    end
    return faults;
  endfunction

  // Block QPs of the stream the design wrote, decoded by the model, against the encoder model
  function int stream_qp_faults(desc_t encoded, int encode_index, desc_t decoded, int decode_index);
    int info[8];
    int expected[int];
    int faults;
    int blocks;
    void'(scp_model_expect(encoded, encode_index));
    for (int t = 0; t < int'(desc_tiles(encoded)); t++) begin
      for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) begin
        if (info[B_ESCAPED] == 0) expected[t*65536+b] = info[B_QP];
      end
    end
    void'(scp_model_expect(decoded, decode_index));
    faults = 0;
    blocks = 0;
    for (int t = 0; t < int'(desc_tiles(encoded)); t++) begin
      for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) begin
        if (!expected.exists(t * 65536 + b)) continue;
        blocks++;
        if (info[B_QP] != expected[t*65536+b]) begin
          if (faults < MAX_BLOCK_REPORTS) begin
            $display("[tb] tile %0d block %0d: QP %0d in the stream, %0d in the model", t, b, info[B_QP],
                     expected[t*65536+b]);
          end
          faults++;
        end
      end
    end
    if (blocks != expected.size()) begin
      $display("[tb] %0d coded blocks decoded from the stream, %0d expected", blocks, expected.size());
      faults++;
    end
    if (faults == 0) $display("[tb] %0d block QPs of the stream match the model", blocks);
    return faults;
  endfunction

  // Encode with rate control, check the limits, then decode the stream and check its block QPs
  task lag_frame(input desc_t desc);
    desc_t decoded;
    int encode_index;
    int decode_index;
    int faults;
    load_class_table(desc);
    check_rate_rule(desc);
    print_rate_model(desc);
    encode_index = int'(fw_prod);
    run_frame(desc, 1'b0);
    check_rate_limits(desc, encode_index);
    decode_of(desc, decoded);
    $display("[tb] decoding the stream just encoded");
    decode_index = int'(fw_prod);
    run_frame(decoded, 1'b1);
    errors += check_escaped_zero(desc, encode_index, decoded);
    faults = stream_qp_faults(desc, encode_index, decoded, decode_index);
    if (faults != 0) fail($sformatf("%0d block QPs of the stream differ from the model", faults));
  endtask

  // Tiles mostly of 4x4 runs, at a cap where a tile escapes in mid-tile at a block of lag 8
  // after coding blocks of lag 8. The cap check stays at block k - 4, so the frame is also one in
  // which a check by d(k) would have escaped blocks that are coded. Each frame takes one quantizer.
  task test_lag_cap_edge();
    desc_t desc;
    int unsigned cap;
    int unsigned found_cap;
    longint unsigned need;
    int escape;
    int escape_tile;
    int lag_escapes;
    bit found;
    rate_options(1'b1);
    start_tests();
    for (int quant = 0; quant < int'(LAG_FRAMES); quant++) begin
      found = 1'b0;
      for (int s = 0; s < int'(LAG_SEARCH_SEEDS) && !found; s++) begin
        lag_make(quant, rng.between(48, 64), rng.between(0, 8), desc);
        need = need_bytes(desc);
        for (cap = smallest_cap(desc); longint'(cap) <= need && !found; cap += 32) begin
          desc_set_budget(desc, budget_for_cap(desc, cap));
          void'(scp_model_expect(desc, 0));
          count_lags(desc);
          if (lag_seen[LAG_MAX] < 8) continue;

          // Escape in the tile's second third, past the first run of 4x4 blocks
          for (int t = 0; t < int'(desc_tiles(desc)) && !found; t++) begin
            escape = first_escape(t);
            if (escape < int'(scp_model_tile_result(t, T_BLOCKS)) / 3) continue;
            if (scp_model_block_lag(t, escape) != int'(LAG_MAX) || longest_lag_coded(t) == 0) continue;
            if (lag_rule_escapes(t, cap) == 0) continue;
            found = 1'b1;
            found_cap = cap;
            escape_tile = t;
          end
        end
      end
      if (!found) begin
        $fatal(1, "TEST FAILED %s seed %0d: no quantizer %0d frame escapes at lag 8 after coding blocks of lag 8",
               test_name, seed, quant);
      end
      desc_set_budget(desc, budget_for_cap(desc, found_cap));
      void'(scp_model_expect(desc, 0));
      count_lags(desc);
      lag_escapes = 0;
      for (int t = 0; t < int'(desc_tiles(desc)); t++) lag_escapes += lag_rule_escapes(t, found_cap);
      $display("[tb] quantizer %0d, cap %0d bytes: tile %0d escapes at block %0d of lag 8, coded lags%s",
               quant, found_cap, escape_tile, first_escape(escape_tile), lag_counts());
      $display("[tb] %0d coded blocks would have escaped under a cap check by d(k)", lag_escapes);
      for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
        $display("[tb] model tile %0d: %0d blocks, first escape %0d, %0d coded at lag 8, %0d bytes", t,
                 scp_model_tile_result(t, T_BLOCKS), first_escape(t), longest_lag_coded(t),
                 scp_model_tile_result(t, T_BYTES));
      end

      // Stimulus of the frame: coded blocks of lag 8 and an escape
      if (lag_seen[LAG_MAX] == 0) fail("no coded block has lag 8");
      if (scp_model_result(R_ESCAPED) == 0) fail("no tile escapes");
      if (cap_rule_faults(desc, found_cap) != 0) fail("the model's cap decisions differ from the cap rule");
      else $display("[tb] model cap decisions follow the check at block k - 4 in every tile");
      if ($test$plusargs("model_only")) check_rate_rule(desc);
      else lag_frame(desc);
    end
  endtask

  // Mixed block sizes with row starts, at a cap where the QP steps up and down at row starts and
  // rises at the high-water mark, whose hold by a recent rise is taken too, while the lag takes
  // every value from 4 to 8 and is held by its floor. The reserve of a 32x32 block lowers the
  // target enough that most tiles also pass it.
  task test_lag_rate_mixed();
    desc_t desc;
    int unsigned cap;
    int unsigned found_cap;
    longint unsigned need;
    bit found;
    rate_options(1'b1);
    start_tests();
    for (int quant = 0; quant < int'(LAG_FRAMES); quant++) begin
      found = 1'b0;
      for (int s = 0; s < int'(LAG_SEARCH_SEEDS) && !found; s++) begin
        lag_make(quant, rng.between(120, 160), rng.between(4, 8), desc);
        need = need_bytes(desc);
        for (cap = smallest_cap(desc); longint'(cap) <= need && !found; cap += 32) begin
          desc_set_budget(desc, budget_for_cap(desc, cap));
          void'(scp_model_expect(desc, 0));
          if (scp_model_result(R_ESCAPED) != 0) continue;
          count_lags(desc);
          if (!every_lag_seen() || lag_floor_held == 0 || lag_double_steps == 0) continue;
          if (rate_rule_faults(desc) != 0) continue;
          if ($test$plusargs("lag_scan")) begin
            $display("[tb] scan cap %0d: %0d row rises, %0d falls, %0d at the mark, %0d past the target, %0d held",
                     cap, rule_row_rises, rule_falls, rule_mark_rises, rule_target_rises, rule_water_held);
          end
          if (rule_mark_rises < 3 || rule_water_held == 0 || rule_row_rises == 0 || rule_falls == 0) continue;
          found = 1'b1;
          found_cap = cap;
        end
      end
      if (!found) begin
        $fatal(1, "TEST FAILED %s seed %0d: no quantizer %0d frame steps its QP at row starts and at the mark",
               test_name, seed, quant);
      end
      desc_set_budget(desc, budget_for_cap(desc, found_cap));
      void'(scp_model_expect(desc, 0));
      count_lags(desc);
      void'(rate_rule_faults(desc));
      $display("[tb] quantizer %0d, cap %0d bytes: coded lags%s, %0d held by the floor, %0d steps of j by two",
               quant, found_cap, lag_counts(), lag_floor_held, lag_double_steps);
      for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
        $display("[tb] model tile %0d: final QP %0d, highest %0d, high-water rises at blocks%s", t,
                 scp_model_tile_result(t, T_FINAL_QP), highest_qp(t), rise_list(t));
      end
      if ($test$plusargs("model_only")) check_rate_rule(desc);
      else lag_frame(desc);
    end
  endtask

  // Memory of each cap wait section: write stretches held and opened, write response delay, ready
  // percentage, and blocks a tile
  localparam int CAP_WAIT_SECTIONS = 3;
  localparam int unsigned CAP_WAIT_HOLD[CAP_WAIT_SECTIONS] = '{0, 2000, 0};
  localparam int unsigned CAP_WAIT_OPEN[CAP_WAIT_SECTIONS] = '{0, 200, 0};
  localparam int unsigned CAP_WAIT_DELAY[CAP_WAIT_SECTIONS] = '{0, 1000, 0};
  localparam int unsigned CAP_WAIT_READY[CAP_WAIT_SECTIONS] = '{100, 100, 5};
  localparam int unsigned CAP_WAIT_BLOCKS[CAP_WAIT_SECTIONS] = '{256, 2048, 1024};

  // Runs of empty 4x4 blocks, which the binarizer takes in four cycles each, first with the
  // quantizer alone holding the lanes back and then with the coder's output held off, so that the
  // cap check of block k comes as near as it can to block k - 4 not yet retired
  task test_lag_cap_wait();
    params_t params;
    desc_t desc;
    longint unsigned waits;
    longint unsigned held;
    longint unsigned held_total;
    int unsigned ahead;
    int unsigned ahead_most;
    start_tests();
    waits = 0;
    held_total = 0;
    ahead_most = 0;
    for (int section = 0; section < CAP_WAIT_SECTIONS; section++) begin
      vif.min_latency = 1;
      vif.max_latency = 8;
      vif.gap_percent = 0;
      vif.ready_percent = CAP_WAIT_READY[section];
      vif.write_hold_cycles = CAP_WAIT_HOLD[section];
      vif.write_open_cycles = CAP_WAIT_OPEN[section];
      vif.write_response_delay = CAP_WAIT_DELAY[section];
      base_params(params);
      params[P_QUANT] = section % 3;
      params[P_QP] = 63;
      params[P_TILE_COLS] = num_lanes;
      params[P_BLOCKS] = CAP_WAIT_BLOCKS[section];
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 2;
      params[P_LH] = 2;
      params[P_AMPLITUDE] = 1;
      make_frame(params, 1'b0, desc);
      $display("[tb] section %0d: quantizer %0d, %0d tiles of %0d empty 4x4 blocks, ready %0d%%, writes held %0d of %0d cycles, responses %0d late",
               section, params[P_QUANT], num_lanes, params[P_BLOCKS], CAP_WAIT_READY[section],
               CAP_WAIT_HOLD[section], CAP_WAIT_HOLD[section] + CAP_WAIT_OPEN[section],
               CAP_WAIT_DELAY[section]);
      for (int i = 0; i < int'(num_lanes); i++) begin
        vif.cap_waits[i] = 0;
        vif.cap_ahead_most[i] = 0;
        vif.coder_held[i] = 0;
      end
      run_frame(desc, 1'b0);

      // Closest approach of every lane
      ahead = 0;
      held = 0;
      for (int i = 0; i < int'(num_lanes); i++) begin
        waits += vif.cap_waits[i];
        held += vif.coder_held[i];
        if (vif.cap_ahead_most[i] > ahead) ahead = vif.cap_ahead_most[i];
      end
      held_total += held;
      if (ahead > ahead_most) ahead_most = ahead;
      $display("[tb] section %0d: %0d cycles of cap wait, at most %0d blocks taken past the last retirement, coder held %0d cycles",
               section, waits, ahead, held);
    end
    vif.write_hold_cycles = 0;
    vif.write_open_cycles = 0;
    vif.write_response_delay = 0;
    vif.ready_percent = 70;

    // Stimulus of the test: the coder held by its output, the binarizer as far ahead as it goes
    if (held_total == 0) fail("the coder's output never held a packet back");
    if (ahead_most < 3) fail($sformatf("the binarizer took at most %0d blocks past the last retirement", ahead_most));
    if (waits == 0) $display("[tb] no cap check waited for the retirement of block k - 4");
  endtask
