// Firmware driver and top-level tests

class scp_tb_env;

  virtual scp_tb_if vif;
  string test_name;
  int unsigned seed;
  int unsigned num_lanes;
  int unsigned beat_bytes;
  int unsigned errors;
  scp_tb_rng rng;
  int unsigned region_next;
  int unsigned fw_prod;
  int unsigned fw_complete;
  logic [2:0] fw_irq_seen;
  longint unsigned frame_timeout;

  function new(virtual scp_tb_if vif, string test_name, int unsigned seed, int unsigned num_lanes,
               int unsigned beat_bytes);
    this.vif = vif;
    this.test_name = test_name;
    this.seed = seed;
    this.num_lanes = num_lanes;
    this.beat_bytes = beat_bytes;
    this.errors = 0;
    this.rng = new(seed);
    this.frame_timeout = FRAME_TIMEOUT;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 0;
  endfunction

  int unsigned max_errors;

  function void fail(string message);
    errors++;
    $display("ERROR [%0d] %s", vif.cycles, message);
    if (max_errors != 0 && errors >= max_errors) begin
      $fatal(1, "TEST FAILED %s seed %0d: stopped after %0d errors", test_name, seed, errors);
    end
  endfunction

  function void expect_equal(string what, longint unsigned seen, longint unsigned expected);
    if (seen != expected) begin
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
    end
  endfunction

  // Reset

  task bus_idle();
    vif.apb_psel = 1'b0;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite = 1'b0;
    vif.apb_paddr = '0;
    vif.apb_pwdata = '0;
    vif.apb_pstrb = '0;
    vif.apb_pprot = '0;
  endtask

  task reset_assert();
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    vif.apb_psel <= 1'b0;
    vif.apb_penable <= 1'b0;
  endtask

  task reset_block(int unsigned hold);
    reset_assert();
    repeat (hold) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    repeat (3) @(posedge vif.clk);
    fw_prod = 0;
    fw_complete = 0;
    fw_irq_seen = '0;
  endtask

  // APB transfers

  task apb_access(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                  input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int unsigned waited;
    @(posedge vif.clk);
    vif.apb_psel <= 1'b1;
    vif.apb_penable <= 1'b0;
    vif.apb_pwrite <= write;
    vif.apb_paddr <= addr;
    vif.apb_pwdata <= write ? wdata : rng.next();
    vif.apb_pstrb <= write ? strb : 4'h0;
    vif.apb_pprot <= 3'(rng.next());
    @(posedge vif.clk);
    vif.apb_penable <= 1'b1;
    waited = 0;
    forever begin
      @(negedge vif.clk);
      if (vif.apb_pready) break;
      waited++;
      if (waited > APB_TIMEOUT) begin
        $fatal(1, "TEST FAILED %s seed %0d: APB access to 0x%0h never completed", test_name, seed,
               addr);
      end
    end
    rdata  = vif.apb_prdata;
    slverr = vif.apb_pslverr;
    @(posedge vif.clk);
    vif.apb_psel <= 1'b0;
    vif.apb_penable <= 1'b0;
  endtask

  task apb_write_status(input logic [12:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task apb_write_expect(input logic [12:0] addr, input logic [31:0] data, input bit expect_error);
    bit slverr;
    apb_write_status(addr, data, slverr);
    if (slverr != expect_error) begin
      fail($sformatf("APB write 0x%0h: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
    end
  endtask

  task apb_write(input logic [12:0] addr, input logic [31:0] data);
    apb_write_expect(addr, data, 1'b0);
  endtask

  task apb_read(input logic [12:0] addr, output logic [31:0] data);
    bit slverr;
    apb_access(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr) fail($sformatf("APB read 0x%0h: unexpected PSLVERR", addr));
  endtask

  task apb_read_check(input logic [12:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    apb_read(addr, data);
    expect_equal($sformatf("register 0x%0h", addr), data, expected);
  endtask

  // Firmware

  task fw_start();
    apb_read_check(REG_ID, ID_VALUE);
    apb_read_check(REG_CONFIG, {16'h0, 8'(beat_bytes), 8'(num_lanes)});
    apb_write(REG_IRQ_ENABLE, 32'h7);
    fw_prod = 0;
    fw_complete = 0;
    fw_irq_seen = '0;
  endtask

  function int unsigned random_table_word();
    int unsigned prob;
    int unsigned shift0;
    int unsigned shift1;
    prob   = rng.between(1, 32767);
    shift0 = rng.between(0, 7);
    shift1 = rng.between(4, 9);
    return (shift1 << 20) | (shift0 << 16) | prob;
  endfunction

  // Load one bank over APB and mirror it in the model
  task table_load(int bank, int unsigned id, bit randomize_words);
    logic [12:0] base;
    int unsigned word;
    base = (bank == 0) ? REG_TABLE0 : REG_TABLE1;
    $display("[tb] loading table bank %0d, identifier 0x%08h", bank, id);
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      word = randomize_words ? random_table_word() : scp_model_table_word(bank, i);
      apb_write(base + 13'(4 * i), word);
      scp_model_set_table_word(bank, i, word);
    end
    apb_write((bank == 0) ? REG_TABLE_ID0 : REG_TABLE_ID1, id);
    scp_model_set_table_id(bank, id);
  endtask

  task tables_default();
    table_load(0, scp_model_table_id(0), 1'b0);
    table_load(1, scp_model_table_id(1), 1'b0);
  endtask

  // Submit a descriptor at the producer index
  task fw_submit(input desc_t desc, output int ring_index);
    logic [31:0] prod;
    int unsigned slot;
    apb_read(REG_RING_PROD, prod);
    expect_equal("RING_PROD", prod, fw_prod);
    slot = prod % RING_DEPTH;
    for (int w = 0; w < DESC_WORDS; w++) begin
      apb_write(REG_RING + 13'(RING_SLOT_BYTES * slot + 4 * w), desc[w]);
    end
    vif.submitted.push_back(desc_pack(desc));
    apb_write(REG_DOORBELL, 32'h1);
    ring_index = int'(prod);
    fw_prod = (prod + 1) % 8;
  endtask

  // Service interrupts until COMPLETE reaches the target
  task fw_wait_complete(int unsigned target);
    logic [31:0] status;
    logic [31:0] count;
    longint unsigned start;
    start = vif.cycles;
    forever begin
      while (!vif.irq) begin
        @(negedge vif.clk);
        if (vif.cycles - start > frame_timeout) begin
          $fatal(1, "TEST FAILED %s seed %0d: no interrupt for frame %0d after %0d cycles",
                 test_name, seed, target, frame_timeout);
        end
      end
      apb_read(REG_IRQ_STATUS, status);
      fw_irq_seen |= status[2:0];
      apb_write(REG_IRQ_STATUS, status);
      apb_read(REG_COMPLETE, count);
      if (count >= target) break;
    end
    expect_equal("COMPLETE", count, target);
    fw_complete = count;
    @(negedge vif.clk);
    if (vif.irq) begin
      apb_read(REG_IRQ_STATUS, status);
      fail($sformatf("irq_o still high after clearing, IRQ_STATUS 0x%0h", status));
    end
  endtask

  // Buffers of one frame, in a 16 MB region above 4 GB
  function void place_buffers(ref params_t params, input int unsigned region);
    longint unsigned base;
    base = REGION_BASE + REGION_BYTES * (region % NUM_REGIONS);
    forget_region(base);
    params[P_COEF_LO] = int'(base[31:0]);
    params[P_COEF_LO+1] = int'(base[39:32]);
    params[P_STREAM_LO] = int'(base[31:0] + 32'h0040_0000);
    params[P_STREAM_LO+1] = int'(base[39:32]);
    params[P_SCALING_LO] = int'(base[31:0] + 32'h0080_0000);
    params[P_SCALING_LO+1] = int'(base[39:32]);
    params[P_RECORD_LO] = int'(base[31:0] + 32'h0090_0000);
    params[P_RECORD_LO+1] = int'(base[39:32]);
  endfunction

  // Check a frame in memory and the blocks the monitors saw against the model
  function int check_frame(desc_t desc, int ring_index, bit decode);
    int mismatches;
    mismatches = decode ? scp_model_check_decode(desc, ring_index) :
        scp_model_check_encode(desc, ring_index);
    if (!vif.levels_present) begin
      $display("[tb] no level monitors, so blocks are checked only in memory");
      return mismatches;
    end
    return mismatches + check_blocks(desc, decode);
  endfunction

  function void report_block(ref int reported, input string message);
    if (reported < MAX_BLOCK_REPORTS) $display("[tb] %s", message);
    reported++;
  endfunction

  // Compare encoder levels or decoder coefficients block by block, for the frame the model ran last
  function int check_blocks(desc_t desc, bit decode);
    longint unsigned base;
    int tiles;
    int expected[1024];
    int info[8];
    int count;
    int reported;
    int blocks;
    longint key;
    value_list_t seen;
    bit checked[longint];
    longint extra[$];
    string what;
    what = decode ? "decoder coefficient" : "encoder level";
    base = desc_addr(desc, D_COEF_LO);
    tiles = int'(scp_model_result(R_TILES));
    reported = 0;
    blocks = 0;

    // Expected blocks
    for (int t = 0; t < tiles; t++) begin
      for (int b = 0; b < 65536; b++) begin
        count = decode ? scp_model_block_coefs(t, b, expected) :
            scp_model_block_levels(t, b, expected);
        if (count < 0) break;
        blocks++;
        key = block_key(base, t, b);
        checked[key] = 1'b1;

        // Skip the levels of escaped blocks, which never reach the stream
        if (!decode && scp_model_block_info(t, b, info) >= 0 && info[B_ESCAPED] != 0) continue;
        if (decode ? !dec_coefs.exists(key) : !enc_levels.exists(key)) begin
          report_block(reported, $sformatf("tile %0d block %0d: no %s block seen", t, b, what));
          continue;
        end
        seen = decode ? dec_coefs[key] : enc_levels[key];
        if (seen.size() != count) begin
          report_block(
              reported, $sformatf(
              "tile %0d block %0d: %0d %ss seen, %0d expected", t, b, seen.size(), what, count));
          continue;
        end
        for (int n = 0; n < count; n++) begin
          if (seen[n] != expected[n]) begin
            report_block(reported, $sformatf(
                         "tile %0d block %0d: %s %0d is %0d, expected %0d",
                         t,
                         b,
                         what,
                         n,
                         seen[n],
                         expected[n]
                         ));
            break;
          end
        end
      end
    end

    // Blocks the model does not have
    if (decode) begin
      foreach (dec_coefs[k]) if (!checked.exists(k)) extra.push_back(k);
    end else begin
      foreach (enc_levels[k]) if (!checked.exists(k)) extra.push_back(k);
    end
    foreach (extra[i]) begin
      if ((extra[i] >> 32) == region_of(base)) begin
        report_block(reported, $sformatf(
                     "tile %0d block %0d: %s block seen, none expected",
                     int'(extra[i][31:20]),
                     int'(extra[i][19:0]),
                     what
                     ));
      end
    end

    if (reported == 0) begin
      $display("[tb] %0d %s blocks match the model", blocks, what);
    end
    return reported;
  endfunction

  // Compare the levels the encoder made with those the model decodes from its stream
  function int check_round_trip(desc_t encoded, desc_t decoded);
    longint unsigned encode_base;
    int tiles;
    int expected[1024];
    int count;
    int reported;
    int blocks;
    longint key;
    value_list_t seen;
    encode_base = desc_addr(encoded, D_COEF_LO);
    tiles = int'(desc_tiles(encoded));
    reported = 0;
    blocks = 0;
    for (int t = 0; t < tiles; t++) begin
      for (int b = 0; b < 65536; b++) begin
        count = scp_model_block_levels(t, b, expected);
        if (count < 0) break;
        blocks++;
        key = block_key(encode_base, t, b);
        if (!enc_levels.exists(key)) begin
          report_block(reported, $sformatf("tile %0d block %0d: decoded but not encoded", t, b));
          continue;
        end
        seen = enc_levels[key];
        for (int n = 0; n < count; n++) begin
          if (n >= seen.size() || seen[n] != expected[n]) begin
            report_block(reported, $sformatf(
                         "tile %0d block %0d: level %0d encoded as %0d, decoded as %0d",
                         t,
                         b,
                         n,
                         (n < seen.size()) ? seen[n] : 0,
                         expected[n]
                         ));
            break;
          end
        end
      end
    end
    if (reported == 0) $display("[tb] %0d blocks decode to the levels the encoder made", blocks);
    return reported;
  endfunction

  // Compare the registers of the last frame with the model's results
  task check_last_registers(bit decode);
    logic [31:0] value;
    apb_read(REG_LAST_STATUS, value);
    // Take the model's status unsigned, so that the lossy bit [15] does not extend the sign
    expect_equal("LAST_STATUS", value[15:0], 16'(unsigned'(scp_model_result(R_FRAME_STATUS))));
    apb_read(REG_LAST_BYTES, value);
    expect_equal("LAST_BYTES", value, 32'(scp_model_result(R_BYTES)));
    if (decode) begin
      apb_read(REG_STATUS, value);
      expect_equal("STATUS check code", value[5:2], 4'(scp_model_result(R_CHECK_CODE)));
    end
  endtask

  function void print_frame(string what, desc_t desc, int ring_index);
    $display("[tb] %s frame at ring %0d: ctrl 0x%08h size %0dx%0d tiles %0dx%0d budget %0d", what,
             ring_index, desc[D_CTRL], desc[D_SIZE][15:0], desc[D_SIZE][31:16], desc[D_TILES][7:0],
             desc[D_TILES][15:8], desc[D_BUDGET]);
  endfunction

  // Run a batch of frames back to back and check each against the model
  task run_batch(input desc_t descs[$], input bit decodes[$]);
    int ring_index[$];
    int index;
    int mismatches;
    logic [2:0] irq_expected;
    irq_expected = '0;
    fw_irq_seen  = '0;
    foreach (descs[i]) begin
      fw_submit(descs[i], index);
      ring_index.push_back(index);
      print_frame(decodes[i] ? "decode" : "encode", descs[i], index);
    end
    fw_wait_complete(fw_complete + descs.size());
    foreach (descs[i]) begin
      mismatches = check_frame(descs[i], ring_index[i], decodes[i]);
      irq_expected |= 3'(scp_model_result(R_IRQ));
      if (mismatches != 0) begin
        fail($sformatf(
             "frame at ring %0d: %0d mismatches against the model", ring_index[i], mismatches));
      end else begin
        $display("[tb] frame at ring %0d matches the model, status 0x%04h, %0d bytes",
                 ring_index[i], 16'(scp_model_result(R_FRAME_STATUS)), scp_model_result(R_BYTES));
      end
    end
    check_last_registers(decodes[decodes.size()-1]);
    expect_equal("IRQ_STATUS bits raised", fw_irq_seen, irq_expected);
  endtask

  task run_frame(input desc_t desc, input bit decode);
    desc_t descs[$];
    bit decodes[$];
    descs.push_back(desc);
    decodes.push_back(decode);
    run_batch(descs, decodes);
  endtask

  function void add_error_range(longint unsigned low, longint unsigned high, bit on_read,
                                bit on_write);
    vif.error_low[vif.error_ranges] = low;
    vif.error_high[vif.error_ranges] = high;
    vif.error_on_read[vif.error_ranges] = on_read;
    vif.error_on_write[vif.error_ranges] = on_write;
    vif.error_ranges++;
  endfunction

  // Frame parameters

  function void base_params(ref params_t params);
    foreach (params[i]) params[i] = 0;
    params[P_SEED] = int'(rng.next() | 1);
    params[P_CHROMA] = 2;
    params[P_BIT_DEPTH] = 10;
    params[P_QUANT] = 0;
    params[P_QP] = 30;
    params[P_TILE_COLS] = 1;
    params[P_TILE_ROWS] = 1;
    params[P_BLOCKS] = 4;
    params[P_SHAPE] = SHAPE_RANDOM;
    place_buffers(params, region_next);
    region_next++;
  endfunction

  function void pick_tiles(ref params_t params, input int unsigned max_blocks);
    int unsigned tiles;
    int unsigned choice;
    choice = rng.below(4);
    case (choice)
      0: begin
        params[P_TILE_COLS] = 1;
        params[P_TILE_ROWS] = 1;
      end
      1, 2: begin
        params[P_TILE_COLS] = rng.between(1, 4);
        params[P_TILE_ROWS] = rng.between(1, 3);
      end
      default: begin
        params[P_TILE_COLS] = rng.between(4, 8);
        params[P_TILE_ROWS] = rng.between(4, 8);
      end
    endcase
    tiles = params[P_TILE_COLS] * params[P_TILE_ROWS];
    params[P_BLOCKS] = rng.between(1, (max_blocks / tiles < 2) ? 2 : max_blocks / tiles);
  endfunction

  function void pick_shape(ref params_t params);
    int unsigned choice;
    choice = rng.below(5);
    case (choice)
      0: begin
        params[P_SHAPE] = SHAPE_FIXED;
        params[P_LW] = rng.between(2, 6);
        params[P_LH] = rng.between(2, 6);
      end
      1: begin
        params[P_SHAPE] = SHAPE_FIXED;
        params[P_LW] = rng.chance(50) ? 2 : 6;
        params[P_LH] = (params[P_LW] == 2) ? 6 : 2;
      end
      2: params[P_SHAPE] = SHAPE_DENSE;
      default: params[P_SHAPE] = SHAPE_RANDOM;
    endcase
  endfunction

  function void random_params(ref params_t params, input bit decode);
    base_params(params);
    params[P_CHROMA] = rng.below(4);
    params[P_BIT_DEPTH] = rng.between(8, 16);
    params[P_QUANT] = decode ? rng.below(3) : rng.below(2);
    params[P_SCALING] = rng.chance(50);
    params[P_QP] = rng.below(64);
    params[P_BANK] = rng.below(2);
    params[P_ROW_EVERY] = rng.below(4);
    params[P_AMPLITUDE] = rng.chance(30) ? 0 : rng.between(1, 600);
    params[P_QP_MODE] = decode ? rng.below(2) : 0;
    pick_tiles(params, 48);
    pick_shape(params);
  endfunction

  task make_frame(input params_t params, input bit decode, output desc_t desc);
    int status;
    status = decode ? scp_model_make_decode(params, desc) : scp_model_make_encode(params, desc);
    if (status != 0) begin
      $fatal(1, "TEST FAILED %s seed %0d: the model refused frame parameters", test_name, seed);
    end
  endtask

  task start_tests();
    fw_start();
    tables_default();
  endtask

  // Decode descriptor for a stream already in memory, sized to hold every slot
  function void decode_of(input desc_t encoded, output desc_t desc);
    longint unsigned base;
    base = REGION_BASE + REGION_BYTES * (region_next % NUM_REGIONS);
    region_next++;
    forget_region(base);
    foreach (desc[i]) desc[i] = 0;
    desc[D_CTRL] = 32'h1 | (encoded[D_CTRL] & 32'h2);
    desc_set_addr(desc, D_STREAM_LO, desc_addr(encoded, D_STREAM_LO));
    desc_set_addr(desc, D_COEF_LO, base);
    desc_set_addr(desc, D_RECORD_LO, base + 64'h0090_0000);
    desc[D_STREAM_SIZE] = encoded[D_BUDGET] / 8;
    desc[D_COEF_SIZE]   = 32'h0040_0000;
    scp_mem_clear_marks(base, 64'h0040_0000);
    scp_mem_clear_marks(base + 64'h0090_0000, RECORD_BYTES);
  endfunction

  // Tests

  task test_smoke();
    params_t params;
    desc_t   desc;
    start_tests();
    base_params(params);
    make_frame(params, 1'b0, desc);
    run_frame(desc, 1'b0);
    base_params(params);
    params[P_TILE_COLS] = 2;
    make_frame(params, 1'b1, desc);
    run_frame(desc, 1'b1);
  endtask

  task test_frames(bit decode, int unsigned batches);
    params_t params;
    desc_t desc;
    desc_t descs[$];
    bit decodes[$];
    start_tests();
    for (int b = 0; b < batches; b++) begin
      descs.delete();
      decodes.delete();
      for (int f = 0; f < RING_DEPTH; f++) begin
        random_params(params, decode);
        make_frame(params, decode, desc);
        descs.push_back(desc);
        decodes.push_back(decode);
      end
      $display("[tb] batch %0d of %0d", b + 1, batches);
      run_batch(descs, decodes);
    end
  endtask

  function string case_name(int code);
    case (code)
      CASE_CARRY: return "carry through a long 0xFF run";
      CASE_BUDGET: return "context-bin budget out in mid-group";
      CASE_SDH_DIST: return "sign hiding at first-to-last distance 3 and 4";
      CASE_SDH_MOVE: return "sign hiding with +1 at scan 0, -1 at 1, +1 at 6";
      CASE_CLAMP: return "level clamp at bit depth 16, QP 0, weight 1";
      CASE_SDH_LIMIT: return "hidden level at the 16-bit limit";
      CASE_ESCAPE: return "tight budget clipped at the tile cap";
      CASE_BAD_HEADER: return "bad block header in mid-tile";
      CASE_DIR_SHORT: return "tile data ending inside a block";
      default: return "none";
    endcase
  endfunction

  task test_enc_cases();
    params_t params;
    desc_t desc;
    int cases[$] = '{
        CASE_CARRY,
        CASE_BUDGET,
        CASE_SDH_DIST,
        CASE_SDH_MOVE,
        CASE_CLAMP,
        CASE_SDH_LIMIT,
        CASE_ESCAPE,
        CASE_BAD_HEADER,
        CASE_DIR_SHORT
    };
    start_tests();
    foreach (cases[i]) begin
      random_params(params, 1'b0);
      params[P_CASE] = cases[i];
      $display("[tb] encode case %0d: %s", cases[i], case_name(cases[i]));
      make_frame(params, 1'b0, desc);
      run_frame(desc, 1'b0);
    end
  endtask

  // Shapes, bit depths, QPs, chroma formats and tile counts, four frames a batch
  task test_enc_sweep();
    params_t params;
    desc_t desc;
    desc_t descs[$];
    bit decodes[$];
    int qps[16] = '{0, 63, 1, 62, 7, 14, 21, 28, 32, 35, 42, 49, 56, 4, 24, 50};
    start_tests();

    // Every block shape
    for (int lw = 2; lw <= 6; lw++) begin
      for (int lh = 2; lh <= 6; lh++) begin
        random_params(params, 1'b0);
        params[P_SHAPE] = SHAPE_FIXED;
        params[P_LW] = lw;
        params[P_LH] = lh;
        params[P_TILE_COLS] = 1;
        params[P_TILE_ROWS] = 1;
        params[P_BLOCKS] = 3;
        $display("[tb] block shape %0dx%0d", 1 << lw, 1 << lh);
        make_frame(params, 1'b0, desc);
        descs.push_back(desc);
        decodes.push_back(1'b0);
        if (descs.size() == RING_DEPTH) begin
          run_batch(descs, decodes);
          descs.delete();
          decodes.delete();
        end
      end
    end
    if (descs.size() != 0) run_batch(descs, decodes);
    descs.delete();
    decodes.delete();

    // Bit depth, QP, chroma format, quantizer and scaling lists
    foreach (qps[i]) begin
      random_params(params, 1'b0);
      params[P_BIT_DEPTH] = 8 + i % 9;
      params[P_QP] = qps[i];
      params[P_CHROMA] = i % 4;
      params[P_QUANT] = (i / 4) % 2;
      params[P_SCALING] = (i % 3 == 0);
      params[P_TILE_COLS] = 2;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 4;
      $display("[tb] bit depth %0d, QP %0d, chroma %0d, quantizer %0d, scaling %0d",
               params[P_BIT_DEPTH], params[P_QP], params[P_CHROMA], params[P_QUANT],
               params[P_SCALING]);
      make_frame(params, 1'b0, desc);
      descs.push_back(desc);
      decodes.push_back(1'b0);
      if (descs.size() == RING_DEPTH) begin
        run_batch(descs, decodes);
        descs.delete();
        decodes.delete();
      end
    end

    // One tile and 64 tiles
    for (int tiles = 1; tiles <= 8; tiles += 7) begin
      random_params(params, 1'b0);
      params[P_TILE_COLS] = tiles;
      params[P_TILE_ROWS] = tiles;
      params[P_BLOCKS] = 2;
      $display("[tb] %0d tiles", tiles * tiles);
      make_frame(params, 1'b0, desc);
      run_frame(desc, 1'b0);
    end
  endtask

  // Decode corner cases
  task test_dec_cases();
    params_t params;
    desc_t desc;
    logic [31:0] status;
    start_tests();

    $display("[tb] decode case: dequantizer clip at bit depth 16, QP 63, weight 255");
    random_params(params, 1'b1);
    params[P_CASE] = CASE_DEQ_CLIP;
    make_frame(params, 1'b1, desc);
    run_frame(desc, 1'b1);

    // The directory needs 16 bytes a tile on top of the decoded bytes
    $display("[tb] decode case: buffer size equal to the decoded bytes, without the directory");
    random_params(params, 1'b1);
    params[P_CORRUPT] = CORRUPT_NONE;
    make_frame(params, 1'b1, desc);
    desc[D_COEF_SIZE] = desc[D_COEF_SIZE] - 16 * params[P_TILE_COLS] * params[P_TILE_ROWS];
    run_frame(desc, 1'b1);
    apb_read(REG_STATUS, status);
    expect_equal("STATUS check code", status[5:2], 4'd5);

    $display("[tb] decode case: the same frame with the exact size");
    make_frame(params, 1'b1, desc);
    run_frame(desc, 1'b1);

    // Every block shape on decode
    for (int lw = 2; lw <= 6; lw++) begin
      random_params(params, 1'b1);
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = lw;
      params[P_LH] = 8 - lw;
      params[P_TILE_COLS] = 1;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 3;
      $display("[tb] decode case: block shape %0dx%0d", 1 << lw, 1 << (8 - lw));
      make_frame(params, 1'b1, desc);
      run_frame(desc, 1'b1);
    end
  endtask

  // Rate control with row starts and the cap check with its tail escape
  task test_enc_rate();
    params_t params;
    desc_t   desc;
    scp_model_set_option(OPT_RATE_CONTROL, 1);
    scp_model_set_option(OPT_CAP_CHECK, 1);
    start_tests();
    for (int f = 0; f < 3; f++) begin
      random_params(params, 1'b0);
      params[P_ROW_EVERY] = 2;
      params[P_BLOCKS] = 8;
      $display("[tb] rate control frame %0d with a row start every 2 blocks", f);
      make_frame(params, 1'b0, desc);
      check_rate_rule(desc);
      run_frame(desc, 1'b0);
    end
    random_params(params, 1'b0);
    params[P_CASE] = CASE_ESCAPE;
    $display("[tb] tight budget that forces the tail escape");
    make_frame(params, 1'b0, desc);
    check_rate_rule(desc);
    $display("[tb] model: %0d blocks escaped", scp_model_result(R_ESCAPED));
    if (scp_model_result(R_ESCAPED) == 0) fail("the tight budget forces no escape in the model");
    run_frame(desc, 1'b0);
  endtask

  task test_enc_dec();
    params_t params;
    desc_t encoded;
    desc_t decoded;
    logic [31:0] bytes;
    int encode_index;
    int decode_index;
    int unsigned errors_before;
    start_tests();
    for (int f = 0; f < 3; f++) begin
      random_params(params, 1'b0);
      make_frame(params, 1'b0, encoded);
      errors_before = errors;
      encode_index  = int'(fw_prod);
      run_frame(encoded, 1'b0);
      apb_read(REG_LAST_BYTES, bytes);
      decode_of(encoded, decoded);
      $display("[tb] decoding the stream just encoded, %0d bytes", bytes);
      decode_index = int'(fw_prod);
      run_frame(decoded, 1'b1);
      errors += check_round_trip(encoded, decoded);
      if (errors != errors_before) begin
        report_block_divergence(encoded, encode_index, decoded, decode_index);
      end
    end
  endtask

  // Compare the model's block QPs with those decoded from the stream the design wrote
  function void report_block_divergence(desc_t encoded, int encode_index, desc_t decoded,
                                        int decode_index);
    int info[8];
    int expected[int];
    int reported;
    int tiles;
    tiles = int'(desc_tiles(encoded));
    void'(scp_model_expect(encoded, encode_index));
    for (int t = 0; t < tiles; t++) begin
      for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) expected[t*65536+b] = info[B_QP];
    end

    void'(scp_model_expect(decoded, decode_index));
    reported = 0;
    for (int t = 0; t < tiles && reported < 4; t++) begin
      for (int b = 0; scp_model_block_info(t, b, info) >= 0; b++) begin
        if (expected.exists(t * 65536 + b) && info[B_QP] != expected[t*65536+b]) begin
          $display("[tb] tile %0d block %0d: QP %0d in the stream, %0d in the model, row start %0d",
                   t, b, info[B_QP], expected[t*65536+b], info[B_ROW_START]);
          reported++;
          break;
        end
      end
    end
    if (reported == 0) $display("[tb] every block QP of the stream matches the model");
  endfunction

  task test_dec_setup();
    params_t params;
    desc_t desc;
    logic [31:0] status;
    int unsigned codes[$] = '{
        CORRUPT_MAGIC,
        CORRUPT_HEADER,
        CORRUPT_TABLE_ID,
        CORRUPT_SLOT,
        CORRUPT_COEF_SIZE,
        CORRUPT_WEIGHT
    };
    start_tests();
    foreach (codes[i]) begin
      random_params(params, 1'b1);
      params[P_CORRUPT] = codes[i];
      params[P_CORRUPT_SEED] = int'(rng.next());
      if (codes[i] == CORRUPT_WEIGHT) params[P_SCALING] = 1;
      make_frame(params, 1'b1, desc);
      $display("[tb] decode setup refusal, expecting check code %0d", i + 1);
      run_frame(desc, 1'b1);
      apb_read(REG_STATUS, status);
      expect_equal("STATUS check code", status[5:2], i + 1);
    end
  endtask

  task test_dec_corrupt();
    params_t params;
    desc_t desc;
    int unsigned kinds[$] = '{CORRUPT_FLIP, CORRUPT_TRUNCATE, CORRUPT_INDEX};
    start_tests();
    for (int f = 0; f < 6; f++) begin
      random_params(params, 1'b1);
      params[P_CORRUPT] = kinds[f%3];
      params[P_CORRUPT_SEED] = int'(rng.next());
      make_frame(params, 1'b1, desc);
      $display("[tb] malformed decode stream, corruption %0d", params[P_CORRUPT]);
      run_frame(desc, 1'b1);
    end
  endtask

  // Descriptors that validation must refuse, each in buffers of its own
  task test_desc_errors();
    params_t params;
    desc_t   desc;
    bit      decode;
    start_tests();
    for (int k = 0; k < 12; k++) begin
      decode = (k >= 10);
      random_params(params, decode);
      make_frame(params, decode, desc);
      case (k)
        0: desc[D_CTRL][12:8] = 5'd7;
        1: desc[D_CTRL][12:8] = 5'd17;
        2: desc[D_CTRL][5:4] = 2'd3;
        3: desc[D_SIZE][15:0] = 16'd0;
        4: desc[D_SIZE][31:16] = 16'd0;
        5: desc[D_TILES] = 32'h0;
        6: desc[D_TILES] = 32'h0909;
        7: desc[D_COEF_LO] = desc[D_COEF_LO] + 8;
        8: desc[D_BUDGET] = 32'd8 * (STREAM_HDR_BYTES + 40);
        9: desc[D_RECORD_LO] = desc[D_RECORD_LO] + 16;
        10: desc[D_STREAM_SIZE] = STREAM_HDR_BYTES - 1;
        default: desc[D_STREAM_LO] = desc[D_STREAM_LO] + 4;
      endcase
      $display("[tb] descriptor case %0d", k);
      run_frame(desc, decode);
    end
    random_params(params, 1'b0);
    make_frame(params, 1'b0, desc);
    run_frame(desc, 1'b0);
  endtask

  // Ring wrap, full ring and writes to pending slots
  task test_ring();
    params_t params;
    desc_t desc;
    desc_t descs[$];
    bit decodes[$];
    int ring_index[$];
    int index;
    logic [31:0] value;
    logic [31:0] previous;
    int mismatches;
    start_tests();
    vif.min_latency = 100;

    // Keep the engine busy with a long first frame
    base_params(params);
    params[P_TILE_COLS] = 2;
    params[P_TILE_ROWS] = 2;
    params[P_BLOCKS] = 6;
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = 5;
    params[P_LH] = 5;
    make_frame(params, 1'b0, desc);
    descs.push_back(desc);
    for (int f = 0; f < RING_DEPTH; f++) begin
      base_params(params);
      params[P_BLOCKS] = 2;
      make_frame(params, 1'b0, desc);
      descs.push_back(desc);
    end
    foreach (descs[i]) begin
      fw_submit(descs[i], index);
      ring_index.push_back(index);
      if (i == 0) begin
        apb_read(REG_STATUS, value);
        if (!value[0]) fail("engine not busy after the first doorbell");
      end
    end

    // Full ring
    apb_read(REG_STATUS, value);
    expect_equal("ring fill", value[8:6], 3'd4);
    apb_read(REG_RING_PROD, previous);
    $display("[tb] ring full, doorbell must be refused");
    apb_write_expect(REG_DOORBELL, 32'h1, 1'b1);
    apb_read_check(REG_RING_PROD, previous);

    // Pending slot
    apb_read(REG_RING_CONS, value);
    index = int'((value + 1) % RING_DEPTH);
    apb_read(REG_RING + 13'(RING_SLOT_BYTES * index + 4 * D_BUDGET), previous);
    $display("[tb] write to pending slot %0d must be refused", index);
    apb_write_expect(REG_RING + 13'(RING_SLOT_BYTES * index + 4 * D_BUDGET), ~previous, 1'b1);
    apb_read_check(REG_RING + 13'(RING_SLOT_BYTES * index + 4 * D_BUDGET), previous);

    fw_wait_complete(descs.size());
    foreach (descs[i]) begin
      mismatches = check_frame(descs[i], ring_index[i], 1'b0);
      if (mismatches != 0) fail($sformatf("frame %0d: %0d mismatches", i, mismatches));
    end
    check_last_registers(1'b0);

    // Wrap the indexes past 8
    vif.min_latency = 1;
    for (int b = 0; b < 2; b++) begin
      descs.delete();
      decodes.delete();
      for (int f = 0; f < 3; f++) begin
        base_params(params);
        params[P_BLOCKS] = 2;
        make_frame(params, 1'b0, desc);
        descs.push_back(desc);
        decodes.push_back(1'b0);
      end
      run_batch(descs, decodes);
    end
    apb_read(REG_RING_PROD, value);
    expect_equal("RING_PROD after wrap", value, fw_prod);
    apb_read_check(REG_RING_CONS, fw_prod);
  endtask

  // Busy table banks and a reload of the other bank while tiles drain
  task test_busy_bank();
    params_t params;
    desc_t first;
    desc_t second;
    int first_index;
    int second_index;
    logic [31:0] value;
    logic [31:0] previous;
    int mismatches;
    start_tests();
    vif.min_latency = 100;

    base_params(params);
    params[P_BANK] = 0;
    params[P_TILE_COLS] = 4;
    params[P_TILE_ROWS] = 2;
    params[P_BLOCKS] = 8;
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = 5;
    params[P_LH] = 5;
    make_frame(params, 1'b0, first);
    fw_submit(first, first_index);
    print_frame("encode", first, first_index);

    // Bank 0 belongs to the running frame
    apb_read(REG_TABLE0 + 13'(4 * 17), previous);
    apb_write_expect(REG_TABLE0 + 13'(4 * 17), ~previous, 1'b1);
    apb_read_check(REG_TABLE0 + 13'(4 * 17), previous);
    apb_read(REG_TABLE_ID0, previous);
    apb_write_expect(REG_TABLE_ID0, ~previous, 1'b1);
    apb_read_check(REG_TABLE_ID0, previous);

    // Reload bank 1 while the frame runs
    table_load(1, 32'h7AB1_1000 ^ seed, 1'b1);
    apb_read(REG_STATUS, value);
    if (!value[0]) $display("[tb] note: the first frame ended before the reload finished");

    // A pending descriptor makes bank 1 busy as well
    base_params(params);
    params[P_BANK] = 1;
    params[P_TILE_COLS] = 2;
    make_frame(params, 1'b0, second);
    fw_submit(second, second_index);
    print_frame("encode", second, second_index);
    apb_read(REG_STATUS, value);
    if (value[0]) begin
      apb_read(REG_TABLE1 + 13'(4 * 300), previous);
      apb_write_expect(REG_TABLE1 + 13'(4 * 300), ~previous, 1'b1);
      apb_read_check(REG_TABLE1 + 13'(4 * 300), previous);
    end

    fw_wait_complete(2);
    mismatches = check_frame(first, first_index, 1'b0);
    if (mismatches != 0) fail($sformatf("first frame: %0d mismatches", mismatches));
    mismatches = check_frame(second, second_index, 1'b0);
    if (mismatches != 0) fail($sformatf("second frame: %0d mismatches", mismatches));
    check_last_registers(1'b0);

    // Both banks free again
    table_load(0, 32'h7AB1_2000 ^ seed, 1'b1);
    vif.min_latency = 1;
    base_params(params);
    params[P_BANK] = 0;
    make_frame(params, 1'b0, first);
    run_frame(first, 1'b0);
  endtask

  // Reset with bursts outstanding, then a clean frame
  task test_reset_mid();
    params_t params;
    desc_t desc;
    int index;
    int unsigned wait_cycles;
    start_tests();
    for (int r = 0; r < 3; r++) begin
      random_params(params, r[0]);
      params[P_TILE_COLS] = num_lanes;
      params[P_BLOCKS] = 4;
      make_frame(params, r[0], desc);

      // Slow memory so that several bursts are in flight when reset hits
      vif.min_latency = 100;
      fw_submit(desc, index);
      print_frame(r[0] ? "decode" : "encode", desc, index);
      wait_cycles = rng.between(50, 1500);
      repeat (wait_cycles) @(posedge vif.clk);
      for (int c = 0; c < 20000 && vif.outstanding < 3 && !vif.irq; c++) @(posedge vif.clk);
      if (vif.outstanding == 0) $display("[tb] note: no AXI transaction outstanding at reset");
      $display("[tb] reset with %0d AXI transactions outstanding", vif.outstanding);
      reset_block(rng.between(1, 6));
      vif.min_latency = 1;
      apb_read_check(REG_COMPLETE, 32'h0);
      apb_read_check(REG_RING_PROD, 32'h0);
      apb_read_check(REG_IRQ_ENABLE, 32'h0);
      fw_start();

      random_params(params, 1'b0);
      make_frame(params, 1'b0, desc);
      run_frame(desc, 1'b0);
    end
  endtask

  // APB accesses around the end of reset
  task test_apb_reset();
    logic [31:0] data;
    bit slverr;
    for (int delay = 0; delay < 5; delay++) begin
      reset_assert();
      repeat (4) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      repeat (delay) @(posedge vif.clk);
      $display("[tb] APB read %0d cycles after reset release", delay);
      apb_access(1'b0, REG_ID, '0, 4'h0, data, slverr);
      expect_equal("ID after reset", data, ID_VALUE);
      expect_equal("PSLVERR after reset", slverr, 0);
      apb_write(REG_IRQ_ENABLE, 32'h5);
      apb_read_check(REG_IRQ_ENABLE, 32'h5);
    end
    fw_prod = 0;
    fw_complete = 0;

    // Unmapped and read-only addresses
    apb_write_expect(REG_UNMAPPED, 32'h1, 1'b1);
    apb_access(1'b0, REG_UNMAPPED, '0, 4'h0, data, slverr);
    expect_equal("PSLVERR on unmapped read", slverr, 1);
    apb_write_expect(REG_ID, 32'h0, 1'b0);
    apb_read_check(REG_ID, ID_VALUE);

    // Bytewise strobes
    apb_access(1'b1, REG_TABLE_ID0, 32'hA5A5_A5A5, 4'hF, data, slverr);
    apb_access(1'b1, REG_TABLE_ID0, 32'h1122_3344, 4'h5, data, slverr);
    apb_read_check(REG_TABLE_ID0, 32'hA522_A544);

    start_tests();
    test_smoke_frame();
  endtask

  task test_smoke_frame();
    params_t params;
    desc_t   desc;
    base_params(params);
    make_frame(params, 1'b0, desc);
    run_frame(desc, 1'b0);
  endtask

  // Error responses from memory
  task test_axi_errors();
    params_t params;
    desc_t desc;
    int index;
    logic [31:0] status;
    longint unsigned coef;
    longint unsigned stream;
    start_tests();

    // Read error inside tile data
    base_params(params);
    params[P_TILE_COLS] = 2;
    params[P_BLOCKS] = 6;
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = 4;
    params[P_LH] = 4;
    make_frame(params, 1'b0, desc);
    coef = desc_addr(desc, D_COEF_LO);
    add_error_range(coef + 64'h400, coef + 64'h43F, 1'b1, 1'b0);
    $display("[tb] read error inside tile data");
    fw_submit(desc, index);
    fw_wait_complete(fw_complete + 1);
    apb_read(REG_LAST_STATUS, status);
    if (!status[8] || !status[5]) fail($sformatf("read error not reported, status 0x%0h", status));
    vif.error_ranges = 0;

    // Read error on the tile directory
    base_params(params);
    make_frame(params, 1'b0, desc);
    coef = desc_addr(desc, D_COEF_LO);
    add_error_range(coef, coef + 15, 1'b1, 1'b0);
    $display("[tb] read error on the directory");
    fw_submit(desc, index);
    fw_wait_complete(fw_complete + 1);
    apb_read(REG_LAST_STATUS, status);
    if (!status[2]) fail($sformatf("setup read error not reported, status 0x%0h", status));
    vif.error_ranges = 0;

    // Write error on the stream
    base_params(params);
    params[P_TILE_COLS] = 2;
    make_frame(params, 1'b0, desc);
    stream = desc_addr(desc, D_STREAM_LO);
    add_error_range(stream, stream + 64'h0010_0000, 1'b0, 1'b1);
    $display("[tb] write error on the stream");
    fw_submit(desc, index);
    fw_wait_complete(fw_complete + 1);
    apb_read(REG_LAST_STATUS, status);
    if (!status[4]) fail($sformatf("write error not reported, status 0x%0h", status));
    vif.error_ranges = 0;

    // A clean frame afterwards
    test_smoke_frame();
  endtask

  // Dense QP-4 10-bit frames on every lane at once, rates per lane
  task test_throughput();
    params_t params;
    desc_t   encoded;
    desc_t   decoded;
    start_tests();
    vif.min_latency   = 150;
    vif.max_latency   = 150;
    vif.ready_percent = 100;
    vif.gap_percent   = 0;
    base_params(params);
    params[P_SHAPE] = SHAPE_DENSE;
    params[P_QP] = 4;
    params[P_BIT_DEPTH] = 10;
    params[P_CHROMA] = 2;
    params[P_QUANT] = 0;
    params[P_AMPLITUDE] = 0;
    params[P_TILE_COLS] = num_lanes;
    params[P_TILE_ROWS] = 1;
    params[P_BLOCKS] = THROUGHPUT_BLOCKS;
    make_frame(params, 1'b0, encoded);
    encoded[D_CTRL][5:4] = 2'(throughput_quant);
    clear_perf();
    $display("[tb] %0d tiles of %0d dense blocks, AXI latency %0d cycles", num_lanes,
             THROUGHPUT_BLOCKS, vif.min_latency);
    vif.read_armed = 1'b1;
    run_frame(encoded, 1'b0);
    vif.read_armed = 1'b0;
    report_reads();
    decode_of(encoded, decoded);
    run_frame(decoded, 1'b1);
    report_rates();
  endtask

  // Print the encode frame's read channel load and each lane's cycles with nothing landed
  function void report_reads();
    longint unsigned stored;
    longint unsigned span;
    real per_coefficient;
    stored = 0;
    for (int i = 0; i < num_lanes; i++) stored += vif.q_stored[i];
    span = vif.rd_last - vif.rd_first + 1;
    per_coefficient = ratio(vif.rd_beats * beat_bytes, stored);
    $display("[tb] read channel: %0d beats in %0d cycles of the encode frame, busy %.3f",
             vif.rd_beats, span, ratio(vif.rd_beats, span));
    $display("[tb] read channel while every lane counts: %0d beats in %0d cycles, busy %.3f, %.1f slots busy",
             vif.rd_span_beats, vif.rd_span_cycles, ratio(vif.rd_span_beats, vif.rd_span_cycles),
             ratio(vif.rd_span_slots, vif.rd_span_cycles));
    $display("[tb] read channel while a lane waits for data: %0d beats in %0d cycles, busy %.3f",
             vif.rd_wait_beats, vif.rd_wait_cycles, ratio(vif.rd_wait_beats, vif.rd_wait_cycles));
    $display("[tb] read bytes: %0d over %0d stored coefficients, %.3f a coefficient",
             vif.rd_beats * beat_bytes, stored, per_coefficient);
    $display("[tb] %0d lanes at %.1f coefficients a cycle need %.2f bytes a cycle, the bus carries %0d",
             num_lanes, TARGET_QUANT, per_coefficient * TARGET_QUANT * num_lanes, beat_bytes);
    $display("[tb] lane  counted  landing empty  reads out  no slot  no burst  waiting issue");
    for (int i = 0; i < num_lanes; i++) begin
      $display("[tb] %4d %8d %14d %10d %8d %9d %14d", i, vif.q_counted[i], vif.land_empty[i],
               vif.land_empty_out[i], vif.land_empty_no_slot[i], vif.land_empty_no_burst[i],
               vif.land_empty[i] - vif.land_empty_out[i] - vif.land_empty_no_slot[i] -
               vif.land_empty_no_burst[i]);
    end
  endfunction

  // Print both countings per lane and fail on any figure below its target
  function void report_rates();
    real figure[6];
    real target[3];
    string name[3];
    string line;
    int unsigned misses;
    target = '{TARGET_QUANT, TARGET_CODER, TARGET_DECODER};
    name = '{"quantizer", "coder", "decoder"};
    misses = 0;
    $display("[tb] targets: quantizer %.1f coefficients, coder %.1f bins, decoder %.1f bins a cycle",
             TARGET_QUANT, TARGET_CODER, TARGET_DECODER);
    $display("[tb] lane  quantizer counted eligible  coder counted eligible  decoder counted eligible");
    for (int i = 0; i < num_lanes; i++) begin
      figure[0] = ratio(vif.q_stored[i], vif.q_counted[i]);
      figure[1] = ratio(vif.q_stored[i], vif.q_cycles[i]);
      figure[2] = ratio(vif.c_bins[i], vif.c_counted[i]);
      figure[3] = ratio(vif.c_bins[i], vif.c_cycles[i]);
      figure[4] = ratio(vif.d_bins[i], vif.d_counted[i]);
      figure[5] = ratio(vif.d_bins[i], vif.d_cycles[i]);
      line = $sformatf("[tb] %4d", i);
      for (int k = 0; k < 6; k++) begin
        if (k % 2 == 0 && !vif.counted_present) line = {line, "         none"};
        else line = {line, $sformatf(" %12.3f", figure[k])};
      end
      for (int k = 0; k < 6; k++) begin
        if ((k % 2 == 1 || vif.counted_present) && figure[k] < target[k/2]) begin
          line = {line, "  ", name[k/2], (k % 2 == 1) ? " eligible" : " counted", " missed"};
          misses++;
        end
      end
      $display("%s", line);
      if (vif.q_stored[i] == 0 || vif.c_bins[i] == 0 || vif.d_bins[i] == 0) begin
        fail($sformatf("lane %0d did no work, so not every lane was busy", i));
      end
    end
    if (!vif.counted_present) begin
      fail({"the design has no perf_q_counted, perf_c_counted or perf_d_counted, ",
            "so the rates with starvation counted cannot be measured"});
    end
    if (misses != 0) fail($sformatf("%0d lane figures are below their targets", misses));
  endfunction

  function real ratio(longint unsigned count, longint unsigned span);
    return (span == 0) ? 0.0 : real'(count) / real'(span);
  endfunction

  function void clear_perf();
    for (int i = 0; i < num_lanes; i++) begin
      vif.q_coefs[i]   = 0;
      vif.q_cycles[i]  = 0;
      vif.q_stored[i]  = 0;
      vif.q_counted[i] = 0;
      vif.c_bins[i]    = 0;
      vif.c_cycles[i]  = 0;
      vif.c_counted[i] = 0;
      vif.d_bins[i]    = 0;
      vif.d_cycles[i]  = 0;
      vif.d_counted[i] = 0;
      vif.q_first[i]   = 0;
      vif.q_last[i]    = 0;
      vif.c_kind_bins[i] = '{default: 0};
      vif.c_term_bins[i] = 0;
      vif.c_packets[i] = 0;
      vif.land_empty[i] = 0;
      vif.land_empty_out[i] = 0;
      vif.land_empty_no_slot[i] = 0;
      vif.land_empty_no_burst[i] = 0;
    end
    vif.rd_beats = 0;
    vif.rd_first = 0;
    vif.rd_last = 0;
    vif.rd_span_cycles = 0;
    vif.rd_span_beats = 0;
    vif.rd_span_slots = 0;
    vif.rd_wait_cycles = 0;
    vif.rd_wait_beats = 0;
  endfunction

  `include "scp_tb_tests_rate.svh"
  `include "scp_tb_tests_gaps.svh"
  `include "scp_tb_tests_faults.svh"
`include "scp_tb_tests_tcq.svh"
  `include "scp_tb_tests_map.svh"
  `include "scp_tb_tests_reset.svh"
  `include "scp_tb_tests_cover.svh"
  `include "scp_tb_tests_slice.svh"
  `include "scp_tb_tests_edges.svh"
  `include "scp_tb_tests_ts.svh"
  `include "scp_tb_tests_lossless.svh"
  `include "scp_tb_tests_lag.svh"
  `include "scp_tb_tests_caps.svh"
  `include "scp_tb_tests_lossless_rate.svh"
  `include "scp_tb_tests_rule.svh"
  `include "scp_tb_tests_read_errors.svh"
  `include "scp_tb_tests_error_order.svh"
  `include "scp_tb_tests_rtl_faults.svh"
  `include "scp_tb_tests_error_sweep.svh"

  task run_test(string name);
    case (name)
      "smoke": test_smoke();
      "enc_frames": test_frames(1'b0, 2);
      "enc_cases": test_enc_cases();
      "enc_sweep": test_enc_sweep();
      "enc_rate": test_enc_rate();
      "dec_cases": test_dec_cases();
      "dec_frames": test_frames(1'b1, 2);
      "enc_dec": test_enc_dec();
      "dec_setup": test_dec_setup();
      "dec_corrupt": test_dec_corrupt();
      "desc_errors": test_desc_errors();
      "ring": test_ring();
      "busy_bank": test_busy_bank();
      "reset_mid": test_reset_mid();
      "reset_sweep": test_reset_sweep();
      "dec_axi_errors": test_dec_axi_errors();
      "apb_reset": test_apb_reset();
      "axi_errors": test_axi_errors();
      "throughput": test_throughput();
      "rate_escape_first": test_rate_escape_first();
      "rate_escape_mid": test_rate_escape_mid();
      "rate_cap_edge": test_rate_cap_edge();
      "rate_high_water": test_rate_high_water();
      "rate_on_track": test_rate_on_track();
      "tile_write_error": test_tile_write_error();
      "escape_read_error": test_escape_read_error();
      "tile_start_read_error": test_tile_start_read_error();
      "enc_copy_read_error": test_enc_copy_read_error();
      "rate_qp_max": test_rate_qp_max();
      "rate_qp_min": test_rate_qp_min();
      "rate_random": test_rate_random();
      "rate_example": test_rate_example();
      "rate_example_full": test_rate_example_full();
      "enc_setup": test_enc_setup();
      "dec_tile_start": test_dec_tile_start();
      "enc_tcq_frames": test_enc_tcq_frames();
      "enc_tcq_sweep": test_enc_tcq_sweep(0);
      "enc_tcq_sweep_shapes": test_enc_tcq_sweep(1);
      "enc_tcq_sweep_qps": test_enc_tcq_sweep(2);
      "enc_tcq_sweep_depth16": test_enc_tcq_sweep(3);
      "enc_tcq_sweep_cases": test_enc_tcq_sweep(4);
      "enc_tcq_dec": test_enc_tcq_dec();
      "enc_tcq_rate": test_enc_tcq_rate();
      "throughput_tcq": test_throughput_tcq();
      "enc_map_wrap": test_enc_map_wrap();
      "dec_stream_errors": test_dec_stream_errors();
      "dec_byte_count": test_dec_byte_count();
      "dec_index_unaligned": test_dec_index_unaligned();
      "dec_escape_byte_count": test_dec_escape_byte_count();
      "reg_races": test_reg_races();
      "reg_w1c_race": test_reg_w1c_race();
      "enc_fast_blocks": test_enc_fast_blocks();
      "report_together": test_report_together();
      "dec_shape_overrun": test_dec_shape_overrun();
      "dec_abort_in_flight": test_dec_abort_in_flight();
      "throughput_small": test_throughput_small();
      "ts_enc_frames": test_ts_enc_frames();
      "ts_enc_dec": test_ts_enc_dec();
      "ts_dec_frames": test_ts_dec_frames();
      "ts_dec_crafted": test_ts_dec_crafted();
      "ts_shapes": test_ts_shapes();
      "ts_budget_mid": test_ts_budget_mid();
      "ts_depth15": test_ts_depth15();
      "ts_desc_errors": test_ts_desc_errors();
      "ts_bad_header": test_ts_bad_header();
      "ts_left_neighbour": test_ts_left_neighbour();
      "ts_dec_version": test_ts_dec_version();
      "ts_busy_bank": test_ts_busy_bank();
      "ts_reset_mid": test_ts_reset_mid();
      "ts_dec_corrupt": test_ts_dec_corrupt();
      "ts_throughput": test_ts_throughput();
      "ts_dec_bin_rate": test_ts_dec_bin_rate();
      "ts_title_card": test_ts_title_card();
      "ts_escape": test_ts_escape();
      "ll_shapes": test_ll_shapes();
      "ll_full_depth": test_ll_full_depth();
      "ll_rice_escape": test_ll_rice_escape();
      "ll_refused": test_ll_refused();
      "ll_bad_block": test_ll_bad_block();
      "ll_cap_table_bad": test_ll_cap_table_bad();
      "ll_caps_lossy": test_ll_caps_lossy();
      "ll_reencode": test_ll_reencode();
      "ll_back_to_back": test_ll_back_to_back();
      "ll_reset_mid": test_ll_reset_mid();
      "ll_dec_corrupt": test_ll_dec_corrupt();
      "lag_cap_edge": test_lag_cap_edge();
      "lag_cap_wait": test_lag_cap_wait();
      "lag_rate_mixed": test_lag_rate_mixed();
      "ts_tcq_rate": test_ts_tcq_rate();
      "cap_table_lossy": test_cap_table_lossy();
      "cap_table_bad": test_cap_table_bad();
      "ll_fallback": test_ll_fallback();
      "ll_lossy_escape": test_ll_lossy_escape();
      "ll_uneven": test_ll_uneven();
      "ll_degrade": test_ll_degrade();
      "throughput_lossless": test_throughput_lossless();
      "ll_cap_share": test_ll_cap_share();
      "ts_title_qp": test_ts_title_qp();
      "ll_cap_edge": test_ll_cap_edge();
      "rate_reserve_edge": test_rate_reserve_edge();
      "rate_qp4_margin": test_rate_qp4_margin();
      "cap_read_error": test_cap_read_error();
      "dec_read_error_timing": test_dec_read_error_timing();
      "dec_error_order": test_dec_error_order();
      "table_write_reset": test_table_write_reset();
      "record_write_error": test_record_write_error();
      "dec_error_sweep": test_dec_error_sweep();
      default: $fatal(1, "TEST FAILED %s seed %0d: no such test", name, seed);
    endcase
  endtask

endclass
