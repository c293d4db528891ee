// Bus error tests

  // Error ranges are laid on whole 512-byte windows, which hold whole 16-beat bursts of
  // both builds, so that every burst with an error response lies inside the range
  localparam longint unsigned FAULT_WINDOW = 512;

  // Tile and frame status bits of the interface specification
  localparam int unsigned TILE_READ_ERR = 32'h01;
  localparam int unsigned TILE_ESCAPED = 32'h20;
  localparam int unsigned TILE_WRITE_ERR = 32'h40;
  localparam int unsigned FRAME_WRITE_ERR = 32'h10;
  localparam int unsigned FRAME_TILE_ERR = 32'h20;

  function longint unsigned window_above(longint unsigned addr);
    return (addr + FAULT_WINDOW - 1) & ~(FAULT_WINDOW - 1);
  endfunction

  // Same error range in the memory and in the model
  function void add_fault(longint unsigned low, bit on_read, bit on_write);
    add_error_range(low, low + FAULT_WINDOW - 1, on_read, on_write);
    scp_model_add_fault(low, low + FAULT_WINDOW - 1, int'(on_read), int'(on_write));
  endfunction

  function void clear_faults();
    vif.error_ranges = 0;
    scp_model_clear_faults();
  endfunction

  // Status bytes of a tile in the record and, on encode, in the stream index
  task check_tile_status(desc_t desc, int tile, int unsigned expected);
    longint unsigned record;
    record = desc_addr(desc, D_RECORD_LO);
    expect_equal($sformatf("tile %0d status in the record", tile), longint'(mem_read8(record + REC_TILES + 8 * tile + 5)),
                 longint'(expected));
    if (desc[D_CTRL][0] == 1'b0) begin
      expect_equal($sformatf("tile %0d status in the index", tile),
                   longint'(mem_read8(desc_addr(desc, D_STREAM_LO) + HDR_INDEX + INDEX_ENTRY * tile + 18)),
                   longint'(expected));
    end
  endtask

  // Frame of three tiles of 16x16 blocks whose middle tile holds a whole window of substream
  task write_error_frame(output desc_t desc, output longint unsigned low);
    params_t params;
    longint unsigned slot;
    longint unsigned bytes;
    for (int attempt = 0; attempt < 8; attempt++) begin
      base_params(params);
      params[P_QUANT] = rng.below(2);
      params[P_QP] = rng.between(8, 24);
      params[P_TILE_COLS] = 3;
      params[P_BLOCKS] = 8 + 4 * attempt;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 4;
      params[P_LH] = 4;
      make_frame(params, 1'b0, desc);
      void'(scp_model_expect(desc, 0));
      slot  = desc_addr(desc, D_STREAM_LO) + STREAM_HDR_BYTES + longint'(scp_model_result(R_CAP));
      bytes = longint'(scp_model_tile_result(1, T_BYTES));
      low   = window_above(slot + 4 + FAULT_WINDOW / 2);
      if (low + FAULT_WINDOW <= slot + 4 + bytes) begin
        $display("[tb] tile 1: slot at 0x%0h, %0d substream bytes, write error on 0x%0h to 0x%0h", slot,
                 bytes, low, low + FAULT_WINDOW - 1);
        $display("[tb] %0d bytes of the slot lie before the error and %0d after it", low - slot,
                 slot + 4 + bytes - low - FAULT_WINDOW);
        return;
      end
    end
    $fatal(1, "TEST FAILED %s: no tile holds a whole window of substream", test_name);
  endtask

  // Write response errors on one tile's output, encode and then decode
  task test_tile_write_error();
    desc_t desc;
    desc_t decoded;
    longint unsigned low;
    longint unsigned base;
    longint unsigned offset;
    logic [31:0] status;
    int unsigned expected;
    start_tests();
    clear_faults();

    // Encode with an error on the middle of tile 1's substream
    write_error_frame(desc, low);
    add_fault(low, 1'b0, 1'b1);
    expected = FRAME_WRITE_ERR | FRAME_TILE_ERR | (TILE_WRITE_ERR << 8);
    void'(scp_model_expect(desc, 0));
    expect_equal("model frame status", longint'(scp_model_result(R_FRAME_STATUS)), longint'(expected));
    $display("[tb] encode with a write error on tile 1");
    run_frame(desc, 1'b0);
    apb_read(REG_LAST_STATUS, status);
    expect_equal("LAST_STATUS after the encode write error", longint'(status[15:0]), longint'(expected));
    check_tile_status(desc, 0, 0);
    check_tile_status(desc, 1, TILE_WRITE_ERR);
    check_tile_status(desc, 2, 0);
    clear_faults();

    // Encode the same frame cleanly, then decode it with an error on tile 1's output
    $display("[tb] the same frame without the error");
    run_frame(desc, 1'b0);
    decode_of(desc, decoded);
    void'(scp_model_expect(decoded, 0));
    base = desc_addr(decoded, D_COEF_LO);
    offset = 16 * longint'(desc_tiles(decoded)) + longint'(scp_model_tile_result(0, T_BYTES));
    low = window_above(base + offset + FAULT_WINDOW / 2);
    if (low + FAULT_WINDOW > base + offset + longint'(scp_model_tile_result(1, T_BYTES))) begin
      $fatal(1, "TEST FAILED %s: decoded tile 1 holds no whole window", test_name);
    end
    add_fault(low, 1'b0, 1'b1);
    void'(scp_model_expect(decoded, 0));
    expect_equal("model frame status", longint'(scp_model_result(R_FRAME_STATUS)), longint'(expected));
    $display("[tb] decode with a write error on tile 1's output at 0x%0h, %0d bytes of the tile before it",
             low, low - base - offset);
    run_frame(decoded, 1'b1);
    apb_read(REG_LAST_STATUS, status);
    expect_equal("LAST_STATUS after the decode write error", longint'(status[15:0]), longint'(expected));
    check_tile_status(decoded, 0, 0);
    check_tile_status(decoded, 1, TILE_WRITE_ERR);
    check_tile_status(decoded, 2, 0);
    clear_faults();

    // A clean frame afterwards
    test_smoke_frame();
  endtask

  // Input address of block k of tile 0, from the directory and the stored counts of the model
  function longint unsigned input_block(desc_t desc, int block);
    longint unsigned coef;
    longint unsigned addr;
    int info[8];
    coef = desc_addr(desc, D_COEF_LO);
    addr = coef + longint'(mem_read32(coef));
    for (int b = 0; b < block; b++) addr += 8 + 2 * longint'(scp_model_block_info(0, b, info));
    return addr;
  endfunction

  // Read error on coefficient input after a tile's tail escape
  task test_escape_read_error();
    params_t params;
    desc_t desc;
    int unsigned low_cap;
    int unsigned high_cap;
    int unsigned cap;
    int first;
    int bad;
    int blocks;
    longint unsigned low;
    logic [31:0] status;
    int unsigned expected;
    bit found;
    rate_options(1'b1);
    start_tests();
    clear_faults();
    for (int f = 0; f < 2; f++) begin

      // Two tiles of 32x32 blocks, so that every block holds a whole window
      found = 1'b0;
      for (int s = 0; s < SEARCH_SEEDS && !found; s++) begin
        base_params(params);
        params[P_QUANT] = f;
        params[P_QP] = rng.between(10, 30);
        params[P_TILE_COLS] = 2;
        params[P_BLOCKS] = 12;
        params[P_ROW_EVERY] = rng.between(0, 4);
        params[P_SHAPE] = SHAPE_FIXED;
        params[P_LW] = 5;
        params[P_LH] = 5;
        rate_make(params, desc);
        blocks = params[P_BLOCKS];

        // Bisect the cap for a first escape in tile 0 with two blocks or more after it
        low_cap  = smallest_cap(desc) / 32;
        high_cap = int'((need_bytes(desc) / 32) + 2);
        while (low_cap <= high_cap && !found) begin
          int unsigned middle;
          middle = (low_cap + high_cap) / 2;
          cap = 32 * middle;
          desc_set_budget(desc, budget_for_cap(desc, cap));
          void'(scp_model_expect(desc, 0));
          first = first_escape(0);
          if (first >= 0 && first < 2) low_cap = middle + 1;
          else if (first < 0 || first > blocks - 3) high_cap = middle - 1;
          else found = 1'b1;
        end
      end
      if (!found) $fatal(1, "TEST FAILED %s: no frame escapes in mid-tile", test_name);

      // Error on a window inside a block after the escape
      load_class_table(desc);
      bad = first + 1 + int'(rng.below(blocks - first - 1));
      low = window_above(input_block(desc, bad));
      add_fault(low, 1'b1, 1'b0);
      void'(scp_model_expect(desc, 0));
      $display("[tb] cap %0d bytes: tile 0 escapes at block %0d of %0d, read error at 0x%0h inside block %0d",
               cap, first, blocks, low, bad);

      // Status, escaped count and blocks from the specification, then the model's whole frame
      expected = TILE_READ_ERR | TILE_ESCAPED;
      expect_equal("model tile 0 status", longint'(scp_model_tile_result(0, T_STATUS)), longint'(expected));
      expect_equal("model tile 0 escaped blocks", longint'(scp_model_tile_result(0, T_ESCAPED)),
                   longint'(bad - first));
      run_frame(desc, 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("tile status bits of LAST_STATUS", longint'(status[15:8] & 8'h21), longint'(expected));
      expect_equal("tile error bit of LAST_STATUS", longint'(status[5]), 1);
      check_tile_status(desc, 0, expected);
      expect_equal("tile 0 escaped blocks in the index",
                   longint'(mem_read32(desc_addr(desc, D_STREAM_LO) + HDR_INDEX + 20)), longint'(bad - first));
      expect_equal("tile 0 blocks in the index",
                   longint'(mem_read32(desc_addr(desc, D_STREAM_LO) + HDR_INDEX + 8)),
                   longint'(scp_model_tile_result(0, T_BLOCKS)));
      clear_faults();
    end

    // A clean frame afterwards
    test_smoke_frame();
  endtask

  // Window that holds the first byte of a tile's substream (decode) or input (encode), when
  // it lies clear of the frame header, the directory and every other tile's first byte
  function longint unsigned start_window(desc_t desc, int tile);
    longint unsigned first;
    longint unsigned low;
    longint unsigned base;
    longint unsigned other;
    bit decode;
    decode = desc[D_CTRL][0];
    base = decode ? desc_addr(desc, D_STREAM_LO) : desc_addr(desc, D_COEF_LO);
    if (decode) first = base + longint'(mem_read32(base + HDR_INDEX + INDEX_ENTRY * tile)) + 4;
    else first = base + longint'(mem_read32(base + 16 * tile));
    low = first & ~(FAULT_WINDOW - 1);
    if (low < base + (decode ? STREAM_HDR_BYTES : 16 * longint'(desc_tiles(desc)))) return 0;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      if (t == tile) continue;
      if (decode) other = base + longint'(mem_read32(base + HDR_INDEX + INDEX_ENTRY * t)) + 4;
      else other = base + longint'(mem_read32(base + 16 * t));
      if (other >= low && other < low + FAULT_WINDOW) return 0;
    end

    // On decode the window must not reach into another substream past its first byte
    if (decode) begin
      for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
        longint unsigned slot_first;
        longint unsigned slot_end;
        if (t == tile) continue;
        slot_first = base + longint'(mem_read32(base + HDR_INDEX + INDEX_ENTRY * t)) + 4;
        slot_end = slot_first + longint'(mem_read32(base + HDR_INDEX + INDEX_ENTRY * t + 4));
        if (slot_end > low && slot_first < low + FAULT_WINDOW) return 0;
      end
    end
    return low;
  endfunction

  // Read errors on the first bytes of tiles, so that they end while their lanes still copy the
  // context table, with more tiles on the same lanes after them
  task test_tile_start_read_error();
    params_t params;
    desc_t desc;
    longint unsigned low;
    logic [31:0] status;
    int chosen[$];
    int tiles;
    start_tests();
    clear_faults();
    for (int f = 0; f < 4; f++) begin
      base_params(params);
      params[P_QUANT] = rng.below(2);
      params[P_QP] = rng.between(10, 40);
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 3;
      params[P_BLOCKS] = rng.between(2, 6);
      tiles = 3 * num_lanes;
      params[P_BUDGET] = 8 * (STREAM_HDR_BYTES + tiles * 4096);
      make_frame(params, f[0] == 1'b0, desc);

      // Two tiles of the first two rounds, each with a clear start window
      chosen.delete();
      for (int t = 1; t < 2 * num_lanes && chosen.size() < 2; t++) begin
        if (rng.chance(50) && start_window(desc, t) != 0) chosen.push_back(t);
      end

      // Fall back to the first clear tile when the draw picked none
      for (int t = 1; t < 2 * num_lanes && chosen.size() == 0; t++) begin
        if (start_window(desc, t) != 0) chosen.push_back(t);
      end
      if (chosen.size() == 0) $fatal(1, "TEST FAILED %s: no tile start lies clear of the others", test_name);
      foreach (chosen[i]) begin
        low = start_window(desc, chosen[i]);
        add_fault(low, 1'b1, 1'b0);
        $display("[tb] %s: read error on the first bytes of tile %0d, 0x%0h to 0x%0h",
                 (f[0] == 1'b0) ? "decode" : "encode", chosen[i], low, low + FAULT_WINDOW - 1);
      end
      void'(scp_model_expect(desc, 0));
      foreach (chosen[i]) begin
        expect_equal($sformatf("model tile %0d read error", chosen[i]),
                     longint'(scp_model_tile_result(chosen[i], T_STATUS) & TILE_READ_ERR), longint'(TILE_READ_ERR));
        expect_equal($sformatf("model tile %0d blocks", chosen[i]), longint'(scp_model_tile_result(chosen[i], T_BLOCKS)),
                     0);
      end
      run_frame(desc, f[0] == 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("tile error and read error bits of LAST_STATUS", longint'({status[8], status[5]}), 3);
      foreach (chosen[i]) check_tile_status(desc, chosen[i], int'(scp_model_tile_result(chosen[i], T_STATUS)));
      clear_faults();
    end

    // A clean frame afterwards
    test_smoke_frame();
  endtask

  // Move a tile's data to the start of a window of its own and point its directory entry there
  function void isolate_tile(desc_t desc, int tile, longint unsigned low);
    longint unsigned coef;
    longint unsigned from;
    int unsigned bytes;
    coef  = desc_addr(desc, D_COEF_LO);
    from  = coef + longint'(mem_read32(coef + 16 * tile));
    bytes = mem_read32(coef + 16 * tile + 4);
    if (bytes > FAULT_WINDOW) begin
      $fatal(1, "TEST FAILED %s seed %0d: tile %0d holds %0d bytes, more than a window", test_name,
             seed, tile, bytes);
    end
    for (int unsigned i = 0; i < bytes; i++) poke8(low + i, mem_read8(from + i));
    poke32(coef + 16 * tile, int'(low - coef));
  endfunction

  // First window past the data of every tile
  function longint unsigned free_window(desc_t desc);
    longint unsigned coef;
    longint unsigned last;
    longint unsigned tile_end;
    coef = desc_addr(desc, D_COEF_LO);
    last = coef + 16 * longint'(desc_tiles(desc));
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      tile_end = coef + longint'(mem_read32(coef + 16 * t)) + longint'(mem_read32(coef + 16 * t + 4));
      if (tile_end > last) last = tile_end;
    end
    return window_above(last);
  endfunction

  // Encoder tiles of two 4x4 blocks whose first beat has a read error, from fast memory, so that
  // each has nothing left to code long before its lane's context copy ends, and the lane takes
  // the next tile as soon as it reports. The tiles of the first round fail, on every lane or on
  // one.
  task test_enc_copy_read_error();
    params_t params;
    desc_t desc;
    longint unsigned low;
    logic [31:0] status;
    int chosen[$];
    start_tests();
    clear_faults();
    vif.min_latency = 1;
    vif.max_latency = 4;
    vif.ready_percent = 100;
    vif.gap_percent = 0;
    for (int f = 0; f < 4; f++) begin
      base_params(params);
      params[P_QUANT] = f % 3;
      params[P_QP] = rng.between(20, 40);
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 3;
      params[P_BLOCKS] = 2;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 2;
      params[P_LH] = 2;
      params[P_AMPLITUDE] = rng.between(1, 600);
      make_frame(params, 1'b0, desc);

      // Pick the failing tiles of the first round
      chosen.delete();
      if (f == 1) chosen.push_back(int'(rng.below(num_lanes)));
      else for (int t = 0; t < int'(num_lanes); t++) chosen.push_back(t);

      // Give each its own window, one error range over all of them
      low = free_window(desc);
      foreach (chosen[i]) isolate_tile(desc, chosen[i], low + FAULT_WINDOW * i);
      add_error_range(low, low + FAULT_WINDOW * chosen.size() - 1, 1'b1, 1'b0);
      scp_model_add_fault(low, low + FAULT_WINDOW * chosen.size() - 1, 1, 0);
      $display("[tb] encode, quantizer %0d: read error on the first beat of %0d tiles of the first round, 0x%0h to 0x%0h",
               params[P_QUANT], chosen.size(), low, low + FAULT_WINDOW * chosen.size() - 1);

      // Status and blocks from the specification, then the whole frame against the model
      void'(scp_model_expect(desc, 0));
      foreach (chosen[i]) begin
        expect_equal($sformatf("model tile %0d read error", chosen[i]),
                     longint'(scp_model_tile_result(chosen[i], T_STATUS) & TILE_READ_ERR), longint'(TILE_READ_ERR));
        expect_equal($sformatf("model tile %0d blocks", chosen[i]),
                     longint'(scp_model_tile_result(chosen[i], T_BLOCKS)), 0);
      end
      run_frame(desc, 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("tile error and read error bits of LAST_STATUS", longint'({status[8], status[5]}), 3);
      foreach (chosen[i]) check_tile_status(desc, chosen[i], TILE_READ_ERR);
      clear_faults();
    end

    // A clean frame afterwards
    test_smoke_frame();
  endtask
