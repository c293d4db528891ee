// Lossless rate control, degradation and throughput tests

  // Model parameters, results and contents of lossless frames
  localparam int unsigned LLR_P_RICE = 37;
  localparam int unsigned LLR_P_CAP_MODE = 38;
  localparam int unsigned LLR_P_LL_CONTENT = 41;
  localparam int unsigned LLR_P_BUDGET_SHARE = 42;
  localparam int LLR_QUANT = 3;
  localparam int LLR_CAP_NONE = 0;
  localparam int LLR_CAP_SIZED = 1;
  localparam int LLR_RESIDUAL = 0;
  localparam int LLR_UNEVEN = 3;
  localparam int LLR_BURST = 4;
  localparam int LLR_NEAR512 = 5;
  localparam int LLR_MIXED = 6;
  localparam int LLR_R_LOSSY_TILES = 12;
  localparam int LLR_R_EXACT_TILES = 13;
  localparam int LLR_R_RICE = 14;
  localparam int LLR_R_CAP_TABLE = 15;
  localparam int LLR_T_CAP = 14;
  localparam int LLR_T_MAX_QP = 16;

  localparam int unsigned LLR_QP = 4;
  localparam int unsigned LLR_TILE_LOSSY = 7;
  localparam int unsigned LLR_TILE_ESCAPED = 5;
  localparam int unsigned LLR_FRAME_ERRORS = 16'h003F;
  localparam int unsigned LLR_FRAME_ESCAPE = 13;
  localparam int unsigned LLR_FRAME_LOSSY = 15;
  localparam longint unsigned LLR_HDR_BYTES = 32;
  localparam longint unsigned LLR_HDR_RICE = 37;
  localparam longint unsigned LLR_INDEX = 256;
  localparam longint unsigned LLR_INDEX_ENTRY = 32;
  localparam longint unsigned LLR_INDEX_STATUS = 18;
  localparam longint unsigned LLR_RECORD_TILES = 32;
  localparam longint unsigned LLR_RECORD_STATUS = 5;
  localparam int unsigned LLR_ATTEMPTS = 8;
  localparam int unsigned LLR_MT_MAX = 8;
  localparam int LLR_TILE_BLOCKS_LOW = 120;
  localparam int LLR_TILE_BLOCKS_HIGH = 200;
  localparam int LLR_UNEVEN_BLOCKS_LOW = 300;
  localparam int LLR_UNEVEN_BLOCKS_HIGH = 400;
  localparam int LLR_FALLBACK_DEPTH = 8;
  localparam int LLR_FALLBACK_BLOCKS_LOW = 30;
  localparam int LLR_FALLBACK_BLOCKS_HIGH = 60;
  localparam int unsigned LLR_FALLBACK_ATTEMPTS = 12;
  localparam int LLR_DEGRADE_BLOCKS_LOW = 120;
  localparam int LLR_DEGRADE_BLOCKS_HIGH = 160;

  // Budget shares tried, in percent of the lossless bits
  localparam int LlrFallbackShare[8] = '{116, 114, 118, 120, 122, 124, 126, 128};
  localparam int LlrLossyShare[5] = '{95, 90, 100, 85, 80};
  localparam int LlrEscapeShare[7] = '{60, 50, 40, 30, 25, 20, 15};
  localparam int LlrUnevenShare[5] = '{130, 125, 135, 120, 140};
  localparam int LlrDegradeShare[5] = '{90, 80, 95, 70, 60};
  localparam int LlrThroughputDepth[2] = '{10, 15};

  // Frame setup

  function void llr_params(ref params_t params, input int bit_depth, input int content,
                           input int rice);
    base_params(params);
    params[P_QUANT] = LLR_QUANT;
    params[P_QP] = LLR_QP;
    params[P_BIT_DEPTH] = bit_depth;
    params[P_CHROMA] = rng.below(4);
    params[LLR_P_LL_CONTENT] = content;
    params[LLR_P_RICE] = rice;
  endfunction

  // Tiles of 4x4 blocks, whose bit bounds stay small beside a tile's cap. The rate control and
  // the cap check keep a reserve of four block bounds, which in tiles of a few kilobytes of
  // larger blocks takes most of the cap, so that nearly every tile escapes.
  function void llr_4x4_blocks(ref params_t params, input int low, input int high);
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = 2;
    params[P_LH] = 2;
    params[P_BLOCKS] = rng.between(low, high);
  endfunction

  // Model trial of a lossless encode at one budget share; 0 when the model refuses it
  function bit llr_try(ref params_t params, input int share, output desc_t desc);
    params[P_BUDGET] = 0;
    params[LLR_P_BUDGET_SHARE] = share;
    if (scp_model_make_encode(params, desc) != 0) return 1'b0;
    void'(scp_model_expect(desc, 0));
    return 1'b1;
  endfunction

  function int llr_tile_status(int tile);
    return int'(scp_model_tile_result(tile, T_STATUS));
  endfunction

  function bit llr_tile_bit(int tile, int unsigned position);
    longint value;
    value = scp_model_tile_result(tile, T_STATUS);
    return value[position];
  endfunction

  function bit llr_frame_bit(int what, int unsigned position);
    longint value;
    value = scp_model_result(what);
    return value[position];
  endfunction

  function int llr_rice(int k, int qp);
    int steps;
    steps = (qp > int'(LLR_QP)) ? (qp - int'(LLR_QP)) / 6 : 0;
    return (k - steps > 1) ? k - steps : 1;
  endfunction

  function void llr_print_tiles(string label);
    for (int t = 0; t < int'(scp_model_result(R_TILES)); t++) begin
      $display("[tb] %s tile %0d: status 0x%02h, %0d bytes of a %0d-byte cap, %0d blocks, QP %0d to %0d, largest %0d, %0d escaped",
               label, t, llr_tile_status(t), scp_model_tile_result(t, T_BYTES),
               scp_model_tile_result(t, LLR_T_CAP), scp_model_tile_result(t, T_BLOCKS),
               scp_model_tile_result(t, T_FIRST_QP), scp_model_tile_result(t, T_FINAL_QP),
               scp_model_tile_result(t, LLR_T_MAX_QP), scp_model_tile_result(t, T_ESCAPED));
    end
  endfunction

  // Design checks

  // Decode on the design the stream that the design encoded, then compare the decoder's output
  // with the encoder's input in every tile the model leaves neither lossy nor in error
  task llr_decode(input desc_t encoded, output desc_t decoded);
    int mismatches;
    decode_of(encoded, decoded);
    $display("[tb] decoding the stream just encoded");
    run_frame(decoded, 1'b1);
    mismatches = scp_model_check_lossless(encoded, decoded);
    $display("[tb] exact comparison: %0d tiles compared, %0d lossy by the model, %0d mismatches",
             scp_model_result(LLR_R_EXACT_TILES), scp_model_result(LLR_R_LOSSY_TILES), mismatches);
    if (mismatches != 0) fail($sformatf("%0d samples or headers differ from the encoder input", mismatches));
  endtask

  // Frame status register, bytes written against the budget, and the lossy and escape bits of
  // one tile in the design's index and record
  task llr_check_frame(desc_t desc, int tile, bit lossy, bit escaped);
    logic [31:0] value;
    longint unsigned stream;
    longint unsigned record;
    byte unsigned status;
    stream = desc_addr(desc, D_STREAM_LO);
    record = desc_addr(desc, D_RECORD_LO);
    if (longint'(mem_read32(stream + LLR_HDR_BYTES)) > longint'(unsigned'(desc[D_BUDGET])) / 8) begin
      fail($sformatf("%0d bytes written over a budget of %0d bits", mem_read32(stream + LLR_HDR_BYTES),
                     desc[D_BUDGET]));
    end
    apb_read(REG_LAST_STATUS, value);
    if (value[LLR_FRAME_LOSSY] != lossy) fail($sformatf("frame status 0x%04h, lossy bit expected %0d", value[15:0], lossy));
    if (escaped && !value[LLR_FRAME_ESCAPE]) fail($sformatf("frame status 0x%04h without the escape bit", value[15:0]));
    if ((value & LLR_FRAME_ERRORS) != 0) fail($sformatf("frame status 0x%04h has an error bit", value[15:0]));
    if (fw_irq_seen[IRQ_ERROR]) fail("the frame raised the error interrupt");
    status = mem_read8(stream + LLR_INDEX + LLR_INDEX_ENTRY * tile + LLR_INDEX_STATUS);
    if (status[LLR_TILE_LOSSY] != lossy || (escaped && !status[LLR_TILE_ESCAPED])) begin
      fail($sformatf("tile %0d: status 0x%02h in the index, lossy %0d and escaped %0d expected", tile, status,
                     lossy, escaped));
    end
    status = mem_read8(record + LLR_RECORD_TILES + 8 * tile + LLR_RECORD_STATUS);
    if (status[LLR_TILE_LOSSY] != lossy || (escaped && !status[LLR_TILE_ESCAPED])) begin
      fail($sformatf("tile %0d: status 0x%02h in the record, lossy %0d and escaped %0d expected", tile, status,
                     lossy, escaped));
    end
    $display("[tb] frame status 0x%04h, %0d bytes of %0d, IRQ bits seen 0x%0h", value[15:0],
             mem_read32(stream + LLR_HDR_BYTES), unsigned'(desc[D_BUDGET]) / 8, fw_irq_seen);
  endtask

  // A tile whose block QP rises above 4 and later comes back to 4
  function int llr_fallback_tile(desc_t desc, output int risen, output int back);
    int info[8];
    for (int t = 0; t < int'(scp_model_result(R_TILES)); t++) begin
      risen = -1;
      back = -1;
      for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) begin
        if (info[B_ESCAPED] != 0) break;
        if (info[B_QP] > int'(LLR_QP) && risen < 0) risen = b;
        if (info[B_QP] == int'(LLR_QP) && risen >= 0) begin
          back = b;
          return t;
        end
      end
    end
    return -1;
  endfunction

  // Tests

  // A rise from QP 4 at a row start waits until the tile runs a sixteenth of its target ahead.
  // The six burst blocks pass that margin only in short tiles at bit depth 8, where their extra
  // bits are the largest share of the tile.
  task test_ll_fallback();
    params_t params;
    desc_t encoded;
    desc_t decoded;
    int info[8];
    int tile;
    int risen;
    int back;
    int share;
    string qps;
    start_tests();
    tile = -1;
    for (int attempt = 0; attempt < LLR_FALLBACK_ATTEMPTS && tile < 0; attempt++) begin
      llr_params(params, LLR_FALLBACK_DEPTH, LLR_BURST, 0);
      params[P_TILE_COLS] = rng.between(1, 3);
      params[P_TILE_ROWS] = rng.between(1, 2);
      params[P_ROW_EVERY] = rng.between(2, 8);
      llr_4x4_blocks(params, LLR_FALLBACK_BLOCKS_LOW, LLR_FALLBACK_BLOCKS_HIGH);
      foreach (LlrFallbackShare[s]) begin
        share = LlrFallbackShare[s];
        if (!llr_try(params, share, encoded)) continue;
        tile = llr_fallback_tile(encoded, risen, back);
        if (tile >= 0) break;
      end
    end
    if (tile < 0) begin
      fail("no burst frame found whose tile falls back to QP 4 in the model");
      return;
    end

    // Block QPs of the tile in the model
    qps = "";
    for (int b = 0; scp_model_block_info(tile, b, info) >= 0; b++) qps = {qps, $sformatf(" %0d", info[B_QP])};
    $display("[tb] burst frame, depth %0d, k %0d, budget %0d%% of lossless, row start every %0d: tile %0d above QP 4 from block %0d, back at block %0d",
             params[P_BIT_DEPTH], scp_model_result(LLR_R_RICE), share, params[P_ROW_EVERY], tile, risen, back);
    $display("[tb] tile %0d block QPs:%s", tile, qps);
    llr_print_tiles("model");

    // The design's stream and status against the model, then the decode
    run_frame(encoded, 1'b0);
    llr_check_frame(encoded, tile, 1'b1, llr_tile_bit(tile, LLR_TILE_ESCAPED));
    llr_decode(encoded, decoded);
  endtask

  // One frame with a tile lossy by its QP alone, one with a tile through the tail escape
  task test_ll_lossy_escape();
    params_t params;
    desc_t encoded;
    desc_t decoded;
    int tile;
    int share;
    int status;
    start_tests();
    for (int kind = 0; kind < 2; kind++) begin
      tile = -1;
      for (int attempt = 0; attempt < LLR_ATTEMPTS && tile < 0; attempt++) begin
        llr_params(params, rng.between(8, 14), rng.chance(50) ? LLR_RESIDUAL : LLR_MIXED, 0);
        params[P_TILE_COLS] = rng.between(1, 4);
        params[P_TILE_ROWS] = rng.between(1, 2);
        params[P_ROW_EVERY] = rng.between(1, 4);
        llr_4x4_blocks(params, LLR_TILE_BLOCKS_LOW, LLR_TILE_BLOCKS_HIGH);
        for (int s = 0; s < ((kind == 0) ? $size(LlrLossyShare) : $size(LlrEscapeShare)) && tile < 0; s++) begin
          share = (kind == 0) ? LlrLossyShare[s] : LlrEscapeShare[s];
          if (!llr_try(params, share, encoded)) continue;
          if ((scp_model_result(R_FRAME_STATUS) & LLR_FRAME_ERRORS) != 0) continue;
          for (int t = 0; t < int'(scp_model_result(R_TILES)) && tile < 0; t++) begin
            status = llr_tile_status(t);
            if (status[LLR_TILE_LOSSY] && (status[LLR_TILE_ESCAPED] == (kind == 1))) tile = t;
          end
        end
      end
      if (tile < 0) begin
        fail($sformatf("no frame found with a tile %s in the model", (kind == 0) ? "lossy without escape" : "escaped"));
        continue;
      end
      $display("[tb] %s frame, depth %0d, %0d tiles, budget %0d%% of lossless: tile %0d status 0x%02h",
               (kind == 0) ? "lossy" : "escape", params[P_BIT_DEPTH], desc_tiles(encoded), share, tile,
               llr_tile_status(tile));
      llr_print_tiles("model");
      if (!llr_frame_bit(R_FRAME_STATUS, LLR_FRAME_LOSSY)) fail("the model's frame status has no lossy bit");
      if (llr_frame_bit(R_IRQ, IRQ_ERROR)) fail("the model raises the error interrupt for a lossy frame");
      run_frame(encoded, 1'b0);
      llr_check_frame(encoded, tile, 1'b1, kind == 1);
      llr_decode(encoded, decoded);
    end
  endtask

  // Uneven tiles at about 130% of their lossless bits, with a sized cap table and without one
  task test_ll_uneven();
    params_t params;
    params_t sized;
    desc_t sized_desc;
    desc_t equal_desc;
    desc_t decoded;
    int share;
    int tiles;
    int lossy;
    int upper_lossy;
    bit found;
    start_tests();
    found = 1'b0;
    for (int attempt = 0; attempt < LLR_ATTEMPTS / 2 && !found; attempt++) begin
      llr_params(params, 10, LLR_UNEVEN, 0);
      params[P_CHROMA] = 2;
      params[P_TILE_COLS] = rng.between(1, 3);
      params[P_TILE_ROWS] = 2;
      params[P_ROW_EVERY] = rng.between(4, 16);
      llr_4x4_blocks(params, LLR_UNEVEN_BLOCKS_LOW, LLR_UNEVEN_BLOCKS_HIGH);
      params[LLR_P_CAP_MODE] = LLR_CAP_NONE;
      sized = params;
      sized[LLR_P_CAP_MODE] = LLR_CAP_SIZED;
      place_buffers(sized, region_next);
      region_next++;
      foreach (LlrUnevenShare[s]) begin
        share = LlrUnevenShare[s];

        // Equal caps: lower tiles alone lossy
        if (!llr_try(params, share, equal_desc)) continue;
        lossy = 0;
        upper_lossy = 0;
        tiles = int'(scp_model_result(R_TILES));
        for (int t = 0; t < tiles; t++) begin
          if (!llr_tile_bit(t, LLR_TILE_LOSSY)) continue;
          lossy++;
          if (t / params[P_TILE_COLS] < params[P_TILE_ROWS] / 2) upper_lossy++;
        end
        $display("[tb] uneven frame, %0dx%0d tiles of %0d blocks, budget %0d%% of lossless: %0d lossy tiles with equal caps, %0d of them upper",
                 params[P_TILE_COLS], params[P_TILE_ROWS], params[P_BLOCKS], share, lossy, upper_lossy);
        if (lossy == 0 || upper_lossy != 0) continue;

        // Sized table: no tile lossy
        if (!llr_try(sized, share, sized_desc)) continue;
        $display("[tb] %0d lossy tiles with a sized cap table", scp_model_result(LLR_R_LOSSY_TILES));
        if (scp_model_result(LLR_R_CAP_TABLE) != 1) fail("the model used no cap table");
        if (scp_model_result(LLR_R_LOSSY_TILES) == 0) begin
          found = 1'b1;
          break;
        end
      end
    end
    if (!found) begin
      fail({"no uneven frame found in the model with lower tiles alone lossy under equal caps ",
            "and no tile lossy under a sized cap table"});
      return;
    end
    void'(scp_model_expect(sized_desc, 0));
    llr_print_tiles("sized caps");
    run_frame(sized_desc, 1'b0);
    for (int t = 0; t < tiles; t++) llr_check_frame(sized_desc, t, 1'b0, 1'b0);
    llr_decode(sized_desc, decoded);
    if (scp_model_result(LLR_R_EXACT_TILES) != tiles) begin
      fail($sformatf("%0d of %0d tiles compared exact with a sized cap table", scp_model_result(LLR_R_EXACT_TILES),
                     tiles));
    end

    // Equal caps: lower tiles lossy
    void'(scp_model_expect(equal_desc, 0));
    llr_print_tiles("equal caps");
    run_frame(equal_desc, 1'b0);
    for (int t = 0; t < tiles; t++) begin
      if (llr_tile_bit(t, LLR_TILE_LOSSY)) llr_check_frame(equal_desc, t, 1'b1, llr_tile_bit(t, LLR_TILE_ESCAPED));
    end
    llr_decode(equal_desc, decoded);

    // Sized table with the cap of the last tile cut below the per-tile check, but not below 64
    llr_cap_below_check(sized);
  endtask

  // A cap of 64 bytes or more and a multiple of 32 that cannot hold the escape and a raw header
  // for every block must end the frame with a budget error
  task llr_cap_below_check(params_t params);
    desc_t desc;
    longint unsigned entry;
    int unsigned blocks;
    int unsigned cap;
    int tile;
    place_buffers(params, region_next);
    region_next++;
    if (!llr_try(params, LlrUnevenShare[0], desc)) begin
      fail("the model refuses the frame with a sized cap table");
      return;
    end
    tile = int'(desc_tiles(desc)) - 1;
    blocks = mem_read32(desc_addr(desc, D_COEF_LO) + 16 * tile + 8);
    cap = (blocks + 4) & ~32'd31;
    if (cap < 64 || 8 * (cap - 4) >= 32 + 8 * blocks) begin
      fail($sformatf("no cap of 64 bytes or more fails the per-tile check of %0d blocks", blocks));
      return;
    end
    entry = desc_addr(desc, D_CAP_TABLE_LO) + 4 * tile;
    scp_mem_store64(entry & ~64'h7, longint'(cap) << (8 * entry[2:0]), 8'hF << entry[2:0]);
    void'(scp_model_expect(desc, 0));
    $display("[tb] tile %0d of %0d blocks given a cap of %0d bytes: model frame status 0x%04h", tile, blocks, cap,
             scp_model_result(R_FRAME_STATUS));
    if (!llr_frame_bit(R_FRAME_STATUS, FS_BUDGET_ERR)) fail("the model takes the cap below the per-tile check");
    run_frame(desc, 1'b0);
  endtask

  // 15-bit levels near 512 with k = 8 and a budget that raises the QP, so that blocks above
  // QP 9 code with a shorter Rice parameter
  task test_ll_degrade();
    params_t params;
    desc_t encoded;
    desc_t decoded;
    int info[8];
    int blocks[LLR_MT_MAX+1];
    int share;
    int shorter;
    logic [31:0] value;
    string line;
    start_tests();
    shorter = 0;
    for (int attempt = 0; attempt < LLR_ATTEMPTS && shorter == 0; attempt++) begin
      llr_params(params, 15, LLR_NEAR512, LLR_MT_MAX);
      params[P_TILE_COLS] = rng.between(1, 2);
      params[P_TILE_ROWS] = 1;
      params[P_ROW_EVERY] = rng.between(2, 8);
      llr_4x4_blocks(params, LLR_DEGRADE_BLOCKS_LOW, LLR_DEGRADE_BLOCKS_HIGH);
      foreach (LlrDegradeShare[s]) begin
        share = LlrDegradeShare[s];
        if (!llr_try(params, share, encoded)) continue;
        if ((scp_model_result(R_FRAME_STATUS) & LLR_FRAME_ERRORS) != 0) continue;
        blocks = '{default: 0};
        shorter = 0;
        for (int t = 0; t < int'(scp_model_result(R_TILES)); t++) begin
          for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) begin
            if (info[B_ESCAPED] != 0) continue;
            blocks[llr_rice(LLR_MT_MAX, info[B_QP])]++;
            if (llr_rice(LLR_MT_MAX, info[B_QP]) < LLR_MT_MAX) shorter++;
          end
        end
        if (shorter != 0) break;
      end
    end
    if (shorter == 0) begin
      fail("no 15-bit frame found whose blocks rise to QP 10 or above in the model");
      return;
    end
    if (scp_model_result(LLR_R_RICE) != LLR_MT_MAX) fail($sformatf("the model's k is %0d", scp_model_result(LLR_R_RICE)));
    line = "";
    for (int m = LLR_MT_MAX; m >= 1; m--) if (blocks[m] != 0) line = {line, $sformatf(" mt %0d: %0d", m, blocks[m])};
    $display("[tb] levels near 512, depth 15, k 8, budget %0d%% of lossless: coded blocks by Rice parameter,%s", share, line);
    llr_print_tiles("model");
    $display("[tb] the model gives no coding at a fixed k, so no saving is reported");

    run_frame(encoded, 1'b0);
    expect_equal("header Rice parameter", mem_read8(desc_addr(encoded, D_STREAM_LO) + LLR_HDR_RICE), LLR_MT_MAX);
    apb_read(REG_LAST_STATUS, value);
    $display("[tb] design frame status 0x%04h", value[15:0]);
    llr_decode(encoded, decoded);
  endtask

  // Synthetic lossless frames on every lane at bit depths 10 and 15 with the recommended k
  task test_throughput_lossless();
    params_t params;
    desc_t encoded;
    desc_t decoded;
    int mismatches;
    start_tests();
    vif.min_latency = 150;
    vif.max_latency = 150;
    vif.ready_percent = 100;
    vif.gap_percent = 0;
    foreach (LlrThroughputDepth[d]) begin
      llr_params(params, LlrThroughputDepth[d], LLR_RESIDUAL, 0);
      params[P_CHROMA] = 2;
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = THROUGHPUT_BLOCKS;
      make_frame(params, 1'b0, encoded);
      void'(scp_model_expect(encoded, 0));
      $display("[tb] %0d tiles of %0d synthetic lossless blocks, depth %0d, k %0d (recommended %0d), AXI latency %0d cycles",
               num_lanes, THROUGHPUT_BLOCKS, LlrThroughputDepth[d], scp_model_result(LLR_R_RICE),
               scp_model_recommended_rice(LlrThroughputDepth[d]), vif.min_latency);
      if (scp_model_result(LLR_R_RICE) != scp_model_recommended_rice(LlrThroughputDepth[d])) begin
        fail("the frame does not use the recommended k");
      end
      clear_perf();
      run_frame(encoded, 1'b0);
      decode_of(encoded, decoded);
      run_frame(decoded, 1'b1);
      $display("[tb] the model decodes %0d context-coded and %0d bypass bins", scp_model_result(R_CTX_BINS),
               scp_model_result(R_BYPASS_BINS));
      mismatches = scp_model_check_lossless(encoded, decoded);
      if (mismatches != 0) fail($sformatf("%0d samples or headers differ from the encoder input", mismatches));
      if (scp_model_result(LLR_R_LOSSY_TILES) != 0) fail("a tile of the throughput frame is lossy");
      llr_report_rates(LlrThroughputDepth[d]);
    end
  endtask

  // Rates of every lane, no targets
  function void llr_report_rates(int bit_depth);
    longint unsigned totals[4];
    totals = '{default: 0};
    $display("[tb] depth %0d: lane  coefficients  quantizer coefs/counted  coder bins/counted  coder coefs/counted  decoder bins/counted",
             bit_depth);
    for (int i = 0; i < int'(num_lanes); i++) begin
      $display("[tb] depth %0d: %4d %13d %24.3f %19.3f %20.3f %21.3f", bit_depth, i, vif.q_stored[i],
               ratio(vif.q_stored[i], vif.q_counted[i]), ratio(vif.c_bins[i], vif.c_counted[i]),
               ratio(vif.q_stored[i], vif.c_counted[i]), ratio(vif.d_bins[i], vif.d_counted[i]));
      totals[0] += vif.q_stored[i];
      totals[1] += vif.q_counted[i];
      totals[2] += vif.c_counted[i];
      totals[3] += vif.d_counted[i];
      if (vif.q_stored[i] == 0 || vif.c_bins[i] == 0 || vif.d_bins[i] == 0) begin
        fail($sformatf("lane %0d did no work, so not every lane was busy", i));
      end
    end
    $display("[tb] depth %0d: mean over lanes, quantizer %.3f coefficients, coder %.3f coefficients a counted cycle",
             bit_depth, ratio(totals[0], totals[1]), ratio(totals[0], totals[2]));
    if (!vif.counted_present) fail("the design has no counted-cycle ports, so no rate can be measured");
  endfunction
