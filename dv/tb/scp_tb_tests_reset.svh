// Reset sweep and decode error tests

  // Reset at points spread from the doorbell through setup, table copies and the first
  // tiles, alternating encode and decode frames, then check a clean frame of each
  task test_reset_sweep();
    params_t params;
    desc_t desc;
    int index;
    int unsigned offset;
    bit decode;
    start_tests();
    for (int step = 0; step < 24; step++) begin
      decode = step[0];
      random_params(params, decode);
      params[P_TILE_COLS] = num_lanes;
      params[P_BLOCKS] = 2;
      make_frame(params, decode, desc);
      offset = 8 + 96 * (step / 2) + rng.between(0, 47);
      fw_submit(desc, index);
      $display("[tb] reset %0d cycles after the doorbell of %s frame", offset,
               decode ? "a decode" : "an encode");
      repeat (offset) @(posedge vif.clk);
      reset_block(rng.between(1, 6));
      apb_read_check(REG_COMPLETE, 32'h0);
      apb_read_check(REG_RING_PROD, 32'h0);
      apb_read_check(REG_IRQ_ENABLE, 32'h0);
      fw_start();
    end

    // Clean frames afterwards
    random_params(params, 1'b0);
    make_frame(params, 1'b0, desc);
    run_frame(desc, 1'b0);
    random_params(params, 1'b1);
    make_frame(params, 1'b1, desc);
    run_frame(desc, 1'b1);
  endtask

  // Read and write errors on a decode frame, on the tile data of its stream and of its
  // coefficient buffer, then a clean frame
  task test_dec_axi_errors();
    params_t params;
    desc_t desc;
    int index;
    logic [31:0] status;
    longint unsigned base;
    start_tests();

    // Read error on every tile's substream
    base_params(params);
    params[P_TILE_COLS] = 2;
    params[P_BLOCKS] = 6;
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = 4;
    params[P_LH] = 4;
    make_frame(params, 1'b1, desc);
    base = desc_addr(desc, D_STREAM_LO);
    add_error_range(base + STREAM_HDR_BYTES, base + 64'h0010_0000, 1'b1, 1'b0);
    $display("[tb] decode with a read error on the tile data");
    fw_submit(desc, index);
    fw_wait_complete(fw_complete + 1);
    apb_read(REG_LAST_STATUS, status);
    if (!status[8] || !status[5]) fail($sformatf("tile read error not reported, status 0x%0h", status));
    vif.error_ranges = 0;

    // Write error on the tile data, past the directory
    base_params(params);
    params[P_TILE_COLS] = 2;
    params[P_BLOCKS] = 6;
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = 4;
    params[P_LH] = 4;
    make_frame(params, 1'b1, desc);
    base = desc_addr(desc, D_COEF_LO);
    add_error_range(base + 64, base + 64'h0010_0000, 1'b0, 1'b1);
    $display("[tb] decode with a write error on the tile data");
    fw_submit(desc, index);
    fw_wait_complete(fw_complete + 1);
    apb_read(REG_LAST_STATUS, status);
    if (!status[4] || !status[14]) begin
      fail($sformatf("tile write error not reported, status 0x%0h", status));
    end
    vif.error_ranges = 0;

    // A clean frame afterwards
    test_smoke_frame();
  endtask
