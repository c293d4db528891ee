// Table writes across reset and write errors in the record

  localparam int unsigned RESET_HOLD_CYCLES = 3;
  localparam longint unsigned REC_BYTES_WRITTEN = 4;
  localparam longint unsigned REC_TILE_COUNT = 12;
  localparam longint unsigned REC_DIRECTION = 14;

  // Assert rst_ni a fraction of a cycle after the edge that completes an APB write, or after
  // the given number of edges past it, hold it three cycles and release it
  task apb_write_then_reset(input logic [12:0] addr, input logic [31:0] data,
                            input int unsigned edges, input real delay);
    logic [31:0] unused;
    bit slverr;
    apb_access(1'b1, addr, data, 4'hF, unused, slverr);
    if (slverr) fail($sformatf("APB write 0x%0h before reset: unexpected PSLVERR", addr));
    repeat (edges) @(posedge vif.clk);
    #(delay);
    vif.rst_n = 1'b0;
    $display("[tb] rst_ni falls at %0.3f ns, %0d edges and %0.2f ns after the write to 0x%0h completes",
             $realtime, edges, delay, addr);
    repeat (RESET_HOLD_CYCLES) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    fw_prod = 0;
    fw_complete = 0;
    fw_irq_seen = '0;
  endtask

  // Start the read back in the cycle the internal reset releases or up to two cycles later
  task wait_after_release();
    repeat (1 + rng.below(3)) @(posedge vif.clk);
  endtask

  // Pick a delay early in the cycle or just before the next edge
  function real reset_delay(int unsigned attempt);
    return attempt[0] ? 1.7 + 0.2 * real'(rng.below(2)) : 0.1 + 0.1 * real'(rng.below(3));
  endfunction

  // Write one table entry across reset, reading its row neighbour before and after
  task table_entry_reset(int bank, int unsigned entry, int unsigned edges, real delay);
    logic [12:0] base;
    logic [31:0] old_word;
    logic [31:0] new_word;
    logic [31:0] neighbour_word;
    base = (bank == 0) ? REG_TABLE0 : REG_TABLE1;
    apb_read(base + 13'(4 * entry), old_word);
    apb_read(base + 13'(4 * (entry ^ 1)), neighbour_word);
    do new_word = random_table_word(); while (new_word == old_word);
    $display("[tb] TABLE%0d[%0d]: 0x%08h to 0x%08h, neighbour [%0d] holds 0x%08h", bank, entry,
             old_word, new_word, entry ^ 1, neighbour_word);
    apb_write_then_reset(base + 13'(4 * entry), new_word, edges, delay);
    scp_model_set_table_word(bank, entry, new_word);
    wait_after_release();
    apb_read_check(base + 13'(4 * entry), new_word);
    apb_read_check(base + 13'(4 * (entry ^ 1)), neighbour_word);
  endtask

  // Write one identifier across reset, reading the other bank's before and after
  task table_id_reset(int bank, int unsigned edges, real delay);
    logic [12:0] addr;
    logic [12:0] other;
    logic [31:0] old_id;
    logic [31:0] new_id;
    logic [31:0] other_id;
    addr  = (bank == 0) ? REG_TABLE_ID0 : REG_TABLE_ID1;
    other = (bank == 0) ? REG_TABLE_ID1 : REG_TABLE_ID0;
    apb_read(addr, old_id);
    apb_read(other, other_id);

    // Keep content version 1 in bits [11:8], as the default identifiers have
    new_id = (rng.next() & ~32'h0000_0F00) | (old_id & 32'h0000_0F00);
    if (new_id == old_id) new_id ^= 32'h8000_0000;
    $display("[tb] TABLE_ID%0d: 0x%08h to 0x%08h", bank, old_id, new_id);
    apb_write_then_reset(addr, new_id, edges, delay);
    scp_model_set_table_id(bank, new_id);
    wait_after_release();
    apb_read_check(addr, new_id);
    apb_read_check(other, other_id);
  endtask

  // Complete table and identifier writes just before rst_ni falls, then run a frame on each bank
  task test_table_write_reset();
    params_t params;
    desc_t desc;
    int unsigned attempt;
    int unsigned entry;
    start_tests();
    attempt = 0;

    // Reset in the cycle after the completing edge, in every bank, half and parity
    for (int bank = 0; bank < 2; bank++) begin
      for (int half = 0; half < 2; half++) begin
        for (int parity = 0; parity < 2; parity++) begin
          entry = 256 * half + 2 * rng.below(128) + parity;
          table_entry_reset(bank, entry, 0, reset_delay(attempt));
          attempt++;
        end
      end
    end

    // Cover the first and last rows
    table_entry_reset(0, 0, 0, reset_delay(attempt++));
    table_entry_reset(1, TABLE_ENTRIES - 1, 0, reset_delay(attempt++));

    // Reset one and two edges later
    for (int edges = 1; edges <= 2; edges++) begin
      for (int bank = 0; bank < 2; bank++) begin
        entry = 2 * rng.below(TABLE_ENTRIES / 2) + ((bank + edges) % 2);
        table_entry_reset(bank, entry, edges, reset_delay(attempt++));
      end
    end

    // Repeat on the identifiers
    for (int edges = 0; edges <= 2; edges++) begin
      for (int bank = 0; bank < 2; bank++) table_id_reset(bank, edges, reset_delay(attempt++));
    end

    // Code frames from the changed entries
    fw_start();
    for (int bank = 0; bank < 2; bank++) begin
      base_params(params);
      params[P_BANK] = bank;
      params[P_TILE_COLS] = 2;
      make_frame(params, 1'b0, desc);
      $display("[tb] encode frame on bank %0d", bank);
      run_frame(desc, 1'b0);
    end
  endtask

  // Give the memory and the model the same write error range
  function void add_write_fault(longint unsigned low, longint unsigned high);
    add_error_range(low, high, 1'b0, 1'b1);
    scp_model_add_fault(low, high, 0, 1);
    $display("[tb] write error responses on 0x%0h to 0x%0h", low, high);
  endfunction

  // Check the record of the frame just run against LAST_STATUS, IRQ_STATUS and the model, and
  // that the error responses came before the record's address
  task check_error_record(desc_t desc, bit decode);
    longint unsigned record;
    logic [31:0] status;
    logic [31:0] bytes;
    int unsigned frame_status;
    int tiles;
    record = desc_addr(desc, D_RECORD_LO);
    frame_status = mem_read32(record) & 32'hFFFF;
    apb_read(REG_LAST_STATUS, status);
    apb_read(REG_LAST_BYTES, bytes);
    $display("[tb] record frame status 0x%04h, LAST_STATUS 0x%04h, model 0x%04h", frame_status,
             status[15:0], 16'(scp_model_result(R_FRAME_STATUS)));
    expect_equal("write error bit of the record's frame status", longint'(frame_status) & longint'(FRAME_WRITE_ERR),
                 longint'(FRAME_WRITE_ERR));
    expect_equal("record frame status against LAST_STATUS", longint'(frame_status), longint'(status[15:0]));
    expect_equal("record frame status against the model", longint'(frame_status),
                 longint'(16'(scp_model_result(R_FRAME_STATUS))));
    expect_equal("IRQ_STATUS[1] raised", longint'(fw_irq_seen[IRQ_ERROR]), 1);

    // Check the other fields
    expect_equal("record bytes written", longint'(mem_read32(record + REC_BYTES_WRITTEN)),
                 longint'(scp_model_result(R_BYTES)));
    expect_equal("record bytes written against LAST_BYTES",
                 longint'(mem_read32(record + REC_BYTES_WRITTEN)), longint'(bytes));
    expect_equal("record escaped blocks", longint'(mem_read32(record + REC_ESCAPED)),
                 longint'(scp_model_result(R_ESCAPED)));
    tiles = int'(scp_model_result(R_TILES));
    expect_equal("record tile count", longint'(mem_read8(record + REC_TILE_COUNT)), longint'(tiles));
    expect_equal("record direction", longint'(mem_read8(record + REC_DIRECTION)), longint'(decode));
    for (int t = 0; t < tiles; t++) begin
      expect_equal($sformatf("record tile %0d bytes", t), longint'(mem_read32(record + REC_TILES + 8 * t)),
                   longint'(scp_model_tile_result(t, T_BYTES)));
      expect_equal($sformatf("record tile %0d final QP", t),
                   longint'(mem_read8(record + REC_TILES + 8 * t + 4)),
                   longint'(scp_model_tile_result(t, T_FINAL_QP)));
      expect_equal($sformatf("record tile %0d status", t),
                   longint'(mem_read8(record + REC_TILES + 8 * t + 5)),
                   longint'(scp_model_tile_result(t, T_STATUS)));
    end

    // Check the order of the error responses and the record
    $display("[tb] %0d write error responses, the last at cycle %0d, record address at cycle %0d",
             vif.write_errors, vif.write_error_last, vif.record_issued);
    if (vif.write_errors == 0) fail("no write error response was given");
    if (vif.record_issued == 0) fail("the record's address was never issued");
    else if (vif.record_issued <= vif.write_error_last) begin
      fail("a write error response came after the record's address");
    end
  endtask

  // Watch the record's address and count error responses from here on
  task watch_record(desc_t desc);
    vif.record_watch = desc_addr(desc, D_RECORD_LO);
    vif.record_issued = 0;
    vif.write_errors = 0;
    vif.write_error_last = 0;
  endtask

  // Write errors on the stream header (encode) and on the tile directory (decode)
  task test_record_write_error();
    params_t params;
    desc_t desc;
    longint unsigned stream;
    longint unsigned coef;
    bit found;
    start_tests();
    clear_faults();

    // Encode of one tile of two blocks, uniform quantizer, error on every header burst
    base_params(params);
    params[P_QUANT] = 0;
    params[P_BLOCKS] = 2;
    make_frame(params, 1'b0, desc);
    stream = desc_addr(desc, D_STREAM_LO);
    add_write_fault(stream, stream + longint'(STREAM_HDR_BYTES) - 1);
    $display("[tb] encode of one tile of two blocks with a write error on the stream header");
    watch_record(desc);
    run_frame(desc, 1'b0);
    check_error_record(desc, 1'b0);
    clear_faults();

    // Decode of two tiles, error on the directory
    base_params(params);
    params[P_TILE_COLS] = 2;
    params[P_BLOCKS] = 3;
    make_frame(params, 1'b1, desc);
    coef = desc_addr(desc, D_COEF_LO);
    add_write_fault(coef, coef + 16 * longint'(params[P_TILE_COLS]) - 1);
    $display("[tb] decode of two tiles with a write error on the tile directory");
    watch_record(desc);
    run_frame(desc, 1'b1);
    check_error_record(desc, 1'b1);
    clear_faults();

    // Encode of one tile that takes the tail escape, error on the header
    found = 1'b0;
    for (int attempt = 0; attempt < 8 && !found; attempt++) begin
      base_params(params);
      params[P_QUANT] = 0;
      params[P_BLOCKS] = 6;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 4;
      params[P_LH] = 4;
      params[P_QP] = 12;
      params[P_CASE] = CASE_ESCAPE;
      make_frame(params, 1'b0, desc);
      void'(scp_model_expect(desc, 0));
      found = scp_model_result(R_ESCAPED) != 0;
    end
    if (!found) $fatal(1, "TEST FAILED %s seed %0d: no tile took the tail escape", test_name, seed);
    stream = desc_addr(desc, D_STREAM_LO);
    add_write_fault(stream, stream + longint'(STREAM_HDR_BYTES) - 1);
    $display("[tb] encode with the tail escape and a write error on the stream header, %0d blocks escaped",
             scp_model_result(R_ESCAPED));
    watch_record(desc);
    run_frame(desc, 1'b0);
    check_error_record(desc, 1'b0);
    expect_equal("tail escape bit of the record's frame status",
                 longint'(mem_read32(desc_addr(desc, D_RECORD_LO)) & FS_TAIL_ESCAPE), longint'(FS_TAIL_ESCAPE));
    clear_faults();

    // A clean frame afterwards
    test_smoke_frame();
  endtask
