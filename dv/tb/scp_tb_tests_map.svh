// Quantizer group map tests

  // Memory of each section: write stretches held and opened, write response delay
  localparam int MAP_SECTIONS = 4;
  localparam int unsigned MAP_HOLD[MAP_SECTIONS] = '{2000, 0, 1500, 1000};
  localparam int unsigned MAP_OPEN[MAP_SECTIONS] = '{3000, 0, 3000, 2000};
  localparam int unsigned MAP_DELAY[MAP_SECTIONS] = '{0, 3000, 400, 0};

  // Reads answer within 24 cycles, so that the lanes' intake is held only by the output side
  task map_memory(int section);
    vif.min_latency = 1;
    vif.max_latency = 24;
    vif.ready_percent = 100;
    vif.gap_percent = 0;
    vif.write_hold_cycles = MAP_HOLD[section];
    vif.write_open_cycles = MAP_OPEN[section];
    vif.write_response_delay = MAP_DELAY[section];
    $display("[tb] write data held %0d cycles of every %0d, write responses %0d cycles late",
             MAP_HOLD[section], MAP_HOLD[section] + MAP_OPEN[section], MAP_DELAY[section]);
  endtask

  function void map_params(ref params_t params, input int quant);
    random_params(params, 1'b0);
    params[P_QUANT] = quant;
    params[P_CASE] = CASE_NONE;
    params[P_SHAPE] = SHAPE_RUNS;
    params[P_QP] = rng.between(24, 50);
    params[P_AMPLITUDE] = rng.between(50, 400);
    if (quant == QUANT_TCQ) set_weights(params, rng.below(4));
  endfunction

  // Queue the section's frames, one for each quantizer, and run them back to back
  task map_section(int section, ref params_t frames[$]);
    desc_t desc;
    desc_t descs[$];
    bit decodes[$];
    longint unsigned start_cycle;
    longint unsigned start_beats;
    map_memory(section);
    foreach (frames[i]) begin
      make_frame(frames[i], 1'b0, desc);
      $display("[tb] map section %0d frame %0d: quantizer %0d, QP %0d, %0d tiles of %0d blocks",
               section, i, frames[i][P_QUANT], frames[i][P_QP],
               frames[i][P_TILE_COLS] * frames[i][P_TILE_ROWS], frames[i][P_BLOCKS]);
      descs.push_back(desc);
      decodes.push_back(1'b0);
    end
    start_cycle = vif.cycles;
    start_beats = vif.blocked_read_beats;
    run_batch(descs, decodes);
    $display("[tb] map section %0d took %0d cycles, %0d read beats while the writes were blocked",
             section, vif.cycles - start_cycle, vif.blocked_read_beats - start_beats);
    frames.delete();
  endtask

  // Tiles that wrap the group map several times, read far ahead of an output held off
  task test_enc_map_wrap();
    params_t params;
    params_t frames[$];
    int small_lw[3] = '{2, 3, 2};
    int small_lh[3] = '{2, 2, 3};
    start_tests();
    vif.blocked_read_beats = 0;

    // Runs of large and small blocks
    for (int quant = 0; quant < 3; quant++) begin
      map_params(params, quant);
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 2;
      params[P_BLOCKS] = 32;
      frames.push_back(params);
    end
    map_section(0, frames);

    // High QPs and small amplitudes, so that the walk frees the far groups of large blocks
    for (int quant = 0; quant < 3; quant++) begin
      map_params(params, quant);
      params[P_QP] = rng.between(40, 56);
      params[P_AMPLITUDE] = rng.between(100, 600);
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 64;
      frames.push_back(params);
    end
    map_section(1, frames);

    // Small blocks alone fill the block queue while the map wraps
    for (int quant = 0; quant < 3; quant++) begin
      map_params(params, quant);
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = small_lw[quant];
      params[P_LH] = small_lh[quant];
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 288;
      frames.push_back(params);
    end
    map_section(2, frames);

    // Short tiles, four for each lane, so that a lane restarts wherever its last tile left the map
    for (int quant = 0; quant < 3; quant++) begin
      map_params(params, quant);
      params[P_TILE_COLS] = num_lanes;
      params[P_TILE_ROWS] = 4;
      params[P_BLOCKS] = rng.between(3, 24);
      frames.push_back(params);
    end
    map_section(3, frames);

    if (vif.blocked_read_beats == 0) begin
      fail("no read beat arrived while the writes were blocked, so the intake never ran ahead");
    end
  endtask
