// Reset sweep tests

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
