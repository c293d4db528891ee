// Decode overruns, aborted reads and small blocks

  localparam int unsigned OVERRUN_GRID = 8;
  localparam byte unsigned OVERRUN_CODED_SHAPE = 8'h90;
  localparam byte unsigned OVERRUN_RAW_HEADER = 8'h98;

  localparam int unsigned ABORT_FRAMES = 2;
  localparam int unsigned ABORT_BLOCKS = 6;
  localparam int unsigned ABORT_ROUNDS = 3;
  localparam int unsigned ABORT_BURSTS = 4;
  localparam int unsigned ABORT_LATENCY = 150;

  // 8K 4:2:2 at 60 frames/s on eight lanes at 2.78 ns, which is also 4K on two lanes
  localparam real REALTIME_QUANT = 66_355_200.0 * 60.0 * 2.78e-9 / 8.0;
  localparam int unsigned SMALL_BLOCKS = 1024;
  localparam int unsigned SMALL_ROW_EVERY = 120;

  // Substream of one block whose header gives 64x64 luma with no coded levels
  function void overrun_coded(int bank, ref byte unsigned data[$]);
    craft_start(bank);
    scp_model_coder_term(0);
    craft_ctx(CTX_ROW_START, 1'b1);
    craft_bits(OVERRUN_CODED_SHAPE, 8);
    craft_ctx(CTX_QP_DELTA, 1'b0);
    craft_ctx(CTX_CBF, 1'b0);
    craft_finish(1'b1, data);
  endfunction

  // Substream that escapes at block 0 to a raw 64x64 luma header
  function void overrun_escaped(int bank, ref byte unsigned data[$]);
    craft_start(bank);
    scp_model_coder_term(1);
    scp_model_coder_flush();
    data.delete();
    for (int i = 0; i < scp_model_coder_bytes(); i++) data.push_back(8'(scp_model_coder_byte(i)));
    data.push_back(OVERRUN_RAW_HEADER);
  endfunction

  // Decode frames of 64 tiles of one 4x4 block, whose last tile's block decodes as 64x64. The
  // coefficient buffer ends with that tile's 40 bytes, so the block's 2,056 bytes would land past
  // it, which the memory's region check refuses.
  task test_dec_shape_overrun();
    params_t params;
    desc_t desc;
    longint unsigned stream;
    longint unsigned expected_size;
    byte unsigned data[$];
    int unsigned cap;
    int last;
    start_tests();
    for (int f = 0; f < 2; f++) begin
      base_params(params);
      params[P_QUANT] = rng.below(3);
      params[P_BANK] = f;
      params[P_QP] = rng.between(4, 50);
      params[P_TILE_COLS] = OVERRUN_GRID;
      params[P_TILE_ROWS] = OVERRUN_GRID;
      params[P_BLOCKS] = 1;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 2;
      params[P_LH] = 2;
      make_frame(params, 1'b1, desc);
      last = int'(OVERRUN_GRID * OVERRUN_GRID) - 1;
      stream = desc_addr(desc, D_STREAM_LO);
      cap = mem_read32(stream + STREAM_CAP_OFFSET);

      // Check a buffer of exactly the directory and one 4x4 block a tile
      expected_size = 56 * longint'(last + 1);
      expect_equal("coefficient buffer size", longint'(desc[D_COEF_SIZE]), expected_size);

      // Replace the last tile's substream
      if (f == 0) overrun_coded(params[P_BANK], data);
      else overrun_escaped(params[P_BANK], data);
      if (data.size() + 4 > cap) begin
        $fatal(1, "TEST FAILED %s seed %0d: %0d bytes do not fit a %0d-byte slot", test_name, seed,
               data.size(), cap);
      end
      replace_substream(stream, last, data);
      $display("[tb] decode frame %0d: tile %0d of %0d holds a %s 64x64 block, buffer of %0d bytes",
               f, last, last + 1, (f == 0) ? "coded" : "raw", desc[D_COEF_SIZE]);

      // Take the statuses from the model, then run
      void'(scp_model_expect(desc, 0));
      expect_equal("model check code", scp_model_result(R_CHECK_CODE), 0);
      expect_equal("model tiles run", scp_model_result(R_TILES), last + 1);
      for (int t = 0; t <= last; t++) begin
        expect_equal($sformatf("model tile %0d decode error", t),
                     longint'(scp_model_tile_result(t, T_STATUS) & TILE_DECODE_ERR),
                     longint'((t == last) ? TILE_DECODE_ERR : 0));
      end
      expect_equal("model blocks of the last tile", longint'(scp_model_tile_result(last, T_BLOCKS)), 0);
      run_frame(desc, 1'b1);
    end
  endtask

  // Lay a block with an illegal shape over the start of a substream, keeping its length
  function void spoil_first_block(desc_t desc, int tile, int bank);
    longint unsigned stream;
    longint unsigned slot;
    byte unsigned data[$];
    stream = desc_addr(desc, D_STREAM_LO);
    slot = stream + longint'(mem_read32(stream + STREAM_INDEX_OFFSET + 32 * tile));
    bad_shape_substream(bank, data);
    foreach (data[i]) poke8(slot + 4 + i, data[i]);
  endfunction

  // Decode frames whose first tile on every lane has bad data in its first bytes, while the rest
  // of its substream is still being read from slow memory. Every lane then takes later tiles,
  // which must match the model, and every lane must have stopped with reads outstanding.
  task test_dec_abort_in_flight();
    params_t params;
    desc_t desc;
    longint unsigned bytes;
    longint unsigned burst;
    longint unsigned aborts;
    start_tests();
    if (!vif.aborts_present) fail("the decoder lanes' aborts cannot be observed on this build");

    // Lanes copy their context tables one at a time, so the last lane of a round starts to decode
    // well after the first. Reads take 150 cycles for every lane of the build, so that each lane
    // still has reads out when its first block fails.
    vif.min_latency = ABORT_LATENCY * num_lanes;
    vif.max_latency = ABORT_LATENCY * num_lanes;
    vif.ready_percent = 100;
    vif.gap_percent = 0;
    burst = 16 * longint'(beat_bytes);
    for (int f = 0; f < ABORT_FRAMES; f++) begin
      base_params(params);
      params[P_QUANT] = rng.below(3);
      params[P_BANK] = f;
      params[P_QP] = rng.between(4, 10);
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = ABORT_ROUNDS;
      params[P_BLOCKS] = ABORT_BLOCKS;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 5;
      params[P_LH] = 5;
      params[P_AMPLITUDE] = 0;
      make_frame(params, 1'b1, desc);

      // Spoil the first round, whose substreams must span several bursts
      for (int t = 0; t < int'(num_lanes); t++) begin
        bytes = longint'(mem_read32(desc_addr(desc, D_STREAM_LO) + STREAM_INDEX_OFFSET + 32 * t + 4));
        if (bytes < ABORT_BURSTS * burst) begin
          $fatal(1, "TEST FAILED %s seed %0d: tile %0d holds %0d bytes, under %0d bursts", test_name,
                 seed, t, bytes, ABORT_BURSTS);
        end
        spoil_first_block(desc, t, params[P_BANK]);
        $display("[tb] decode frame %0d: tile %0d of %0d bytes has an illegal first shape", f, t, bytes);
      end

      // Take the statuses from the model
      void'(scp_model_expect(desc, 0));
      for (int t = 0; t < int'(num_lanes * ABORT_ROUNDS); t++) begin
        expect_equal($sformatf("model tile %0d decode error", t),
                     longint'(scp_model_tile_result(t, T_STATUS) & TILE_DECODE_ERR),
                     longint'((t < int'(num_lanes)) ? TILE_DECODE_ERR : 0));
      end

      for (int i = 0; i < int'(num_lanes); i++) begin
        vif.d_aborts_in_flight[i] = 0;
        vif.d_abort_slots[i] = 0;
      end
      run_frame(desc, 1'b1);

      // Check that every lane stopped a tile with its reads in flight
      for (int i = 0; i < int'(num_lanes); i++) begin
        aborts = vif.d_aborts_in_flight[i];
        $display("[tb] decoder lane %0d: %0d tiles stopped with reads outstanding, at most %0d slots",
                 i, aborts, vif.d_abort_slots[i]);
        if (aborts == 0) fail($sformatf("decoder lane %0d stopped no tile with reads outstanding", i));
      end
    end
    vif.min_latency = 1;
    vif.max_latency = 150;
    vif.ready_percent = 70;
    vif.gap_percent = 20;
    test_smoke_frame();
  endtask

  // Print each lane's context-coded bins a coefficient from the model and check them against
  // the bins its coder took. The coder takes one context-coded bin a cycle and a terminate bin
  // in a cycle of its own, so the coefficients over those bins bound the lane's rate.
  function void report_coder_bound(int quant);
    string kind_name[8] = '{"header", "cbf", "last", "cgf", "sig", "gt1", "par", "gt3"};
    longint unsigned coefs;
    longint unsigned ctx_bins;
    longint unsigned term_bins;
    longint unsigned seen;
    longint unsigned model_kind;
    string line;
    for (int i = 0; i < int'(num_lanes); i++) begin
      coefs = longint'(scp_model_tile_result(i, T_COEFS));
      ctx_bins = longint'(scp_model_tile_result(i, T_CTX_BINS));
      term_bins = longint'(scp_model_tile_result(i, T_TERM_BINS));
      line = "";
      seen = 0;
      for (int k = 0; k < 8; k++) begin
        model_kind = longint'(scp_model_tile_result(i, T_KIND_BINS + k));
        line = {line, $sformatf(" %s %.3f", kind_name[k], ratio(model_kind, coefs))};
        seen += vif.c_kind_bins[i][k];
        expect_equal($sformatf("quantizer %0d lane %0d %s bins", quant, i, kind_name[k]),
                     longint'(vif.c_kind_bins[i][k]), longint'(model_kind));
      end
      expect_equal($sformatf("quantizer %0d lane %0d context-coded bins", quant, i),
                   longint'(seen), longint'(ctx_bins));
      expect_equal($sformatf("quantizer %0d lane %0d terminate bins", quant, i),
                   longint'(vif.c_term_bins[i]), longint'(term_bins));
      $display("[tb] quantizer %0d lane %0d: %0d coefficients (%0d coded), %0d context-coded and %0d terminate bins",
               quant, i, coefs, scp_model_tile_result(i, T_CODED_COEFS), ctx_bins, term_bins);
      $display("[tb] quantizer %0d lane %0d: context-coded bins a coefficient%s", quant, i, line);
      $display("[tb] quantizer %0d lane %0d: %.3f context-coded bins a coefficient, bound %.3f; with terminate bins %.3f, bound %.3f; coder took packets in %0d cycles",
               quant, i, ratio(ctx_bins, coefs), ratio(coefs, ctx_bins),
               ratio(ctx_bins + term_bins, coefs), ratio(coefs, ctx_bins + term_bins),
               vif.c_packets[i]);
    end
  endfunction

  // Tiles of 4x4 blocks alone, one a lane, at the example's QP and bits per sample with AXI
  // latency of 150 cycles. Each lane's rate runs from its first coefficient to its last, so
  // that the retirement waits count against it.
  task test_throughput_small();
    params_t params;
    desc_t desc;
    desc_t fresh;
    longint unsigned area;
    longint unsigned payload;
    longint unsigned span;
    int amplitude;
    int unsigned misses;
    real rate;
    rate_options(1'b1);
    start_tests();
    misses = 0;
    $display("[tb] target: %.3f coefficients a cycle on every lane from first to last coefficient",
             REALTIME_QUANT);
    for (int quant = 0; quant < 3; quant++) begin
      base_params(params);
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 2;
      params[P_LH] = 2;
      params[P_BIT_DEPTH] = 10;
      params[P_CHROMA] = 2;
      params[P_QUANT] = quant;
      params[P_QP] = EXAMPLE_QP;
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = SMALL_BLOCKS;
      params[P_ROW_EVERY] = SMALL_ROW_EVERY;
      rate_make(params, desc);

      // Set the example's bits a sample, and find content that needs them at QP 24
      void'(scp_model_expect(desc, 0));
      area = model_area();
      payload = (longint'(EXAMPLE_BUDGET) - 8 * STREAM_HDR_BYTES) * area / EXAMPLE_SAMPLES;
      desc_set_budget(desc, 8 * STREAM_HDR_BYTES + payload);
      amplitude = example_amplitude(params, desc);
      params[P_AMPLITUDE] = amplitude;
      make_frame(params, 1'b0, fresh);
      fresh[D_CTRL] = desc[D_CTRL];
      fresh[D_BUDGET] = desc[D_BUDGET];
      desc = fresh;
      $display("[tb] quantizer %0d: %0d tiles of %0d 4x4 blocks, amplitude %0d, budget %0d bits",
               quant, num_lanes, SMALL_BLOCKS, amplitude, desc[D_BUDGET]);

      // Answer every read after 150 cycles with no backpressure, as in the throughput test
      vif.min_latency = 150;
      vif.max_latency = 150;
      vif.ready_percent = 100;
      vif.gap_percent = 0;
      clear_perf();
      rate_frame(desc, 1'b0);
      $display("[tb] escaped blocks: %0d", scp_model_result(R_ESCAPED));

      // Measure each lane from its first coefficient to its last
      for (int i = 0; i < int'(num_lanes); i++) begin
        span = (vif.q_last[i] >= vif.q_first[i] && vif.q_first[i] != 0) ?
            vif.q_last[i] - vif.q_first[i] + 1 : 0;
        rate = ratio(vif.q_stored[i], span);
        $display("[tb] quantizer %0d lane %0d: %0d coefficients in %0d cycles, %.3f a cycle, counted %.3f, coder %.3f bins a cycle%s",
                 quant, i, vif.q_stored[i], span, rate, ratio(vif.q_stored[i], vif.q_counted[i]),
                 ratio(vif.c_bins[i], vif.c_counted[i]), (rate < REALTIME_QUANT) ? "  missed" : "");
        if (span == 0) fail($sformatf("lane %0d took no coefficient", i));
        else if (rate < REALTIME_QUANT) misses++;
      end
      report_coder_bound(quant);
    end
    if (misses != 0) fail($sformatf("%0d lane figures are below %.3f", misses, REALTIME_QUANT));
  endtask
