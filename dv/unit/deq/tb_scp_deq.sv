// Dequantizer unit testbench
`include "scp_model_dpi.svh"

module tb_scp_deq;
  import scp_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned MaxCycles = 2_000_000;
  localparam quant_e QuantTcq = quant_e'(2);

  typedef struct {
    int lw;
    int lh;
    int comp;
    int qp;
    bit row_start;
    bit ts;
    int level[1024];
    int state[1024];
  } block_t;

  typedef struct {
    bw_item_e kind;
    logic [63:0] data;
  } out_t;

  // Input beat of the level stream
  typedef struct {
    bit hdr_en;
    dec_block_t hdr;
    logic [1:0] lvl_en;
    dec_level_t [1:0] lvl;
    bit commit;
    bit tile_end;
  } beat_t;

  logic clk;
  logic rst_n;

  frame_cfg_t cfg;
  logic scale_wr_valid;
  scale_wr_t scale_wr;
  logic tile_valid;
  addr_t tile_addr;
  logic in_valid;
  logic in_ready;
  beat_t beat;
  logic tile_done;
  logic bw_base_valid;
  addr_t bw_base;
  logic bw_valid;
  logic bw_ready;
  bw_item_t bw_item;

  scp_deq u_deq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .scale_wr_valid_i(scale_wr_valid),
      .scale_wr_i      (scale_wr),
      .tile_valid_i    (tile_valid),
      .tile_addr_i     (tile_addr),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_hdr_en_i     (beat.hdr_en),
      .in_hdr_i        (beat.hdr),
      .in_lvl_en_i     (beat.lvl_en),
      .in_lvl_i        (beat.lvl),
      .in_commit_i     (beat.commit),
      .in_drop_i       (1'b0),
      .in_tile_end_i   (beat.tile_end),
      .tile_done_o     (tile_done),
      .bw_base_valid_o (bw_base_valid),
      .bw_base_o       (bw_base),
      .bw_item_valid_o (bw_valid),
      .bw_item_ready_i (bw_ready),
      .bw_item_o       (bw_item)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  int unsigned seed;
  int failures;
  int checks;
  int cycle;
  int weights[3][8][8];
  beat_t beats[$];
  out_t expected[$];
  int ready_percent;
  int gap_percent;
  int ts_blocks;
  int ts_cleared;
  int lossless_zero;
  int clipped;

  function automatic int next_random();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return int'(seed & 32'h7fff_ffff);
  endfunction

  function automatic int pick(int low, int high);
    return low + (next_random() % (high - low + 1));
  endfunction

  function automatic int stored_w(block_t blk);
    return (blk.lw > 5) ? 32 : (1 << blk.lw);
  endfunction

  function automatic int stored_h(block_t blk);
    return (blk.lh > 5) ? 32 : (1 << blk.lh);
  endfunction

  // Levels of a block: zero groups, small levels, long ones and the extremes
  function automatic block_t make_block(bit ts, int qp);
    block_t blk;
    int ws;
    int hs;
    int style;
    blk.ts = ts;
    blk.lw = ts ? pick(2, 5) : pick(2, 6);
    blk.lh = ts ? pick(2, 5) : pick(2, 6);
    blk.comp = pick(0, 2);
    blk.qp = qp;
    blk.row_start = 1'(pick(0, 1));
    ws = stored_w(blk);
    hs = stored_h(blk);
    style = pick(0, 4);
    for (int i = 0; i < 1024; i++) begin
      int value = 0;
      if (i < ws * hs && ((i / ws) / 4 + (i % ws) / 4) % 3 != 2) begin
        unique case (style)
          0: if (pick(0, 99) < 40) value = pick(-9, 9);
          1: if (pick(0, 99) < 10) value = pick(-2000, 2000);
          2: value = pick(0, 3) == 0 ? (pick(0, 1) ? 32767 : -32768) : pick(-40, 40);
          3: value = 0;
          default: if (pick(0, 99) < 2) value = pick(-1, 1);
        endcase
      end
      blk.level[i] = value;
      blk.state[i] = pick(0, 3);
    end
    return blk;
  endfunction

  // Model reconstruction in raster order of the stored region
  function automatic void reconstruct(block_t blk, output int coefs[1024]);
    int model_cfg[8];
    int model_weights[64];
    int levels[1024];
    int result;
    model_cfg = '{default: 0};
    model_cfg[0] = blk.lw;
    model_cfg[1] = blk.lh;
    model_cfg[2] = blk.qp;
    model_cfg[3] = int'(cfg.bit_depth);
    model_cfg[4] = int'(cfg.quant);
    model_cfg[5] = int'(cfg.scaling_en);
    model_cfg[6] = blk.comp;
    model_cfg[7] = int'(blk.row_start);
    for (int i = 0; i < 64; i++)
    model_weights[i] = cfg.scaling_en ? weights[blk.comp][i/8][i%8] : 16;
    levels = blk.level;
    coefs  = '{default: 0};
    // A lossless frame sends its zero and escaped blocks without the flag and with no level
    if (!blk.ts && cfg.quant == QUANT_LOSSLESS) return;
    if (blk.ts) result = scp_model_ts_dequantize(model_cfg, levels, coefs);
    else result = scp_model_dequantize(model_cfg, model_weights, levels, coefs);
    if (result < 0) begin
      $error("model refused a block");
      failures++;
    end
  endfunction

  // Input beats and expected output of one block
  function automatic void add_block(block_t blk);
    beat_t b;
    int coefs[1024];
    int ws;
    int hs;
    int pending;
    bit nonzero;
    logic [63:0] header;
    ws = stored_w(blk);
    hs = stored_h(blk);

    b = '{default: '0};
    b.hdr_en = 1'b1;
    b.hdr.hdr.log2w = 3'(blk.lw);
    b.hdr.hdr.log2h = 3'(blk.lh);
    b.hdr.hdr.comp = comp_e'(blk.comp);
    b.hdr.hdr.row_start = blk.row_start;
    b.hdr.hdr.ts = blk.ts;
    b.hdr.hdr.stored = 11'(ws * hs);
    b.hdr.qp = QP_W'(blk.qp);
    beats.push_back(b);

    // Levels group by group in raster order of the groups, zeros included now and then
    nonzero = 1'b0;
    for (int gy = 0; gy < hs / 4; gy++) begin
      for (int gx = 0; gx < ws / 4; gx++) begin
        pending = 0;
        b = '{default: '0};
        for (int n = 0; n < 16; n++) begin
          int x = 4 * gx + n % 4;
          int y = 4 * gy + n / 4;
          int value = blk.level[y*ws+x];
          if (value == 0 && pick(0, 99) >= 5) continue;
          if (value != 0) nonzero = 1'b1;
          b.lvl_en[pending] = 1'b1;
          b.lvl[pending].x = POS_W'(x);
          b.lvl[pending].y = POS_W'(y);
          b.lvl[pending].level = LEVEL_W'(value);
          b.lvl[pending].state = 2'(blk.state[y*ws+x]);
          pending++;
          if (pending == 2 || pick(0, 9) == 0) begin
            beats.push_back(b);
            b = '{default: '0};
            pending = 0;
          end
        end
        if (pending != 0) beats.push_back(b);
      end
    end
    b = '{default: '0};
    b.commit = 1'b1;
    beats.push_back(b);

    // The flag is written only for a transform-skip block with a nonzero level, and on every
    // block of a lossless frame
    header = '0;
    header[2:0] = 3'(blk.lw);
    header[10:8] = 3'(blk.lh);
    header[17:16] = 2'(blk.comp);
    header[24] = blk.row_start;
    header[25] = (cfg.quant == QUANT_LOSSLESS) || (blk.ts && nonzero);
    if (cfg.quant == QUANT_LOSSLESS && !(blk.ts && nonzero)) lossless_zero++;
    header[42:32] = 11'(ws * hs);
    if (blk.ts) ts_blocks++;
    if (blk.ts && !nonzero) ts_cleared++;
    expected.push_back('{BW_ITEM_HEADER, header});
    reconstruct(blk, coefs);
    for (int y = 0; y < hs; y++) begin
      for (int x = 0; x < ws; x += 4) begin
        logic [63:0] data;
        for (int j = 0; j < 4; j++) begin
          data[16*j+:16] = 16'(coefs[y*ws+x+j]);
          if (coefs[y*ws+x+j] == 32767 || coefs[y*ws+x+j] == -32768) clipped++;
        end
        expected.push_back('{BW_ITEM_DATA, data});
      end
    end
  endfunction

  task automatic load_weights();
    for (int c = 0; c < 3; c++) begin
      for (int row = 0; row < 8; row++) begin
        @(posedge clk);
        scale_wr_valid <= 1'b1;
        scale_wr.comp  <= comp_e'(c);
        scale_wr.row   <= 3'(row);
        for (int col = 0; col < 8; col++) begin
          weights[c][row][col] = pick(1, 255);
          scale_wr.weights[8*col+:8] <= 8'(weights[c][row][col]);
        end
      end
    end
    @(posedge clk);
    scale_wr_valid <= 1'b0;
  endtask

  // One tile of blocks, a share of them transform skip, with QPs drawn per block
  task automatic run_tile(string name, int blocks, int ts_share, quant_e mode, int depth,
                          bit scaling, int qp_low, int qp_high);
    int errors_before = failures;
    beat_t fin;
    cfg.quant = mode;
    cfg.bit_depth = 5'(depth);
    cfg.scaling_en = scaling;
    beats.delete();
    expected.delete();
    for (int k = 0; k < blocks; k++) begin
      bit ts = pick(0, 99) < ts_share;
      // Without transform skip only the uniform and sign-hiding frames are modelled here,
      // because TCQ levels need the decoder's state sequence
      if (mode == QuantTcq) ts = 1'b1;
      if (mode == QUANT_LOSSLESS) begin
        block_t blk;
        blk = make_block(1'b1, pick(qp_low, qp_high));
        // A zero or escaped block comes without the flag and with no level
        if (pick(0, 3) == 0) begin
          blk.ts = 1'b0;
          blk.level = '{default: 0};
        end
        add_block(blk);
      end else begin
        add_block(make_block(ts, pick(qp_low, qp_high)));
      end
    end
    fin = '{default: '0};
    fin.tile_end = 1'b1;
    beats.push_back(fin);
    expected.push_back('{BW_ITEM_END, 64'd0});

    $display("[%0d] %s: %0d blocks, %s, depth %0d, scaling %0d", cycle, name, blocks, mode.name(),
             depth, scaling);
    @(posedge clk);
    tile_valid <= 1'b1;
    tile_addr  <= addr_t'(pick(0, 1 << 20) * 8);
    @(posedge clk);
    tile_valid <= 1'b0;
    while (beats.size() != 0 || expected.size() != 0) begin
      @(posedge clk);
      if (cycle > MaxCycles) break;
    end
    if (expected.size() != 0) begin
      $error("%s: %0d output items missing", name, expected.size());
      failures++;
    end
    repeat (5) @(posedge clk);
    if (failures == errors_before) $display("[%0d] %s: passed", cycle, name);
  endtask

  // Drive the beats with gaps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      beat <= '{default: '0};
    end else begin
      if (!in_valid || in_ready) begin
        in_valid <= 1'b0;
        if (beats.size() != 0 && pick(0, 99) >= gap_percent) begin
          beat <= beats.pop_front();
          in_valid <= 1'b1;
        end
      end
    end
  end

  // Check the output items
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_ready <= 1'b0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      bw_ready <= pick(0, 99) < ready_percent;
      if (bw_valid && bw_ready) begin
        checks++;
        if (expected.size() == 0) begin
          $error("unexpected output item %p", bw_item);
          failures++;
        end else begin
          out_t want;
          want = expected.pop_front();
          if (bw_item.kind != want.kind || bw_item.data != want.data) begin
            $error("output item %s %h, expected %s %h", bw_item.kind.name(), bw_item.data,
                   want.kind.name(), want.data);
            failures++;
          end
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (seed == 0) seed = 1;
    failures = 0;
    checks = 0;
    ts_blocks = 0;
    ts_cleared = 0;
    lossless_zero = 0;
    clipped = 0;
    ready_percent = 80;
    gap_percent = 20;
    cfg = '0;
    cfg.chroma = CHROMA_422;
    cfg.dir = DIR_DECODE;
    cfg.ts_en = 1'b1;
    scale_wr_valid = 1'b0;
    scale_wr = '0;
    tile_valid = 1'b0;
    tile_addr = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    $display("loading random weights");
    load_weights();
    run_tile("transform skip, uniform", 40, 100, QUANT_UNIFORM, 10, 1'b0, 0, 63);
    run_tile("transform skip and transform, scaling lists", 40, 50, QUANT_SDH, 12, 1'b1, 0, 63);
    run_tile("transform skip below the QP floor", 30, 100, QUANT_SDH, 10, 1'b1, 0, 4);
    run_tile("transform skip in a TCQ frame", 40, 100, QuantTcq, 10, 1'b1, 0, 63);
    run_tile("transform skip at depth 15", 30, 70, QUANT_UNIFORM, 15, 1'b1, 55, 63);
    run_tile("transform only", 30, 0, QUANT_SDH, 10, 1'b1, 0, 63);
    run_tile("lossless at QP 4", 40, 100, QUANT_LOSSLESS, 10, 1'b1, 4, 4);
    run_tile("lossless with raised QPs", 40, 100, QUANT_LOSSLESS, 15, 1'b0, 0, 63);
    for (int t = 0; t < 6; t++) begin
      ready_percent = pick(10, 100);
      gap_percent   = pick(0, 60);
      run_tile($sformatf("random tile %0d", t), pick(1, 40), pick(0, 100), quant_e'(pick(0, 2)),
               pick(8, 15), 1'(pick(0, 1)), 0, 63);
    end

    $display("transform-skip blocks: %0d, %0d of them written with the flag clear", ts_blocks,
             ts_cleared);
    $display("coefficients at the 16-bit limits: %0d", clipped);
    checks++;
    if (ts_cleared == 0 || ts_blocks == ts_cleared) begin
      $error("the flag was not seen both set and cleared");
      failures++;
    end
    $display("lossless blocks with no nonzero level, written with the flag: %0d", lossless_zero);
    checks++;
    if (lossless_zero == 0) begin
      $error("no lossless block without a nonzero level was written");
      failures++;
    end
    $display("%0d checks, %0d passed, %0d failed", checks, checks - failures, failures);
    $finish;
  end

  initial begin
    #(longint'(MaxCycles) * ClockPeriod);
    $error("timeout");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
