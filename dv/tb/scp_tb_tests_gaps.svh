// Setup and tile-start tests

  // Store input bytes without marking them as written by the block
  function void poke8(longint unsigned addr, byte unsigned data);
    scp_mem_store64(addr & ~64'h7, longint'(data) << (8 * addr[2:0]), 8'h1 << addr[2:0]);
  endfunction

  function void poke32(longint unsigned addr, int unsigned data);
    for (int i = 0; i < 4; i++) poke8(addr + i, 8'(data >> (8 * i)));
  endfunction

  // Encode setup: scaling matrices, weight and budget checks, setup read errors
  task test_enc_setup();
    params_t params;
    desc_t desc;
    desc_t descs[$];
    bit decodes[$];
    int index;
    int blocks;
    logic [31:0] status;
    longint unsigned scaling;
    start_tests();

    // Scaling lists on, back to back with 1, 7 and 64 tiles
    for (int f = 0; f < RING_DEPTH; f++) begin
      base_params(params);
      params[P_SCALING] = 1;
      params[P_QUANT] = f % 2;
      params[P_QP] = rng.between(10, 40);
      params[P_TILE_COLS] = (f == 3) ? 8 : (f == 2) ? 7 : 1;
      params[P_TILE_ROWS] = (f == 3) ? 8 : 1;
      params[P_BLOCKS] = (f == 3) ? 1 : 3;
      make_frame(params, 1'b0, desc);
      descs.push_back(desc);
      decodes.push_back(1'b0);
    end
    $display("[tb] encode setup: scaling lists on, 1, 1, 7 and 64 tiles back to back");
    run_batch(descs, decodes);

    // A zero weight in each matrix, with scaling lists on and then off
    for (int c = 0; c < 4; c++) begin
      base_params(params);
      params[P_SCALING] = (c < 3);
      params[P_TILE_COLS] = 2;
      make_frame(params, 1'b0, desc);
      scaling = desc_addr(desc, D_SCALING_LO);
      index = (c < 3) ? 64 * c + ((c == 1) ? 63 : rng.below(64)) : 0;
      poke8(scaling + index, 8'd0);
      if (c < 3) $display("[tb] encode setup: weight %0d set to zero, scaling lists on", index);
      else $display("[tb] encode setup: weight %0d set to zero, scaling lists off", index);
      run_frame(desc, 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("setup check error bit", status[3], c < 3);
    end

    // Tile reserve on either side of the limit, then a cap under 64 bytes
    for (int k = 0; k < 3; k++) begin
      base_params(params);
      params[P_TILE_COLS] = 2;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 2;
      params[P_LH] = 2;
      // Cap of 64 bytes: 8 (cap - 4) = 32 + 8 blocks holds at 56 blocks
      blocks = (k == 0) ? 56 : 57;
      params[P_BLOCKS] = blocks;
      params[P_BUDGET] = 8 * (STREAM_HDR_BYTES + 2 * ((k == 2) ? 63 : 64));
      if (k == 2) params[P_BLOCKS] = 2;
      make_frame(params, 1'b0, desc);
      $display("[tb] encode setup: budget %0d bits, %0d blocks a tile", desc[D_BUDGET],
               params[P_BLOCKS]);
      run_frame(desc, 1'b0);
      apb_read(REG_LAST_STATUS, status);
      expect_equal("budget error bit", status[1], k != 0);
    end

    // Budget and weight faults together
    base_params(params);
    params[P_SCALING] = 1;
    params[P_TILE_COLS] = 1;
    params[P_BUDGET] = 8 * (STREAM_HDR_BYTES + 32);
    make_frame(params, 1'b0, desc);
    poke8(desc_addr(desc, D_SCALING_LO) + 130, 8'd0);
    $display("[tb] encode setup: budget error and a zero weight in one frame");
    run_frame(desc, 1'b0);
    apb_read(REG_LAST_STATUS, status);
    expect_equal("budget and setup check bits", status[3:1], 3'b101);

    // Read error on the scaling matrices
    base_params(params);
    params[P_SCALING] = 1;
    params[P_TILE_COLS] = 2;
    make_frame(params, 1'b0, desc);
    scaling = desc_addr(desc, D_SCALING_LO);
    add_error_range(scaling + 64, scaling + 127, 1'b1, 1'b0);
    $display("[tb] encode setup: read error on the scaling matrices");
    fw_submit(desc, index);
    fw_wait_complete(fw_complete + 1);
    apb_read(REG_LAST_STATUS, status);
    expect_equal("setup read error bit", status[2], 1);
    expect_equal("tile error bits", status[15:8], 0);
    vif.error_ranges = 0;

    // A clean frame with scaling lists afterwards
    base_params(params);
    params[P_SCALING] = 1;
    params[P_TILE_COLS] = 3;
    make_frame(params, 1'b0, desc);
    $display("[tb] encode setup: clean frame after the refusals");
    run_frame(desc, 1'b0);
  endtask

  // Replace a tile's substream in a stream already in memory
  function void replace_substream(longint unsigned stream, int tile, byte unsigned data[$]);
    longint unsigned entry;
    longint unsigned slot;
    entry = stream + STREAM_INDEX_OFFSET + 32 * tile;
    slot  = stream + mem_read32(entry);
    poke32(slot, data.size());
    foreach (data[i]) poke8(slot + 4 + i, data[i]);
    poke32(entry + 4, data.size());
  endfunction

  // A first block whose shape is illegal, so the tile stops just after its row-start bin
  function void bad_shape_substream(int bank, output byte unsigned data[$]);
    int unsigned prob;
    prob = scp_model_table_word(bank, CTX_ROW_START) & 32'h7FFF;
    scp_model_coder_reset();
    scp_model_coder_term(0);
    scp_model_coder_ctx(prob, 1);
    for (int i = 0; i < 3; i++) scp_model_coder_bypass(1);
    for (int i = 0; i < 5; i++) scp_model_coder_bypass(0);
    scp_model_coder_flush();
    data.delete();
    for (int i = 0; i < scp_model_coder_bytes(); i++) data.push_back(8'(scp_model_coder_byte(i)));
    // Pad so the decoder reaches the shape before the tile's bytes run out
    repeat (32) data.push_back(8'h00);
  endfunction

  // Decoder tiles that start right after a tile on the same lane stopped in its first block.
  // The stopped tile's last context update is ROW_START, and the next tile reads ROW_START first.
  task test_dec_tile_start();
    params_t params;
    desc_t desc;
    longint unsigned stream;
    byte unsigned data[$];
    start_tests();
    for (int f = 0; f < 4; f++) begin
      base_params(params);
      params[P_CHROMA] = rng.below(4);
      params[P_QUANT] = rng.below(3);
      params[P_BANK] = f % 2;
      params[P_QP] = rng.between(4, 40);
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 2;
      params[P_BLOCKS] = rng.between(2, 4);
      make_frame(params, 1'b1, desc);
      stream = desc_addr(desc, D_STREAM_LO);

      // Stop the first tile of every lane in its first block
      for (int t = 0; t < num_lanes; t++) begin
        if (f[0] == 0) begin
          bad_shape_substream(params[P_BANK], data);
          replace_substream(stream, t, data);
        end else begin
          poke32(stream + STREAM_INDEX_OFFSET + 32 * t + 12, 0);
        end
      end
      if (f[0]) $display("[tb] decode tile start: %0d tiles with zero decoded bytes first", num_lanes);
      else $display("[tb] decode tile start: %0d tiles with an illegal first shape first", num_lanes);
      run_frame(desc, 1'b1);
    end
  endtask
