// Directed tests for decode errors, register races and small blocks

  localparam int unsigned TILE_DECODE_ERR = 32'h08;
  localparam int unsigned STREAM_CAP_OFFSET = 28;

  // Substreams written by hand, one per tile
  typedef enum int {
    CRAFT_KEEP,
    CRAFT_LEVEL_OVER,
    CRAFT_LEVEL_POSITIVE_LIMIT,
    CRAFT_RICE_ONES,
    CRAFT_QP_PREFIX,
    CRAFT_QP_RANGE,
    CRAFT_SHORT_TILE,
    CRAFT_LEVEL_NEGATIVE_LIMIT,
    CRAFT_EXTRA_BLOCK,
    CRAFT_FEWER_BLOCKS,
    CRAFT_ESCAPE_SHORT,
    CRAFT_ESCAPE_LONG
  } craft_e;

  localparam int unsigned CRAFT_TILES = 12;

  // Estimates of the contexts used so far in the substream being written
  int unsigned craft_p0[int];
  int unsigned craft_p1[int];
  int craft_bank;

  function void craft_start(int bank);
    craft_p0.delete();
    craft_p1.delete();
    craft_bank = bank;
    scp_model_coder_reset();
  endfunction

  // Code a context bin and update both estimates as the coding specification gives
  function void craft_ctx(int ctx, bit bin);
    int unsigned word;
    int unsigned shift0;
    int unsigned shift1;
    word = scp_model_table_word(craft_bank, ctx);
    if (!craft_p0.exists(ctx)) begin
      craft_p0[ctx] = word & 32'h7FFF;
      craft_p1[ctx] = word & 32'h7FFF;
    end
    scp_model_coder_ctx(int'((craft_p0[ctx] + craft_p1[ctx]) >> 1), int'(bin));
    shift0 = (word >> 16) & 32'hF;
    shift1 = (word >> 20) & 32'hF;
    craft_p0[ctx] = craft_p0[ctx] - (craft_p0[ctx] >> shift0) + (bin ? (32767 >> shift0) : 0);
    craft_p1[ctx] = craft_p1[ctx] - (craft_p1[ctx] >> shift1) + (bin ? (32767 >> shift1) : 0);
  endfunction

  function void craft_bits(int unsigned value, int count);
    for (int b = count - 1; b >= 0; b--) scp_model_coder_bypass(int'((value >> b) & 1));
  endfunction

  function void craft_ones(int count);
    repeat (count) scp_model_coder_bypass(1);
  endfunction

  function void craft_eg(int unsigned value, int k);
    while (value >= (32'd1 << k)) begin
      scp_model_coder_bypass(1);
      value -= 32'd1 << k;
      k++;
    end
    scp_model_coder_bypass(0);
    craft_bits(value, k);
  endfunction

  // Block header of a 4x4 luma block up to its coded-block flag
  function void craft_header(int qp_delta, bit coded);
    scp_model_coder_term(0);
    craft_ctx(CTX_ROW_START, 1'b0);
    craft_bits(0, 8);
    craft_ctx(CTX_QP_DELTA, qp_delta != 0);
    if (qp_delta != 0) begin
      scp_model_coder_bypass(qp_delta < 0);
      craft_eg((qp_delta < 0) ? -qp_delta - 1 : qp_delta - 1, 0);
    end
    craft_ctx(CTX_CBF, coded);
  endfunction

  // One level of 4 or more at the block's first position, which is then the last position. Its
  // template is empty, so the remainder takes Rice parameter 0. A nonzero rice_ones replaces the
  // remainder by six prefix ones and that many Exp-Golomb ones.
  function void craft_level(int unsigned magnitude, bit negative, int rice_ones);
    int unsigned remainder;
    craft_ctx(CTX_LAST_X, 1'b0);
    craft_ctx(CTX_LAST_Y, 1'b0);
    craft_ctx(CTX_GT1, 1'b1);
    craft_ctx(CTX_PAR, (magnitude - 2) & 1);
    craft_ctx(CTX_GT3, 1'b1);
    if (rice_ones != 0) begin
      craft_ones(6 + rice_ones);
      return;
    end
    remainder = (magnitude - 4) >> 1;
    if (remainder < 6) begin
      craft_ones(remainder);
      scp_model_coder_bypass(0);
    end else begin
      craft_ones(6);
      craft_eg(remainder - 6, 1);
    end
    scp_model_coder_bypass(negative);
  endfunction

  function void craft_finish(bit end_tile, ref byte unsigned data[$]);
    if (end_tile) scp_model_coder_term(1);
    scp_model_coder_flush();
    data.delete();
    for (int i = 0; i < scp_model_coder_bytes(); i++) data.push_back(8'(scp_model_coder_byte(i)));
    repeat (16) data.push_back(8'h00);
  endfunction

  // Substream of one kind for a tile whose index gives two 4x4 blocks. The decoder takes the
  // block count from the index, so a short substream is read as a tail escape, not an error.
  function void craft_substream(craft_e kind, int bank, int start_qp, ref byte unsigned data[$]);
    craft_start(bank);
    case (kind)
      CRAFT_LEVEL_OVER: begin
        craft_header(0, 1'b1);
        craft_level(32769, 1'b0, 0);
      end
      CRAFT_LEVEL_POSITIVE_LIMIT: begin
        craft_header(0, 1'b1);
        craft_level(32768, 1'b0, 0);
      end
      CRAFT_RICE_ONES: begin
        craft_header(0, 1'b1);
        craft_level(32768, 1'b0, 15);
      end
      CRAFT_QP_PREFIX: begin
        scp_model_coder_term(0);
        craft_ctx(CTX_ROW_START, 1'b0);
        craft_bits(0, 8);
        craft_ctx(CTX_QP_DELTA, 1'b1);
        scp_model_coder_bypass(0);
        craft_ones(6);
      end
      CRAFT_QP_RANGE: begin
        craft_header(64 - start_qp, 1'b0);
      end
      CRAFT_SHORT_TILE, CRAFT_EXTRA_BLOCK: begin
        craft_header(0, 1'b0);
        craft_header(0, 1'b0);
      end
      CRAFT_FEWER_BLOCKS: begin
        craft_header(0, 1'b0);
      end
      CRAFT_LEVEL_NEGATIVE_LIMIT: begin
        craft_header(1, 1'b1);
        craft_level(32768, 1'b1, 0);
        craft_header(0, 1'b0);
      end
      default: ;
    endcase
    craft_finish(kind inside {CRAFT_SHORT_TILE, CRAFT_LEVEL_NEGATIVE_LIMIT, CRAFT_EXTRA_BLOCK,
                              CRAFT_FEWER_BLOCKS}, data);
  endfunction

  function string craft_name(craft_e kind);
    case (kind)
      CRAFT_LEVEL_OVER: return "level 32769";
      CRAFT_LEVEL_POSITIVE_LIMIT: return "level +32768";
      CRAFT_RICE_ONES: return "Rice escape with 15 Exp-Golomb ones";
      CRAFT_QP_PREFIX: return "QP change prefix of 6 ones";
      CRAFT_QP_RANGE: return "block QP 64";
      CRAFT_SHORT_TILE: return "decoded bytes one block short of the index";
      CRAFT_LEVEL_NEGATIVE_LIMIT: return "level -32768, legal";
      CRAFT_EXTRA_BLOCK: return "two blocks where the decoded bytes hold one";
      CRAFT_FEWER_BLOCKS: return "one block as counted, where the decoded bytes give two";
      CRAFT_ESCAPE_SHORT: return "tail escape ending one block short of the decoded bytes";
      CRAFT_ESCAPE_LONG: return "tail escape to an 8x8 block past the decoded bytes";
      default: return "as encoded";
    endcase
  endfunction

  // Decode frames whose tiles each hold one malformed substream, against the model
  task test_dec_stream_errors();
    params_t params;
    desc_t desc;
    longint unsigned stream;
    int unsigned cap;
    byte unsigned data[$];
    craft_e kinds[CRAFT_TILES];
    longint unsigned entry;
    int unsigned expected;
    start_tests();
    for (int f = 0; f < 2; f++) begin
      base_params(params);
      params[P_CHROMA] = 1 + f;
      params[P_QUANT] = rng.below(3);
      params[P_BANK] = f;
      params[P_QP] = rng.between(4, 50);
      params[P_TILE_COLS] = CRAFT_TILES;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 2;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 2;
      params[P_LH] = 2;
      make_frame(params, 1'b1, desc);
      stream = desc_addr(desc, D_STREAM_LO);
      cap = mem_read32(stream + STREAM_CAP_OFFSET);

      // Replace every substream but the first, in a different tile order each frame
      for (int t = 0; t < CRAFT_TILES; t++) kinds[t] = craft_e'(t);
      if (f == 1) begin
        for (int t = 1; t < CRAFT_TILES; t++) kinds[t] = craft_e'(CRAFT_TILES - t);
      end
      for (int t = 1; t < CRAFT_TILES; t++) begin
        craft_substream(kinds[t], params[P_BANK], params[P_QP], data);
        if (data.size() + 4 > cap) begin
          $fatal(1, "TEST FAILED %s seed %0d: %0d bytes do not fit a %0d-byte slot", test_name, seed,
                 data.size(), cap);
        end
        replace_substream(stream, t, data);

        // Index fields that disagree with the substream
        entry = stream + STREAM_INDEX_OFFSET + 32 * t;
        case (kinds[t])
          CRAFT_SHORT_TILE, CRAFT_ESCAPE_SHORT: begin
            poke32(entry + 12, mem_read32(entry + 12) + 40);
            desc[D_COEF_SIZE] = desc[D_COEF_SIZE] + 40;
          end
          CRAFT_EXTRA_BLOCK: poke32(entry + 12, mem_read32(entry + 12) - 40);
          CRAFT_FEWER_BLOCKS: poke32(entry + 8, 1);
          default: ;
        endcase
        $display("[tb] decode frame %0d tile %0d: %s, %0d bytes", f, t, craft_name(kinds[t]),
                 data.size());
      end

      // Statuses the decoder errors of the coding specification give
      void'(scp_model_expect(desc, 0));
      for (int t = 0; t < CRAFT_TILES; t++) begin
        expected = (kinds[t] inside {CRAFT_KEEP, CRAFT_LEVEL_NEGATIVE_LIMIT}) ? 0 : TILE_DECODE_ERR;
        expect_equal($sformatf("model tile %0d decode error (%s)", t, craft_name(kinds[t])),
                     longint'(scp_model_tile_result(t, T_STATUS) & TILE_DECODE_ERR), longint'(expected));
      end
      run_frame(desc, 1'b1);
    end
  endtask

  // Cycle-exact APB access. It drives its setup phase at the next clock edge, or gap edges
  // later, and returns at the negedge before the edge that completes it, so that the caller
  // must start the next access or release the bus at once.
  task apb_timed(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                 input int unsigned gap, output longint unsigned done, output logic [31:0] rdata,
                 output bit slverr);
    int unsigned waited;
    @(posedge vif.clk);
    if (gap != 0) begin
      vif.apb_psel <= 1'b0;
      vif.apb_penable <= 1'b0;
      repeat (gap) @(posedge vif.clk);
    end
    vif.apb_psel <= 1'b1;
    vif.apb_penable <= 1'b0;
    vif.apb_pwrite <= write;
    vif.apb_paddr <= addr;
    vif.apb_pwdata <= wdata;
    vif.apb_pstrb <= write ? 4'hF : 4'h0;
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
    done   = vif.cycles + 1;
    rdata  = vif.apb_prdata;
    slverr = vif.apb_pslverr;
  endtask

  task apb_release();
    @(posedge vif.clk);
    vif.apb_psel <= 1'b0;
    vif.apb_penable <= 1'b0;
  endtask

  // Write that completes at the given edge, or as soon after it as the bus allows
  task apb_write_at(input logic [12:0] addr, input logic [31:0] data, input longint unsigned edge_at,
                    output longint unsigned done, output bit slverr);
    longint unsigned first;
    logic [31:0] unused;
    first = vif.cycles + 1 + 3;
    apb_timed(1'b1, addr, data, (edge_at > first) ? int'(edge_at - first) : 0, done, unused, slverr);
  endtask

  // Encode frame refused by its budget, a cap under 64 bytes, which still writes its record
  task budget_error_desc(output desc_t desc);
    params_t params;
    base_params(params);
    params[P_TILE_COLS] = 2;
    params[P_BLOCKS] = 2;
    params[P_BUDGET] = 8 * (STREAM_HDR_BYTES + 2 * 63);
    make_frame(params, 1'b0, desc);
  endtask

  // Same descriptor in every slot of an empty ring, and memory with a fixed latency, so that
  // every frame takes the same number of cycles
  task fixed_timing_ring(output desc_t desc);
    vif.min_latency = 20;
    vif.max_latency = 20;
    vif.ready_percent = 100;
    vif.gap_percent = 0;
    budget_error_desc(desc);
    vif.submitted.push_back(desc_pack(desc));
    for (int s = 0; s < RING_DEPTH; s++) begin
      for (int w = 0; w < DESC_WORDS; w++) begin
        apb_write(REG_RING + 13'(RING_SLOT_BYTES * s + 4 * w), desc[w]);
      end
    end
  endtask

  task wait_complete_count(int unsigned target);
    logic [31:0] count;
    for (int poll = 0; poll < 4000; poll++) begin
      apb_read(REG_COMPLETE, count);
      if (count >= target) break;
    end
    expect_equal("COMPLETE", count, target);
    fw_complete = count;
  endtask

  // Interrupt level after each clock edge
  bit irq_after[longint unsigned];
  bit irq_watch;

  task watch_irq();
    irq_after.delete();
    irq_watch = 1'b1;
    fork
      while (irq_watch) begin
        @(negedge vif.clk);
        irq_after[vif.cycles] = vif.irq;
      end
    join_none
  endtask

  // First edge from the one given after which the interrupt shows the level
  function longint unsigned irq_edge(longint unsigned from, bit level);
    for (longint unsigned e = from; e < from + 20000; e++) begin
      if (irq_after.exists(e) && irq_after[e] == level) return e;
    end
    return 0;
  endfunction

  function void expect_frame_status(desc_t desc, int ring_index, logic [31:0] seen);
    void'(scp_model_expect(desc, ring_index));
    expect_equal("LAST_STATUS", seen[15:0], 16'(unsigned'(scp_model_result(R_FRAME_STATUS))));
  endfunction

  // Frame length from doorbell to the set of IRQ_STATUS[0], and the interrupt's delay after a
  // clear, both in edges
  int unsigned frame_edges;
  int unsigned irq_delay;

  task measure_frame(desc_t desc);
    longint unsigned doorbell;
    longint unsigned cleared;
    longint unsigned rise;
    longint unsigned fall;
    logic [31:0] unused;
    bit slverr;
    apb_write(REG_IRQ_ENABLE, 32'h1);
    apb_write(REG_IRQ_STATUS, 32'h7);
    watch_irq();
    apb_timed(1'b1, REG_DOORBELL, 32'h1, 0, doorbell, unused, slverr);
    apb_release();
    fw_prod = (fw_prod + 1) % 8;
    wait_complete_count(fw_complete + 1);
    rise = irq_edge(doorbell, 1'b1);
    @(negedge vif.clk);
    apb_timed(1'b1, REG_IRQ_STATUS, 32'h1, 0, cleared, unused, slverr);
    apb_release();
    repeat (8) @(negedge vif.clk);
    fall = irq_edge(cleared, 1'b0);
    irq_watch = 1'b0;
    if (rise == 0 || fall == 0) begin
      $fatal(1, "TEST FAILED %s seed %0d: frame-done interrupt not seen to rise and fall", test_name,
             seed);
    end
    irq_delay = int'(fall - cleared);
    frame_edges = int'(rise - doorbell) - irq_delay;
    $display("[tb] frame done %0d edges after its doorbell, interrupt %0d edges after the status",
             frame_edges, irq_delay);
    apb_write(REG_IRQ_STATUS, 32'h7);
  endtask

  // A W1C of IRQ_STATUS[0] swept across the edge at which a frame sets it. The set edge is read
  // back from the interrupt, so a frame that ends a few cycles early or late is still judged.
  task race_w1c();
    desc_t desc;
    longint unsigned doorbell;
    longint unsigned cleared;
    longint unsigned rise;
    longint unsigned set_edge;
    longint unsigned applied;
    logic [31:0] unused;
    logic [31:0] status;
    bit slverr;
    bit expected;
    int unsigned same_edge;
    fixed_timing_ring(desc);
    measure_frame(desc);
    apb_write(REG_IRQ_ENABLE, 32'h1);
    same_edge = 0;
    for (int k = -4; k <= 4; k++) begin
      watch_irq();
      @(negedge vif.clk);
      apb_timed(1'b1, REG_DOORBELL, 32'h1, 0, doorbell, unused, slverr);
      apb_write_at(REG_IRQ_STATUS, 32'h1, doorbell + frame_edges + k, cleared, slverr);
      apb_release();
      fw_prod = (fw_prod + 1) % 8;
      wait_complete_count(fw_complete + 1);
      repeat (4) @(negedge vif.clk);
      irq_watch = 1'b0;
      rise = irq_edge(doorbell, 1'b1);
      if (rise == 0) begin
        fail($sformatf("frame-done interrupt lost with a W1C at edge %0d", cleared));
      end else begin
        // A write takes effect one edge before the edge that completes it, at the end of
        // the access phase's first cycle, because every register access has one wait state
        set_edge = rise - irq_delay;
        applied = cleared - 1;
        expected = (applied <= set_edge);
        if (applied == set_edge) same_edge++;
        $display("[tb] W1C completed at edge %0d, applied at %0d, set at edge %0d: IRQ_STATUS[0] expected %0d",
                 cleared, applied, set_edge, expected);
        apb_read(REG_IRQ_STATUS, status);
        if (status[0] != expected) begin
          for (longint unsigned e = set_edge - 2; e <= cleared + 3; e++) begin
            $display("[tb]   edge %0d: irq_o %0d%s", e, irq_after[e], (e == cleared) ? ", W1C" : "");
          end
        end
        expect_equal($sformatf("IRQ_STATUS[0] after a W1C applied %0d edges from its set",
                               int'(applied) - int'(set_edge)), status[0], expected);
      end
      apb_read(REG_LAST_STATUS, status);
      expect_frame_status(desc, 0, status);
      apb_write(REG_IRQ_STATUS, 32'h7);
    end
    $display("[tb] %0d of 9 clears met their set in the same edge", same_edge);
    apb_write(REG_IRQ_ENABLE, 32'h7);
  endtask

  task budget_error_desc_timing();
    desc_t desc;
    fixed_timing_ring(desc);
    measure_frame(desc);
    apb_write(REG_IRQ_ENABLE, 32'h7);
  endtask

  // A third doorbell swept across the edge at which the engine takes the second descriptor,
  // after the first frame ends
  task race_doorbell();
    desc_t desc;
    longint unsigned first;
    longint unsigned second;
    longint unsigned third;
    logic [31:0] unused;
    logic [31:0] status;
    bit slverr;
    fixed_timing_ring(desc);
    for (int k = -3; k <= 6; k++) begin
      @(negedge vif.clk);
      apb_timed(1'b1, REG_DOORBELL, 32'h1, 0, first, unused, slverr);
      apb_timed(1'b1, REG_DOORBELL, 32'h1, 0, second, unused, slverr);
      if (slverr) fail("second doorbell refused on a ring with one descriptor pending");
      apb_write_at(REG_DOORBELL, 32'h1, first + frame_edges + k, third, slverr);
      apb_release();
      if (slverr) fail("third doorbell refused on a ring with at most two descriptors pending");
      fw_prod = (fw_prod + 3) % 8;
      wait_complete_count(fw_complete + 3);
      apb_read_check(REG_RING_PROD, fw_prod);
      apb_read_check(REG_RING_CONS, fw_prod);
      apb_read(REG_LAST_STATUS, status);
      expect_frame_status(desc, int'((fw_prod + 7) % 8), status);
    end
    $display("[tb] third doorbell swept from 3 edges before the first frame's end to 6 after");
    apb_write(REG_IRQ_STATUS, 32'h7);
  endtask

  // Table reads, each timed, while the lanes copy the frame's table at every tile start
  task race_table_reads(bit decode);
    params_t params;
    desc_t desc;
    int index;
    int bank;
    int entry;
    int reads;
    int unsigned waits;
    int unsigned longest;
    longint unsigned done;
    longint unsigned start;
    logic [31:0] data;
    bit slverr;
    int mismatches;
    base_params(params);
    params[P_BANK] = decode;
    params[P_TILE_COLS] = 8;
    params[P_TILE_ROWS] = 2;
    params[P_BLOCKS] = 2;
    make_frame(params, decode, desc);
    fw_submit(desc, index);
    print_frame(decode ? "decode" : "encode", desc, index);
    reads = 0;
    longest = 0;
    @(negedge vif.clk);
    while (!vif.irq && reads < 20000) begin
      bank  = rng.chance(75) ? params[P_BANK] : 1 - params[P_BANK];
      entry = rng.below(TABLE_ENTRIES);
      start = vif.cycles + 1;
      apb_timed(1'b0, ((bank == 0) ? REG_TABLE0 : REG_TABLE1) + 13'(4 * entry), '0, 0, done, data,
                slverr);
      apb_release();
      @(negedge vif.clk);
      waits = int'(done - start) - 2;
      if (waits > longest) longest = waits;
      if (slverr) fail($sformatf("table %0d entry %0d read: PSLVERR", bank, entry));
      expect_equal($sformatf("table %0d entry %0d", bank, entry), data, scp_model_table_word(bank, entry));
      reads++;
    end
    $display("[tb] %0d table reads during the frame, at most %0d wait states", reads, longest);
    fw_wait_complete(fw_complete + 1);
    mismatches = check_frame(desc, index, decode);
    if (mismatches != 0) fail($sformatf("frame at ring %0d: %0d mismatches", index, mismatches));
    check_last_registers(decode);
  endtask

  task test_reg_w1c_race();
    start_tests();
    $display("[tb] W1C in the edges around an interrupt set");
    race_w1c();
    test_smoke_frame();
  endtask

  task test_reg_races();
    start_tests();
    budget_error_desc_timing();
    $display("[tb] doorbells around the edge the engine takes a slot");
    race_doorbell();
    vif.min_latency = 1;
    vif.max_latency = 150;
    vif.ready_percent = 70;
    vif.gap_percent = 20;
    $display("[tb] table reads during table copies");
    race_table_reads(1'b0);
    race_table_reads(1'b1);
    test_smoke_frame();
  endtask

  // Small blocks back to back from fast memory, so that blocks retire faster than the rate
  // control decides and the trellis traces a block back while the levels of the one before leave
  task test_enc_fast_blocks();
    params_t params;
    desc_t desc;
    start_tests();
    vif.min_latency = 1;
    vif.max_latency = 8;
    vif.ready_percent = 100;
    vif.gap_percent = 0;
    for (int f = 0; f < 7; f++) begin
      base_params(params);
      params[P_QUANT] = (f < 2 || f == 6) ? 0 : QUANT_TCQ;
      params[P_QP] = (f == 0 || f == 6) ? 63 : (f == 5) ? rng.between(0, 4) : rng.between(4, 24);
      params[P_TILE_COLS] = (f == 6) ? 1 : num_lanes;
      params[P_BLOCKS] = (f < 2) ? 48 : (f == 6) ? 64 : 16;
      params[P_ROW_EVERY] = 1;
      params[P_SHAPE] = (f == 4) ? SHAPE_DENSE : SHAPE_FIXED;
      params[P_LW] = 2;
      params[P_LH] = 2 + (f == 3);
      params[P_AMPLITUDE] = (f == 0 || f == 6) ? 1 : (f == 5) ? 600 : 0;
      make_frame(params, 1'b0, desc);

      // A dense frame is made for the uniform quantizer, so TCQ is set in the descriptor
      if (f == 4) desc[D_CTRL][5:4] = 2'(QUANT_TCQ);
      $display("[tb] fast blocks %0d: quantizer %0d, QP %0d, %0d tiles of %0d blocks", f,
               desc[D_CTRL][5:4], params[P_QP], params[P_TILE_COLS], params[P_BLOCKS]);
      run_frame(desc, 1'b0);
    end
  endtask

  // Index fields of the byte-count tiles: decoded bytes added, and whether the substream is
  // replaced by a bare end of tile with no blocks
  localparam int unsigned BYTE_COUNT_TILES = 8;
  localparam int unsigned BYTE_COUNT_EXTRA[BYTE_COUNT_TILES] = '{0, 40, 8, 32'h10000, 40, 0, 16, 0};
  localparam bit BYTE_COUNT_EMPTY[BYTE_COUNT_TILES] = '{0, 0, 0, 0, 1, 1, 1, 0};

  // Decode frame of tiles with two 4x4 blocks each
  task byte_count_frame(int bank, output params_t params, output desc_t desc);
    base_params(params);
    params[P_QUANT] = rng.below(3);
    params[P_BANK] = bank;
    params[P_QP] = rng.between(4, 50);
    params[P_TILE_COLS] = BYTE_COUNT_TILES;
    params[P_TILE_ROWS] = 1;
    params[P_BLOCKS] = 2;
    params[P_SHAPE] = SHAPE_FIXED;
    params[P_LW] = 2;
    params[P_LH] = 2;
    make_frame(params, 1'b1, desc);
  endtask

  // Add to a tile's decoded bytes in the index, and as much to the coefficient buffer
  function void add_decoded_bytes(ref desc_t desc, input int tile, input int unsigned extra);
    longint unsigned entry;
    entry = desc_addr(desc, D_STREAM_LO) + STREAM_INDEX_OFFSET + 32 * tile;
    poke32(entry + 12, mem_read32(entry + 12) + extra);
    desc[D_COEF_SIZE] = desc[D_COEF_SIZE] + extra;
  endfunction

  // Decode tiles whose index gives more decoded bytes than their blocks fill, with nothing else
  // wrong, so that each ends normally and only its byte count disagrees. The extra bytes are
  // multiples of 8, so that every later tile starts on a word.
  task test_dec_byte_count();
    params_t params;
    desc_t desc;
    longint unsigned stream;
    longint unsigned entry;
    byte unsigned data[$];
    int unsigned expected;
    start_tests();
    for (int f = 0; f < 2; f++) begin
      byte_count_frame(f, params, desc);
      stream = desc_addr(desc, D_STREAM_LO);
      for (int t = 0; t < int'(BYTE_COUNT_TILES); t++) begin
        entry = stream + STREAM_INDEX_OFFSET + 32 * t;

        // Substream of the end-of-tile bin alone
        if (BYTE_COUNT_EMPTY[t]) begin
          craft_start(params[P_BANK]);
          craft_finish(1'b1, data);
          replace_substream(stream, t, data);
          poke32(entry + 8, 0);
          poke32(entry + 12, 0);
        end
        add_decoded_bytes(desc, t, BYTE_COUNT_EXTRA[t]);
        $display("[tb] decode frame %0d tile %0d: %0d blocks, %0d decoded bytes in the index, %0d too many", f,
                 t, mem_read32(entry + 8), mem_read32(entry + 12), BYTE_COUNT_EXTRA[t]);
      end

      // Statuses the decoder errors of the coding specification give
      void'(scp_model_expect(desc, 0));
      for (int t = 0; t < int'(BYTE_COUNT_TILES); t++) begin
        expected = (BYTE_COUNT_EXTRA[t] != 0) ? TILE_DECODE_ERR : 0;
        expect_equal($sformatf("model tile %0d decode error", t),
                     longint'(scp_model_tile_result(t, T_STATUS) & TILE_DECODE_ERR), longint'(expected));
        expect_equal($sformatf("model tile %0d blocks", t), longint'(scp_model_tile_result(t, T_BLOCKS)),
                     BYTE_COUNT_EMPTY[t] ? 0 : 2);
      end
      run_frame(desc, 1'b1);
    end
  endtask

  // Decode frame in which one tile's decoded bytes in the index are 2 too many, which is not a
  // multiple of 8, so that setup must refuse the frame before any tile runs
  task test_dec_index_unaligned();
    params_t params;
    desc_t desc;
    logic [31:0] status;
    start_tests();
    byte_count_frame(0, params, desc);
    add_decoded_bytes(desc, 1, 2);
    $display("[tb] decode tile 1: 2 decoded bytes too many in the index, not a multiple of 8");

    // Take the refusal and its code from the model
    void'(scp_model_expect(desc, 0));
    expect_equal("model setup check error",
                 (scp_model_result(R_FRAME_STATUS) >> FS_SETUP_CHECK_ERR) & 1, 1);
    expect_equal("model check code", scp_model_result(R_CHECK_CODE), CHK_FIELD_RANGE);
    expect_equal("model tiles run", scp_model_result(R_TILES), 0);

    // Compare memory with the model, which writes the record alone
    run_frame(desc, 1'b1);
    apb_read(REG_STATUS, status);
    expect_equal("STATUS check code", status[5:2], scp_model_result(R_CHECK_CODE));
    $display("[tb] setup refused the frame with check code %0d, nothing written to the tiles",
             status[5:2]);
  endtask

  // Decode a tile that ends through the tail escape with 8 decoded bytes too many in its index.
  // The per-block size check passes every raw block, so the count is compared only after the
  // last raw block is written.
  task test_dec_escape_byte_count();
    localparam int Tile = 1;
    params_t params;
    desc_t desc;
    desc_t decoded;
    int unsigned cap;
    int unsigned limit;
    int first;
    int unsigned expected;
    longint unsigned record;
    rate_options(1'b1);
    start_tests();
    rate_params(params, 64, 3, rng.between(10, 40));
    rate_make(params, desc);

    // Raise the cap from the smallest one until the tile codes blocks before its escape
    limit = int'(need_bytes(desc));
    cap = 0;
    first = -1;
    for (int unsigned trial = smallest_cap(desc); trial < limit && first <= 0; trial += 32) begin
      desc_set_budget(desc, budget_for_cap(desc, trial));
      void'(scp_model_expect(desc, 0));
      if (first_escape(Tile) < 0) break;
      cap = trial;
      first = first_escape(Tile);
    end
    if (first < 0) $fatal(1, "TEST FAILED %s: tile %0d does not escape", test_name, Tile);
    desc_set_budget(desc, budget_for_cap(desc, cap));
    $display("[tb] cap %0d bytes: tile %0d escapes at block %0d of %0d", cap, Tile, first,
             params[P_BLOCKS]);
    rate_frame(desc, 1'b0);

    // Decode the stream with the tile's decoded bytes raised by one word
    decode_of(desc, decoded);
    add_decoded_bytes(decoded, Tile, 8);
    $display("[tb] decoding the stream with 8 decoded bytes too many for tile %0d", Tile);
    void'(scp_model_expect(decoded, 0));
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      expected = (t == Tile) ? TILE_DECODE_ERR : 0;
      expect_equal($sformatf("model tile %0d decode error", t),
                   scp_model_tile_result(t, T_STATUS) & TILE_DECODE_ERR, expected);
    end
    expect_equal("model tile escape", scp_model_tile_result(Tile, T_STATUS) & TILE_ESCAPED,
                 TILE_ESCAPED);
    expect_equal("model tile blocks", scp_model_tile_result(Tile, T_BLOCKS), params[P_BLOCKS]);
    run_frame(decoded, 1'b1);

    // Status of each tile in the record
    record = desc_addr(decoded, D_RECORD_LO);
    for (int t = 0; t < int'(desc_tiles(desc)); t++) begin
      expect_equal($sformatf("record tile %0d status", t),
                   mem_read8(record + REC_TILES + 8 * t + 5), scp_model_tile_result(t, T_STATUS));
    end
  endtask
