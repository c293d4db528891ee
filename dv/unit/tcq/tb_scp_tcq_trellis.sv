// Trellis quantizer unit testbench

`include "scp_model_dpi.svh"

module tb_scp_tcq_trellis;
  import scp_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned MaxCycles = 6_000_000;
  localparam int unsigned ShadowEntries = 208;
  localparam int TileCycles = 400_000;

  // Required sustained rate of the quantizer, dense QP-4 10-bit blocks
  localparam real MinRate = 1.8;

  localparam quant_e QuantTcq = quant_e'(2);

  typedef struct {
    int lw;
    int lh;
    int comp;
    bit row_start;
    bit ts;
    int coef[32][32];
  } block_t;

  typedef struct {
    block_meta_t meta;
    logic [GROUP_WORD_W-1:0] groups[64];
  } expect_t;

  typedef int shadow_list_t[ShadowEntries];

  logic clk;
  logic rst_n;

  frame_cfg_t cfg;
  logic scale_wr_valid;
  scale_wr_t scale_wr;
  logic job_valid;
  logic job_ready;
  tile_job_t job;
  logic rd_req_valid;
  logic rd_req_ready;
  rd_req_t rd_req;
  logic rd_item_valid;
  logic rd_item_ready;
  rd_item_t rd_item;
  logic rd_abort;
  logic tile_start;
  tile_job_t tile_job;
  logic retire_valid;
  logic tile_done;
  logic tq_valid;
  logic tq_ready;
  tq_item_t tq_item;
  logic [1:0] perf_coefs;
  logic perf_eligible;
  shadow_t shadow;
  logic shadow_merge;
  logic [LAG_SLOT_W-1:0] shadow_block;
  logic shadow_second;
  logic block_take;
  block_hdr_t block_hdr;
  logic pool_wr_valid;
  pool_wr_t pool_wr;
  logic release_valid;
  logic [POOL_ADDR_W:0] release_words;
  logic meta_valid;
  logic meta_ready;
  block_meta_t meta;

  scp_tcq u_tcq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .scale_wr_valid_i(scale_wr_valid),
      .scale_wr_i      (scale_wr),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_req_o        (rd_req),
      .rd_item_valid_i (rd_item_valid),
      .rd_item_ready_o (rd_item_ready),
      .rd_item_i       (rd_item),
      .rd_abort_o      (rd_abort),
      .tile_start_o    (tile_start),
      .tile_job_o      (tile_job),
      .retire_valid_i  (retire_valid),
      .tile_done_i     (tile_done),
      .block_valid_o   (),
      .block_hdr_o     (block_hdr),
      .block_take_o    (block_take),
      .qp_valid_i      (1'b1),
      .qp_i            (tile_job.qp),
      .item_valid_o    (tq_valid),
      .item_ready_i    (tq_ready),
      .item_o          (tq_item),
      .perf_coefs_o    (perf_coefs),
      .perf_eligible_o (perf_eligible),
      .perf_counted_o  (),
      .shadow_i        (shadow),
      .shadow_merge_o  (shadow_merge),
      .shadow_block_o  (shadow_block),
      .shadow_second_o (shadow_second)
  );

  scp_sdh u_sdh (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .item_valid_i        (tq_valid),
      .item_ready_o        (tq_ready),
      .item_i              (tq_item),
      .pool_wr_valid_o     (pool_wr_valid),
      .pool_wr_o           (pool_wr),
      .pool_release_valid_i(release_valid),
      .pool_release_words_i(release_words),
      .meta_valid_o        (meta_valid),
      .meta_ready_i        (meta_ready),
      .meta_o              (meta)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  // Test state
  int unsigned seed;
  int failures;
  int checks;
  int weights[3][8][8];
  rd_item_t items[$];
  expect_t expected[$];
  shadow_list_t tile_shadows[$];
  shadow_list_t initial_shadow;
  bit tcq_tile;
  logic [GROUP_WORD_W-1:0] pool_model[POOL_WORDS];
  int release_due[$];
  int release_size[$];
  int retire_due[$];
  int done_due;
  int cycle;
  int gap_percent;
  int meta_stall_percent;
  int retire_delay;
  int release_delay;
  bit tile_finished;
  int merges;
  int merged;
  int double_merges;
  int retired;
  int takes;
  int tile_lags[$];
  int tile_stored[$];
  int after_user[int];
  int lag_counts[LAG_MAX+1];
  longint coef_count;
  longint eligible_count;
  longint tile_cycles;
  int lone_levels;
  int zero_groups;
  int ts_blocks;
  int overlaps;

  function automatic int next_random();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return int'(seed & 32'h7fff_ffff);
  endfunction

  function automatic int pick(int low, int high);
    return low + (next_random() % (high - low + 1));
  endfunction

  function automatic int scan_x4(int n);
    int count = 0;
    for (int d = 0; d < 7; d++) begin
      for (int x = 0; x < 4; x++) begin
        int y = d - x;
        if (y >= 0 && y < 4) begin
          if (count == n) return x;
          count++;
        end
      end
    end
    return 0;
  endfunction

  function automatic int scan_y4(int n);
    int count = 0;
    for (int d = 0; d < 7; d++) begin
      for (int x = 0; x < 4; x++) begin
        int y = d - x;
        if (y >= 0 && y < 4) begin
          if (count == n) return y;
          count++;
        end
      end
    end
    return 0;
  endfunction

  function automatic int stored_w(block_t blk);
    return (blk.lw > 5) ? 32 : (1 << blk.lw);
  endfunction

  function automatic int stored_h(block_t blk);
    return (blk.lh > 5) ? 32 : (1 << blk.lh);
  endfunction

  // Block coordinates of scan position s
  function automatic void scan_pos(block_t blk, int s, output int x, output int y);
    int gw = stored_w(blk) / 4;
    int gh = stored_h(blk) / 4;
    int count = 0;
    x = 0;
    y = 0;
    for (int d = 0; d < gw + gh - 1; d++) begin
      for (int gx = 0; gx < gw; gx++) begin
        int gy = d - gx;
        if (gy >= 0 && gy < gh) begin
          if (count == s / 16) begin
            x = 4 * gx + scan_x4(s % 16);
            y = 4 * gy + scan_y4(s % 16);
            return;
          end
          count++;
        end
      end
    end
  endfunction

  // Expected metadata and group words from the model's levels
  function automatic expect_t reference(block_t blk, int qp, int levels[1024], bit last_of_tile);
    expect_t result;
    int ws;
    int hs;
    int groups;
    int last_s;
    int last_x;
    int last_y;
    ws = stored_w(blk);
    hs = stored_h(blk);
    groups = ws * hs / 16;

    last_s = -1;
    for (int s = 0; s < 16 * groups; s++) begin
      int x;
      int y;
      scan_pos(blk, s, x, y);
      if (levels[y*ws+x] != 0) last_s = s;
    end

    result.meta = '0;
    result.meta.hdr.log2w = 3'(blk.lw);
    result.meta.hdr.log2h = 3'(blk.lh);
    result.meta.hdr.comp = comp_e'(blk.comp);
    result.meta.hdr.row_start = blk.row_start;
    result.meta.hdr.ts = blk.ts;
    result.meta.hdr.stored = 11'(ws * hs);
    result.meta.qp = QP_W'(qp);
    result.meta.tile_last = last_of_tile;
    if (last_s < 0) begin
      result.meta.cbf = 1'b0;
      result.meta.wbound = WBOUND_W'(264);
      return result;
    end

    // A transform-skip block is coded over all of its positions
    if (blk.ts) last_s = 16 * groups - 1;

    for (int g = 0; g <= last_s / 16; g++) begin
      logic [GROUP_WORD_W-1:0] word = '0;
      bit coded = 1'b0;
      for (int n = 0; n < 16; n++) begin
        int x;
        int y;
        int value;
        scan_pos(blk, 16 * g + n, x, y);
        value = levels[y*ws+x];
        word[(4*(y%4)+x%4)*16+:16] = 16'(value);
        if (value != 0) coded = 1'b1;
      end
      result.groups[g] = word;
      result.meta.cg_flags[g] = coded;
      if (!coded && g != last_s / 16) zero_groups++;
    end
    scan_pos(blk, last_s, last_x, last_y);
    result.meta.cbf = 1'b1;
    result.meta.last_group = GROUP_IDX_W'(last_s / 16);
    result.meta.last_n = 4'(last_s % 16);
    result.meta.last_x = POS_W'(last_x);
    result.meta.last_y = POS_W'(last_y);
    result.meta.wbound = WBOUND_W'(scp_model_wbound(blk.lw, blk.lh, levels));
    if (blk.ts) begin
      int bound = scp_model_ts_wbound(blk.lw, blk.lh, levels);
      result.meta.wbound = WBOUND_W'(bound);
      if (bound != ts_bound(blk, ws, levels)) begin
        $error("model bound %0d of a transform-skip block, worked out %0d", bound,
               ts_bound(blk, ws, levels));
        failures++;
      end
    end
    return result;
  endfunction

  // Bit bound of a transform-skip block: every group flag, and the context_bins of coded groups only
  function automatic int ts_bound(block_t blk, int ws, int levels[1024]);
    int stored = stored_w(blk) * stored_h(blk);
    int context_bins = 0;
    int bound = 0;
    for (int g = 0; g < stored / 16; g++) begin
      int size[16];
      bit coded = 1'b0;
      for (int n = 0; n < 16; n++) begin
        int x;
        int y;
        scan_pos(blk, 16 * g + n, x, y);
        size[n] = (levels[y*ws+x] < 0) ? -levels[y*ws+x] : levels[y*ws+x];
        if (size[n] != 0) coded = 1'b1;
      end
      if (!coded) continue;
      foreach (size[n]) begin
        int length = 0;
        while (size[n] >> length != 0) length++;
        context_bins += (size[n] == 0) ? 1 : (size[n] == 1) ? 3 : 5 + (((size[n] - 2) >> 1 < 3) ? (size[n] - 2) >> 1 : 3);
        bound += (size[n] == 0) ? 6 : 12 + 2 * length;
      end
    end
    if (context_bins > (7 * stored) >> 2) context_bins = (7 * stored) >> 2;
    return bound + 7 * (32 + stored / 16 + context_bins) + 40;
  endfunction

  // Uniform quantizer of a transform-skip sample: w = 16, gamma 0, shift 26 + p, QP floor 4
  function automatic int ts_level(int c, int qp);
    int floored = (qp < 4) ? 4 : qp;
    int qs[6] = '{26214, 23302, 20560, 18396, 16384, 14564};
    int shift = 26 + floored / 6;
    longint magnitude = (c < 0) ? -c : c;
    longint a = magnitude * longint'(qs[floored%6]) * 64'd4096;
    longint mag = (a + (longint'(171) <<< (shift - 9))) >>> shift;
    if (c >= 0) return (mag > 32767) ? 32767 : int'(mag);
    return (mag > 32768) ? -32768 : -int'(mag);
  endfunction

  function automatic string show(block_meta_t m);
    return $sformatf(
        {
          "shape %0dx%0d comp %0d row %0d stored %0d qp %0d cbf %0d last (%0d,%0d)",
          " group %0d n %0d flags %h bound %0d last %0d none %0d status %h"
        },
        m.hdr.log2w,
        m.hdr.log2h,
        m.hdr.comp,
        m.hdr.row_start,
        m.hdr.stored,
        m.qp,
        m.cbf,
        m.last_x,
        m.last_y,
        m.last_group,
        m.last_n,
        m.cg_flags,
        m.wbound,
        m.tile_last,
        m.no_block,
        m.status
    );
  endfunction

  // Coefficient patterns
  typedef enum int {
    STYLE_DENSE,
    STYLE_SPARSE,
    STYLE_ZERO,
    STYLE_EXTREME,
    STYLE_SMALL,
    STYLE_GROUPS,
    STYLE_FLAT40
  } style_e;

  function automatic block_t empty_block(int lw, int lh, int comp);
    block_t blk;
    blk.lw = lw;
    blk.lh = lh;
    blk.comp = comp;
    blk.row_start = 1'b0;
    blk.ts = 1'b0;
    foreach (blk.coef[y, x]) blk.coef[y][x] = 0;
    return blk;
  endfunction

  function automatic block_t make_block(style_e style, int lw = -1, int lh = -1);
    block_t blk;
    int ws;
    int hs;
    blk = empty_block((lw < 0) ? pick(2, 6) : lw, (lh < 0) ? pick(2, 6) : lh, pick(0, 2));
    blk.row_start = 1'(pick(0, 1));
    ws = stored_w(blk);
    hs = stored_h(blk);
    for (int y = 0; y < hs; y++) begin
      for (int x = 0; x < ws; x++) begin
        int value = 0;
        unique case (style)
          STYLE_DENSE: begin
            int amp = 4095 >> (((x + y) >> 3) > 8 ? 8 : ((x + y) >> 3));
            value = next_random() % (amp + 1);
            if (next_random() & 1) value = -value;
          end
          STYLE_SPARSE: if (pick(0, 99) < 6) value = pick(-200, 200);
          STYLE_ZERO: value = 0;
          STYLE_EXTREME: begin
            unique case (pick(0, 3))
              0: value = 32767;
              1: value = -32768;
              2: value = pick(-32768, 32767);
              default: value = pick(-3, 3);
            endcase
          end
          STYLE_SMALL: if (pick(0, 99) < 30) value = pick(-6, 6);
          STYLE_GROUPS: begin
            // Strong groups beside groups of small values that should be zeroed
            if (((x >> 2) + (y >> 2)) % 2 == 0) begin
              if (pick(0, 99) < 40) value = pick(-60, 60);
            end else if (pick(0, 99) < 15) begin
              value = pick(-7, 7);
            end
          end
          default: value = 40;
        endcase
        blk.coef[y][x] = value;
      end
    end
    return blk;
  endfunction

  // Shape mix of the dense test frames
  function automatic block_t dense_block();
    int draw = next_random() % 100;
    int ends[9] = '{10, 30, 55, 75, 80, 85, 90, 95, 100};
    int log_w[9] = '{2, 3, 4, 5, 6, 3, 2, 4, 3};
    int log_h[9] = '{2, 3, 4, 5, 6, 2, 3, 3, 4};
    int i = 0;
    while (draw >= ends[i]) i++;
    return make_block(STYLE_DENSE, log_w[i], log_h[i]);
  endfunction

  function automatic void push_block_items(block_t blk);
    rd_item_t item;
    int ws;
    int hs;
    ws = stored_w(blk);
    hs = stored_h(blk);
    item.kind = RD_ITEM_HEADER;
    item.data = '0;
    item.data[7:0] = 8'(blk.lw);
    item.data[15:8] = 8'(blk.lh);
    item.data[23:16] = 8'(blk.comp);
    item.data[24] = blk.row_start;
    item.data[24+HDR_FLAG_TS] = blk.ts;
    item.data[47:32] = 16'(ws * hs);
    items.push_back(item);
    for (int y = 0; y < hs; y++) begin
      for (int x = 0; x < ws; x += 4) begin
        item.kind = RD_ITEM_DATA;
        for (int j = 0; j < 4; j++) begin
          item.data[16*j+:16] = 16'(blk.coef[y][x+j]);
        end
        items.push_back(item);
      end
    end
  endfunction

  // Weights: 0 flat 16, 1 random, 2 all 1, 3 all 255
  task automatic load_weights(int kind);
    for (int c = 0; c < 3; c++) begin
      for (int row = 0; row < 8; row++) begin
        @(posedge clk);
        scale_wr_valid <= 1'b1;
        scale_wr.comp  <= comp_e'(c);
        scale_wr.row   <= 3'(row);
        for (int col = 0; col < 8; col++) begin
          unique case (kind)
            0: weights[c][row][col] = 16;
            1: weights[c][row][col] = pick(0, 9) == 0 ? (pick(0, 1) ? 1 : 255) : pick(1, 255);
            2: weights[c][row][col] = 1;
            default: weights[c][row][col] = 255;
          endcase
          scale_wr.weights[8*col+:8] <= 8'(weights[c][row][col]);
        end
      end
    end
    @(posedge clk);
    scale_wr_valid <= 1'b0;
  endtask

  // Retirement lag of every block of a tile, worked out from the rule in the coding
  // specification, and for each block j the first block k that reads the contexts after j
  function automatic void block_lags(block_t blocks[$]);
    int previous;
    previous = LAG_MIN;
    foreach (blocks[k]) begin
      int sum;
      int fit;
      int lag;
      sum = 0;
      fit = LAG_MAX;
      tile_stored.push_back(stored_w(blocks[k]) * stored_h(blocks[k]));
      for (int d = 1; d <= LAG_MAX; d++) begin
        int i;
        i = k - d + 1;
        sum += (i >= 0) ? tile_stored[i] : LAG_COEFS;
        if (d >= LAG_MIN && sum >= LAG_COEFS) begin
          fit = d;
          break;
        end
      end
      lag = (fit > previous - 1) ? fit : previous - 1;
      tile_lags.push_back(lag);
      lag_counts[lag]++;
      if (k - lag >= 0 && !after_user.exists(k - lag)) after_user[k-lag] = k;
      previous = lag;
    end
  endfunction

  // Levels and shadow of each block from the model's lane session. A transform-skip block's
  // levels are also checked against the uniform quantizer of this testbench.
  function automatic void model_block(block_t blk, int qp, int depth, quant_e mode,
                                      output int levels[1024], output shadow_list_t used);
    int model_cfg[8];
    int model_weights[64];
    int coefs[1024];
    int ws;
    ws = stored_w(blk);
    model_cfg = '{default: 0};
    model_cfg[0] = blk.lw;
    model_cfg[1] = blk.lh;
    model_cfg[2] = qp;
    model_cfg[3] = depth;
    model_cfg[4] = int'(mode);
    model_cfg[5] = 1;
    model_cfg[6] = blk.comp;
    model_cfg[7] = int'(blk.row_start);
    for (int i = 0; i < 64; i++) model_weights[i] = weights[blk.comp][i/8][i%8];
    coefs = '{default: 0};
    for (int y = 0; y < stored_h(blk); y++) begin
      for (int x = 0; x < ws; x++) coefs[y*ws+x] = blk.coef[y][x];
    end
    if (blk.ts) begin
      if (scp_model_lane_ts_block(model_cfg, coefs, levels, used) < -1) begin
        $error("model refused a transform-skip block");
        failures++;
      end
      for (int i = 0; i < ws * stored_h(blk); i++) begin
        if (levels[i] != ts_level(coefs[i], qp)) begin
          $error("model level %0d of sample %0d at qp %0d, worked out %0d", levels[i], coefs[i],
                 qp, ts_level(coefs[i], qp));
          failures++;
        end
      end
      ts_blocks++;
    end else if (scp_model_lane_block(model_cfg, model_weights, coefs, levels, used) < -1) begin
      $error("model refused a block");
      failures++;
    end
  endfunction

  // Run a tile of given blocks through both units and wait for its report
  task automatic run_blocks(string name, block_t blocks[$], int qp, int depth, quant_e mode,
                            int bank = 0, bit ts_on = 1'b0);
    int errors_before = failures;
    int levels[1024];
    int start;
    shadow_list_t used;
    cfg.bit_depth = 5'(depth);
    cfg.quant = mode;
    items.delete();
    expected.delete();
    tile_shadows.delete();
    tile_lags.delete();
    tile_stored.delete();
    after_user.delete();
    tcq_tile = mode == QuantTcq;
    scp_model_lane_start(bank, 2, qp);
    foreach (blocks[k]) if (blocks[k].ts) ts_on = 1'b1;
    scp_model_lane_set_ts(ts_on);
    scp_model_initial_shadow(bank, initial_shadow);
    block_lags(blocks);
    foreach (blocks[k]) begin
      push_block_items(blocks[k]);
      model_block(blocks[k], qp, depth, mode, levels, used);
      tile_shadows.push_back(used);
      expected.push_back(reference(blocks[k], qp, levels, k == blocks.size() - 1));
    end
    begin
      rd_item_t fin;
      fin.kind = RD_ITEM_END;
      fin.data = '0;
      items.push_back(fin);
    end
    if (blocks.size() == 0) begin
      expect_t last_meta;
      last_meta.meta = '0;
      last_meta.meta.qp = QP_W'(qp);
      last_meta.meta.no_block = 1'b1;
      last_meta.meta.tile_last = 1'b1;
      expected.push_back(last_meta);
    end

    $display("[%0d] %s: %0d blocks, qp %0d, depth %0d, %s", cycle, name, blocks.size(), qp, depth,
             mode.name());
    @(posedge clk);
    job_valid <= 1'b1;
    job.tile <= TILE_IDX_W'(pick(0, 63));
    job.src_addr <= addr_t'(pick(0, 1 << 20) * 8);
    job.src_bytes <= 32'(8 * items.size());
    job.block_count <= 32'(blocks.size());
    job.coef_count <= '0;
    job.dst_addr <= '0;
    job.dst_bytes <= '0;
    job.qp <= QP_W'(qp);
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
    tile_finished = 1'b0;
    start = cycle;
    while (!tile_finished && cycle - start < TileCycles && failures == errors_before) begin
      @(posedge clk);
    end
    tile_cycles = cycle - start;

    // Leave a failing tile soon, since what follows a first mismatch is rarely new
    if (failures != errors_before) repeat (200) @(posedge clk);
    if (!tile_finished && failures == errors_before) begin
      $error("%s: no tile report after %0d cycles", name, TileCycles);
      failures++;
    end
    $display("[%0d] %s: %0d shadow merges", cycle, name, merges);
    if (failures == errors_before) begin
      $display("[%0d] %s: passed", cycle, name);
    end else begin
      // Start the next tile from reset, so that one failure does not hide the rest
      $display("[%0d] %s: failed, resetting", cycle, name);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      items.delete();
      expected.delete();
      rst_n <= 1'b1;
      repeat (3) @(posedge clk);
    end
  endtask

  task automatic run_tile(string name, int count, int style, int qp, int depth, quant_e mode,
                          int bank = 0);
    block_t blocks[$];
    for (int k = 0; k < count; k++) begin
      blocks.push_back(make_block(style_e'((style < 0) ? pick(0, 5) : style)));
    end
    run_blocks(name, blocks, qp, depth, mode, bank);
  endtask

  // Request acceptance and item delivery
  bit range_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_item_valid <= 1'b0;
      rd_item <= '0;
      range_open <= 1'b0;
    end else begin
      rd_req_ready <= rd_req_valid && !rd_req_ready && (next_random() % 4 == 0);
      if (tile_start) begin
        range_open <= 1'b0;
      end
      if (rd_req_valid && rd_req_ready) begin
        range_open <= 1'b1;
        if (rd_req.mode != RD_MODE_BLOCK || rd_req.bytes != 32'(8 * items.size())) begin
          $error("unexpected read request %p", rd_req);
          failures++;
        end
      end
      if (rd_item_valid && rd_item_ready) begin
        rd_item_valid <= 1'b0;
      end
      if ((!rd_item_valid || rd_item_ready) && items.size() != 0
          && (next_random() % 100) >= gap_percent && range_open) begin
        rd_item <= items[0];
        rd_item_valid <= 1'b1;
        if (items[0].kind != RD_ITEM_DATA && items[0].kind != RD_ITEM_HEADER) begin
          range_open <= 1'b0;
        end
        void'(items.pop_front());
      end
    end
  end

  // Rate shadow as scp_ctx keeps it. A merge takes the oldest unmerged block, or two of them,
  // which must have retired. The shadow then holds the contexts after the newest merged block j,
  // which the model gave as the shadow of the first block k with k - d(k) = j.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
      merges <= 0;
      merged <= 0;
    end else begin
      if (tile_start) begin
        for (int i = 0; i < ShadowEntries; i++) shadow[i] <= PQ_W'(initial_shadow[i]);
        merges <= 0;
        merged <= 0;
      end else if (shadow_merge) begin
        int newest;
        newest = merged + int'(shadow_second);
        if (int'(shadow_block) != merged % LAG_MAX) begin
          $error("merge names slot %0d with %0d blocks merged", shadow_block, merged);
          failures++;
        end
        if (newest >= retired) begin
          $error("merge of block %0d with %0d blocks retired", newest, retired);
          failures++;
        end
        if (!after_user.exists(newest)) begin
          $error("merge up to block %0d, which no block of the tile reads", newest);
          failures++;
        end else if (tcq_tile) begin
          for (int i = 0; i < ShadowEntries; i++) begin
            shadow[i] <= PQ_W'(tile_shadows[after_user[newest]][i]);
          end
        end
        if (shadow_second) double_merges++;
        merged <= newest + 1;
        merges <= merges + 1;
      end
    end
  end

  // Block k starts only after block k - d(k) has retired
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takes <= 0;
    end else if (tile_start) begin
      takes <= 0;
    end else if (block_take) begin
      checks++;
      if (takes >= tile_lags.size()) begin
        $error("block %0d taken in a tile of %0d blocks", takes, tile_lags.size());
        failures++;
      end else begin
        if (retired < takes - tile_lags[takes] + 1) begin
          $error("block %0d taken with lag %0d and %0d blocks retired", takes, tile_lags[takes],
                 retired);
          failures++;
        end
        if (int'(block_hdr.stored) != tile_stored[takes]) begin
          $error("block %0d header holds %0d stored coefficients", takes, block_hdr.stored);
          failures++;
        end
      end
      takes <= takes + 1;
    end
  end

  // Check metadata and pool words, then retire and release like scp_bin
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_ready <= 1'b0;
      release_valid <= 1'b0;
      release_words <= '0;
      retire_valid <= 1'b0;
      tile_done <= 1'b0;
      cycle <= 0;
      done_due <= -1;
      retired <= 0;
      release_due.delete();
      release_size.delete();
      retire_due.delete();
    end else begin
      cycle <= cycle + 1;
      meta_ready <= (next_random() % 100) >= meta_stall_percent;
      if (tile_start) begin
        retired <= 0;
        end
      if (pool_wr_valid) begin
        pool_model[pool_wr.addr] <= pool_wr.levels;
      end
      if (meta_valid && meta_ready) begin
        expect_t exp;
        checks++;
        if (expected.size() == 0) begin
          $error("unexpected metadata");
          failures++;
        end else begin
          block_meta_t got;

          exp = expected.pop_front();
          got = meta;
          got.base = '0;
          if (got != exp.meta) begin
            $error("metadata mismatch\n  got  %s\n  want %s", show(got), show(exp.meta));
            failures++;
          end
          if (meta.cbf && !meta.no_block) begin
            for (int g = 0; g <= int'(meta.last_group); g++) begin
              logic [POOL_ADDR_W-1:0] addr;
              addr = meta.base + POOL_ADDR_W'(int'(meta.last_group) - g);
              if (pool_model[addr] !== exp.groups[g]) begin
                $error("group %0d mismatch\n  got  %h\n  want %h", g, pool_model[addr],
                       exp.groups[g]);
                failures++;
              end
            end
            release_due.push_back(cycle + release_delay);
            release_size.push_back(int'(meta.last_group) + 1);
          end
          if (!meta.no_block) begin
            retire_due.push_back(cycle + retire_delay);
          end
          if (meta.tile_last) begin
            done_due <= cycle + retire_delay + 4;
          end
        end
      end
      release_valid <= 1'b0;
      if (release_due.size() != 0 && release_due[0] <= cycle) begin
        void'(release_due.pop_front());
        release_valid <= 1'b1;
        release_words <= (POOL_ADDR_W + 1)'(release_size.pop_front());
      end
      retire_valid <= 1'b0;
      if (retire_due.size() != 0 && retire_due[0] <= cycle) begin
        void'(retire_due.pop_front());
        retire_valid <= 1'b1;
        if (!tile_start) retired <= retired + 1;
      end
      tile_done <= 1'b0;
      if (done_due >= 0 && cycle >= done_due && retire_due.size() == 0
          && release_due.size() == 0) begin
        tile_done <= 1'b1;
        done_due  <= -1;
        tile_finished = 1'b1;
        if (expected.size() != 0) begin
          $error("%0d metadata items missing", expected.size());
          failures++;
        end
      end
      if (perf_eligible) eligible_count++;
      coef_count += longint'(perf_coefs);
    end
  end

  // Count tracebacks that start in the cycle when the block before hands over its levels
  always @(posedge clk) begin
    if (rst_n && u_tcq.u_trellis.level_take && u_tcq.u_trellis.trace_valid) overlaps++;
  end

  // Directed tiles
  task automatic lone_coefficients();
    block_t blocks[$];
    int shapes[3][2] = '{'{2, 2}, '{3, 2}, '{2, 3}};

    // One 40 at every scan position of the small shapes, so the uncoded start ends everywhere
    foreach (shapes[i]) begin
      blocks.delete();
      for (int s = 0; s < 16 * (1 << (shapes[i][0] + shapes[i][1] - 4)); s++) begin
        block_t blk;
        int x;
        int y;
        blk = empty_block(shapes[i][0], shapes[i][1], 0);
        scan_pos(blk, s, x, y);
        blk.coef[y][x] = (s % 2 == 0) ? 40 : -40;
        blocks.push_back(blk);
        lone_levels++;
      end
      run_blocks($sformatf("lone coefficient at every position of %0dx%0d", 1 << shapes[i][0],
                           1 << shapes[i][1]), blocks, 3, 10, QuantTcq);
    end
  endtask

  task automatic zeroed_groups();
    block_t blocks[$];
    block_t blk;

    // The worked case: 40 at group 3 and group 0, a lone 6 in group 2
    blk = empty_block(3, 3, 0);
    blk.coef[4][4] = 40;
    blk.coef[0][4] = 6;
    blk.coef[0][0] = 40;
    blocks.push_back(blk);
    for (int k = 0; k < 15; k++) blocks.push_back(make_block(STYLE_GROUPS, pick(3, 6), pick(3, 6)));
    run_blocks("zeroed groups", blocks, 3, 10, QuantTcq);
    blocks.delete();
    for (int k = 0; k < 16; k++) blocks.push_back(make_block(STYLE_GROUPS, pick(3, 6), pick(3, 6)));
    run_blocks("zeroed groups at QP 22", blocks, 22, 10, QuantTcq);
  endtask

  // Every context at pq 32 for the first four blocks, from bank 1
  task automatic exact_ties();
    block_t blocks[$];
    int values[4] = '{6, 5, 7, 6};
    for (int i = 0; i < 512; i++) scp_model_set_table_word(1, i, 32'h0074_4000);
    foreach (values[i]) begin
      block_t blk;
      blk = empty_block(2, 2, 0);
      blk.coef[0][0] = values[i];
      blocks.push_back(blk);
    end
    run_blocks("exact tie at the block end", blocks, 3, 10, QuantTcq, 1);
    scp_model_reset_tables();
  endtask

  task automatic clamp_cases();
    block_t blocks[$];
    for (int k = 0; k < 12; k++) begin
      block_t blk;
      blk = make_block(STYLE_EXTREME, (k < 4) ? 2 : -1, (k < 4) ? 2 : -1);
      if (k == 0) begin
        foreach (blk.coef[y, x]) blk.coef[y][x] = (y < 2) ? 32767 : -32768;
      end
      blocks.push_back(blk);
    end
    run_blocks("16-bit clamp at QP 0", blocks, 0, 16, QuantTcq);
  endtask

  task automatic budget_cases();
    block_t blocks[$];
    for (int k = 0; k < 4; k++) blocks.push_back(make_block(STYLE_FLAT40, 2, 2));
    for (int k = 0; k < 8; k++) blocks.push_back(make_block(STYLE_DENSE, pick(2, 4), pick(2, 4)));
    run_blocks("budget out in mid-group", blocks, 3, 10, QuantTcq);
    blocks.delete();
    for (int k = 0; k < 10; k++) blocks.push_back(make_block(STYLE_DENSE));
    run_blocks("dense budget at QP 4", blocks, 4, 10, QuantTcq);
  endtask

  // Largest metrics: uncoded sums near 2^40 and costs at their widest
  task automatic wide_metrics();
    block_t blocks[$];
    for (int k = 0; k < 6; k++) begin
      block_t blk;
      blk = make_block(STYLE_EXTREME, 5 + k % 2, 5 + (k / 2) % 2);
      foreach (blk.coef[y, x]) if (k < 2) blk.coef[y][x] = (x + y) % 2 ? 32767 : -32768;
      blocks.push_back(blk);
    end
    run_blocks("wide metrics at QP 63, depth 16", blocks, 63, 16, QuantTcq);
    blocks.delete();
    for (int k = 0; k < 6; k++) blocks.push_back(make_block(STYLE_EXTREME, 6, 5 + k % 2));
    run_blocks("64-wide blocks at QP 0, depth 16", blocks, 0, 16, QuantTcq);
    blocks.delete();
    for (int k = 0; k < 6; k++) blocks.push_back(make_block(STYLE_DENSE, 2, 2));
    run_blocks("4x4 at QP 63, depth 8", blocks, 63, 8, QuantTcq);
  endtask

  // Each triple is a 32x32 block, a 4x4 block with one coefficient just past the dead zone of the
  // uniform quantizer at QP 22, which the trellis may drop, and another 4x4 block. A dropped block
  // passes the traceback in one cycle. The report of a block leaves the traceback one cycle after
  // its last pair, so the quadruples that follow give the 32x32 block two such 4x4 blocks, after
  // which the fourth block's traceback can start in the cycle when the report of the first leaves.
  task automatic traceback_overlap();
    block_t blocks[$];
    int earlier;
    earlier = overlaps;
    for (int value = 44; value <= 72; value += 2) begin
      block_t blk;
      blocks.push_back(make_block(STYLE_DENSE, 5, 5));
      blk = empty_block(2, 2, 0);
      blk.coef[0][1] = value;
      blocks.push_back(blk);
      blocks.push_back(make_block(STYLE_DENSE, 2, 2));
    end
    for (int value = 44; value <= 72; value += 2) begin
      block_t blk;
      blocks.push_back(make_block(STYLE_DENSE, 5, 5));
      blk = empty_block(2, 2, 0);
      blk.coef[0][1] = value;
      blocks.push_back(blk);
      blocks.push_back(blk);
      blocks.push_back(make_block(STYLE_DENSE, 2, 2));
    end
    run_blocks("traceback after a dropped block", blocks, 22, 10, QuantTcq);
    $display("traceback overlaps: %0d", overlaps - earlier);
    checks++;
    if (overlaps == earlier) begin
      $error("no traceback started as the levels of the block before left");
      failures++;
    end
  endtask

  // Transform-skip blocks take the uniform quantizer in every mode and keep their place. Their
  // levels and the contexts after them come from the model's lane session.
  function automatic block_t ts_block(style_e style);
    block_t blk;
    blk = make_block(style, pick(2, 5), pick(2, 5));
    blk.ts = 1'b1;
    return blk;
  endfunction

  task automatic transform_skip_cases();
    block_t blocks[$];
    quant_e modes[3] = '{QuantTcq, QUANT_SDH, QUANT_UNIFORM};
    for (int k = 0; k < 10; k++) blocks.push_back(dense_block());
    for (int k = 0; k < 8; k++) begin
      blocks.push_back(ts_block((k % 3 == 0) ? STYLE_SPARSE : STYLE_DENSE));
    end
    run_blocks("transform skip after trellis blocks", blocks, 22, 10, QuantTcq);
    blocks.delete();
    for (int k = 0; k < 30; k++) begin
      if (pick(0, 1)) blocks.push_back(ts_block(style_e'(pick(0, 5))));
      else blocks.push_back(make_block(style_e'(pick(0, 5))));
    end
    run_blocks("transform skip between trellis blocks", blocks, 22, 10, QuantTcq);
    blocks.delete();
    for (int k = 0; k < 8; k++) begin
      blocks.push_back(make_block(STYLE_DENSE, 5, 5));
      blocks.push_back(ts_block(STYLE_DENSE));
      blocks.push_back(ts_block(STYLE_SPARSE));
      blocks.push_back(make_block(STYLE_DENSE, 2, 2));
    end
    run_blocks("transform skip behind 32x32 trellis blocks", blocks, 4, 10, QuantTcq);
    blocks.delete();
    for (int k = 0; k < 20; k++) blocks.push_back(ts_block(style_e'(pick(0, 5))));
    run_blocks("transform skip only, TCQ", blocks, 2, 10, QuantTcq);
    blocks.delete();
    for (int k = 0; k < 12; k++) blocks.push_back(ts_block(STYLE_EXTREME));
    run_blocks("transform skip full scale at depth 15, TCQ", blocks, 0, 15, QuantTcq);
    blocks.delete();
    for (int k = 0; k < 16; k++) blocks.push_back(make_block(style_e'(pick(0, 5))));
    run_blocks("transform skip on, no flagged block", blocks, 22, 10, QuantTcq, 0, 1'b1);
    foreach (modes[m]) begin
      for (int t = 0; t < 2; t++) begin
        blocks.delete();
        for (int k = 0; k < pick(1, 30); k++) begin
          if (pick(0, 99) < 50) blocks.push_back(ts_block(style_e'(pick(0, 5))));
          else blocks.push_back(make_block(style_e'(pick(0, 5))));
        end
        meta_stall_percent = pick(0, 60);
        gap_percent = pick(0, 50);
        retire_delay = pick(1, 300);
        release_delay = pick(1, 100);
        run_blocks($sformatf("random transform-skip tile %0d, %s", t, modes[m].name()), blocks,
                   pick(0, 63), pick(8, 15), modes[m], pick(0, 1));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (seed == 0) seed = 1;
    failures = 0;
    checks = 0;
    overlaps = 0;
    ts_blocks = 0;
    double_merges = 0;
    lag_counts = '{default: 0};
    gap_percent = 20;
    meta_stall_percent = 20;
    retire_delay = 40;
    release_delay = 10;
    cfg = '0;
    cfg.chroma = CHROMA_422;
    scale_wr_valid = 1'b0;
    scale_wr = '0;
    job_valid = 1'b0;
    job = '0;
    initial_shadow = '{default: 0};
    scp_model_reset_tables();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    $display("loading flat weights");
    load_weights(0);
    run_tile("sign hiding before the trellis", 8, -1, 22, 10, QUANT_SDH);
    run_tile("dense TCQ", 8, 0, 22, 10, QuantTcq);
    lone_coefficients();
    exact_ties();
    zeroed_groups();
    budget_cases();
    run_tile("mixed TCQ", 30, -1, 22, 10, QuantTcq);
    run_tile("sign hiding between trellis tiles", 8, -1, 22, 10, QUANT_SDH);
    run_tile("sparse TCQ", 20, 1, 30, 12, QuantTcq);
    run_tile("small steps", 20, 4, 0, 8, QuantTcq);
    run_tile("empty tile", 0, 0, 10, 10, QuantTcq);
    run_tile("all zero blocks", 8, 2, 40, 10, QuantTcq);

    $display("loading weights of 1");
    load_weights(2);
    clamp_cases();
    run_tile("weight 1", 12, -1, 20, 12, QuantTcq);

    $display("loading weights of 255");
    load_weights(3);
    wide_metrics();
    run_tile("weight 255", 12, -1, 20, 12, QuantTcq);

    $display("loading random weights, and a random table into bank 1");
    load_weights(1);
    for (int i = 0; i < 512; i++) begin
      scp_model_set_table_word(1, i, pick(1024, 31743) | (pick(1, 7) << 16) | (pick(4, 9) << 20));
    end
    for (int t = 0; t < 8; t++) begin
      meta_stall_percent = pick(0, 60);
      gap_percent = pick(0, 50);
      retire_delay = pick(1, 300);
      release_delay = pick(1, 100);
      run_tile($sformatf("random TCQ tile %0d", t), pick(1, 40), -1, pick(0, 63), pick(8, 16),
               QuantTcq, pick(0, 1));
    end

    // Small blocks with slow retirement hold the trellis at lags of up to eight blocks. Large
    // blocks after a run of small ones let the lag fall by one a block, which merges two.
    meta_stall_percent = 0;
    gap_percent = 0;
    retire_delay = 400;
    begin
      block_t blocks[$];
      int doubles_before;
      doubles_before = double_merges;
      for (int k = 0; k < 24; k++) blocks.push_back(make_block(STYLE_DENSE, 2, pick(2, 3)));
      run_blocks("lag of small blocks", blocks, 4, 10, QuantTcq);
      blocks.delete();
      for (int run = 0; run < 3; run++) begin
        for (int k = 0; k < 10; k++) blocks.push_back(make_block(STYLE_DENSE, 2, 2));
        for (int k = 0; k < 6; k++) blocks.push_back(make_block(STYLE_DENSE, pick(4, 5), 4));
      end
      run_blocks("lag falling after small blocks", blocks, 4, 10, QuantTcq);
      blocks.delete();
      retire_delay = 60;
      for (int k = 0; k < 60; k++) begin
        blocks.push_back(make_block(STYLE_DENSE, pick(2, 3), pick(2, 3)));
        if (pick(0, 3) == 0) blocks.push_back(ts_block(STYLE_DENSE));
        if (pick(0, 5) == 0) blocks.push_back(empty_block(2, 2, 0));
      end
      run_blocks("lag over small, transform-skip and empty blocks", blocks, 22, 10, QuantTcq);
      checks++;
      if (lag_counts[LAG_MAX] == 0 || double_merges == doubles_before) begin
        $error("no block at the longest lag or no merge of two blocks");
        failures++;
      end
    end

    // Back to back with an always-ready consumer
    $display("measuring throughput on dense TCQ blocks");
    load_weights(0);
    meta_stall_percent = 0;
    gap_percent = 0;
    retire_delay = 1;
    release_delay = 1;
    coef_count = 0;
    eligible_count = 0;
    begin
      block_t blocks[$];
      for (int k = 0; k < 120; k++) blocks.push_back(dense_block());
      run_blocks("throughput", blocks, 4, 10, QuantTcq);
    end
    $display("throughput: %0d coefficients in %0d eligible cycles, %.3f a cycle", coef_count,
             eligible_count, real'(coef_count) / real'(eligible_count));
    $display("throughput: %0d coefficients in %0d cycles of tile time, %.3f a cycle", coef_count,
             tile_cycles, real'(coef_count) / real'(tile_cycles));
    checks++;
    if (real'(coef_count) < MinRate * real'(eligible_count)) begin
      $error("throughput below %.2f coefficients a cycle", MinRate);
      failures++;
    end
    traceback_overlap();
    meta_stall_percent = 20;
    gap_percent = 20;
    retire_delay = 40;
    release_delay = 10;
    load_weights(1);
    transform_skip_cases();

    // Dense transform-skip blocks in a TCQ tile, alone and between trellis blocks
    $display("measuring throughput on dense transform-skip blocks");
    load_weights(0);
    meta_stall_percent = 0;
    gap_percent = 0;
    retire_delay = 1;
    release_delay = 1;
    for (int mixed = 0; mixed < 2; mixed++) begin
      block_t blocks[$];
      blocks.delete();
      coef_count = 0;
      eligible_count = 0;
      for (int k = 0; k < 120; k++) begin
        block_t blk;
        blk = dense_block();
        if (!mixed || k % 2 == 0) begin
          if (blk.lw > 5) blk.lw = 5;
          if (blk.lh > 5) blk.lh = 5;
          blk.ts = 1'b1;
        end
        blocks.push_back(blk);
      end
      run_blocks(mixed ? "transform-skip throughput between trellis blocks"
                 : "transform-skip throughput", blocks, 4, 10, QuantTcq);
      $display("%s: %0d coefficients in %0d eligible cycles, %.3f a cycle",
               mixed ? "transform skip between trellis blocks" : "transform skip alone",
               coef_count, eligible_count, real'(coef_count) / real'(eligible_count));
      $display("%s: %0d coefficients in %0d cycles of tile time, %.3f a cycle",
               mixed ? "transform skip between trellis blocks" : "transform skip alone",
               coef_count, tile_cycles, real'(coef_count) / real'(tile_cycles));
      if (!mixed) begin
        checks++;
        if (real'(coef_count) < MinRate * real'(eligible_count)) begin
          $error("transform-skip throughput below %.2f coefficients a cycle", MinRate);
          failures++;
        end
      end
    end

    $display("lone-coefficient blocks: %0d, uncoded groups below the last: %0d", lone_levels,
             zero_groups);
    $display("transform-skip blocks: %0d", ts_blocks);
    $display("blocks by lag 4 to 8: %0d %0d %0d %0d %0d, merges of two blocks: %0d",
             lag_counts[4], lag_counts[5], lag_counts[6], lag_counts[7], lag_counts[8],
             double_merges);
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
