// Trellis quantizer tests

  localparam int unsigned P_WEIGHT = 31;
  localparam int QUANT_TCQ = 2;

  // Quantizer of the throughput test's frames
  int throughput_quant = 0;

  int tcq_cases[4] = '{CASE_CLAMP, CASE_BUDGET, CASE_DEQ_CLIP, CASE_ESCAPE};

  // Queue a frame and run the batch when the ring is full
  task queue_frame(input params_t params, ref desc_t descs[$], ref bit decodes[$]);
    desc_t desc;
    make_frame(params, 1'b0, desc);
    descs.push_back(desc);
    decodes.push_back(1'b0);
    if (descs.size() == RING_DEPTH) begin
      run_batch(descs, decodes);
      descs.delete();
      decodes.delete();
    end
  endtask

  task flush_frames(ref desc_t descs[$], ref bit decodes[$]);
    if (descs.size() != 0) run_batch(descs, decodes);
    descs.delete();
    decodes.delete();
  endtask

  // Scaling weights: 0 lists off, 1 random, 2 every weight 1, 3 every weight 255
  function void set_weights(ref params_t params, input int kind);
    params[P_SCALING] = (kind != 0);
    params[P_WEIGHT] = (kind == 2) ? 1 : (kind == 3) ? 255 : 0;
  endfunction

  function void tcq_params(ref params_t params);
    random_params(params, 1'b0);
    params[P_QUANT] = QUANT_TCQ;
    set_weights(params, rng.below(4));
  endfunction

  // Random TCQ frames, then tiles enough to give every lane several in turn
  task test_enc_tcq_frames();
    params_t params;
    desc_t descs[$];
    bit decodes[$];
    start_tests();
    for (int b = 0; b < 2 * RING_DEPTH; b++) begin
      tcq_params(params);
      $display("[tb] TCQ frame %0d: depth %0d, QP %0d, chroma %0d, %0d tiles of %0d blocks", b,
               params[P_BIT_DEPTH], params[P_QP], params[P_CHROMA],
               params[P_TILE_COLS] * params[P_TILE_ROWS], params[P_BLOCKS]);
      queue_frame(params, descs, decodes);
    end
    flush_frames(descs, decodes);

    // Tiles follow each other on a lane, so a shadow carried over would show
    for (int f = 0; f < 2; f++) begin
      tcq_params(params);
      params[P_CHROMA] = 2 + f;
      params[P_TILE_COLS] = 4;
      params[P_TILE_ROWS] = 4;
      params[P_BLOCKS] = 9;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 2 + f;
      params[P_LH] = 2;
      $display("[tb] TCQ frame of 16 tiles, %0d blocks each, chroma %0d", params[P_BLOCKS],
               params[P_CHROMA]);
      queue_frame(params, descs, decodes);
    end
    flush_frames(descs, decodes);
  endtask

  // Shapes, bit depths, every QP, chroma formats and scaling weights. Part 0 runs the four
  // sections in turn, and parts 1 to 4 run one each, so that the regression can run them side
  // by side.
  task test_enc_tcq_sweep(input int part);
    params_t params;
    desc_t descs[$];
    bit decodes[$];
    start_tests();

    // Every block shape, five blocks so that one rates from a merged shadow
    for (int lw = 2; lw <= 6 && part inside {0, 1}; lw++) begin
      for (int lh = 2; lh <= 6; lh++) begin
        tcq_params(params);
        params[P_SHAPE] = SHAPE_FIXED;
        params[P_LW] = lw;
        params[P_LH] = lh;
        params[P_TILE_COLS] = 1;
        params[P_TILE_ROWS] = 1;
        params[P_BLOCKS] = 5;
        $display("[tb] TCQ block shape %0dx%0d", 1 << lw, 1 << lh);
        queue_frame(params, descs, decodes);
      end
    end
    flush_frames(descs, decodes);

    // QP 0 to 63 with bit depth, chroma format and weights turning over
    for (int qp = 0; qp < 64 && part inside {0, 2}; qp++) begin
      tcq_params(params);
      params[P_QP] = qp;
      params[P_BIT_DEPTH] = 8 + qp % 9;
      params[P_CHROMA] = qp % 4;
      set_weights(params, (qp / 4) % 4);
      params[P_TILE_COLS] = 1;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 3;
      $display("[tb] TCQ QP %0d, depth %0d, chroma %0d, scaling %0d, weight %0d", qp,
               params[P_BIT_DEPTH], params[P_CHROMA], params[P_SCALING], params[P_WEIGHT]);
      queue_frame(params, descs, decodes);
    end
    flush_frames(descs, decodes);

    // The widest shift and the smallest Lambda: 64-wide blocks at depth 16 and QP 0 to 4
    for (int qp = 0; qp <= 4 && part inside {0, 3}; qp++) begin
      tcq_params(params);
      params[P_QP] = qp;
      params[P_BIT_DEPTH] = 16;
      params[P_SHAPE] = SHAPE_FIXED;
      params[P_LW] = 6;
      params[P_LH] = 5 + qp % 2;
      params[P_TILE_COLS] = 1;
      params[P_TILE_ROWS] = 1;
      params[P_BLOCKS] = 2;
      params[P_AMPLITUDE] = 0;
      $display("[tb] TCQ %0dx%0d at depth 16, QP %0d", 64, 1 << params[P_LH], qp);
      queue_frame(params, descs, decodes);
    end
    flush_frames(descs, decodes);

    // Directed cases with the trellis
    foreach (tcq_cases[i]) begin
      if (!(part inside {0, 4})) break;
      tcq_params(params);
      params[P_CASE] = tcq_cases[i];
      $display("[tb] TCQ case %0d: %s", tcq_cases[i], case_name(tcq_cases[i]));
      queue_frame(params, descs, decodes);
    end
    flush_frames(descs, decodes);
  endtask

  // Encode TCQ frames, decode the stream the design wrote, and compare the levels
  task test_enc_tcq_dec();
    params_t params;
    desc_t encoded;
    desc_t decoded;
    logic [31:0] bytes;
    int encode_index;
    int decode_index;
    int unsigned errors_before;
    start_tests();
    for (int f = 0; f < 6; f++) begin
      tcq_params(params);
      if (f == 3) params[P_SHAPE] = SHAPE_DENSE;
      if (f == 4) params[P_CASE] = CASE_CLAMP;
      if (f == 5) params[P_CASE] = CASE_DEQ_CLIP;
      make_frame(params, 1'b0, encoded);

      // A dense frame is made for the uniform quantizer, so it is switched in the descriptor
      if (f == 3) encoded[D_CTRL][5:4] = 2'(QUANT_TCQ);
      errors_before = errors;
      encode_index  = int'(fw_prod);
      $display("[tb] TCQ round trip %0d", f);
      run_frame(encoded, 1'b0);
      apb_read(REG_LAST_BYTES, bytes);
      decode_of(encoded, decoded);
      $display("[tb] decoding the TCQ stream just encoded, %0d bytes", bytes);
      decode_index = int'(fw_prod);
      run_frame(decoded, 1'b1);
      errors += check_round_trip(encoded, decoded);
      if (errors != errors_before) begin
        report_block_divergence(encoded, encode_index, decoded, decode_index);
      end
    end
  endtask

  // Rate control moves the QP between blocks, so the group flags must use QP(k)
  task test_enc_tcq_rate();
    params_t params;
    desc_t   desc;
    scp_model_set_option(OPT_RATE_CONTROL, 1);
    scp_model_set_option(OPT_CAP_CHECK, 1);
    start_tests();
    for (int f = 0; f < 3; f++) begin
      tcq_params(params);
      params[P_ROW_EVERY] = 2;
      params[P_BLOCKS] = 10;
      $display("[tb] TCQ rate control frame %0d with a row start every 2 blocks", f);
      make_frame(params, 1'b0, desc);
      check_rate_rule(desc);
      run_frame(desc, 1'b0);
    end
    tcq_params(params);
    params[P_CASE] = CASE_ESCAPE;
    $display("[tb] TCQ frame with a budget that forces the tail escape");
    make_frame(params, 1'b0, desc);
    check_rate_rule(desc);
    run_frame(desc, 1'b0);
  endtask

  // Dense QP-4 10-bit frame through the trellis
  task test_throughput_tcq();
    throughput_quant = QUANT_TCQ;
    test_throughput();
  endtask
