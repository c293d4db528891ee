// Rate control and tail escape tests

  // Example descriptor of the requirements, 8K 4:2:2 at 60 frames/s in 3.0 Gbit/s
  localparam int unsigned EXAMPLE_WIDTH = 7680;
  localparam int unsigned EXAMPLE_HEIGHT = 4320;
  localparam longint unsigned EXAMPLE_BUDGET = 50_000_000;
  localparam int unsigned EXAMPLE_QP = 24;
  localparam int unsigned EXAMPLE_TILE_GRID = 8;
  localparam longint unsigned EXAMPLE_SAMPLES = 2 * 7680 * 4320;

  // Dense blocks cover 504 samples on average, so 2,057 fill one 960x540 tile of both components
  localparam int unsigned EXAMPLE_TILE_BLOCKS = 2057;
  localparam int unsigned EXAMPLE_TILE_ROWS = 9;
  localparam int unsigned EXAMPLE_SCALED_BLOCKS = 640;

  // Full-size buffers lie apart, because the tile data alone is about 90 MB
  localparam longint unsigned EXAMPLE_COEF_BASE = 64'h80_0000_0000;
  localparam longint unsigned EXAMPLE_STREAM_BASE = 64'h90_0000_0000;
  localparam longint unsigned EXAMPLE_SCALING_BASE = 64'hA0_0000_0000;
  localparam longint unsigned EXAMPLE_RECORD_BASE = 64'hA0_0000_1000;

  localparam longint unsigned BUDGET_LIMIT = 64'hFFFF_FFE0;
  localparam int unsigned RATE_RANDOM_FRAMES = 10;
  localparam int unsigned SEARCH_SEEDS = 40;

  // Blocks between the retirement that the cap check reads and the block it checks
  localparam int unsigned CAP_CHECK_LAG = 4;

  // QP at or below which a row-start rise needs the margin, the lossless floor, and the tile cap
  // slot of the model
  localparam int RULE_MARGIN_QP = 4;
  localparam int RULE_LOSSLESS_QUANT = 3;
  localparam int RULE_T_CAP = 14;

  // Stream header and index offsets
  localparam longint unsigned HDR_CAP = 28;
  localparam longint unsigned HDR_BYTES = 32;
  localparam longint unsigned HDR_INDEX = 256;
  localparam longint unsigned INDEX_ENTRY = 32;
  localparam longint unsigned REC_ESCAPED = 8;
  localparam longint unsigned REC_TILES = 32;

  // Descriptor helpers

  function void rate_options(bit on);
    scp_model_set_option(OPT_RATE_CONTROL, int'(on));
    scp_model_set_option(OPT_CAP_CHECK, int'(on));
  endfunction

  function void desc_set_budget(ref desc_t desc, input longint unsigned bits);
    desc[D_BUDGET] = int'((bits > BUDGET_LIMIT) ? BUDGET_LIMIT[31:0] : bits[31:0]);
  endfunction

  function void desc_set_qp(ref desc_t desc, input int qp);
    desc[D_CTRL] = (desc[D_CTRL] & ~32'h003F_0000) | (qp << 16);
  endfunction

  function void desc_set_quant(ref desc_t desc, input int quant);
    desc[D_CTRL] = (desc[D_CTRL] & ~32'h0000_0030) | ((quant & 3) << 4);
  endfunction

  function int desc_qp(desc_t desc);
    return (desc[D_CTRL] >> 16) & 63;
  endfunction

  function int unsigned most_blocks(desc_t desc);
    longint unsigned coef;
    int unsigned most;
    coef = desc_addr(desc, D_COEF_LO);
    most = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      if (mem_read32(coef + 16 * t + 8) > most) most = mem_read32(coef + 16 * t + 8);
    end
    return most;
  endfunction

  function longint unsigned budget_for_cap(desc_t desc, int unsigned cap);
    return 8 * (longint'(STREAM_HDR_BYTES) + longint'(desc_tiles(desc)) * cap);
  endfunction

  // Smallest cap that setup accepts, from 8 (cap - 4) >= 32 + 8 K
  function int unsigned smallest_cap(desc_t desc);
    int unsigned cap;
    cap = (most_blocks(desc) + 8 + 31) & ~32'd31;
    return (cap < 64) ? 64 : cap;
  endfunction

  // Bytes written at the initial QP with neither rate control nor the cap check
  function longint unsigned need_bytes(desc_t desc);
    desc_t open_desc;
    longint unsigned bytes;
    open_desc = desc;
    desc_set_budget(open_desc, BUDGET_LIMIT);
    rate_options(1'b0);
    void'(scp_model_expect(open_desc, 0));
    bytes = longint'(scp_model_result(R_BYTES));
    rate_options(1'b1);
    return bytes;
  endfunction

  // Samples covered by the blocks of the frame the model ran last
  function longint unsigned model_area();
    int info[8];
    longint unsigned area;
    area = 0;
    for (int t = 0; t < int'(scp_model_result(R_TILES)); t++) begin
      for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) begin
        area += longint'(1) << (info[B_LW] + info[B_LH]);
      end
    end
    return area;
  endfunction

  // Model views of one tile of the frame the model ran last

  // Retirement lag d(k) of every block read, from the stored counts by the coding specification
  function void tile_lags(int tile, ref int lags[$]);
    int info[8];
    int stored[$];
    int count;
    int sum;
    int fit;
    int previous;
    lags.delete();
    previous = int'(LAG_MIN);
    for (int b = 0; ; b++) begin
      count = scp_model_block_info(tile, b, info);
      if (count < 0) break;
      stored.push_back(count);
      sum = 0;
      fit = int'(LAG_MAX);
      for (int d = 1; d <= int'(LAG_MAX); d++) begin
        sum += (b - d + 1 >= 0) ? stored[b-d+1] : int'(LAG_COEFS);
        if (d >= int'(LAG_MIN) && sum >= int'(LAG_COEFS)) begin
          fit = d;
          break;
        end
      end
      previous = (fit > previous - 1) ? fit : previous - 1;
      lags.push_back(previous);
    end
  endfunction

  // Blocks up to the first escape whose model lag differs from the rule
  function int lag_faults(desc_t desc);
    int lags[$];
    int info[8];
    int faults;
    faults = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      tile_lags(t, lags);
      foreach (lags[b]) begin
        void'(scp_model_block_info(t, b, info));
        if (scp_model_block_lag(t, b) != lags[b]) begin
          if (faults < MAX_BLOCK_REPORTS) begin
            $display("[tb] tile %0d block %0d: model lag %0d, the rule gives %0d", t, b,
                     scp_model_block_lag(t, b), lags[b]);
          end
          faults++;
        end
        if (info[B_ESCAPED] != 0) break;
      end
    end
    return faults;
  endfunction

  function int first_escape(int tile);
    int info[8];
    for (int b = 0; scp_model_block_info(tile, b, info) >= 0; b++) begin
      if (info[B_ESCAPED] != 0) return b;
    end
    return -1;
  endfunction

  // Blocks from block 4 and from j(k) = k - d(k) >= 0 on without a row start whose QP is above the
  // block before
  function int high_water_rises(int tile, int from = 4);
    int info[8];
    int lags[$];
    int previous;
    int rises;
    rises = 0;
    previous = -1;
    tile_lags(tile, lags);
    for (int b = 0; scp_model_block_info(tile, b, info) >= 0; b++) begin
      if (info[B_ESCAPED] != 0) break;
      if (b >= from && b >= lags[b] && info[B_ROW_START] == 0 && info[B_QP] > previous) rises++;
      previous = info[B_QP];
    end
    return rises;
  endfunction

  // Coded blocks at the given QP
  function int blocks_at_qp(int tile, int qp);
    int info[8];
    int count;
    count = 0;
    for (int b = 0; scp_model_block_info(tile, b, info) >= 0; b++) begin
      if (info[B_ESCAPED] == 0 && info[B_QP] == qp) count++;
    end
    return count;
  endfunction

  // Quantizer 3 in the control word selects a lossless frame
  function bit desc_lossless(desc_t desc);
    return ((desc[D_CTRL] >> 4) & 3) == RULE_LOSSLESS_QUANT;
  endfunction

  // Bit capacity C of one tile of the frame the model ran last, from its own cap
  function longint tile_capacity(int tile);
    return 8 * (scp_model_tile_result(tile, RULE_T_CAP) - 4);
  endfunction

  // Results of the last cap walk of a tile
  int cap_walk_escape;
  int cap_walk_waits;
  int cap_walk_wait_fits;
  int cap_walk_faults;
  longint cap_walk_first_least;
  longint cap_walk_second_least;
  longint cap_walk_escape_first;
  longint cap_walk_escape_second;

  // Cap check of every block of a tile up to its escape, worked again from the coding
  // specification with the model's bit positions and bounds. Block k is checked over
  // P(k-4) + W(k-3) + ... + W(k) + 32 + 8 (K - 1 - k). In a lossless frame a block that fails
  // waits and is checked again over P(k-1) + W(k) + 32 + 8 (K - 1 - k), and only that check
  // escapes. A coded block must pass its deciding check and the escape must fail it. The least
  // margins of each form count coded blocks alone, and a form not met keeps the largest value.
  function void cap_walk(int tile, int blocks, bit lossless, bit quiet = 1'b0);
    int info[8];
    longint wbound[$];
    longint bitpos[$];
    longint capacity;
    longint tail;
    longint first;
    longint second;
    bit fits;
    bit waited;
    int back;
    capacity = tile_capacity(tile);
    cap_walk_escape = -1;
    cap_walk_waits = 0;
    cap_walk_wait_fits = 0;
    cap_walk_faults = 0;
    cap_walk_first_least = 64'h7FFF_FFFF_FFFF_FFFF;
    cap_walk_second_least = 64'h7FFF_FFFF_FFFF_FFFF;
    cap_walk_escape_first = 64'h7FFF_FFFF_FFFF_FFFF;
    cap_walk_escape_second = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int b = 0; scp_model_block_info(tile, b, info) >= 0; b++) begin
      wbound.push_back(longint'(info[B_WBOUND]));
      bitpos.push_back(longint'(unsigned'(info[B_BITPOS])));

      // First form over the bounds since block k - 4
      back = b - int'(CAP_CHECK_LAG);
      tail = 32 + 8 * longint'(blocks - b - 1);
      first = tail;
      if (back >= 0) first += bitpos[back];
      for (int j = back + 1; j <= b; j++) if (j >= 0) first += wbound[j];
      fits = first <= capacity;

      // Second form after block k - 1 retires, lossless frames alone
      waited = lossless && !fits;
      second = tail + wbound[b];
      if (b >= 1) second += bitpos[b-1];
      if (waited) begin
        cap_walk_waits++;
        fits = second <= capacity;
        if (fits) cap_walk_wait_fits++;
      end

      if (info[B_ESCAPED] != 0) begin
        cap_walk_escape = b;
        cap_walk_escape_first = capacity - first;
        if (waited) cap_walk_escape_second = capacity - second;
        if (fits) begin
          if (!quiet && cap_walk_faults < MAX_BLOCK_REPORTS) begin
            $display("[tb] tile %0d block %0d: escaped, but the cap check passes (first form %0d, second %0d, C %0d)",
                     tile, b, first, waited ? second : -1, capacity);
          end
          cap_walk_faults++;
        end
        break;
      end
      if (!fits) begin
        if (!quiet && cap_walk_faults < MAX_BLOCK_REPORTS) begin
          $display("[tb] tile %0d block %0d: coded, but the cap check fails (first form %0d, second %0d, C %0d)",
                   tile, b, first, waited ? second : -1, capacity);
        end
        cap_walk_faults++;
      end
      if (!waited && capacity - first < cap_walk_first_least) cap_walk_first_least = capacity - first;
      if (waited && capacity - second < cap_walk_second_least) cap_walk_second_least = capacity - second;
    end
  endfunction

  // Cap check margin, C minus the checked sum, at each coded block and at the escape, for the
  // check that decides each block. A tile without an escape gets the largest margin at its
  // escape, so that no test takes it for one.
  function void cap_margins(int tile, int unsigned cap, output longint smallest_coded,
                            output longint escape_margin, input bit lossless = 1'b0);
    if (tile_capacity(tile) != 8 * (longint'(cap) - 4)) begin
      fail($sformatf("tile %0d: model cap %0d bytes, %0d expected", tile,
                     scp_model_tile_result(tile, RULE_T_CAP), cap));
    end
    cap_walk(tile, int'(scp_model_tile_result(tile, T_BLOCKS)), lossless, 1'b1);
    smallest_coded = (cap_walk_first_least < cap_walk_second_least) ? cap_walk_first_least :
        cap_walk_second_least;
    escape_margin = lossless && cap_walk_escape_second != 64'h7FFF_FFFF_FFFF_FFFF ? cap_walk_escape_second :
        cap_walk_escape_first;
  endfunction

  // Blocks checked again, in every tile, and the model's count of them
  int cap_rule_waits;
  int cap_rule_wait_fits;
  int cap_rule_wait_escapes;

  // Cap decisions of the model against the rule in every tile of the frame it ran last, and its
  // count of blocks checked again in each tile
  function int cap_check_faults(desc_t desc, bit quiet = 1'b0);
    int faults;
    bit lossless;
    lossless = desc_lossless(desc);
    faults = 0;
    cap_rule_waits = 0;
    cap_rule_wait_fits = 0;
    cap_rule_wait_escapes = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      cap_walk(t, int'(mem_read32(desc_addr(desc, D_COEF_LO) + 16 * t + 8)), lossless, quiet);
      faults += cap_walk_faults;
      cap_rule_waits += cap_walk_waits;
      cap_rule_wait_fits += cap_walk_wait_fits;
      if (cap_walk_waits != cap_walk_wait_fits) cap_rule_wait_escapes++;
      if (scp_model_tile_result(t, T_CAP_WAITS) != longint'(cap_walk_waits)) begin
        if (!quiet) begin
          $display("[tb] tile %0d: the model checked %0d blocks again, the rule %0d", t,
                   scp_model_tile_result(t, T_CAP_WAITS), cap_walk_waits);
        end
        faults++;
      end
    end
    return faults;
  endfunction

  // Decisions of the last rule check, for the log
  int rule_row_rises;
  int rule_mark_rises;
  int rule_target_rises;
  int rule_water_held;
  int rule_falls;
  int rule_margin_rises;
  int rule_margin_held;

  // Decisions of a lossy frame whose reserve was the sum of four unequal bounds, and whose
  // reserve was four times the largest
  int rule_sum_reserves;
  int rule_max_reserves;

  // Tiles in which a row-start rise from QP 4 or below was held by the margin and a later one
  // passed it
  int rule_margin_tiles;

  // Reserve R at the retirement of block j: four times the largest bound of blocks j - 3 to j.
  // When block j was coded at QP 4 or below it is the sum of those bounds, which the cap check
  // of block j added to P(j - 4), and in a lossless frame the bound of block j alone, which the
  // second form of the check added to P(j - 1). Blocks below 0 are left out.
  function longint rate_reserve(longint wbound[$], int back, int back_qp, bit lossless);
    longint reserve;
    reserve = 0;
    if (lossless) return wbound[back];
    for (int j = back - 3; j <= back; j++) begin
      if (j < 0) continue;
      if (back_qp <= RULE_MARGIN_QP) reserve += wbound[j];
      else if (4 * wbound[j] > reserve) reserve = 4 * wbound[j];
    end
    return reserve;
  endfunction

  // QP of every coded block of the frame the model ran last, worked again from the rule of the
  // coding specification with the model's bit positions, bounds and stored counts. A rise is a QP
  // above the block before, whatever its cause. At a row start from QP 4 or below the tile must
  // run a sixteenth of its target ahead, P * Ctile * 16 > T * (16 D + Ctile). A margin hold is a
  // row start at which the trajectory alone would have raised the QP and nothing raised it. A
  // lossless frame never falls below QP 4, and every tile takes its own cap.
  function int rate_rule_faults(desc_t desc);
    int info[8];
    int lags[$];
    int stored[$];
    int qps[$];
    longint unsigned bitpos[$];
    longint wbound[$];
    longint unsigned ctile;
    longint unsigned done;
    longint capacity;
    longint target;
    longint reserve;
    logic signed [95:0] spent;
    logic signed [95:0] planned;
    logic signed [95:0] mark;
    logic signed [95:0] ahead;
    bit lossless;
    bit recent;
    bit margin;
    bit row_up;
    bit water;
    bit up;
    bit down;
    bit held_tile;
    bit rise_after_hold;
    int floor_qp;
    int count;
    int qp;
    int back;
    int summed;
    int faults;
    faults = 0;
    rule_row_rises = 0;
    rule_mark_rises = 0;
    rule_target_rises = 0;
    rule_water_held = 0;
    rule_falls = 0;
    rule_margin_rises = 0;
    rule_margin_held = 0;
    rule_margin_tiles = 0;
    rule_sum_reserves = 0;
    rule_max_reserves = 0;
    lossless = desc_lossless(desc);
    floor_qp = lossless ? RULE_MARGIN_QP : 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      capacity = tile_capacity(t);
      ctile = longint'(mem_read32(desc_addr(desc, D_COEF_LO) + 16 * t + 12));
      qp = desc_qp(desc);
      done = 0;
      summed = -1;
      held_tile = 1'b0;
      rise_after_hold = 1'b0;
      tile_lags(t, lags);
      stored.delete();
      qps.delete();
      bitpos.delete();
      wbound.delete();
      for (int b = 0; ; b++) begin
        count = scp_model_block_info(t, b, info);
        if (count < 0 || info[B_ESCAPED] != 0) break;
        stored.push_back(count);
        bitpos.push_back(longint'(unsigned'(info[B_BITPOS])));
        wbound.push_back(longint'(info[B_WBOUND]));

        // Step from the state at block j = b - d(b) and the rises of blocks j + 1 to b - 1
        back = b - lags[b];
        if (back >= 0) begin
          while (summed < back) begin
            summed++;
            done += longint'(stored[summed]);
          end
          reserve = rate_reserve(wbound, back, qps[back], lossless);
          if (!lossless && qps[back] > RULE_MARGIN_QP) rule_max_reserves++;
          else if (!lossless && reserve != rate_reserve(wbound, back, RULE_MARGIN_QP + 1, 1'b0)) rule_sum_reserves++;
          target  = capacity - 32 - reserve;
          spent   = $signed(96'(bitpos[back])) * $signed(96'(ctile));
          planned = $signed(96'(target)) * $signed(96'(done));
          mark    = $signed(96'(target)) * ($signed(96'(done)) * 9 + $signed(96'(ctile)));
          ahead   = $signed(96'(target)) * ($signed(96'(done)) * 16 + $signed(96'(ctile)));
          recent  = 1'b0;
          for (int j = back + 1; j < b; j++) if (qps[j] > qps[j-1]) recent = 1'b1;
          margin = qp <= RULE_MARGIN_QP;
          row_up = info[B_ROW_START] != 0 && (margin ? spent * 16 > ahead : spent > planned);
          water = longint'(bitpos[back]) > target || (!recent && spent * 8 > mark);
          up = row_up || water;
          down = info[B_ROW_START] != 0 && spent * 8 < planned * 7;
          if (up && qp < 63) begin
            qp++;
            if (row_up) rule_row_rises++;
            else if (longint'(bitpos[back]) > target) rule_target_rises++;
            else rule_mark_rises++;
            if (row_up && margin) begin
              rule_margin_rises++;
              if (held_tile) rise_after_hold = 1'b1;
            end
          end else if (!up && down && qp > floor_qp) begin
            qp--;
            rule_falls++;
          end
          if (recent && !up && spent * 8 > mark) rule_water_held++;
          if (info[B_ROW_START] != 0 && margin && !up && spent > planned) begin
            rule_margin_held++;
            held_tile = 1'b1;
          end
        end
        if (info[B_QP] != qp) begin
          if (faults < MAX_BLOCK_REPORTS) begin
            $display("[tb] tile %0d block %0d: model QP %0d, the rule gives %0d", t, b, info[B_QP], qp);
          end
          faults++;
          qp = info[B_QP];
        end
        qps.push_back(qp);
      end
      if (rise_after_hold) rule_margin_tiles++;
      if (scp_model_tile_result(t, T_FINAL_QP) != longint'(qp)) begin
        $display("[tb] tile %0d: model final QP %0d, the rule gives %0d", t,
                 scp_model_tile_result(t, T_FINAL_QP), qp);
        faults++;
      end
    end
    return faults;
  endfunction

  // Check the model's QPs against the rule before the design runs
  function void check_rate_rule(desc_t desc);
    int faults;
    void'(scp_model_expect(desc, 0));
    faults = lag_faults(desc);
    if (faults != 0) fail($sformatf("%0d block lags of the model differ from the lag rule", faults));
    faults = rate_rule_faults(desc);
    $display("[tb] rule: %0d row-start rises, %0d rises at the mark, %0d past the target, %0d held by a recent rise, %0d falls",
             rule_row_rises, rule_mark_rises, rule_target_rises, rule_water_held, rule_falls);
    $display("[tb] rule: %0d row-start rises from QP %0d or below past the margin, %0d held by it",
             rule_margin_rises, RULE_MARGIN_QP, rule_margin_held);
    if (faults != 0) fail($sformatf("%0d block QPs of the model differ from the rate rule", faults));
    else $display("[tb] model QPs follow the rate rule in every tile");
    faults = cap_check_faults(desc);
    if (desc_lossless(desc)) begin
      $display("[tb] cap rule: %0d blocks checked again at block k - 1, %0d of them coded",
               cap_rule_waits, cap_rule_wait_fits);
    end
    if (faults != 0) fail($sformatf("%0d cap decisions of the model differ from the cap rule", faults));
    else $display("[tb] model cap decisions follow the cap rule in every tile");
    if ($test$plusargs("rate_log")) print_rate_log(desc, $test$plusargs("rate_log_all"));
  endfunction

  // Per-block log of every tile that ends at QP 63 (+rate_log) or of every tile (+rate_log_all):
  // each QP step with its cause, and the bits against the trajectory and the mark at row starts
  function void print_rate_log(desc_t desc, bit every_tile);
    int info[8];
    int lags[$];
    longint unsigned bitpos[$];
    longint wbound[$];
    int stored[$];
    int qps[$];
    longint unsigned ctile;
    longint unsigned done;
    longint capacity;
    longint target;
    longint reserve;
    longint trajectory;
    longint mark;
    longint ahead;
    string cause;
    int back;
    int summed;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      if (!every_tile && scp_model_tile_result(t, T_FINAL_QP) != 63) continue;
      capacity = tile_capacity(t);
      ctile = longint'(mem_read32(desc_addr(desc, D_COEF_LO) + 16 * t + 12));
      $display("[tb] log tile %0d: %0d coefficients, capacity %0d bits, %0d bytes written", t, ctile, capacity,
               scp_model_tile_result(t, T_BYTES));
      bitpos.delete();
      wbound.delete();
      stored.delete();
      qps.delete();
      tile_lags(t, lags);
      done = 0;
      summed = -1;
      for (int b = 0; ; b++) begin
        int count;
        count = scp_model_block_info(t, b, info);
        if (count < 0 || info[B_ESCAPED] != 0) break;
        stored.push_back(count);
        bitpos.push_back(longint'(unsigned'(info[B_BITPOS])));
        wbound.push_back(longint'(info[B_WBOUND]));
        qps.push_back(info[B_QP]);
        back = b - lags[b];
        if (back < 0) continue;
        while (summed < back) begin
          summed++;
          done += longint'(stored[summed]);
        end
        reserve = rate_reserve(wbound, back, qps[back], desc_lossless(desc));
        target = capacity - 32 - reserve;
        trajectory = longint'(real'(target) * real'(done) / real'(ctile));
        mark = longint'(real'(target) * real'(9 * done + ctile) / real'(8 * ctile));
        ahead = longint'(real'(target) * real'(16 * done + ctile) / real'(16 * ctile));
        if (qps[b-1] > RULE_MARGIN_QP) ahead = trajectory;
        cause = "";
        if (qps[b] > qps[b-1]) begin
          if (info[B_ROW_START] != 0 && longint'(bitpos[back]) > ahead) cause = "rise at the row start";
          else if (longint'(bitpos[back]) > target) cause = "rise past the target";
          else cause = "rise at the mark";
        end else if (qps[b] < qps[b-1]) begin
          cause = "fall";
        end
        if (cause != "" || info[B_ROW_START] != 0) begin
          $display("[tb] log tile %0d block %0d: QP %0d, %s, lag %0d, P(j) %0d, trajectory %0d, row-start rise above %0d, mark %0d, T %0d, R %0d, W %0d",
                   t, b, qps[b], (cause == "") ? "held at the row start" : cause, lags[b], bitpos[back], trajectory,
                   ahead, mark, target, reserve, wbound[b]);
        end
      end
      $display("[tb] log tile %0d: %0d blocks coded, last bit position %0d", t, bitpos.size(),
               (bitpos.size() == 0) ? 0 : bitpos[bitpos.size()-1]);
    end
  endfunction

  function void print_rate_model(desc_t desc);
    int low;
    int high;
    int top;
    low  = 63;
    high = 0;
    top  = 0;
    for (int t = 0; t < int'(scp_model_result(R_TILES)); t++) begin
      if (scp_model_tile_result(t, T_FINAL_QP) < low) low = int'(scp_model_tile_result(t, T_FINAL_QP));
      if (scp_model_tile_result(t, T_FINAL_QP) > high) high = int'(scp_model_tile_result(t, T_FINAL_QP));
      if (scp_model_tile_result(t, T_FINAL_QP) == 63) top++;
    end
    $display("[tb] model: budget %0d bits, cap %0d bytes, %0d bytes written, %0d blocks escaped, final QP %0d to %0d",
             desc[D_BUDGET], scp_model_result(R_CAP), scp_model_result(R_BYTES),
             scp_model_result(R_ESCAPED), low, high);
    $display("[tb] model: %0d of %0d tiles end at QP 63", top, scp_model_result(R_TILES));
  endfunction

  // Bytes the model wrote as a share of the budget
  function void print_budget_share(desc_t desc);
    longint unsigned budget_bytes;
    budget_bytes = longint'(unsigned'(desc[D_BUDGET])) / 8;
    $display("[tb] %0d of %0d budget bytes written (%0.1f%%)", scp_model_result(R_BYTES), budget_bytes,
             100.0 * real'(scp_model_result(R_BYTES)) / real'(budget_bytes));
  endfunction

  // Firmware view of the limits, read back from the stream header, index and record
  function void check_rate_limits(desc_t desc, int ring_index);
    longint unsigned stream;
    longint unsigned record;
    longint unsigned entry;
    int unsigned cap;
    int unsigned bytes;
    int unsigned tile_bytes;
    byte unsigned status;
    stream = desc_addr(desc, D_STREAM_LO);
    record = desc_addr(desc, D_RECORD_LO);
    void'(scp_model_expect(desc, ring_index));
    cap = mem_read32(stream + HDR_CAP);
    bytes = mem_read32(stream + HDR_BYTES);
    expect_equal("tile cap", longint'(cap), longint'(scp_model_result(R_CAP)));
    if (longint'(bytes) > longint'(desc[D_BUDGET]) / 8) begin
      fail($sformatf("%0d bytes written over a budget of %0d bits", bytes, desc[D_BUDGET]));
    end
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      entry = stream + HDR_INDEX + INDEX_ENTRY * t;
      tile_bytes = mem_read32(entry + 4);
      status = mem_read8(entry + 18);
      if (longint'(tile_bytes) + 4 > longint'(cap)) begin
        fail($sformatf("tile %0d: %0d bytes and the length pass the cap of %0d", t, tile_bytes, cap));
      end
      if (status[TS_CAP_OVERFLOW]) fail($sformatf("tile %0d: cap overflow status", t));
      expect_equal($sformatf("tile %0d final QP in the index", t), longint'(mem_read8(entry + 17)),
                   longint'(scp_model_tile_result(t, T_FINAL_QP)));
      expect_equal($sformatf("tile %0d final QP in the record", t),
                   longint'(mem_read8(record + REC_TILES + 8 * t + 4)),
                   longint'(scp_model_tile_result(t, T_FINAL_QP)));
      expect_equal($sformatf("tile %0d escaped blocks", t), longint'(mem_read32(entry + 20)),
                   longint'(scp_model_tile_result(t, T_ESCAPED)));
    end
    expect_equal("escaped blocks in the record", longint'(mem_read32(record + REC_ESCAPED)),
                 longint'(scp_model_result(R_ESCAPED)));
  endfunction

  // Decoder output of every escaped block must be all zero
  function int check_escaped_zero(desc_t encoded, int encode_index, desc_t decoded);
    longint unsigned base;
    longint key;
    int info[8];
    int escaped;
    int faults;
    base = desc_addr(decoded, D_COEF_LO);
    void'(scp_model_expect(encoded, encode_index));
    escaped = 0;
    faults = 0;
    for (int t = 0; t < int'(desc_tiles(encoded)); t++) begin
      for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) begin
        if (info[B_ESCAPED] == 0) continue;
        escaped++;
        key = block_key(base, t, b);
        if (!dec_coefs.exists(key)) begin
          if (faults < MAX_BLOCK_REPORTS) $display("[tb] tile %0d block %0d: escaped block not written", t, b);
          faults++;
          continue;
        end
        foreach (dec_coefs[key][n]) begin
          if (dec_coefs[key][n] != 0) begin
            if (faults < MAX_BLOCK_REPORTS) begin
              $display("[tb] tile %0d block %0d: escaped block decoded with coefficient %0d = %0d", t,
                       b, n, dec_coefs[key][n]);
            end
            faults++;
            break;
          end
        end
      end
    end
    $display("[tb] %0d escaped blocks decoded, %0d not zero", escaped, faults);
    return faults;
  endfunction

  // Encode with rate control, check the limits, then decode the stream the design wrote
  task rate_frame(input desc_t desc, input bit decode);
    desc_t decoded;
    int encode_index;
    load_class_table(desc);
    check_rate_rule(desc);
    print_rate_model(desc);
    encode_index = int'(fw_prod);
    run_frame(desc, 1'b0);
    check_rate_limits(desc, encode_index);
    if (decode) begin
      decode_of(desc, decoded);
      $display("[tb] decoding the stream just encoded");
      run_frame(decoded, 1'b1);
      errors += check_escaped_zero(desc, encode_index, decoded);
    end
  endtask

  // Model copy of the class table of the frame's initial QP, in the bank the frame names
  function void model_class_table(desc_t desc);
    int bank;
    int qp_class;
    int unsigned id;
    bank = (desc[D_CTRL] >> 1) & 1;
    qp_class = scp_model_qp_class(desc_qp(desc));
    id = scp_model_class_table_id(qp_class);
    if (scp_model_table_id(bank) == id) return;
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      scp_model_set_table_word(bank, i, scp_model_class_table_word(qp_class, i));
    end
    scp_model_set_table_id(bank, id);
  endfunction

  // Firmware load of that table, unless the design's bank already has its identifier
  task load_class_table(desc_t desc);
    logic [31:0] loaded;
    int bank;
    bank = (desc[D_CTRL] >> 1) & 1;
    model_class_table(desc);
    apb_read((bank == 0) ? REG_TABLE_ID0 : REG_TABLE_ID1, loaded);
    if (loaded == scp_model_table_id(bank)) return;
    $display("[tb] QP %0d is in class %0d", desc_qp(desc), scp_model_qp_class(desc_qp(desc)));
    table_load(bank, scp_model_table_id(bank), 1'b0);
  endtask

  // Frame with the class table of its QP in the model, so that searches see the table it runs with
  task rate_make(input params_t params, output desc_t desc);
    make_frame(params, 1'b0, desc);
    model_class_table(desc);
  endtask

  // Frame of fixed shapes in one to four tiles
  function void rate_params(ref params_t params, input int blocks, input int tiles, input int qp);
    base_params(params);
    params[P_QP] = qp;
    params[P_BLOCKS] = blocks;
    params[P_TILE_COLS] = tiles;
    params[P_TILE_ROWS] = 1;
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = 3;
    params[P_LH] = 3;
    params[P_QUANT] = rng.below(2);
  endfunction

  // Directed cases

  // At the smallest budget setup accepts, the slack is under the least W of a block (264) once
  // the cap is above its floor of 64 bytes, that is with 57 blocks or more
  task test_rate_escape_first();
    params_t params;
    desc_t desc;
    rate_options(1'b1);
    start_tests();
    for (int f = 0; f < 2; f++) begin
      random_params(params, 1'b0);
      params[P_TILE_COLS] = rng.between(1, 2);
      params[P_TILE_ROWS] = rng.between(1, 2);
      params[P_BLOCKS] = rng.between(57, 80);
      if (params[P_SHAPE] == SHAPE_DENSE) params[P_SHAPE] = SHAPE_RANDOM;
      rate_make(params, desc);
      desc_set_budget(desc, budget_for_cap(desc, smallest_cap(desc)));
      void'(scp_model_expect(desc, 0));
      for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
        if (first_escape(t) != 0) $fatal(1, "TEST FAILED %s: tile %0d does not escape at block 0", test_name, t);
      end
      $display("[tb] smallest accepted budget, every tile escapes at block 0");
      rate_frame(desc, 1'b1);
    end
  endtask

  // Escape in mid-tile with all 25 block shapes and three components among the escaped blocks
  task test_rate_escape_mid();
    params_t params;
    desc_t desc;
    int info[8];
    int unsigned low;
    int unsigned high;
    int unsigned cap;
    int first;
    int blocks;
    bit shapes[25];
    bit components[3];
    bit found;
    rate_options(1'b1);
    start_tests();
    found = 1'b0;
    for (int s = 0; s < SEARCH_SEEDS && !found; s++) begin
      base_params(params);
      params[P_QP] = rng.between(10, 40);
      params[P_QUANT] = rng.below(2);
      params[P_TILE_COLS] = 2;
      params[P_BLOCKS] = 200;
      params[P_ROW_EVERY] = rng.between(0, 8);
      rate_make(params, desc);
      blocks = params[P_BLOCKS];

      // Bisect the cap for a first escape in the second quarter of tile 0
      low  = smallest_cap(desc) / 32;
      high = int'((need_bytes(desc) / 32) + 2);
      cap  = 0;
      while (low <= high) begin
        int unsigned middle;
        middle = (low + high) / 2;
        desc_set_budget(desc, budget_for_cap(desc, 32 * middle));
        void'(scp_model_expect(desc, 0));
        first = first_escape(0);
        if (first >= 0 && first < blocks / 4) begin
          low = middle + 1;
        end else if (first < 0 || first >= blocks / 2) begin
          high = middle - 1;
        end else begin
          cap = 32 * middle;
          break;
        end
      end
      if (cap == 0) continue;

      // Every shape and component after the escape
      foreach (shapes[i]) shapes[i] = 1'b0;
      foreach (components[i]) components[i] = 1'b0;
      for (int b = first; scp_model_block_info(0, b, info) >= 0; b++) begin
        shapes[5*(info[B_LW]-2)+info[B_LH]-2] = 1'b1;
        components[info[B_COMP]] = 1'b1;
      end
      found = 1'b1;
      foreach (shapes[i]) found &= shapes[i];
      foreach (components[i]) found &= components[i];
      if (found) $display("[tb] cap %0d bytes: tile 0 escapes at block %0d of %0d", cap, first, blocks);
    end
    if (!found) $fatal(1, "TEST FAILED %s: no frame escapes in mid-tile before every shape", test_name);
    rate_frame(desc, 1'b1);
  endtask

  // A block whose checked sum equals C is coded, one bit over escapes. The two cases are searched
  // apart, since a cap that gives both in one frame is rare, and each frame found is made again
  // from its parameters and run.
  task test_rate_cap_edge();
    params_t params;
    desc_t desc;
    params_t edge_params[2];
    int unsigned edge_cap[2];
    bit edge_found[2];
    longint coded_margin;
    longint escape_margin;
    rate_options(1'b1);
    start_tests();
    edge_found = '{1'b0, 1'b0};
    for (int s = 0; s < SEARCH_SEEDS && !(edge_found[0] && edge_found[1]); s++) begin
      base_params(params);
      params[P_QP] = 30;
      params[P_TILE_COLS] = 8;
      params[P_TILE_ROWS] = 8;
      params[P_BLOCKS] = 16;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 2;
      params[P_LH] = 2;
      params[P_QUANT] = s % 2;
      rate_make(params, desc);
      for (int unsigned cap = smallest_cap(desc); cap <= 1024 && !(edge_found[0] && edge_found[1]); cap += 32) begin
        desc_set_budget(desc, budget_for_cap(desc, cap));
        void'(scp_model_expect(desc, 0));
        for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
          cap_margins(t, cap, coded_margin, escape_margin);

          // Exactly full and coded
          if (!edge_found[0] && coded_margin == 0) begin
            edge_found[0] = 1'b1;
            edge_params[0] = params;
            edge_cap[0] = cap;
            $display("[tb] search frame %0d, cap %0d bytes: tile %0d codes a block whose sum equals C",
                     s, cap, t);
          end

          // One bit over and escaped
          if (!edge_found[1] && first_escape(t) >= 0 && escape_margin == -1) begin
            edge_found[1] = 1'b1;
            edge_params[1] = params;
            edge_cap[1] = cap;
            $display("[tb] search frame %0d, cap %0d bytes: tile %0d escapes at block %0d, one bit over C",
                     s, cap, t, first_escape(t));
          end
        end
      end
    end
    if (!edge_found[0]) $fatal(1, "TEST FAILED %s: no frame meets the cap check with equality", test_name);
    if (!edge_found[1]) $fatal(1, "TEST FAILED %s: no frame escapes one bit over the cap", test_name);
    for (int e = 0; e < 2; e++) begin
      if (e == 1 && edge_params[1] == edge_params[0] && edge_cap[1] == edge_cap[0]) break;
      $display("[tb] running the %s frame at cap %0d bytes", (e == 0) ? "exactly full" : "one bit over",
               edge_cap[e]);
      rate_make(edge_params[e], desc);
      desc_set_budget(desc, budget_for_cap(desc, edge_cap[e]));
      rate_frame(desc, 1'b1);
    end
  endtask

  // QP rises between row starts once a tile passes its high-water mark. The search asks for rises
  // at the mark below the target and for a mark held by a recent rise, so that both arms of the
  // rule are taken.
  task test_rate_high_water();
    params_t params;
    desc_t desc;
    bit found;
    rate_options(1'b1);
    start_tests();
    for (int f = 0; f < 2; f++) begin
      found = 1'b0;
      for (int s = 0; s < SEARCH_SEEDS && !found; s++) begin
        rate_params(params, 40, 2, rng.between(20, 40));
        params[P_ROW_EVERY] = (f == 0) ? 0 : 8;
        rate_make(params, desc);
        for (int unsigned cap = smallest_cap(desc); longint'(cap) <= need_bytes(desc) && !found; cap += 32) begin
          desc_set_budget(desc, budget_for_cap(desc, cap));
          void'(scp_model_expect(desc, 0));
          if (high_water_rises(0) >= 4 && first_escape(0) < 0 && rate_rule_faults(desc) == 0 &&
              rule_mark_rises >= 2 && rule_water_held >= 1) begin
            found = 1'b1;
            $display("[tb] cap %0d bytes: %0d high-water rises in tile 0 with a row start every %0d blocks",
                     cap, high_water_rises(0), params[P_ROW_EVERY]);
          end
        end
      end
      if (!found) $fatal(1, "TEST FAILED %s: no frame reaches its high-water mark", test_name);
      rate_frame(desc, 1'b1);
    end
  endtask

  // Blocks of the high-water rises of a tile, for the log
  function string rise_list(int tile);
    int info[8];
    int lags[$];
    int previous;
    string text;
    text = "";
    previous = -1;
    tile_lags(tile, lags);
    for (int b = 0; scp_model_block_info(tile, b, info) >= 0; b++) begin
      if (info[B_ESCAPED] != 0) break;
      if (b >= lags[b] && info[B_ROW_START] == 0 && info[B_QP] > previous) text = {text, $sformatf(" %0d", b)};
      previous = info[B_QP];
    end
    return (text == "") ? " none" : text;
  endfunction

  // Highest QP of the coded blocks of a tile
  function int highest_qp(int tile);
    int info[8];
    int highest;
    highest = -1;
    for (int b = 0; scp_model_block_info(tile, b, info) >= 0; b++) begin
      if (info[B_ESCAPED] == 0 && info[B_QP] > highest) highest = info[B_QP];
    end
    return highest;
  endfunction

  // Tiles whose need at the initial QP is at most 16/17 of their target, so that they end below
  // their trajectory. Such a tile must never meet the high-water mark, not even in its first
  // blocks, which cost more than its average because the contexts start from the table.
  task test_rate_on_track();
    params_t params;
    desc_t desc;
    int info[8];
    int unsigned cap;
    longint most_bytes;
    longint wmax;
    longint target_bits;
    int init_qp;
    rate_options(1'b1);
    start_tests();
    for (int f = 0; f < 3; f++) begin
      rate_params(params, (f == 2) ? 400 : 160, 2, rng.between(12, 36));
      params[P_ROW_EVERY] = (f == 1) ? 0 : 8;
      params[P_AMPLITUDE] = rng.between(200, 2000);
      rate_make(params, desc);
      init_qp = desc_qp(desc);

      // Largest tile and bound at the initial QP, with rate control and the cap check off
      rate_options(1'b0);
      desc_set_budget(desc, BUDGET_LIMIT);
      void'(scp_model_expect(desc, 0));
      rate_options(1'b1);
      most_bytes = 0;
      wmax = 0;
      for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
        if (scp_model_tile_result(t, T_BYTES) > most_bytes) most_bytes = scp_model_tile_result(t, T_BYTES);
        for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) begin
          if (longint'(info[B_WBOUND]) > wmax) wmax = longint'(info[B_WBOUND]);
        end
      end

      // Cap whose lowest possible target, C - 32 - 4 Wmax, is 17/16 of the largest tile's bits
      target_bits = (8 * most_bytes * 17 + 15) / 16;
      cap = int'(((target_bits + 32 + 4 * wmax + 7) / 8 + 4 + 31) / 32 * 32);
      desc_set_budget(desc, budget_for_cap(desc, cap));
      void'(scp_model_expect(desc, 0));
      $display("[tb] on-track frame %0d: QP %0d, %0d blocks a tile, row start every %0d, largest tile %0d bytes at QP %0d, cap %0d",
               f, init_qp, params[P_BLOCKS], params[P_ROW_EVERY], most_bytes, init_qp, cap);
      for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
        $display("[tb] model tile %0d: final QP %0d, highest %0d, %0d high-water rises, %0d in the second half, %0d escaped",
                 t, scp_model_tile_result(t, T_FINAL_QP), highest_qp(t), high_water_rises(t),
                 high_water_rises(t, params[P_BLOCKS] / 2), scp_model_tile_result(t, T_ESCAPED));
        $display("[tb] model tile %0d: high-water rises at blocks%s", t, rise_list(t));
        if (high_water_rises(t) != 0) begin
          fail($sformatf("tile %0d below its trajectory meets the high-water mark", t));
        end
        if (highest_qp(t) >= 63) fail($sformatf("tile %0d below its trajectory climbs to QP 63", t));
        if (scp_model_tile_result(t, T_ESCAPED) != 0) fail($sformatf("tile %0d below its trajectory escapes", t));
      end
      if ($test$plusargs("model_only")) begin
        check_rate_rule(desc);
        continue;
      end
      rate_frame(desc, 1'b1);
    end
  endtask

  // QP pushed to 63 and held there
  task test_rate_qp_max();
    params_t params;
    desc_t desc;
    bit found;
    rate_options(1'b1);
    start_tests();
    found = 1'b0;
    for (int s = 0; s < SEARCH_SEEDS && !found; s++) begin
      rate_params(params, 40, 1, 56);
      params[P_ROW_EVERY] = 1;
      params[P_LW] = 4;
      params[P_LH] = 4;
      params[P_BIT_DEPTH] = 16;
      params[P_AMPLITUDE] = 32767;
      rate_make(params, desc);
      for (int unsigned cap = smallest_cap(desc); longint'(cap) <= need_bytes(desc) && !found; cap += 32) begin
        desc_set_budget(desc, budget_for_cap(desc, cap));
        void'(scp_model_expect(desc, 0));
        if (blocks_at_qp(0, 63) >= 8 && first_escape(0) < 0) begin
          found = 1'b1;
          $display("[tb] cap %0d bytes: %0d blocks coded at QP 63, %0d escaped", cap,
                   blocks_at_qp(0, 63), scp_model_result(R_ESCAPED));
        end
      end
    end
    if (!found) $fatal(1, "TEST FAILED %s: no frame holds QP 63", test_name);
    rate_frame(desc, 1'b1);
  endtask

  // Budget far above the need, so the QP falls to 0 and stays
  task test_rate_qp_min();
    params_t params;
    desc_t desc;
    rate_options(1'b1);
    start_tests();
    rate_params(params, 40, 2, 8);
    params[P_ROW_EVERY] = 1;
    rate_make(params, desc);
    desc_set_budget(desc, 8 * 10 * need_bytes(desc));
    void'(scp_model_expect(desc, 0));
    if (blocks_at_qp(0, 0) < 8 || scp_model_tile_result(0, T_FINAL_QP) != 0) begin
      $fatal(1, "TEST FAILED %s: QP does not settle at 0", test_name);
    end
    $display("[tb] budget ten times the need: %0d blocks of tile 0 at QP 0", blocks_at_qp(0, 0));
    rate_frame(desc, 1'b1);
  endtask

  // Budgets from the smallest accepted to ten times the need
  task test_rate_random();
    params_t params;
    desc_t desc;
    longint unsigned low;
    longint unsigned high;
    longint unsigned budget;
    real spread;
    rate_options(1'b1);
    start_tests();
    for (int f = 0; f < RATE_RANDOM_FRAMES; f++) begin
      random_params(params, 1'b0);
      params[P_TILE_COLS] = rng.between(1, 4);
      params[P_TILE_ROWS] = rng.between(1, 2);
      params[P_BLOCKS] = rng.between(6, 24);
      rate_make(params, desc);
      low  = budget_for_cap(desc, smallest_cap(desc));
      high = 8 * 10 * need_bytes(desc);
      if (high < low) high = low;

      // Spread budgets evenly in log scale, with the smallest one now and then
      if (rng.chance(15)) begin
        budget = low;
      end else begin
        spread = real'(rng.below(1001)) / 1000.0;
        budget = longint'(real'(low) * ((real'(high) / real'(low)) ** spread));
      end
      desc_set_budget(desc, budget);
      $display("[tb] random budget %0d bits, from %0d to %0d", budget, low, high);
      rate_frame(desc, 1'b1);
    end
  endtask

  // Example frame

  // Coefficient amplitude at which the frame's need at the initial QP meets its budget
  function int example_amplitude(ref params_t params, input desc_t desc);
    desc_t probe;
    int low;
    int high;
    low  = 1;
    high = 4095;
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      params[P_AMPLITUDE] = middle;
      void'(scp_model_make_encode(params, probe));
      probe[D_CTRL]   = desc[D_CTRL];
      probe[D_BUDGET] = desc[D_BUDGET];
      if (need_bytes(probe) * 8 >= longint'(desc[D_BUDGET])) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // Dense frame at the example's QP and bits per sample
  task example_frame(input int columns, input int rows, input int blocks, input int quant, inout int amplitude,
                     output desc_t desc);
    params_t params;
    longint unsigned area;
    longint unsigned payload;
    int width;
    int height;
    base_params(params);
    params[P_SHAPE] = SHAPE_DENSE;
    params[P_TILE_COLS] = columns;
    params[P_TILE_ROWS] = rows;
    params[P_BLOCKS] = blocks;
    params[P_ROW_EVERY] = (blocks + EXAMPLE_TILE_ROWS - 1) / EXAMPLE_TILE_ROWS;
    if (rows == EXAMPLE_TILE_GRID) begin
      params[P_COEF_LO] = int'(EXAMPLE_COEF_BASE[31:0]);
      params[P_COEF_LO+1] = int'(EXAMPLE_COEF_BASE[39:32]);
      params[P_STREAM_LO] = int'(EXAMPLE_STREAM_BASE[31:0]);
      params[P_STREAM_LO+1] = int'(EXAMPLE_STREAM_BASE[39:32]);
      params[P_SCALING_LO] = int'(EXAMPLE_SCALING_BASE[31:0]);
      params[P_SCALING_LO+1] = int'(EXAMPLE_SCALING_BASE[39:32]);
      params[P_RECORD_LO] = int'(EXAMPLE_RECORD_BASE[31:0]);
      params[P_RECORD_LO+1] = int'(EXAMPLE_RECORD_BASE[39:32]);
      params[P_WIDTH] = EXAMPLE_WIDTH;
      params[P_HEIGHT] = EXAMPLE_HEIGHT;
    end else begin
      params[P_WIDTH] = EXAMPLE_WIDTH / EXAMPLE_TILE_GRID * columns;
      params[P_HEIGHT] = EXAMPLE_HEIGHT / EXAMPLE_TILE_GRID * rows;
    end
    rate_make(params, desc);
    desc_set_qp(desc, EXAMPLE_QP);
    desc_set_quant(desc, quant);
    model_class_table(desc);

    // Budget of the full frame, or its bits per sample over the blocks drawn
    if (rows == EXAMPLE_TILE_GRID) begin
      desc_set_budget(desc, EXAMPLE_BUDGET);
    end else begin
      void'(scp_model_expect(desc, 0));
      area = model_area();
      payload = (longint'(EXAMPLE_BUDGET) - 8 * STREAM_HDR_BYTES) * area / EXAMPLE_SAMPLES;
      desc_set_budget(desc, 8 * STREAM_HDR_BYTES + payload);
      $display("[tb] %0d samples in %0d blocks a tile, budget %0d bits", area, blocks, desc[D_BUDGET]);
    end

    // Content whose need at QP 24 meets the budget, unless given
    if (amplitude == 0) begin
      amplitude = example_amplitude(params, desc);
      $display("[tb] amplitude %0d needs the budget at QP %0d", amplitude, EXAMPLE_QP);
    end
    params[P_AMPLITUDE] = amplitude;
    begin
      desc_t fresh;
      make_frame(params, 1'b0, fresh);
      fresh[D_CTRL] = desc[D_CTRL];
      fresh[D_BUDGET] = desc[D_BUDGET];
      desc = fresh;
    end
  endtask

  // Scaled example: two tiles of a third of the example's tile, which must code without an escape
  task test_rate_example();
    desc_t desc;
    int quant;
    int amplitude;
    if (!$value$plusargs("quant=%d", quant)) quant = 1;
    rate_options(1'b1);
    start_tests();
    amplitude = 0;
    example_frame(2, 1, EXAMPLE_SCALED_BLOCKS, quant, amplitude, desc);
    $display("[tb] need at QP %0d: %0d bytes", EXAMPLE_QP, need_bytes(desc));
    if ($test$plusargs("model_only")) begin
      check_rate_rule(desc);
      print_rate_model(desc);
    end else begin
      rate_frame(desc, 1'b0);
    end
    print_budget_share(desc);
    $display("[tb] escaped blocks: %0d", scp_model_result(R_ESCAPED));
    if (scp_model_result(R_ESCAPED) != 0) fail("the scaled example frame escapes");

    // Its tiles follow their trajectories, so neither may climb to QP 63 at its end
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      $display("[tb] tile %0d: final QP %0d, highest %0d, %0d high-water rises", t,
               scp_model_tile_result(t, T_FINAL_QP), highest_qp(t), high_water_rises(t));
      $display("[tb] tile %0d: high-water rises at blocks%s", t, rise_list(t));
      if (highest_qp(t) >= 63) fail($sformatf("tile %0d of the scaled example climbs to QP 63", t));
    end
  endtask

  // Full-size example descriptor on the large build, or on the model alone with +model_only
  task test_rate_example_full();
    desc_t desc;
    int tile_blocks;
    int quant;
    int amplitude;
    int index;
    int mismatches;
    int low;
    int high;
    logic [31:0] value;
    if (!$value$plusargs("quant=%d", quant)) quant = 1;
    if (!$value$plusargs("amplitude=%d", amplitude)) amplitude = 0;
    if (!$value$plusargs("tile_blocks=%d", tile_blocks)) tile_blocks = EXAMPLE_TILE_BLOCKS;
    rate_options(1'b1);

    // Content from one tile of the example at its share of the budget
    if (amplitude == 0) begin
      desc_t tile_desc;
      example_frame(1, 1, tile_blocks, quant, amplitude, tile_desc);
    end
    $display("[tb] example frame: %0dx%0d 4:2:2 10-bit, QP %0d, %0d bits, %0dx%0d tiles of %0d blocks, quantizer %0d, amplitude %0d",
             EXAMPLE_WIDTH, EXAMPLE_HEIGHT, EXAMPLE_QP, EXAMPLE_BUDGET, EXAMPLE_TILE_GRID,
             EXAMPLE_TILE_GRID, tile_blocks, quant, amplitude);
    example_frame(EXAMPLE_TILE_GRID, EXAMPLE_TILE_GRID, tile_blocks, quant, amplitude, desc);
    check_rate_rule(desc);
    $display("[tb] %0d samples", model_area());
    print_rate_model(desc);
    print_budget_share(desc);
    if ((scp_model_result(R_FRAME_STATUS) & 64'hFF) != 0) fail("the model refuses the example frame");
    if ($test$plusargs("model_only")) return;

    // Design run, checked byte for byte without the block monitors, whose keys assume 16 MB frames
    frame_timeout = 64'd1_000_000_000;
    start_tests();
    load_class_table(desc);
    fw_submit(desc, index);
    print_frame("encode", desc, index);
    fw_wait_complete(fw_complete + 1);
    mismatches = scp_model_check_encode(desc, index);
    if (mismatches != 0) fail($sformatf("example frame: %0d mismatches against the model", mismatches));
    check_rate_limits(desc, index);
    check_last_registers(1'b0);
    low  = 63;
    high = 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      value = 32'(mem_read8(desc_addr(desc, D_RECORD_LO) + REC_TILES + 8 * t + 4));
      if (int'(value) < low) low = int'(value);
      if (int'(value) > high) high = int'(value);
    end
    $display("[tb] design: %0d bytes written, %0d blocks escaped, final QP %0d to %0d",
             mem_read32(desc_addr(desc, D_RECORD_LO) + 4),
             mem_read32(desc_addr(desc, D_RECORD_LO) + REC_ESCAPED), low, high);
  endtask
