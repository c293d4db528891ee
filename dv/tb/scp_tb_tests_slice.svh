// Lanes that report together

  localparam int unsigned TOGETHER_FRAMES = 8;

  // Memory timing of each frame: latency range, ready and gap percentages
  localparam int unsigned TOGETHER_KNOBS = 4;
  localparam int unsigned TOGETHER_MIN_LATENCY[TOGETHER_KNOBS] = '{150, 40, 1, 1};
  localparam int unsigned TOGETHER_MAX_LATENCY[TOGETHER_KNOBS] = '{150, 40, 150, 8};
  localparam int unsigned TOGETHER_READY[TOGETHER_KNOBS] = '{100, 100, 70, 100};
  localparam int unsigned TOGETHER_GAP[TOGETHER_KNOBS] = '{0, 0, 20, 0};

  // Decode frames of tiles cut inside their first block, and the read timing that lines up the
  // data of the first two lanes
  localparam int unsigned CUT_FRAMES = 20;
  localparam int unsigned CUT_BYTES = 40;
  localparam int unsigned CUT_LATENCY = 320;
  localparam int unsigned CUT_EXTRA_FIRST = 3;
  localparam int unsigned CUT_EXTRA_STEPS = 5;

  // Copy the data of tile 0 over every other tile, so that every tile is alike
  function void copy_first_tile(desc_t desc);
    longint unsigned coef;
    int unsigned first;
    int unsigned offset;
    int unsigned bytes;
    coef  = desc_addr(desc, D_COEF_LO);
    first = mem_read32(coef);
    bytes = mem_read32(coef + 4);
    for (int t = 1; t < int'(desc_tiles(desc)); t++) begin
      for (int w = 4; w < 16; w += 4) begin
        if (mem_read32(coef + 16 * t + w) != mem_read32(coef + w)) begin
          $fatal(1, "TEST FAILED %s seed %0d: tile %0d directory differs from tile 0", test_name,
                 seed, t);
        end
      end
      offset = mem_read32(coef + 16 * t);
      for (int b = 0; b < int'(bytes); b += 8) begin
        scp_mem_store64(coef + offset + b, scp_mem_read64(coef + first + b), 8'hFF);
      end
    end
  endfunction

  // Compare each tile's record entry, and on encode its index entry, with the model and with
  // tile 0, and check that the tiles lie in tile order
  function void check_tiles_alike(desc_t desc);
    longint unsigned record;
    longint unsigned stream;
    longint unsigned coef;
    longint unsigned entry;
    int unsigned tiles;
    int unsigned cap;
    int unsigned bytes;
    int unsigned final_qp;
    int unsigned status;
    int unsigned offset;
    bit decode;
    offset = 0;
    record = desc_addr(desc, D_RECORD_LO);
    stream = desc_addr(desc, D_STREAM_LO);
    coef = desc_addr(desc, D_COEF_LO);
    tiles = desc_tiles(desc);
    decode = desc[D_CTRL][0];
    if (decode) tiles = mem_read8(stream + 19);
    cap = mem_read32(stream + HDR_CAP);
    for (int t = 0; t < int'(tiles); t++) begin
      bytes = mem_read32(record + REC_TILES + 8 * t);
      final_qp = mem_read8(record + REC_TILES + 8 * t + 4);
      status = mem_read8(record + REC_TILES + 8 * t + 5);
      expect_equal($sformatf("tile %0d bytes in the record", t), bytes,
                   scp_model_tile_result(t, T_BYTES));
      expect_equal($sformatf("tile %0d final QP in the record", t), final_qp,
                   scp_model_tile_result(t, T_FINAL_QP));
      expect_equal($sformatf("tile %0d status in the record", t), status,
                   scp_model_tile_result(t, T_STATUS));
      expect_equal($sformatf("tile %0d bytes against tile 0", t), bytes, mem_read32(
                   record + REC_TILES));
      expect_equal($sformatf("tile %0d final QP against tile 0", t), final_qp, mem_read8(
                   record + REC_TILES + 4));
      expect_equal($sformatf("tile %0d status against tile 0", t), status, mem_read8(
                   record + REC_TILES + 5));
      if (decode) begin
        // Directory entry at the tile's place in the output
        entry = coef + 16 * t;
        expect_equal($sformatf("tile %0d data offset in the directory", t), mem_read32(entry),
                     16 * tiles + offset);
        offset += mem_read32(stream + HDR_INDEX + INDEX_ENTRY * t + 12);
        expect_equal($sformatf("tile %0d data bytes in the directory", t), mem_read32(entry + 4),
                     bytes);
      end else begin
        entry = stream + HDR_INDEX + INDEX_ENTRY * t;
        expect_equal($sformatf("tile %0d slot offset in the index", t), mem_read32(entry),
                     STREAM_HDR_BYTES + t * cap);
        expect_equal($sformatf("tile %0d bytes in the index", t), mem_read32(entry + 4), bytes);
        expect_equal($sformatf("tile %0d final QP in the index", t), mem_read8(entry + 17),
                     final_qp);
        expect_equal($sformatf("tile %0d status in the index", t), mem_read8(entry + 18), status);
        expect_equal($sformatf("tile %0d slot prefix", t), mem_read32(stream + STREAM_HDR_BYTES +
                                                                          t * cap), bytes);
      end
    end
    $display("[tb] %0d tiles alike: %0d bytes, final QP %0d, status 0x%02h", tiles,
             mem_read32(record + REC_TILES), mem_read8(record + REC_TILES + 4),
             mem_read8(record + REC_TILES + 5));
  endfunction

  // Set the memory timing of one frame, or the one named on the command line
  function void together_knobs(int unsigned frame);
    int unsigned knob;
    knob = frame % TOGETHER_KNOBS;
    void'($value$plusargs("together_knob=%d", knob));
    vif.min_latency = TOGETHER_MIN_LATENCY[knob];
    vif.max_latency = TOGETHER_MAX_LATENCY[knob];
    vif.ready_percent = TOGETHER_READY[knob];
    vif.gap_percent = TOGETHER_GAP[knob];
    $display("[tb] memory latency %0d to %0d cycles, ready %0d%%, gaps %0d%%", vif.min_latency,
             vif.max_latency, vif.ready_percent, vif.gap_percent);
  endfunction

  // Frames of alike tiles on every lane, encoded and then decoded, and decode frames whose
  // tiles stop in their first block with the data of the first two lanes lined up, so that two
  // decoder lanes report in the same cycle
  task test_report_together();
    params_t params;
    desc_t encoded;
    desc_t decoded;
    int unsigned frames;
    int unsigned cut[$];
    int unsigned shifts[$];
    int unsigned cut_frames = CUT_FRAMES;
    int unsigned extra;
    start_tests();
    frames = TOGETHER_FRAMES;
    void'($value$plusargs("together_frames=%d", frames));
    for (int f = 0; f < int'(frames); f++) begin
      base_params(params);
      params[P_QUANT] = f % 3;
      params[P_QP] = rng.between(12, 40);
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 1 + f % 2;
      params[P_BLOCKS] = rng.between(2, 6);
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = rng.between(2, 4);
      params[P_LH] = rng.between(2, 4);
      make_frame(params, 1'b0, encoded);
      copy_first_tile(encoded);
      together_knobs(f);
      $display("[tb] frame %0d: %0d alike tiles of %0d %0dx%0d blocks, quantizer %0d, QP %0d", f,
               desc_tiles(encoded), params[P_BLOCKS], 1 << params[P_LW], 1 << params[P_LH],
               params[P_QUANT], params[P_QP]);
      run_frame(encoded, 1'b0);
      check_tiles_alike(encoded);
      decode_of(encoded, decoded);
      run_frame(decoded, 1'b1);
      check_tiles_alike(decoded);
      errors += check_round_trip(encoded, decoded);
    end

    // Decoder tiles cut inside their first block write nothing, so no write response orders
    // their reports. Only the first lane's read is slowed, by a few cycles more each frame,
    // until its data comes back with that of the lane started after it.
    void'($value$plusargs("cut_frames=%d", cut_frames));
    for (int f = 0; f < int'(cut_frames); f++) begin
      base_params(params);
      params[P_QUANT] = f % 3;
      params[P_QP] = 4;
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 1;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 5;
      params[P_LH] = 5;
      make_frame(params, 1'b1, decoded);
      cut.delete();
      shifts.delete();
      for (int t = 0; t < int'(num_lanes); t++) begin
        cut.push_back(CUT_BYTES);
        shifts.push_back(rng.below(8));
      end
      cut_tiles(decoded, cut, shifts);
      extra = CUT_EXTRA_FIRST + f % CUT_EXTRA_STEPS;
      $display("[tb] cut frame %0d: every tile cut to %0d bytes, first lane read %0d cycles slower",
               f, CUT_BYTES, extra);
      slow_first_read(CUT_LATENCY, extra);
      run_frame(decoded, 1'b1);
      check_tiles_alike(decoded);
    end
  endtask

  // Give the first lane read of a decode frame extra latency. The stream header reads come
  // first and take the extra latency as well, so the first read issued after they have all
  // returned is the first lane's, and every read after it takes the base latency.
  task slow_first_read(int unsigned base, int unsigned extra);
    vif.min_latency = base + extra;
    vif.max_latency = base + extra;
    vif.ready_percent = 100;
    vif.gap_percent = 0;
    fork
      begin
        wait (vif.outstanding != 0);
        wait (vif.outstanding == 0);
        wait (vif.outstanding != 0);
        vif.min_latency = base;
        vif.max_latency = base;
      end
    join_none
  endtask

  // Give every tile of a decode stream the substream and index entry of tile 0, cut to the
  // given tile bytes and moved by the given shift, so that each tile stops with a decode error
  // inside its first block. Tile 0 is moved last, because the others copy its bytes.
  function void cut_tiles(ref desc_t desc, input int unsigned bytes[$],
                          input int unsigned shifts[$]);
    longint unsigned stream;
    longint unsigned first;
    longint unsigned slot;
    longint unsigned entry;
    int unsigned tiles;
    stream = desc_addr(desc, D_STREAM_LO);
    tiles = mem_read8(stream + 19);
    first = stream + mem_read32(stream + HDR_INDEX);
    for (int t = int'(tiles) - 1; t >= 0; t--) begin
      entry = stream + HDR_INDEX + INDEX_ENTRY * t;
      slot  = stream + mem_read32(entry) + shifts[t];
      poke32(entry, mem_read32(entry) + shifts[t]);
      if (t != 0 || shifts[t] != 0) begin
        for (int b = int'(bytes[t]) - 1; b >= 0; b--) begin
          poke8(slot + 4 + b, mem_read8(first + 4 + b));
        end
      end
      if (t != 0) begin
        for (int w = 8; w < 32; w += 4) poke32(entry + w, mem_read32(stream + HDR_INDEX + w));
      end
      poke32(slot, bytes[t]);
      poke32(entry + 4, bytes[t]);
    end
    desc[D_COEF_SIZE] = 16 * tiles + tiles * mem_read32(stream + HDR_INDEX + 12);
  endfunction
