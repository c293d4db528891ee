// Lossless mode tests

  // Model parameters, cases, corruptions and results of lossless frames
  localparam int unsigned LL_P_RICE = 37;
  localparam int unsigned LL_P_CAP_MODE = 38;
  localparam int unsigned LL_P_CAP_LO = 39;
  localparam int unsigned LL_P_CAP_HI = 40;
  localparam int unsigned LL_P_CONTENT = 41;
  localparam int unsigned LL_P_BUDGET_SHARE = 42;
  localparam int LL_QUANT = 3;
  localparam int LL_CAP_NONE = 0;
  localparam int LL_CAP_SIZED = 1;
  localparam int LL_CAP_RANDOM = 2;
  localparam int LL_CAP_BAD_ALIGN = 3;
  localparam int LL_CAP_BAD_SUM = 4;
  localparam int LL_CAP_BAD_SMALL = 5;
  localparam int LL_CAP_EQUAL = 6;
  localparam int LL_RESIDUAL = 0;
  localparam int LL_OVERLAY = 1;
  localparam int LL_FULL = 2;
  localparam int LL_MIXED = 6;
  localparam int LL_CASE_UNFLAGGED = 15;
  localparam int LL_CASE_64 = 16;
  localparam int LL_CASE_64_UNFLAGGED = 17;
  localparam int LL_CORRUPT_RICE = 14;
  localparam int LL_CORRUPT_QP = 15;
  localparam int LL_CORRUPT_VERSION = 16;
  localparam int LL_CORRUPT_64 = 17;
  localparam int LL_R_LOSSY_TILES = 12;
  localparam int LL_R_EXACT_TILES = 13;
  localparam int LL_R_RICE = 14;
  localparam int LL_R_CAP_TABLE = 15;

  // Descriptor fields, header bytes and status bits of the interface specification
  localparam int unsigned LL_CTRL_DEPTH_LSB = 8;
  localparam int unsigned LL_CTRL_QP_LSB = 16;
  localparam int unsigned LL_CTRL_RICE_LSB = 24;
  localparam int unsigned LL_HDR_DEPTH = 13;
  localparam int unsigned LL_HDR_QUANT = 14;
  localparam int unsigned LL_HDR_CAP = 28;
  localparam int unsigned LL_FRAME_DESC_ERR = 32'h01;
  localparam int unsigned LL_FRAME_BAD_HEADER = 32'h0200;
  localparam int unsigned LL_CHECK_FIELD_RANGE = 2;

  // Cap tables lie in the frame's region, apart from its other buffers and on a fault window.
  // Frames that must stay exact take the model's generous budget, because the reserve of the
  // cap check makes tiles of a few blocks lossy well above 100 percent of their content.
  localparam longint unsigned LL_CAP_TABLE_OFFSET = 64'h00A0_0000;

  // Frame setup

  task ll_start();
    fw_start();
    ts_tables();
  endtask

  function void ll_place_cap_table(ref params_t params);
    longint unsigned base;
    base = {24'h0, params[P_COEF_LO+1][7:0], params[P_COEF_LO]};
    params[LL_P_CAP_LO] = int'(base[31:0] + LL_CAP_TABLE_OFFSET[31:0]);
    params[LL_P_CAP_HI] = int'(base[39:32]);
  endfunction

  // Between 2 and 16 tiles
  function void ll_pick_tiles(ref params_t params, input int unsigned max_blocks);
    do begin
      params[P_TILE_COLS] = rng.between(1, 4);
      params[P_TILE_ROWS] = rng.between(1, 4);
    end while (params[P_TILE_COLS] * params[P_TILE_ROWS] < 2);
    params[P_BLOCKS] = rng.between(2, max_blocks);
  endfunction

  function void ll_params(ref params_t params, input int content);
    base_params(params);
    params[P_QUANT] = LL_QUANT;
    params[P_QP] = 0;
    params[P_CHROMA] = rng.below(4);
    params[P_BIT_DEPTH] = rng.between(8, 15);
    params[P_SCALING] = rng.chance(30);
    params[P_BANK] = rng.below(2);
    params[P_ROW_EVERY] = rng.below(3);
    params[P_SHAPE] = SHAPE_RANDOM;
    params[LL_P_RICE] = rng.chance(70) ? 0 : rng.between(1, 8);
    params[LL_P_CONTENT] = content;
    params[LL_P_CAP_MODE] = LL_CAP_NONE;
    ll_place_cap_table(params);
    ll_pick_tiles(params, 5);
  endfunction

  // Lossy frame of a given quantizer, optionally with transform skip on
  function void ll_lossy_params(ref params_t params, input int quant, input bit ts);
    base_params(params);
    params[P_QUANT] = quant;
    params[P_CHROMA] = rng.below(4);
    params[P_BIT_DEPTH] = ts ? rng.between(8, 15) : rng.between(8, 16);
    params[P_SCALING] = rng.chance(50);
    params[P_QP] = rng.below(64);
    params[P_BANK] = rng.below(2);
    params[P_ROW_EVERY] = rng.below(3);
    params[P_AMPLITUDE] = rng.chance(30) ? 0 : rng.between(1, 600);
    params[P_SHAPE] = rng.chance(50) ? SHAPE_RANDOM : SHAPE_FIXED;
    params[P_LW] = rng.between(2, 6);
    params[P_LH] = rng.between(2, 6);
    if (ts) begin
      params[P_SHAPE] = SHAPE_OVERLAY;
      params[P_TS] = 1;
      params[P_TS_SHARE] = rng.between(20, 100);
      params[P_TS_CONTENT] = rng.below(5);
    end
    ll_place_cap_table(params);
    ll_pick_tiles(params, 5);
  endfunction

  function string ll_cap_name(int mode);
    case (mode)
      LL_CAP_NONE: return "no cap table";
      LL_CAP_SIZED: return "sized caps";
      LL_CAP_RANDOM: return "random caps";
      LL_CAP_BAD_ALIGN: return "a cap not a multiple of 32";
      LL_CAP_BAD_SUM: return "caps summing past the budget";
      LL_CAP_BAD_SMALL: return "a cap below the per-tile check";
      LL_CAP_EQUAL: return "equal caps in a table";
      default: return "unknown cap mode";
    endcase
  endfunction

  function string ll_content_name(int content);
    case (content)
      LL_RESIDUAL: return "residual";
      LL_OVERLAY: return "overlay";
      LL_FULL: return "full-scale";
      3: return "uneven";
      4: return "burst";
      5: return "near 512";
      LL_MIXED: return "mixed";
      default: return "unknown";
    endcase
  endfunction

  // Make an encode frame and print what the model expects of it
  task ll_make(input params_t params, output desc_t desc);
    make_frame(params, 1'b0, desc);
    void'(scp_model_expect(desc, 0));
    $display("[tb] %s frame: %s content, bit depth %0d, k %0d, %0d tiles of %0d blocks, %s, %0d lossy tiles expected",
             (desc[D_CTRL][5:4] == 2'(LL_QUANT)) ? string'("lossless") : string'("lossy"),
             ll_content_name(params[LL_P_CONTENT]), params[P_BIT_DEPTH], desc[D_CTRL][27:24],
             desc_tiles(desc), params[P_BLOCKS], ll_cap_name(params[LL_P_CAP_MODE]),
             scp_model_result(LL_R_LOSSY_TILES));
  endtask

  // Decode descriptor over the stream an encode wrote, with its output in a region of its own
  function void ll_decode_of(desc_t encoded, output desc_t decoded);
    params_t params;
    params_t fresh;
    base_params(fresh);
    foreach (params[i]) params[i] = 0;
    params[P_COEF_LO] = fresh[P_COEF_LO];
    params[P_COEF_LO+1] = fresh[P_COEF_LO+1];
    if (scp_model_make_decode_of(encoded, params, decoded) != 0) begin
      $fatal(1, "TEST FAILED %s seed %0d: the model made no decode descriptor", test_name, seed);
    end
  endfunction

  // Checks

  // Compare the decoded samples with the input in every tile the model keeps exact
  function void ll_check_exact(desc_t encoded, desc_t decoded, bit need_exact);
    int mismatches;
    longint exact;
    mismatches = scp_model_check_lossless(encoded, decoded);
    exact = scp_model_result(LL_R_EXACT_TILES);
    $display("[tb] exact check: %0d of %0d tiles compared, %0d lossy, %0d mismatches", exact,
             desc_tiles(encoded), scp_model_result(LL_R_LOSSY_TILES), mismatches);
    if (mismatches != 0) begin
      fail($sformatf("%0d samples or block headers differ from the lossless input", mismatches));
    end
    if (need_exact && exact == 0) fail("no tile of the frame is exact in the model, so none was compared");
  endfunction

  // Header fields of an accepted encode, and the slots of its cap table
  function void ll_check_header(desc_t desc);
    longint unsigned stream;
    longint unsigned table_addr;
    longint unsigned slot;
    bit lossless;
    void'(scp_model_expect(desc, 0));
    if ((scp_model_result(R_FRAME_STATUS) & 32'h0F) != 0) return;
    stream = desc_addr(desc, D_STREAM_LO);
    lossless = (desc[D_CTRL][5:4] == 2'(LL_QUANT));
    if (lossless) begin
      expect_equal("header version", mem_read8(stream + HDR_VERSION_OFFSET) |
                   (mem_read8(stream + HDR_VERSION_OFFSET + 1) << 8), STREAM_VERSION_LOSSLESS);
      expect_equal("header quantizer", mem_read8(stream + LL_HDR_QUANT), LL_QUANT);
      expect_equal("header initial QP", mem_read8(stream + HDR_QP_OFFSET), LOSSLESS_QP);
      expect_equal("header transform-skip byte", mem_read8(stream + HDR_TS_BYTE), 1);
      expect_equal("header Rice byte", mem_read8(stream + HDR_RICE_BYTE), desc[D_CTRL][27:24]);
    end else begin
      expect_equal("header Rice byte", mem_read8(stream + HDR_RICE_BYTE), 0);
    end
    table_addr = desc_addr(desc, D_CAP_TABLE_LO);
    if (table_addr == 0) return;
    expect_equal("header tile cap with a cap table", mem_read32(stream + LL_HDR_CAP), 0);
    slot = STREAM_HDR_BYTES;
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      expect_equal($sformatf("tile %0d slot offset", t),
                   mem_read32(stream + STREAM_INDEX_OFFSET + 32 * t), slot);
      if (mem_read32(stream + STREAM_INDEX_OFFSET + 32 * t + 4) + 4 > mem_read32(table_addr + 4 * t)) begin
        fail($sformatf("tile %0d: %0d bytes in a slot of %0d", t,
                       mem_read32(stream + STREAM_INDEX_OFFSET + 32 * t + 4),
                       mem_read32(table_addr + 4 * t)));
      end
      slot += mem_read32(table_addr + 4 * t);
    end
  endfunction

  // Every block header a lossless decode wrote carries flags bit 1
  function void ll_check_flags_set(desc_t decoded);
    longint unsigned blocks[$];
    int tiles;
    int unflagged;
    tiles = int'(mem_read8(desc_addr(decoded, D_STREAM_LO) + 19));
    unflagged = 0;
    for (int t = 0; t < tiles; t++) begin
      ts_tile_blocks(desc_addr(decoded, D_COEF_LO), t, blocks);
      foreach (blocks[b]) begin
        if (!ts_flagged(blocks[b])) begin
          if (unflagged < MAX_BLOCK_REPORTS) $display("[tb] tile %0d block %0d decoded without flags bit 1", t, b);
          unflagged++;
        end
      end
    end
    if (unflagged != 0) fail($sformatf("%0d decoded lossless blocks without flags bit 1", unflagged));
  endfunction

  // Encode a batch on the design, decode every stream on the design, then check each exactly
  task ll_round_trips(input desc_t encoded[$], input bit need_exact);
    desc_t decoded[$];
    desc_t desc;
    bit decodes[$];
    foreach (encoded[i]) decodes.push_back(1'b0);
    run_batch(encoded, decodes);
    foreach (encoded[i]) ll_check_header(encoded[i]);
    foreach (encoded[i]) begin
      ll_decode_of(encoded[i], desc);
      decoded.push_back(desc);
      decodes[i] = 1'b1;
    end
    $display("[tb] decoding the %0d streams just encoded", encoded.size());
    run_batch(decoded, decodes);
    foreach (encoded[i]) begin
      if (encoded[i][D_CTRL][5:4] != 2'(LL_QUANT)) continue;
      ll_check_flags_set(decoded[i]);
      ll_check_exact(encoded[i], decoded[i], need_exact);
    end
  endtask

  task ll_round_trip(input desc_t encoded, input bit need_exact);
    desc_t batch[$];
    batch.push_back(encoded);
    ll_round_trips(batch, need_exact);
  endtask

  // Every sample of tile 0 at plus or minus the residual limit of the bit depth
  function void ll_check_full_input(desc_t desc, int bit_depth);
    longint unsigned blocks[$];
    int limit;
    int stored;
    int value;
    int off;
    limit = (1 << bit_depth) - 1;
    off = 0;
    ts_tile_blocks(desc_addr(desc, D_COEF_LO), 0, blocks);
    foreach (blocks[b]) begin
      stored = mem_read8(blocks[b] + 4) | (mem_read8(blocks[b] + 5) << 8);
      for (int n = 0; n < stored; n++) begin
        value = ts_read16(blocks[b] + 8 + 2 * n);
        if (value != limit && value != -limit) off++;
      end
    end
    if (off != 0) fail($sformatf("%0d input samples of tile 0 are not at +-%0d", off, limit));
  endfunction

  // Tests

  // Every block shape from 4x4 to 32x32, encoded and decoded on the design
  task test_ll_shapes();
    params_t params;
    desc_t desc;
    desc_t batch[$];
    int contents[3] = '{LL_RESIDUAL, LL_OVERLAY, LL_MIXED};
    int modes[3] = '{LL_CAP_NONE, LL_CAP_SIZED, LL_CAP_EQUAL};
    ll_start();
    for (int lw = 2; lw <= 5; lw++) begin
      for (int lh = 2; lh <= 5; lh++) begin
        ll_params(params, contents[rng.below(3)]);
        params[P_SHAPE] = SHAPE_FIXED;
        params[P_LW] = lw;
        params[P_LH] = lh;
        params[P_BLOCKS] = rng.between(2, 4);
        params[LL_P_CAP_MODE] = modes[rng.below(3)];
        $display("[tb] block shape %0dx%0d", 1 << lw, 1 << lh);
        ll_make(params, desc);
        batch.push_back(desc);
        if (batch.size() == RING_DEPTH) begin
          ll_round_trips(batch, 1'b1);
          batch.delete();
        end
      end
    end
  endtask

  // Full-scale samples with alternating signs at bit depths 8 and 15
  task test_ll_full_depth();
    params_t params;
    desc_t desc;
    desc_t batch[$];
    int depths[4] = '{8, 15, 8, 15};
    ll_start();
    foreach (depths[i]) begin
      ll_params(params, LL_FULL);
      params[P_BIT_DEPTH] = depths[i];
      params[P_BLOCKS] = rng.between(2, 3);
      ll_make(params, desc);
      ll_check_full_input(desc, depths[i]);
      batch.push_back(desc);
    end
    ll_round_trips(batch, 1'b1);
  endtask

  // Rice parameters 1 and 8 on content whose remainders reach the Rice escape
  task test_ll_rice_escape();
    params_t params;
    desc_t desc;
    desc_t batch[$];
    int contents[3] = '{LL_FULL, LL_RESIDUAL, LL_FULL};
    int depths[3] = '{15, 15, 12};
    ll_start();
    for (int k = 1; k <= 8; k += 7) begin
      foreach (contents[c]) begin
        ll_params(params, contents[c]);
        params[P_BIT_DEPTH] = depths[c];
        params[LL_P_RICE] = k;
        params[P_BLOCKS] = rng.between(2, 3);
        ll_make(params, desc);
        expect_equal("descriptor Rice parameter", desc[D_CTRL][27:24], k);
        expect_equal("model Rice parameter", scp_model_result(LL_R_RICE), k);
        batch.push_back(desc);
        if (batch.size() == RING_DEPTH) begin
          ll_round_trips(batch, 1'b1);
          batch.delete();
        end
      end
    end
    if (batch.size() != 0) ll_round_trips(batch, 1'b1);
  endtask

  // Lossless descriptors that validation refuses, each a descriptor error without a record
  task test_ll_refused();
    params_t params;
    desc_t desc;
    logic [31:0] status;
    string what;
    bit refused;
    ll_start();
    for (int k = 0; k < 13; k++) begin
      ll_params(params, LL_RESIDUAL);
      params[P_TILE_COLS] = 2;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 2;
      refused = 1'b1;
      case (k)
        1: params[P_QP] = 5;
        3: params[LL_P_RICE] = -1;
        4: params[LL_P_RICE] = 9;
        5: params[LL_P_RICE] = 15;
        6: table_load(params[P_BANK], ts_table_id(params[P_BANK], 0) ^ (rng.below(256) << 12), 1'b0);
        7, 8: params[LL_P_CAP_MODE] = LL_CAP_SIZED;
        9: begin
          params[P_QUANT] = rng.below(3);
          params[P_QP] = rng.below(64);
          params[LL_P_CAP_MODE] = LL_CAP_RANDOM;
        end
        10: params[LL_P_RICE] = 1;
        11: params[LL_P_RICE] = 8;
        12: params[P_QUANT] = rng.below(3);
        default: ;
      endcase
      if (k == 0 || k == 11) params[P_BIT_DEPTH] = 15;
      make_frame(params, 1'b0, desc);
      case (k)
        0: begin
          desc[D_CTRL][LL_CTRL_DEPTH_LSB+:5] = 5'd16;
          what = "bit depth 16";
        end
        1: what = "initial QP 5";
        2: begin
          desc[D_CTRL][LL_CTRL_QP_LSB+:6] = 6'd0;
          what = "initial QP 0";
        end
        3: what = "Rice parameter 0";
        4: what = "Rice parameter 9";
        5: what = "Rice parameter 15";
        6: what = "a bank of content version 0";
        7: begin
          desc[D_CAP_TABLE_LO] = desc[D_CAP_TABLE_LO] + 16;
          what = "a cap table 16 bytes off a multiple of 32";
        end
        8: begin
          desc[D_CAP_TABLE_LO] = desc[D_CAP_TABLE_LO] + 4;
          what = "a cap table 4 bytes off a multiple of 32";
        end
        9: begin
          desc[D_CAP_TABLE_LO] = desc[D_CAP_TABLE_LO] + 8;
          what = "a lossy frame with a cap table 8 bytes off a multiple of 32";
        end
        10: begin
          what = "Rice parameter 1, accepted";
          refused = 1'b0;
        end
        11: begin
          what = "Rice parameter 8 at bit depth 15, accepted";
          refused = 1'b0;
        end
        default: begin
          desc[D_CTRL][LL_CTRL_RICE_LSB+:4] = 4'd9;
          what = "a lossy frame with Rice field 9, accepted";
          refused = 1'b0;
        end
      endcase
      $display("[tb] lossless descriptor case %0d: %s, ctrl 0x%08h", k, what, desc[D_CTRL]);
      void'(scp_model_expect(desc, 0));
      expect_equal("model descriptor error", scp_model_result(R_FRAME_STATUS) & LL_FRAME_DESC_ERR, refused);
      expect_equal("model record written", scp_model_result(R_RECORD), !refused);
      run_frame(desc, 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("descriptor error bit", status[0], refused);
      if (!refused) ll_check_header(desc);
      if (k == 6) ts_tables();
    end
  endtask

  // Tile 0 ends after its last good block, with the bad header status and no escape
  function void ll_check_bad_tile(desc_t desc, int bad, int blocks);
    longint unsigned entry;
    entry = desc_addr(desc, D_STREAM_LO) + STREAM_INDEX_OFFSET;
    expect_equal("tile 0 blocks coded", mem_read32(entry + 8), bad);
    expect_equal("tile 0 bad header status", mem_read8(entry + 18) & TILE_BAD_HEADER, TILE_BAD_HEADER);
    expect_equal("tile 0 escaped blocks", mem_read32(entry + 20), 0);
    expect_equal("tile 1 blocks coded", mem_read32(entry + 32 + 8), blocks);
  endfunction

  // Bad block headers in lossless frames: no flag, a flagged and an unflagged dimension of 64
  task test_ll_bad_block();
    params_t params;
    desc_t desc;
    longint unsigned blocks[$];
    int cases[3] = '{LL_CASE_UNFLAGGED, LL_CASE_64, LL_CASE_64_UNFLAGGED};
    string names[3] = '{"an unflagged block", "a flagged block 64 wide", "an unflagged block 64 wide"};
    int bad;
    ll_start();

    // The model's cases
    foreach (cases[i]) begin
      ll_params(params, LL_RESIDUAL);
      params[P_CASE] = cases[i];
      make_frame(params, 1'b0, desc);
      void'(scp_model_expect(desc, 0));
      $display("[tb] model case %0d: %s in tile 0 of %0d tiles, the model codes %0d of its blocks",
               cases[i], names[i], desc_tiles(desc), scp_model_tile_result(0, T_BLOCKS));
      expect_equal("model tile 0 bad header", scp_model_tile_result(0, T_STATUS) & TILE_BAD_HEADER,
                   TILE_BAD_HEADER);
      ll_round_trip(desc, desc_tiles(desc) > 1);
    end

    // The testbench's own bad headers on 32x4 blocks, whose stored count a width of 64 keeps
    for (int k = 0; k < 3; k++) begin
      ll_params(params, (k == 1) ? LL_OVERLAY : LL_RESIDUAL);
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 5;
      params[P_LH] = 2;
      params[P_TILE_COLS] = 2;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 8;
      make_frame(params, 1'b0, desc);
      bad = rng.between(1, 6);
      ts_tile_blocks(desc_addr(desc, D_COEF_LO), 0, blocks);
      if (k != 1) ts_set_flag(blocks[bad], 1'b0);
      if (k != 0) poke8(blocks[bad], 8'd6);
      $display("[tb] %s at block %0d of 8 in tile 0", names[k], bad);
      void'(scp_model_expect(desc, 0));
      expect_equal("model tile 0 blocks coded", scp_model_tile_result(0, T_BLOCKS), bad);
      ll_round_trip(desc, 1'b1);
      ll_check_bad_tile(desc, bad, 8);
    end
  endtask

  // Cap tables that fail setup, the sum at the budget's edge, and a read error on the table
  task test_ll_cap_table_bad();
    params_t params;
    desc_t desc;
    desc_t limit_frames[2];
    logic [31:0] status;
    longint unsigned table_addr;
    longint unsigned sum;
    int modes[3] = '{LL_CAP_BAD_ALIGN, LL_CAP_BAD_SUM, LL_CAP_BAD_SMALL};
    ll_start();

    // The model's bad tables in lossless and lossy frames
    for (int lossy = 0; lossy < 2; lossy++) begin
      foreach (modes[i]) begin
        if (lossy != 0) ll_lossy_params(params, rng.below(3), 1'b0);
        else ll_params(params, LL_RESIDUAL);
        params[LL_P_CAP_MODE] = modes[i];
        ll_make(params, desc);
        run_frame(desc, 1'b0);
        apb_read(REG_LAST_STATUS, status);
        expect_equal("budget error bit", status[1], 1);
      end
    end

    // Caps summing to exactly budget / 8 - 2304 are taken, and one bit less of budget is refused
    ll_params(params, LL_RESIDUAL);
    params[LL_P_CAP_MODE] = LL_CAP_RANDOM;
    for (int k = 0; k < 2; k++) begin
      if (k == 1) begin
        place_buffers(params, region_next);
        region_next++;
        ll_place_cap_table(params);
      end
      make_frame(params, 1'b0, limit_frames[k]);
      table_addr = desc_addr(limit_frames[k], D_CAP_TABLE_LO);
      sum = 0;
      for (int t = 0; t < int'(desc_tiles(limit_frames[k])); t++) sum += mem_read32(table_addr + 4 * t);
      limit_frames[k][D_BUDGET] = int'(8 * (STREAM_HDR_BYTES + sum) - k);
      $display("[tb] caps summing to %0d bytes, budget %0d bits: %s", sum, limit_frames[k][D_BUDGET],
               (k == 0) ? string'("taken") : string'("budget error"));
      run_frame(limit_frames[k], 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("budget error bit", status[1], k);
      if (k == 0) ll_check_header(limit_frames[k]);
    end

    // Read error on the table, in a lossless and a lossy frame
    for (int lossy = 0; lossy < 2; lossy++) begin
      if (lossy != 0) ll_lossy_params(params, rng.below(3), 1'b0);
      else ll_params(params, LL_RESIDUAL);
      params[LL_P_CAP_MODE] = LL_CAP_SIZED;
      make_frame(params, 1'b0, desc);
      add_fault(desc_addr(desc, D_CAP_TABLE_LO), 1'b1, 1'b0);
      $display("[tb] read error on the cap table of a %s frame", (lossy != 0) ? string'("lossy") : string'("lossless"));
      run_frame(desc, 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("setup read error bit", status[2], 1);
      clear_faults();
    end

    // A clean frame with a table afterwards
    ll_params(params, LL_RESIDUAL);
    params[LL_P_CAP_MODE] = LL_CAP_SIZED;
    ll_make(params, desc);
    ll_round_trip(desc, 1'b1);
  endtask

  // Per-tile caps in lossy frames of every quantizer, with and without transform skip
  task test_ll_caps_lossy();
    params_t params;
    desc_t desc;
    desc_t batch[$];
    int modes[3] = '{LL_CAP_SIZED, LL_CAP_RANDOM, LL_CAP_EQUAL};
    ll_start();
    for (int quant = 0; quant < 3; quant++) begin
      foreach (modes[i]) begin
        ll_lossy_params(params, quant, 1'b0);
        params[LL_P_CAP_MODE] = modes[i];
        $display("[tb] quantizer %0d, %s", quant, ll_cap_name(modes[i]));
        ll_make(params, desc);
        expect_equal("model read a cap table", scp_model_result(LL_R_CAP_TABLE), 1);
        batch.push_back(desc);
      end
      ll_lossy_params(params, quant, 1'b1);
      params[LL_P_CAP_MODE] = modes[rng.below(3)];
      $display("[tb] quantizer %0d with transform skip on, %s", quant, ll_cap_name(params[LL_P_CAP_MODE]));
      ll_make(params, desc);
      batch.push_back(desc);
      ll_round_trips(batch, 1'b0);
      batch.delete();
    end
  endtask

  // A frame decoded on the design, encoded again losslessly and decoded again
  task test_ll_reencode();
    params_t params;
    params_t overrides;
    desc_t encoded;
    desc_t decoded;
    desc_t again;
    logic [31:0] status;
    int contents[3] = '{LL_RESIDUAL, LL_OVERLAY, LL_MIXED};
    ll_start();
    foreach (contents[i]) begin
      // A short budget leaves lossy and escaped blocks in the decoded frame. Frames are drawn
      // again while setup refuses the budget, and equal caps are taken when no sized table fits.
      for (int attempt = 0; attempt < 8; attempt++) begin
        ll_params(params, contents[i]);
        if (i != 2) break;
        params[P_BLOCKS] = rng.between(4, 5);
        params[LL_P_CAP_MODE] = LL_CAP_SIZED;
        params[LL_P_BUDGET_SHARE] = 70;
        if (scp_model_make_encode(params, encoded) != 0) params[LL_P_CAP_MODE] = LL_CAP_NONE;
        if (scp_model_make_encode(params, encoded) != 0) continue;
        void'(scp_model_expect(encoded, 0));
        if ((scp_model_result(R_FRAME_STATUS) & 32'h0F) == 0) break;
        $display("[tb] short budget refused at setup, drawn again");
      end
      ll_make(params, encoded);
      run_frame(encoded, 1'b0);
      ll_check_header(encoded);
      ll_decode_of(encoded, decoded);
      run_frame(decoded, 1'b1);
      ll_check_flags_set(decoded);
      ll_check_exact(encoded, decoded, i != 2);

      foreach (overrides[p]) overrides[p] = 0;
      if (scp_model_make_reencode(decoded, overrides, again) != 0) begin
        $fatal(1, "TEST FAILED %s seed %0d: the model made no encode of the decoded frame", test_name,
               seed);
      end
      $display("[tb] encoding the decoded frame again, %0d tiles", desc_tiles(again));
      void'(scp_model_expect(again, 0));
      expect_equal("model bad header in the second encode", scp_model_result(R_FRAME_STATUS) &
                   LL_FRAME_BAD_HEADER, 0);
      run_frame(again, 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("bad block header in the second encode", status[9], 0);
      ll_check_header(again);
      ll_decode_of(again, decoded);
      run_frame(decoded, 1'b1);
      ll_check_flags_set(decoded);
      ll_check_exact(again, decoded, i != 2);
    end
  endtask

  // Lossless and lossy frames of both directions queued together on the ring
  task test_ll_back_to_back();
    params_t params;
    desc_t desc;
    desc_t first[$];
    desc_t batch[$];
    desc_t pairs[$];
    bit decodes[$];
    ll_start();

    // Four encodes, lossless and lossy alternating
    for (int f = 0; f < RING_DEPTH; f++) begin
      if (f == 0) ll_params(params, LL_RESIDUAL);
      else if (f == 2) ll_params(params, rng.below(7));
      else ll_lossy_params(params, rng.below(3), rng.chance(50));
      params[LL_P_CAP_MODE] = (f >= 2) ? LL_CAP_SIZED : LL_CAP_NONE;
      ll_make(params, desc);
      first.push_back(desc);
      decodes.push_back(1'b0);
    end
    run_batch(first, decodes);
    foreach (first[i]) ll_check_header(first[i]);

    // Two rounds of decodes of those streams, a model stream of each kind and a new encode
    for (int round = 0; round < 2; round++) begin
      batch.delete();
      decodes.delete();
      for (int f = 0; f < 2; f++) begin
        ll_decode_of(first[2*round+f], desc);
        batch.push_back(desc);
        decodes.push_back(1'b1);
      end
      if (round == 0) ll_params(params, LL_MIXED);
      else ll_lossy_params(params, rng.below(3), 1'b0);
      params[P_QP_MODE] = rng.below(2);
      make_frame(params, 1'b1, desc);
      batch.insert(1, desc);
      decodes.insert(1, 1'b1);
      ll_params(params, LL_RESIDUAL);
      ll_make(params, desc);
      batch.push_back(desc);
      decodes.push_back(1'b0);
      run_batch(batch, decodes);
      ll_check_exact(first[2*round], batch[0], 1'b1);
      ll_check_flags_set(batch[0]);
      pairs.push_back(batch[3]);
    end

    // The new lossless encodes, decoded back to back
    ll_round_trips(pairs, 1'b1);
  endtask

  // Reset in the middle of a lossless encode and of a lossless decode, then a clean frame
  task test_ll_reset_mid();
    params_t params;
    desc_t desc;
    desc_t decoded;
    int index;
    ll_start();
    for (int r = 0; r < 3; r++) begin
      ll_params(params, LL_RESIDUAL);
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 8;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 5;
      params[P_LH] = 5;
      if (r == 2) params[LL_P_CAP_MODE] = LL_CAP_SIZED;
      ll_make(params, desc);
      if (r == 1) begin
        // The design's own stream is the decode frame that the reset cuts
        run_frame(desc, 1'b0);
        ll_decode_of(desc, decoded);
        desc = decoded;
      end
      vif.min_latency = 100;
      fw_submit(desc, index);
      print_frame((r == 1) ? string'("decode") : string'("encode"), desc, index);
      repeat (rng.between(100, 600)) @(posedge vif.clk);
      for (int c = 0; c < 20000 && vif.outstanding < 3 && !vif.irq; c++) @(posedge vif.clk);
      if (vif.irq) fail("the frame completed before the reset");
      $display("[tb] reset with %0d AXI transactions outstanding", vif.outstanding);
      reset_block(rng.between(1, 6));
      vif.min_latency = 1;
      apb_read_check(REG_COMPLETE, 32'h0);
      apb_read_check(REG_RING_PROD, 32'h0);
      apb_read_check(REG_IRQ_ENABLE, 32'h0);
      ll_start();

      ll_params(params, rng.chance(50) ? LL_RESIDUAL : LL_OVERLAY);
      $display("[tb] clean lossless frame after the reset");
      ll_make(params, desc);
      ll_round_trip(desc, 1'b1);
    end
  endtask

  // Version 3 streams with bad header fields, and a coded header with a dimension of 64
  task test_ll_dec_corrupt();
    params_t params;
    desc_t desc;
    logic [31:0] status;
    longint unsigned stream;
    int corrupts[3] = '{LL_CORRUPT_RICE, LL_CORRUPT_QP, LL_CORRUPT_VERSION};
    string what;
    ll_start();

    // The model's corruptions
    foreach (corrupts[i]) begin
      ll_params(params, LL_RESIDUAL);
      params[P_CORRUPT] = corrupts[i];
      params[P_CORRUPT_SEED] = int'(rng.next());
      make_frame(params, 1'b1, desc);
      $display("[tb] model lossless stream, corruption %0d: check code 2", corrupts[i]);
      run_frame(desc, 1'b1);
      apb_read(REG_STATUS, status);
      expect_equal("STATUS check code", status[5:2], LL_CHECK_FIELD_RANGE);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("setup check error bit", status[3], 1);
    end

    // The testbench's own header edits on clean lossless streams
    for (int k = 0; k < 8; k++) begin
      ll_params(params, LL_RESIDUAL);
      params[P_QP_MODE] = rng.below(2);
      make_frame(params, 1'b1, desc);
      stream = desc_addr(desc, D_STREAM_LO);
      case (k)
        0: begin
          poke8(stream + HDR_RICE_BYTE, 8'd0);
          what = "Rice byte 0";
        end
        1: begin
          poke8(stream + HDR_RICE_BYTE, 8'd9);
          what = "Rice byte 9";
        end
        2: begin
          poke8(stream + HDR_QP_OFFSET, 8'd5);
          what = "initial QP 5";
        end
        3: begin
          poke8(stream + HDR_VERSION_OFFSET, 8'd2);
          what = "version 2 with quantizer 3";
        end
        4: begin
          poke8(stream + LL_HDR_QUANT, 8'(rng.below(3)));
          what = "version 3 with a lossy quantizer";
        end
        5: begin
          poke8(stream + HDR_TS_BYTE, 8'd0);
          what = "version 3 with the transform-skip byte 0";
        end
        6: begin
          poke8(stream + LL_HDR_DEPTH, 8'd16);
          what = "version 3 at bit depth 16";
        end
        default: what = "no edit";
      endcase
      $display("[tb] lossless stream with %s: check code %0d", what, (k < 7) ? LL_CHECK_FIELD_RANGE : 0);
      run_frame(desc, 1'b1);
      apb_read(REG_STATUS, status);
      expect_equal("STATUS check code", status[5:2], (k < 7) ? LL_CHECK_FIELD_RANGE : 0);
    end

    // A coded block header with a dimension of 64 stops tile 0 with a decode error
    for (int f = 0; f < 2; f++) begin
      ll_params(params, (f == 0) ? LL_RESIDUAL : LL_OVERLAY);
      params[P_CORRUPT] = LL_CORRUPT_64;
      params[P_CORRUPT_SEED] = int'(rng.next());
      make_frame(params, 1'b1, desc);
      void'(scp_model_expect(desc, 0));
      $display("[tb] model lossless stream with a 64 dimension coded in tile 0, %0d tiles",
               mem_read8(desc_addr(desc, D_STREAM_LO) + 19));
      expect_equal("model tile 0 decode error", scp_model_tile_result(0, T_STATUS) & TILE_DECODE_ERR,
                   TILE_DECODE_ERR);
      run_frame(desc, 1'b1);
      expect_equal("tile 0 decode error in the record",
                   mem_read8(desc_addr(desc, D_RECORD_LO) + REC_TILES + 5) & TILE_DECODE_ERR, TILE_DECODE_ERR);
    end
  endtask
