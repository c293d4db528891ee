// Read error tests: cap table and decoder substream

  localparam int unsigned RERR_SETUP_READ = 32'h04;
  localparam int unsigned RERR_DECODE_ERR = 32'h08;
  localparam int unsigned RERR_HOLD_CYCLES = 4000;
  localparam int RERR_NEAR_BLOCK = 10;

  // Record of a refused frame: status, tile count 0 and every tile entry zero
  task check_refused_record(desc_t desc, int unsigned expected);
    longint unsigned record;
    int unsigned nonzero;
    record = desc_addr(desc, D_RECORD_LO);
    expect_equal("record frame status", longint'(mem_read32(record) & 16'hFFFF), longint'(expected));
    expect_equal("record tile count", longint'(mem_read8(record + 12)), 0);
    nonzero = 0;
    for (int i = 0; i < 512; i += 4) if (mem_read32(record + REC_TILES + i) != 0) nonzero++;
    expect_equal("nonzero words in the record's tile entries", longint'(nonzero), 0);
  endtask

  // A cap table read with every beat in error, after a frame without a table that completes or
  // is refused for a zero weight
  task test_cap_read_error();
    params_t params;
    desc_t first;
    desc_t second;
    logic [31:0] status;
    int weight;
    start_tests();
    clear_faults();
    for (int f = 0; f < 4; f++) begin

      // Frame 1: equal caps, then its refusal for a zero weight
      base_params(params);
      params[P_QUANT] = rng.below(3);
      params[P_QP] = rng.between(10, 40);
      params[P_TILE_COLS] = 2;
      params[P_BLOCKS] = rng.between(2, 6);
      params[P_SCALING] = f[0];
      make_frame(params, 1'b0, first);
      if (f[0]) begin
        weight = int'(rng.below(192));
        poke8(desc_addr(first, D_SCALING_LO) + longint'(weight), 8'd0);
        $display("[tb] frame 1: no cap table, weight %0d zero, scaling lists on", weight);
      end else begin
        $display("[tb] frame 1: no cap table");
      end
      run_frame(first, 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("frame 1 setup check error bit", longint'(status[3]), longint'(f[0]));

      // Frame 2: two tiles and a table whose read fails
      base_params(params);
      params[P_QUANT] = rng.below(3);
      params[P_QP] = rng.between(10, 40);
      params[P_TILE_COLS] = 2;
      params[P_BLOCKS] = rng.between(2, 6);
      place_cap_table(params, (f < 2) ? CAPS_RANDOM : CAPS_EQUAL);
      make_frame(params, 1'b0, second);
      add_fault(desc_addr(second, CAPS_D_TABLE_LO), 1'b1, 1'b0);
      void'(scp_model_expect(second, 0));
      expect_equal("model frame status", longint'(scp_model_result(R_FRAME_STATUS)), longint'(RERR_SETUP_READ));
      $display("[tb] frame 2: two tiles, %s, read error on every beat of the table at 0x%0h",
               cap_mode_name(params[CAPS_P_MODE]), desc_addr(second, CAPS_D_TABLE_LO));
      run_frame(second, 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("frame 2 LAST_STATUS", longint'(status[15:0]), longint'(RERR_SETUP_READ));
      check_refused_record(second, RERR_SETUP_READ);
      clear_faults();
    end

    // A clean frame with a table afterwards
    base_params(params);
    params[P_TILE_COLS] = 2;
    place_cap_table(params, CAPS_SIZED);
    $display("[tb] clean frame with a cap table after the read errors");
    run_cap_round_trip(params);
  endtask

  // Tile 0's substream of a decode frame
  function longint unsigned substream_start(desc_t desc);
    longint unsigned stream;
    stream = desc_addr(desc, D_STREAM_LO);
    return stream + longint'(mem_read32(stream + HDR_INDEX)) + 4;
  endfunction

  function int unsigned substream_bytes(desc_t desc);
    return mem_read32(desc_addr(desc, D_STREAM_LO) + HDR_INDEX + 4);
  endfunction

  // Blocks the model writes when the substream's bytes from offset cut on have read errors
  function int blocks_before(desc_t desc, longint unsigned cut);
    int blocks;
    scp_model_clear_faults();
    scp_model_add_fault(substream_start(desc) + cut, substream_start(desc) + cut + 16 * beat_bytes - 1, 1, 0);
    void'(scp_model_expect(desc, 0));
    blocks = int'(scp_model_tile_result(0, T_BLOCKS));
    scp_model_clear_faults();
    return blocks;
  endfunction

  // Fewest substream bytes that block k needs, by bisection, since more bytes never write fewer
  // blocks
  function longint unsigned block_end(desc_t desc, int k);
    longint unsigned low;
    longint unsigned high;
    low = 0;
    high = longint'(substream_bytes(desc));
    while (low < high) begin
      longint unsigned middle;
      middle = (low + high) / 2;
      if (blocks_before(desc, middle) > k) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // Move tile 0's slot so that substream byte offset lands at the start of a 16-beat window
  function void align_substream(ref desc_t desc, input longint unsigned offset);
    longint unsigned stream;
    longint unsigned from;
    longint unsigned to;
    longint unsigned window;
    byte unsigned data[$];
    int unsigned bytes;
    window = 16 * longint'(beat_bytes);
    stream = desc_addr(desc, D_STREAM_LO);
    from = stream + longint'(mem_read32(stream + HDR_INDEX));
    bytes = substream_bytes(desc) + 4;
    to = ((stream + STREAM_HDR_BYTES + 4 + offset + window - 1) & ~(window - 1)) - 4 - offset;
    for (int unsigned i = 0; i < bytes; i++) data.push_back(mem_read8(from + i));
    for (int unsigned i = 0; i < bytes; i++) poke8(to + i, data[i]);
    poke32(stream + HDR_INDEX, int'(to - stream));
    if (to - stream + bytes > longint'(desc[D_STREAM_SIZE])) desc[D_STREAM_SIZE] = int'(to - stream + bytes);
  endfunction

  // The same stream decoded into a fresh region
  function void decode_copy(input desc_t from, output desc_t desc);
    longint unsigned base;
    base = REGION_BASE + REGION_BYTES * (region_next % NUM_REGIONS);
    region_next++;
    forget_region(base);
    desc = from;
    desc_set_addr(desc, D_COEF_LO, base);
    desc_set_addr(desc, D_RECORD_LO, base + 64'h0090_0000);
    scp_mem_clear_marks(base, 64'h0040_0000);
    scp_mem_clear_marks(base + 64'h0090_0000, RECORD_BYTES);
  endfunction

  // Blocks whose bytes all lie before substream byte offset
  function int blocks_ending_by(longint unsigned ends[$], longint unsigned offset);
    int count;
    count = 0;
    foreach (ends[k]) if (ends[k] <= offset) count++;
    return count;
  endfunction

  // Decode one tile with read errors on the 16-beat window at substream byte offset, with the
  // bad burst on time and then late, and expect every block that ends before the window
  task run_window(desc_t desc, longint unsigned ends[$], longint unsigned offset, string where);
    desc_t runs[2];
    longint unsigned low;
    longint unsigned high;
    int unsigned blocks[2];
    int unsigned tile_status;
    int expected_blocks;
    expected_blocks = blocks_ending_by(ends, offset);
    align_substream(desc, offset);
    low = substream_start(desc) + offset;
    high = low + 16 * longint'(beat_bytes) - 1;
    add_error_range(low, high, 1'b1, 1'b0);
    scp_model_add_fault(low, high, 1, 0);
    for (int late = 0; late < 2; late++) begin
      decode_copy(desc, runs[late]);
      void'(scp_model_expect(runs[late], 0));
      tile_status = int'(scp_model_tile_result(0, T_STATUS));
      expect_equal("model blocks", longint'(scp_model_tile_result(0, T_BLOCKS)), longint'(expected_blocks));
      expect_equal("model read and decode error bits", longint'(tile_status & (TILE_READ_ERR | RERR_DECODE_ERR)),
                   longint'(TILE_READ_ERR));
      vif.hold_low = low;
      vif.hold_high = high;
      vif.hold_cycles = (late != 0) ? RERR_HOLD_CYCLES : 0;
      $display("[tb] %s: read error from substream byte %0d (bit %0d, 0x%0h), bad burst %s, %0d blocks expected",
               where, offset, 8 * offset, low, (late != 0) ? "4000 cycles late" : "on time", expected_blocks);
      run_frame(runs[late], 1'b1);
      vif.hold_cycles = 0;
      blocks[late] = mem_read32(desc_addr(runs[late], D_COEF_LO) + 8);
      expect_equal("directory block count", longint'(blocks[late]), longint'(expected_blocks));
      check_tile_status(runs[late], 0, tile_status);
    end
    expect_equal("block count late against on time", longint'(blocks[1]), longint'(blocks[0]));
    clear_faults();
  endtask

  // Pad tile 0's substream with a 16-beat window of bytes that the decoder never needs, put
  // read errors on that window, and expect every block and no error, with the bad burst on
  // time and then late
  task run_padding_window(desc_t desc, int unsigned all_blocks);
    desc_t runs[2];
    longint unsigned stream;
    longint unsigned from;
    longint unsigned offset;
    longint unsigned low;
    longint unsigned high;
    int unsigned pad;
    int unsigned blocks[2];
    int unsigned tile_status;
    stream = desc_addr(desc, D_STREAM_LO);
    from = stream + longint'(mem_read32(stream + HDR_INDEX));
    offset = longint'(substream_bytes(desc));
    pad = 16 * beat_bytes;
    for (int unsigned i = 0; i < pad; i++) poke8(from + 4 + offset + i, 8'(rng.below(256)));
    poke32(from, int'(offset) + int'(pad));
    poke32(stream + HDR_INDEX + 4, int'(offset) + int'(pad));
    align_substream(desc, offset);
    low = substream_start(desc) + offset;
    high = low + longint'(pad) - 1;
    add_error_range(low, high, 1'b1, 1'b0);
    scp_model_add_fault(low, high, 1, 0);
    for (int late = 0; late < 2; late++) begin
      decode_copy(desc, runs[late]);
      void'(scp_model_expect(runs[late], 0));
      tile_status = int'(scp_model_tile_result(0, T_STATUS));
      expect_equal("model blocks with padding", longint'(scp_model_tile_result(0, T_BLOCKS)), longint'(all_blocks));
      expect_equal("model error bits with padding", longint'(tile_status & (TILE_READ_ERR | RERR_DECODE_ERR)), 0);
      vif.hold_low = low;
      vif.hold_high = high;
      vif.hold_cycles = (late != 0) ? RERR_HOLD_CYCLES : 0;
      $display("[tb] read error on %0d padding bytes from substream byte %0d (0x%0h), bad burst %s, %0d blocks expected",
               pad, offset, low, (late != 0) ? "4000 cycles late" : "on time", all_blocks);
      run_frame(runs[late], 1'b1);
      vif.hold_cycles = 0;
      blocks[late] = mem_read32(desc_addr(runs[late], D_COEF_LO) + 8);
      expect_equal("directory block count with padding", longint'(blocks[late]), longint'(all_blocks));
      check_tile_status(runs[late], 0, tile_status);
    end
    clear_faults();
  endtask

  // One tile of about 40 blocks of 4x4 to 8x8, with a bad window at several places around a
  // block end
  task test_dec_read_error_timing();
    params_t params;
    desc_t desc;
    longint unsigned ends[$];
    longint unsigned gap;
    int near;
    int picks[$];
    start_tests();
    clear_faults();
    vif.min_latency = 2;
    vif.max_latency = 20;
    for (int f = 0; f < 2; f++) begin
      base_params(params);
      params[P_QUANT] = (f == 0) ? 0 : 1 + int'(rng.below(2));
      params[P_QP] = rng.between(8, 24);
      params[P_BLOCKS] = rng.between(36, 44);
      params[P_SHAPE] = SHAPE_SMALL;
      params[P_ROW_EVERY] = rng.below(4);
      make_frame(params, 1'b1, desc);
      void'(scp_model_expect(desc, 0));
      expect_equal("model tile status without errors", longint'(scp_model_tile_result(0, T_STATUS)), 0);

      // Substream bytes each block needs
      ends.delete();
      for (int k = 0; k < params[P_BLOCKS]; k++) ends.push_back(block_end(desc, k));
      $display("[tb] frame %0d: quantizer %0d, QP %0d, %0d blocks, %0d substream bytes, block %0d ends in byte %0d",
               f, params[P_QUANT], params[P_QP], params[P_BLOCKS], substream_bytes(desc), RERR_NEAR_BLOCK,
               ends[RERR_NEAR_BLOCK] - 1);

      // A block near the tenth whose successor is long enough to hold the window's start
      picks.delete();
      for (int k = RERR_NEAR_BLOCK; k < params[P_BLOCKS] - 2; k++) begin
        if (ends[k+1] >= ends[k] + 8) picks.push_back(k);
        if (picks.size() == 3) break;
      end
      if (picks.size() == 0) $fatal(1, "TEST FAILED %s seed %0d: no block is long enough", test_name, seed);
      near = picks[rng.below(picks.size())];

      // A few to a few tens of bits after the end of block near
      gap = longint'(rng.between(1, 5));
      run_window(desc, ends, ends[near] + gap,
                 $sformatf("%0d to %0d bits after block %0d", 8 * gap, 8 * gap + 7, near));

      // Right after the block, on its last byte, and inside the next block
      run_window(desc, ends, ends[near], $sformatf("right after block %0d", near));
      run_window(desc, ends, ends[near] - 1, $sformatf("on the last byte of block %0d", near));
      run_window(desc, ends, (ends[near] + ends[near+1]) / 2, $sformatf("inside block %0d", near + 1));

      // The first byte, on the first frame
      if (f == 0) run_window(desc, ends, 0, "at the start of the substream");

      // Padding past the coded bytes, last because it lengthens the tile
      run_padding_window(desc, params[P_BLOCKS]);
    end

    // A clean frame afterwards
    clear_faults();
    test_smoke_frame();
  endtask
