// Per-tile cap table tests

  localparam int unsigned CAPS_P_MODE = 38;
  localparam int unsigned CAPS_P_TABLE_LO = 39;
  localparam int unsigned CAPS_TABLE_OFFSET = 32'h0010_0000;
  localparam int unsigned CAPS_D_TABLE_LO = 14;
  localparam int CAPS_NONE = 0;
  localparam int CAPS_SIZED = 1;
  localparam int CAPS_RANDOM = 2;
  localparam int CAPS_BAD_ALIGN = 3;
  localparam int CAPS_BAD_SUM = 4;
  localparam int CAPS_BAD_SMALL = 5;
  localparam int CAPS_EQUAL = 6;
  localparam int unsigned CAPS_HDR_CAP_OFFSET = 28;

  function string cap_mode_name(int mode);
    case (mode)
      CAPS_NONE: return "no table";
      CAPS_SIZED: return "caps sized from the tiles";
      CAPS_RANDOM: return "random caps";
      CAPS_BAD_ALIGN: return "a cap off the 32-byte grid";
      CAPS_BAD_SUM: return "caps 32 bytes past the budget";
      CAPS_BAD_SMALL: return "a cap below the tile check";
      CAPS_EQUAL: return "equal caps in a table";
      default: return "unknown";
    endcase
  endfunction

  // Place the table in the frame's own region, after its record, so that frames on the ring
  // never share one
  function void place_cap_table(ref params_t params, input int mode);
    params[CAPS_P_MODE] = mode;
    params[CAPS_P_TABLE_LO] = params[P_RECORD_LO] + CAPS_TABLE_OFFSET;
    params[CAPS_P_TABLE_LO+1] = params[P_RECORD_LO+1];
  endfunction

  // Compare the header cap and every slot offset with the table in memory
  function void check_cap_slots(desc_t desc);
    longint unsigned stream;
    longint unsigned table_addr;
    int unsigned tiles;
    longint unsigned slot;
    stream = desc_addr(desc, D_STREAM_LO);
    table_addr = desc_addr(desc, CAPS_D_TABLE_LO);
    tiles = desc_tiles(desc);
    if (table_addr == 0) return;

    // Valid table modes are never refused, so show the table of a refused frame
    if (mem_read32(desc_addr(desc, D_RECORD_LO)) & 32'hF) begin
      fail($sformatf("cap table refused, frame status 0x%04h",
                      mem_read32(desc_addr(desc, D_RECORD_LO)) & 16'hFFFF));
      for (int unsigned t = 0; t < tiles; t++) begin
        $display("[tb]   tile %0d cap %0d bytes, %0d blocks", t, mem_read32(table_addr + 4 * t),
                 mem_read32(desc_addr(desc, D_COEF_LO) + 16 * t + 8));
      end
      return;
    end

    expect_equal("header cap with a table", mem_read32(stream + CAPS_HDR_CAP_OFFSET), 0);
    slot = STREAM_HDR_BYTES;
    for (int unsigned t = 0; t < tiles; t++) begin
      expect_equal($sformatf("slot offset of tile %0d", t),
                   mem_read32(stream + STREAM_INDEX_OFFSET + 32 * t), slot);
      slot += mem_read32(table_addr + 4 * t);
    end
  endfunction

  // Encode with a cap table, check the slots, then decode the stream and compare
  task run_cap_round_trip(params_t params);
    desc_t encoded;
    desc_t decoded;
    int errors_before;
    make_frame(params, 1'b0, encoded);
    $display("[tb] cap table: %s, %0d tiles, budget %0d bits", cap_mode_name(params[CAPS_P_MODE]),
             params[P_TILE_COLS] * params[P_TILE_ROWS], encoded[D_BUDGET]);
    errors_before = errors;
    run_frame(encoded, 1'b0);
    check_cap_slots(encoded);
    decode_of(encoded, decoded);
    run_frame(decoded, 1'b1);

    // Escaped blocks decode as zero, so compare levels only without the tail escape
    if ((mem_read32(desc_addr(encoded, D_RECORD_LO)) & FS_TAIL_ESCAPE) == 0) begin
      errors += check_round_trip(encoded, decoded);
    end else begin
      $display("[tb] tail escape used, levels not compared");
    end
    if (errors != errors_before) $display("[tb] cap table frame failed");
  endtask

  task test_cap_table_lossy();
    params_t params;
    desc_t desc;
    desc_t descs[$];
    bit decodes[$];
    int modes[3] = '{CAPS_SIZED, CAPS_RANDOM, CAPS_EQUAL};
    start_tests();

    // Each table mode on random lossy frames
    for (int f = 0; f < 6; f++) begin
      random_params(params, 1'b0);
      place_cap_table(params, modes[f % 3]);
      run_cap_round_trip(params);
    end

    // Odd and full tile counts, where the last table word is half used or the table is longest
    for (int k = 0; k < 2; k++) begin
      base_params(params);
      params[P_QUANT] = rng.below(3);
      params[P_TILE_COLS] = (k == 0) ? 3 : 8;
      params[P_TILE_ROWS] = (k == 0) ? 1 : 8;
      params[P_BLOCKS] = (k == 0) ? 5 : 1;
      place_cap_table(params, CAPS_RANDOM);
      run_cap_round_trip(params);
    end

    // Frames with and without tables back to back
    for (int f = 0; f < RING_DEPTH; f++) begin
      random_params(params, 1'b0);
      place_cap_table(params, f[0] ? CAPS_NONE : modes[f % 3]);
      make_frame(params, 1'b0, desc);
      descs.push_back(desc);
      decodes.push_back(1'b0);
    end
    $display("[tb] cap table: %0d frames back to back, every other one with a table", RING_DEPTH);
    run_batch(descs, decodes);
    foreach (descs[i]) check_cap_slots(descs[i]);
  endtask

  task test_cap_table_bad();
    params_t params;
    desc_t desc;
    int modes[3] = '{CAPS_BAD_ALIGN, CAPS_BAD_SUM, CAPS_BAD_SMALL};
    int index;
    logic [31:0] status;
    longint unsigned table_addr;
    start_tests();

    // Every refused table gives a budget error and a record without tile entries
    foreach (modes[i]) begin
      for (int tiles = 1; tiles <= 4; tiles += 3) begin
        base_params(params);
        params[P_QUANT] = rng.below(3);
        params[P_TILE_COLS] = tiles;
        params[P_BLOCKS] = rng.between(2, 6);
        place_cap_table(params, modes[i]);
        make_frame(params, 1'b0, desc);
        $display("[tb] cap table: %s, %0d tiles", cap_mode_name(modes[i]), tiles);
        run_frame(desc, 1'b0);
        apb_read(REG_LAST_STATUS, status);
        expect_equal("budget error bit", status[1], 1);
        expect_equal("tile error bits", status[15:8], 0);
        expect_equal("record tile count", mem_read32(desc_addr(desc, D_RECORD_LO) + 12) & 8'hFF, 0);
      end
    end

    // A read error on the table is a setup read error
    base_params(params);
    params[P_TILE_COLS] = 3;
    place_cap_table(params, CAPS_RANDOM);
    make_frame(params, 1'b0, desc);
    table_addr = desc_addr(desc, CAPS_D_TABLE_LO);
    add_error_range(table_addr + 4, table_addr + 7, 1'b1, 1'b0);
    $display("[tb] cap table: read error on the table");
    fw_submit(desc, index);
    fw_wait_complete(fw_complete + 1);
    apb_read(REG_LAST_STATUS, status);
    expect_equal("setup read error bit", status[2], 1);
    expect_equal("budget error bit", status[1], 0);
    expect_equal("tile error bits", status[15:8], 0);
    vif.error_ranges = 0;

    // A good table afterwards
    base_params(params);
    params[P_TILE_COLS] = 2;
    place_cap_table(params, CAPS_SIZED);
    $display("[tb] cap table: clean frame after the refusals");
    run_cap_round_trip(params);
  endtask
