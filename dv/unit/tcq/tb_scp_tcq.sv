// Quantizer and sign-hiding unit testbench

module tb_scp_tcq;
  import scp_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned MaxCycles = 4_000_000;

  // Dense blocks back to back stream at close to two coefficients a cycle. The
  // margin covers the tile start and the rare uncoded group.
  localparam real MinRate = 1.95;

  // Step sizes and the 4x4 diagonal scan, typed in from the coding specification
  localparam int QsTable[2][6] = '{
      '{26214, 23302, 20560, 18396, 16384, 14564},
      '{18396, 16384, 14564, 13107, 11651, 10280}
  };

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
  block_hdr_t block_hdr;
  logic block_take;
  logic tq_valid;
  logic tq_ready;
  tq_item_t tq_item;
  logic [1:0] perf_coefs;
  logic perf_eligible;
  logic pool_wr_valid;
  pool_wr_t pool_wr;
  logic release_valid;
  logic [POOL_ADDR_W:0] release_words;
  logic meta_valid;
  logic meta_ready;
  block_meta_t meta;

  // Block QPs of the tile when planned, else the tile's start QP for every block
  localparam int unsigned MaxPlan = 256;
  bit qp_plan_on;
  int qp_plan[MaxPlan];
  int taken;
  logic [QP_W-1:0] block_qp;

  assign block_qp = (qp_plan_on && taken < int'(MaxPlan)) ? QP_W'(qp_plan[taken]) : tile_job.qp;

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
      .qp_i            (block_qp),
      .item_valid_o    (tq_valid),
      .item_ready_i    (tq_ready),
      .item_o          (tq_item),
      .perf_coefs_o    (perf_coefs),
      .perf_eligible_o (perf_eligible),
      .perf_counted_o  ()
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
  block_t fixed_blocks[$];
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
  longint coef_count;
  longint eligible_count;
  int fixes_up;
  int fixes_down;
  int fixes_new_first;
  int fixes_at_limit;
  int clamped;
  int distance_three;
  int ts_share;
  int ts_blocks;
  int ts_hand_checks;

  // Lossless frames: Rice parameter k, sample range of the full-scale patterns, blocks counted
  // by their Rice parameter, and levels checked equal to their samples
  bit lossless;
  int rice_k;
  int sample_max;
  int rice_seen[9];
  int lossless_exact_checks;

  function automatic int next_random();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return int'(seed & 32'h7fff_ffff);
  endfunction

  function automatic int pick(int low, int high);
    return low + (next_random() % (high - low + 1));
  endfunction

  // Reference quantizer, written from the coding specification
  // A transform-skip sample takes the flat weight, gamma 0, shift 26 + p and the QP floor of 4
  function automatic void quantize(input int c, input int weight, input int qp, input int depth,
                                   input int lw, input int lh, output int q, output int r,
                                   input bit ts = 1'b0);
    int beta, gamma, p, m, shift;
    longint a, mag, diff, scaled_r;
    longint magnitude;
    beta = (lw + lh + 1) / 2;
    gamma = 2 * beta - lw - lh;
    p = qp / 6;
    m = qp % 6;
    shift = 41 + p - depth - beta;
    if (ts) begin
      int floored = (qp < 4) ? 4 : qp;
      weight = 16;
      gamma = 0;
      p = floored / 6;
      m = floored % 6;
      shift = 26 + p;
    end
    magnitude = (c < 0) ? -c : c;
    a = magnitude * longint'(QsTable[gamma][m]) * longint'((131072 + weight) / (2 * weight));
    mag = (a + (longint'(171) <<< (shift - 9))) >>> shift;
    if (mag > 32767) clamped++;
    if (c >= 0) begin
      q = (mag > 32767) ? 32767 : int'(mag);
    end else begin
      q = (mag > 32768) ? -32768 : -int'(mag);
    end
    diff = a - (longint'((q < 0) ? -q : q) <<< shift);
    scaled_r = diff >>> (shift - 8);
    r = (scaled_r < -512) ? -512 : (scaled_r > 511) ? 511 : int'(scaled_r);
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

  function automatic int bit_length(int value);
    int length = 0;
    while (value > 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  // Rice parameter of a transform-skip block at QP b: 1, or in a lossless frame
  // max(1, k - (max(b, 4) - 4) div 6)
  function automatic int block_rice(int qp);
    int floored;
    int m;
    if (!lossless) return 1;
    floored = (qp < 4) ? 4 : qp;
    m = rice_k - (floored - 4) / 6;
    return (m < 1) ? 1 : m;
  endfunction

  // Bound of a transform-skip block: every group flag, and the context_bins of coded groups only.
  // A zero takes 5 + mt bypass bits.
  function automatic int ts_bound(int q[32][32], int stored, int groups, int group_x[64],
                                  int group_y[64], int mt);
    int context_bins = 0;
    int bound = 0;
    for (int g = 0; g < groups; g++) begin
      bit coded = 1'b0;
      for (int yi = 0; yi < 4; yi++) begin
        for (int xi = 0; xi < 4; xi++) begin
          if (q[4*group_y[g]+yi][4*group_x[g]+xi] != 0) coded = 1'b1;
        end
      end
      if (!coded) continue;
      for (int yi = 0; yi < 4; yi++) begin
        for (int xi = 0; xi < 4; xi++) begin
          int value = q[4*group_y[g]+yi][4*group_x[g]+xi];
          int size = (value < 0) ? -value : value;
          context_bins += (size == 0) ? 1 : (size == 1) ? 3 : 5 + (((size - 2) >> 1 < 3) ? (size - 2) >> 1 : 3);
          bound += (size == 0) ? 5 + mt : 12 + 2 * bit_length(size);
        end
      end
    end
    if (context_bins > (7 * stored) >> 2) context_bins = (7 * stored) >> 2;
    return bound + 7 * (32 + groups + context_bins) + 40;
  endfunction

  // Expected metadata and group words of one block
  function automatic expect_t reference(block_t blk, int qp, int depth, bit hiding,
                                        bit last_of_tile);
    expect_t result;
    int ws, hs, gw, gh, groups;
    int q[32][32];
    int r[32][32];
    int group_x[64];
    int group_y[64];
    int last_s;
    int count;
    int stored;
    int w_bound;

    ws = (blk.lw > 5) ? 32 : (1 << blk.lw);
    hs = (blk.lh > 5) ? 32 : (1 << blk.lh);
    gw = ws / 4;
    gh = hs / 4;
    groups = gw * gh;
    stored = ws * hs;

    for (int y = 0; y < hs; y++) begin
      for (int x = 0; x < ws; x++) begin
        int weight = weights[blk.comp][(y<<3)>>blk.lh][(x<<3)>>blk.lw];
        quantize(blk.coef[y][x], weight, qp, depth, blk.lw, blk.lh, q[y][x], r[y][x], blk.ts);
      end
    end

    // Diagonal scan of the group array
    count = 0;
    for (int d = 0; d < gw + gh - 1; d++) begin
      for (int x = 0; x < gw; x++) begin
        int y = d - x;
        if (y >= 0 && y < gh) begin
          group_x[count] = x;
          group_y[count] = y;
          count++;
        end
      end
    end

    last_s = -1;
    for (int s = 0; s < 16 * groups; s++) begin
      int x = 4 * group_x[s/16] + scan_x4(s % 16);
      int y = 4 * group_y[s/16] + scan_y4(s % 16);
      if (q[y][x] != 0) last_s = s;
    end

    result.meta = '0;
    result.meta.hdr.log2w = 3'(blk.lw);
    result.meta.hdr.log2h = 3'(blk.lh);
    result.meta.hdr.comp = comp_e'(blk.comp);
    result.meta.hdr.row_start = blk.row_start;
    result.meta.hdr.ts = blk.ts;
    result.meta.hdr.stored = 11'(stored);
    result.meta.qp = QP_W'(qp);
    result.meta.tile_last = last_of_tile;
    if (last_s < 0) begin
      result.meta.cbf = 1'b0;
      result.meta.wbound = WBOUND_W'(264);
      return result;
    end

    // A transform-skip block is coded over all of its positions, with no sign hiding
    if (blk.ts) begin
      last_s = 16 * groups - 1;
      hiding = 1'b0;
    end

    // Sign hiding on every group up to the last one
    for (int g = 0; g <= last_s / 16; g++) begin
      int level[16];
      int resid[16];
      bit cneg [16];
      int first, last, sum;
      level = '{default: 0};
      for (int n = 0; n < 16; n++) begin
        int x = 4 * group_x[g] + scan_x4(n);
        int y = 4 * group_y[g] + scan_y4(n);
        level[n] = q[y][x];
        resid[n] = r[y][x];
        cneg[n]  = (blk.coef[y][x] < 0);
      end
      first = -1;
      last  = -1;
      sum   = 0;
      for (int n = 0; n < 16; n++) begin
        if (level[n] != 0) begin
          if (first < 0) first = n;
          last = n;
        end
        sum += (level[n] < 0) ? -level[n] : level[n];
      end
      if (hiding && first >= 0 && last - first == 3) distance_three++;
      if (hiding && first >= 0 && last - first > 3 && ((sum & 1) != (level[first] < 0))) begin
        int best_cost = 1 << 30;
        int best_n = -1;
        int best_dir = 0;
        for (int n = 15; n >= 0; n--) begin
          for (int dir = 0; dir < 2; dir++) begin
            int size = (level[n] < 0) ? -level[n] : level[n];
            int trial[16];
            int new_size, cost, f2, l2, s2;
            bit allowed;
            if (dir == 0) begin
              allowed = (size + 1 <= (cneg[n] ? 32768 : 32767)) && !(g == last_s / 16 && n > last_s % 16);
              new_size = size + 1;
              cost = 128 - resid[n] + ((level[n] == 0) ? 256 : 0);
            end else begin
              allowed = (size >= 1) && !(g == last_s / 16 && n == last_s % 16 && size == 1);
              new_size = size - 1;
              cost = 128 + resid[n];
            end
            if (!allowed) continue;
            trial = level;
            trial[n] = cneg[n] ? -new_size : new_size;
            f2 = -1;
            l2 = -1;
            s2 = 0;
            for (int k = 0; k < 16; k++) begin
              if (trial[k] != 0) begin
                if (f2 < 0) f2 = k;
                l2 = k;
              end
              s2 += (trial[k] < 0) ? -trial[k] : trial[k];
            end
            if (f2 < 0 || l2 - f2 <= 3) continue;
            if ((s2 & 1) != (trial[f2] < 0)) continue;
            if (cost < best_cost) begin
              best_cost = cost;
              best_n = n;
              best_dir = dir;
            end
          end
        end
        if (best_n < 0) begin
          $error("reference found no sign-hiding change");
        end else begin
          int size = (level[best_n] < 0) ? -level[best_n] : level[best_n];
          int new_size = (best_dir == 0) ? size + 1 : size - 1;
          int x = 4 * group_x[g] + scan_x4(best_n);
          int y = 4 * group_y[g] + scan_y4(best_n);
          q[y][x] = cneg[best_n] ? -new_size : new_size;
          if (best_dir == 0) fixes_up++;
          else fixes_down++;
          if (best_n < first || (best_n == first && new_size == 0)) fixes_new_first++;
          if (size >= 32767) fixes_at_limit++;
        end
      end
    end

    // Group words, flags and the bit bound
    w_bound = 0;
    for (int g = 0; g <= last_s / 16; g++) begin
      logic [GROUP_WORD_W-1:0] word = '0;
      bit coded = 1'b0;
      for (int yi = 0; yi < 4; yi++) begin
        for (int xi = 0; xi < 4; xi++) begin
          int value = q[4*group_y[g]+yi][4*group_x[g]+xi];
          word[(4*yi+xi)*16+:16] = 16'(value);
          if (value != 0) coded = 1'b1;
        end
      end
      result.groups[g] = word;
      result.meta.cg_flags[g] = coded;
    end
    for (int s = 0; s <= last_s; s++) begin
      int x = 4 * group_x[s/16] + scan_x4(s % 16);
      int y = 4 * group_y[s/16] + scan_y4(s % 16);
      int size = (q[y][x] < 0) ? -q[y][x] : q[y][x];
      w_bound += (size == 0) ? 6 : 12 + 2 * bit_length(size);
    end
    begin
      int budget = (7 * stored) >> 2;
      int positions = last_s + 1;
      int limited = (budget < 4 * positions) ? budget : 4 * positions;
      w_bound += 7 * (32 + last_s / 16 + 1 + limited) + 40;
    end

    // A transform-skip block counts context_bins only in its coded groups
    if (blk.ts) begin
      int mt = block_rice(qp);
      w_bound = ts_bound(q, stored, last_s / 16 + 1, group_x, group_y, mt);
      if (lossless) rice_seen[mt]++;
    end
    result.meta.cbf = 1'b1;
    result.meta.last_group = GROUP_IDX_W'(last_s / 16);
    result.meta.last_n = 4'(last_s % 16);
    result.meta.last_x = POS_W'(4 * group_x[last_s/16] + scan_x4(last_s % 16));
    result.meta.last_y = POS_W'(4 * group_y[last_s/16] + scan_y4(last_s % 16));
    if (blk.ts && (result.meta.last_x != POS_W'(ws - 1) || result.meta.last_y != POS_W'(hs - 1))) begin
      $error("reference scan of a transform-skip block does not end at its corner");
      failures++;
    end
    result.meta.wbound = WBOUND_W'(w_bound);
    return result;
  endfunction

  function automatic string show(block_meta_t m);
    return $sformatf(
        {
          "shape %0dx%0d comp %0d row %0d ts %0d stored %0d qp %0d cbf %0d last (%0d,%0d)",
          " group %0d n %0d flags %h bound %0d last %0d none %0d status %h"
        },
        m.hdr.log2w,
        m.hdr.log2h,
        m.hdr.comp,
        m.hdr.row_start,
        m.hdr.ts,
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
  function automatic block_t make_block(int style);
    block_t blk;
    int ws, hs;
    blk.lw = pick(2, 6);
    blk.lh = pick(2, 6);
    // Dense test frames draw their shapes from the specified mix
    if (style == 0) begin
      int draw = next_random() % 100;
      int shape = (draw < 10) ? 0 : (draw < 30) ? 1 : (draw < 55) ? 2 : (draw < 80) ? 3
          : (draw < 85) ? 4 : (draw < 90) ? 5 : (draw < 95) ? 6 : 7;
      int log_w[8] = '{2, 3, 4, 5, 6, 3, 4, 4};
      int log_h[8] = '{2, 3, 4, 5, 6, 2, 3, 3};
      blk.lw = log_w[shape];
      blk.lh = log_h[shape];
      if ((shape == 5 || shape == 6) && (next_random() & 1) != 0) begin
        blk.lw = log_h[shape];
        blk.lh = log_w[shape];
      end
    end
    blk.comp = pick(0, 2);
    blk.row_start = 1'(pick(0, 1));
    blk.ts = 1'b0;
    // Draw nothing more for tiles without transform skip, so that their blocks stay as they were
    if (ts_share > 0 && pick(0, 99) < ts_share) begin
      blk.ts = 1'b1;
      if (blk.lw > 5) blk.lw = pick(2, 5);
      if (blk.lh > 5) blk.lh = pick(2, 5);
    end
    ws = (blk.lw > 5) ? 32 : (1 << blk.lw);
    hs = (blk.lh > 5) ? 32 : (1 << blk.lh);
    for (int y = 0; y < 32; y++) begin
      for (int x = 0; x < 32; x++) begin
        int value = 0;
        if (x < ws && y < hs) begin
          unique case (style)
            0: begin
              int amp = 4095 >> (((x + y) >> 3) > 8 ? 8 : ((x + y) >> 3));
              value = next_random() % (amp + 1);
              if (next_random() & 1) value = -value;
            end
            1: begin
              if (pick(0, 99) < 6) value = pick(-200, 200);
            end
            2: value = 0;
            3: begin
              unique case (pick(
                  0, 3
              ))
                0: value = 32767;
                1: value = -32768;
                2: value = pick(-32768, 32767);
                default: value = pick(-3, 3);
              endcase
            end
            6: begin
              // Full-scale residuals of the bit depth, alternating in sign
              value = ((x + y) % 2 == 0) ? sample_max : -sample_max;
            end
            7: begin
              // Residuals anywhere in the range of the bit depth, a quarter at its ends
              value = pick(-sample_max, sample_max);
              if (pick(0, 3) == 0) value = pick(0, 1) ? sample_max : -sample_max;
            end
            5: begin
              // Overlay: flat fields split by an edge, the odd full-scale sample
              value = (x < ws / 2) == (y < hs / 3) ? 0 : 400;
              if (pick(0, 99) < 5) value = pick(0, 1) ? 32767 : -32768;
            end
            default: begin
              if (pick(0, 99) < 30) value = pick(-6, 6);
            end
          endcase
        end
        blk.coef[y][x] = value;
      end
    end
    return blk;
  endfunction

  function automatic void push_block_items(block_t blk);
    rd_item_t item;
    int ws, hs;
    ws = (blk.lw > 5) ? 32 : (1 << blk.lw);
    hs = (blk.lh > 5) ? 32 : (1 << blk.lh);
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

  task automatic load_weights(bit flat);
    for (int c = 0; c < 3; c++) begin
      for (int row = 0; row < 8; row++) begin
        @(posedge clk);
        scale_wr_valid <= 1'b1;
        scale_wr.comp  <= comp_e'(c);
        scale_wr.row   <= 3'(row);
        for (int col = 0; col < 8; col++) begin
          weights[c][row][col] = flat ? 16 : pick(1, 255);
          if (!flat && pick(0, 9) == 0) weights[c][row][col] = pick(0, 1) ? 1 : 255;
          scale_wr.weights[8*col+:8] <= 8'(weights[c][row][col]);
        end
      end
    end
    @(posedge clk);
    scale_wr_valid <= 1'b0;
  endtask

  // Build a tile, run it through both units and wait for its report
  task automatic run_tile(string name, int blocks, int style, int qp, int depth, quant_e mode,
                          int error_after, rd_item_e error_kind, int reset_after = -1);
    int errors_before = failures;
    block_t blk;
    tile_status_t status;
    cfg.bit_depth = 5'(depth);
    cfg.quant = mode;
    cfg.rice = RICE_W'(rice_k);
    lossless = (mode == QUANT_LOSSLESS);
    items.delete();
    expected.delete();
    for (int k = 0; k < blocks; k++) begin
      int st = (style < 0) ? pick(0, (ts_share > 0) ? 5 : 4) : style;
      if (error_after >= 0 && k == error_after) break;
      if (fixed_blocks.size() != 0) begin
        blk = fixed_blocks.pop_front();
      end else begin
        blk = make_block(st);
      end
      if (blk.ts) ts_blocks++;
      push_block_items(blk);
      expected.push_back(reference(
                         blk,
                         qp_plan_on ? qp_plan[k] : qp,
                         depth,
                         mode == QUANT_SDH,
                         k == blocks - 1 && error_after < 0
                         ));
    end
    if (error_after >= 0) begin
      rd_item_t bad;
      // Cut the next block short before the error
      if (error_kind == RD_ITEM_RERR) begin
        blk = make_block(0);
        push_block_items(blk);
        repeat (3) void'(items.pop_back());
      end
      bad.kind = error_kind;
      bad.data = '0;
      items.push_back(bad);
    end else begin
      rd_item_t fin;
      fin.kind = RD_ITEM_END;
      fin.data = '0;
      items.push_back(fin);
    end
    if (error_after >= 0 || blocks == 0) begin
      expect_t last_meta;
      status = '0;
      if (error_kind == RD_ITEM_RERR) status[TS_READ_ERR] = 1'b1;
      if (error_kind == RD_ITEM_BADHDR) status[TS_BAD_HEADER] = 1'b1;
      if (error_kind == RD_ITEM_DIRERR) status[TS_DIR_ERR] = 1'b1;
      if (error_after < 0) status = '0;
      last_meta.meta = '0;
      last_meta.meta.qp = QP_W'(qp);
      last_meta.meta.no_block = 1'b1;
      last_meta.meta.tile_last = 1'b1;
      last_meta.meta.status = status;
      expected.push_back(last_meta);
    end

    $display("[%0d] %s: %0d blocks, qp %0d, depth %0d, %s", cycle, name, blocks, qp, depth,
             mode.name());
    @(posedge clk);
    job_valid <= 1'b1;
    job.tile <= TILE_IDX_W'(pick(0, 63));
    job.src_addr <= addr_t'(pick(0, 1 << 20) * 8);
    job.src_bytes <= 32'(8 * items.size());
    job.block_count <= 32'(blocks);
    job.coef_count <= '0;
    job.dst_addr <= '0;
    job.dst_bytes <= '0;
    job.qp <= QP_W'(qp);
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
    if (reset_after >= 0) begin
      repeat (reset_after) @(posedge clk);
      $display("[%0d] %s: reset after %0d cycles, %0d items and %0d blocks left", cycle, name,
               reset_after, items.size(), expected.size());
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      items.delete();
      expected.delete();
      rst_n <= 1'b1;
      return;
    end
    tile_finished = 1'b0;
    while (!tile_finished) @(posedge clk);
    if (failures == errors_before) begin
      $display("[%0d] %s: passed", cycle, name);
    end
  endtask

  // Block k starts only once block k - d(k) has retired. The lag is worked out here from the
  // stored counts of the taken blocks, by the rule of the coding specification.
  int retired;
  int lag_previous;
  int lag_longest;
  int taken_stored [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= 0;
      retired <= 0;
      lag_previous <= LAG_MIN;
      taken_stored.delete();
    end else if (tile_start) begin
      taken <= 0;
      retired <= 0;
      lag_previous <= LAG_MIN;
      taken_stored.delete();
    end else begin
      if (retire_valid) retired <= retired + 1;
      if (block_take) begin
        int sum;
        int fit;
        int lag;
        taken_stored.push_back(int'(block_hdr.stored));
        sum = 0;
        fit = LAG_MAX;
        for (int d = 1; d <= LAG_MAX; d++) begin
          sum += (taken - d + 1 >= 0) ? taken_stored[taken-d+1] : LAG_COEFS;
          if (d >= LAG_MIN && sum >= LAG_COEFS) begin
            fit = d;
            break;
          end
        end
        lag = (fit > lag_previous - 1) ? fit : lag_previous - 1;
        checks++;
        if (retired < taken + 1 - lag) begin
          $error("block %0d taken at lag %0d with %0d blocks retired", taken, lag, retired);
          failures++;
        end
        if (lag == LAG_MAX && retired == taken + 1 - lag) lag_longest++;
        lag_previous <= lag;
        taken <= taken + 1;
      end
    end
  end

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
      release_due.delete();
      release_size.delete();
      retire_due.delete();
    end else begin
      cycle <= cycle + 1;
      meta_ready <= (next_random() % 100) >= meta_stall_percent;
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

  // Transform-skip levels worked out by hand from the quantizer formulas with w = 16 and
  // gamma = 0. QP 4 has a step of exactly 1 (Qs 16384, recip 4096, shift 26), so the level is
  // the sample, and QP 0 to 3 are raised to 4. QP 10 has a step of 2, and the dead zone offset
  // of 171/512 leaves the half toward zero.
  function automatic block_t hand_block(int lw, int lh, int fill_group0_only);
    block_t blk;
    int samples[16] = '{0, 1, -1, 2, -2, 3, -3, 100, -101, 1000, -999, 32767, -32768, 7, -9, 12};
    blk.lw = lw;
    blk.lh = lh;
    blk.comp = 0;
    blk.row_start = 1'b0;
    blk.ts = 1'b1;
    for (int y = 0; y < 32; y++) begin
      for (int x = 0; x < 32; x++) begin
        blk.coef[y][x] = 0;
        if (x < (1 << lw) && y < (1 << lh) && (!fill_group0_only || (x < 4 && y < 4))) begin
          blk.coef[y][x] = samples[(4*y+x+y/4)%16];
        end
      end
    end
    return blk;
  endfunction

  task automatic ts_by_hand();
    int qps[3] = '{4, 0, 10};
    foreach (qps[i]) begin
      block_t blocks[3];
      blocks[0] = hand_block(2, 2, 0);
      blocks[1] = hand_block(3, 2, 0);
      blocks[2] = hand_block(3, 3, 1);
      foreach (blocks[b]) begin
        expect_t exp;
        int groups_x = 1 << (blocks[b].lw - 2);
        int groups_y = 1 << (blocks[b].lh - 2);
        exp = reference(blocks[b], qps[i], 10, 1'b0, 1'b0);
        for (int gy = 0; gy < groups_y; gy++) begin
          for (int gx = 0; gx < groups_x; gx++) begin
            int g = -1;
            int count = 0;
            // Group index of (gx, gy) in the diagonal scan of the group array
            for (int d = 0; d < groups_x + groups_y - 1; d++) begin
              for (int x = 0; x < groups_x; x++) begin
                if (d - x >= 0 && d - x < groups_y) begin
                  if (x == gx && d - x == gy) g = count;
                  count++;
                end
              end
            end
            for (int yi = 0; yi < 4; yi++) begin
              for (int xi = 0; xi < 4; xi++) begin
                int sample = blocks[b].coef[4*gy+yi][4*gx+xi];
                int want = (qps[i] <= 4) ? sample : sample / 2;
                int got = int'($signed(exp.groups[g][(4*yi+xi)*16+:16]));
                ts_hand_checks++;
                if (got != want) begin
                  $error("reference level %0d at qp %0d, worked out %0d", got, qps[i], want);
                  failures++;
                end
              end
            end
          end
        end
        fixed_blocks.push_back(blocks[b]);
      end
      run_tile($sformatf("transform skip by hand, qp %0d", qps[i]), 3, 0, qps[i], 10,
               (i == 1) ? QUANT_SDH : QUANT_UNIFORM, -1, RD_ITEM_END);
    end
  endtask

  // Lossless tiles at QP 4 give back every sample as its level. Qs 16384, the flat reciprocal
  // 4096 and shift 26 make the step exactly 1, and the rounding offset of 171 / 512 stays
  // below one level. Residuals of bit depth B reach +/-(2^B - 1), so -32768 never occurs.
  task automatic lossless_exact(int depth, int style, int blocks);
    for (int k = 0; k < blocks; k++) begin
      block_t  blk;
      expect_t exp;
      int gw, gh, count;
      int group_x[64];
      int group_y[64];
      blk = make_block(style);
      exp = reference(blk, 4, depth, 1'b0, 1'b0);
      gw = 1 << (blk.lw - 2);
      gh = 1 << (blk.lh - 2);
      count = 0;
      for (int d = 0; d < gw + gh - 1; d++) begin
        for (int x = 0; x < gw; x++) begin
          if (d - x >= 0 && d - x < gh) begin
            group_x[count] = x;
            group_y[count] = d - x;
            count++;
          end
        end
      end
      for (int g = 0; g < gw * gh && exp.meta.cbf; g++) begin
        for (int yi = 0; yi < 4; yi++) begin
          for (int xi = 0; xi < 4; xi++) begin
            int sample = blk.coef[4*group_y[g]+yi][4*group_x[g]+xi];
            int got = int'($signed(exp.groups[g][(4*yi+xi)*16+:16]));
            lossless_exact_checks++;
            if (got != sample || sample < -sample_max || sample > sample_max) begin
              $error("lossless level %0d for sample %0d at depth %0d", got, sample, depth);
              failures++;
            end
          end
        end
      end
      fixed_blocks.push_back(blk);
    end
    run_tile(
        $sformatf(
        "lossless at QP 4, depth %0d, %s", depth, (style == 6) ? "full scale" : "random residuals"),
        blocks, style, 4, depth, QUANT_LOSSLESS, -1, RD_ITEM_END);
  endtask

  task automatic lossless_cases();
    meta_stall_percent = 20;
    gap_percent = 20;
    retire_delay = 40;
    release_delay = 10;
    ts_share = 100;
    load_weights(1'b0);

    // Levels equal to the samples at every bit depth, random weights unused
    for (int depth = 8; depth <= 15; depth++) begin
      sample_max = (1 << depth) - 1;
      rice_k = pick(1, 8);
      lossless_exact(depth, 6, 8);
      lossless_exact(depth, 7, 8);
    end

    // QPs above 4 after a raise: the Rice parameter of every block from its own QP, k of 1 to 8,
    // and the bound of every block against the reference with 5 + mt bits for a zero
    sample_max = (1 << 12) - 1;
    qp_plan_on = 1'b1;
    for (int k = 1; k <= 8; k++) begin
      rice_k = k;
      for (int i = 0; i < 24; i++) qp_plan[i] = (i < 3) ? 4 : 4 + ((i - 3) * 59) / 20;
      run_tile($sformatf("lossless raised from QP 4 to 63, k %0d", k), 24, -1, 4, 12,
               QUANT_LOSSLESS, -1, RD_ITEM_END);
    end

    // Up one step a block and back down, sparse and overlay content, under random timing
    for (int t = 0; t < 4; t++) begin
      int qp = 4;
      meta_stall_percent = pick(0, 60);
      gap_percent = pick(0, 50);
      retire_delay = pick(1, 200);
      release_delay = pick(1, 100);
      rice_k = pick(1, 8);
      sample_max = (1 << pick(8, 15)) - 1;
      for (int i = 0; i < 40; i++) begin
        qp_plan[i] = qp;
        if (i < 20 && pick(0, 2) != 0) qp = qp + 1;
        else if (i >= 20 && qp > 4 && pick(0, 2) != 0) qp = qp - 1;
      end
      run_tile($sformatf("lossless random tile %0d, k %0d", t, rice_k), 40, (t % 2 == 0) ? -1 : 5,
               4, 12, QUANT_LOSSLESS, -1, RD_ITEM_END);
    end
    qp_plan_on = 1'b0;

    // A bad header ends a lossless tile as any other
    run_tile("lossless, bad header", 9, -1, 4, 10, QUANT_LOSSLESS, 4, RD_ITEM_BADHDR);

    // Dense full-scale lossless blocks keep two coefficients a cycle through the quantizer
    meta_stall_percent = 0;
    gap_percent = 0;
    retire_delay = 1;
    release_delay = 1;
    coef_count = 0;
    eligible_count = 0;
    sample_max = (1 << 15) - 1;
    rice_k = 8;
    run_tile("lossless throughput", 120, 7, 4, 15, QUANT_LOSSLESS, -1, RD_ITEM_END);
    $display("lossless throughput: %0d coefficients in %0d eligible cycles, %.3f a cycle",
             coef_count, eligible_count, real'(coef_count) / real'(eligible_count));
    checks++;
    if (real'(coef_count) < MinRate * real'(eligible_count)) begin
      $error("lossless throughput below %.2f coefficients a cycle", MinRate);
      failures++;
    end
    ts_share = 0;
    rice_k   = 1;

    $display(
        "lossless: %0d levels checked equal to their samples, blocks by Rice parameter 1 to 8: %0d %0d %0d %0d %0d %0d %0d %0d",
        lossless_exact_checks, rice_seen[1], rice_seen[2], rice_seen[3], rice_seen[4],
        rice_seen[5], rice_seen[6], rice_seen[7], rice_seen[8]);
    checks++;
    for (int m = 1; m <= 8; m++) begin
      if (rice_seen[m] == 0) begin
        $error("no lossless block with Rice parameter %0d", m);
        failures++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (seed == 0) seed = 1;
    qp_plan_on = 1'b0;
    lossless = 1'b0;
    rice_k = 1;
    sample_max = 32767;
    rice_seen = '{default: 0};
    lossless_exact_checks = 0;
    failures = 0;
    checks = 0;
    lag_longest = 0;
    ts_share = 0;
    ts_blocks = 0;
    ts_hand_checks = 0;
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
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    $display("loading flat weights");
    load_weights(1'b1);
    run_tile("dense sign hiding", 12, 0, 4, 10, QUANT_SDH, -1, RD_ITEM_END);
    run_tile("mixed sign hiding", 40, -1, 22, 10, QUANT_SDH, -1, RD_ITEM_END);
    run_tile("mixed uniform", 30, -1, 29, 12, QUANT_UNIFORM, -1, RD_ITEM_END);
    run_tile("small steps", 20, 4, 0, 8, QUANT_SDH, -1, RD_ITEM_END);
    run_tile("empty tile", 0, 0, 10, 10, QUANT_SDH, -1, RD_ITEM_END);
    run_tile("all zero blocks", 8, 2, 40, 10, QUANT_SDH, -1, RD_ITEM_END);

    $display("loading random weights");
    load_weights(1'b0);
    run_tile("random weights", 40, -1, pick(0, 63), pick(8, 16), QUANT_SDH, -1, RD_ITEM_END);
    run_tile("clamp at depth 16", 20, 3, 0, 16, QUANT_SDH, -1, RD_ITEM_END);
    run_tile("clamp at qp 63", 20, 3, 63, 16, QUANT_SDH, -1, RD_ITEM_END);
    run_tile("read error", 9, -1, 12, 10, QUANT_SDH, 5, RD_ITEM_RERR);
    run_tile("bad header", 9, -1, 12, 10, QUANT_SDH, 3, RD_ITEM_BADHDR);
    run_tile("directory error", 6, -1, 12, 10, QUANT_SDH, 6, RD_ITEM_DIRERR);
    run_tile("error first", 4, -1, 12, 10, QUANT_SDH, 0, RD_ITEM_RERR);
    for (int t = 0; t < 6; t++) begin
      meta_stall_percent = pick(0, 60);
      gap_percent = pick(0, 50);
      retire_delay = pick(1, 200);
      release_delay = pick(1, 100);
      run_tile($sformatf("random tile %0d", t), pick(1, 50), -1, pick(0, 63), pick(8, 16), pick(0, 1
               ) ? QUANT_SDH : QUANT_UNIFORM, -1, RD_ITEM_END);
    end

    // Reset in the middle of traffic, then start a tile in the first cycle after it
    for (int t = 0; t < 4; t++) begin
      run_tile($sformatf("reset in tile %0d", t), 20, -1, 20, 10, QUANT_SDH, -1, RD_ITEM_END, pick(
               5, 600));
      run_tile($sformatf("after reset %0d", t), 10, -1, 20, 10, QUANT_SDH, -1, RD_ITEM_END);
    end

    // Transform-skip blocks among transform blocks, in both picture modes
    $display("transform skip with random weights");
    meta_stall_percent = 20;
    gap_percent = 20;
    retire_delay = 40;
    release_delay = 10;
    ts_by_hand();
    ts_share = 50;
    run_tile("transform skip mixed with sign hiding", 40, -1, 22, 10, QUANT_SDH, -1, RD_ITEM_END);
    run_tile("transform skip mixed, uniform", 30, -1, 31, 12, QUANT_UNIFORM, -1, RD_ITEM_END);
    ts_share = 100;
    run_tile("transform skip overlay", 30, 5, 27, 10, QUANT_SDH, -1, RD_ITEM_END);
    run_tile("transform skip sparse", 30, 1, 4, 10, QUANT_SDH, -1, RD_ITEM_END);
    run_tile("transform skip all zero", 10, 2, 30, 10, QUANT_SDH, -1, RD_ITEM_END);
    for (int qp = 0; qp <= 4; qp++) begin
      run_tile($sformatf("transform skip full scale at depth 15, qp %0d", qp), 12, 3, qp, 15,
               QUANT_SDH, -1, RD_ITEM_END);
    end
    run_tile("transform skip full scale at qp 63", 12, 3, 63, 15, QUANT_SDH, -1, RD_ITEM_END);
    ts_share = 30;
    for (int t = 0; t < 4; t++) begin
      meta_stall_percent = pick(0, 60);
      gap_percent = pick(0, 50);
      retire_delay = pick(1, 200);
      release_delay = pick(1, 100);
      run_tile($sformatf("random transform-skip tile %0d", t), pick(1, 50), -1, pick(0, 63), pick(
               8, 15), pick(0, 1) ? QUANT_SDH : QUANT_UNIFORM, -1, RD_ITEM_END);
    end
    run_tile("transform skip, bad header", 9, -1, 12, 10, QUANT_SDH, 4, RD_ITEM_BADHDR);
    run_tile("transform skip, reset in tile", 20, -1, 20, 10, QUANT_SDH, -1, RD_ITEM_END, pick(
             5, 600));
    run_tile("transform skip after reset", 10, -1, 20, 10, QUANT_SDH, -1, RD_ITEM_END);
    ts_share = 0;

    // Runs of 4x4 blocks with slow retirement hold each block until block k - 8 retires
    meta_stall_percent = 0;
    gap_percent = 0;
    retire_delay = 300;
    release_delay = 1;
    for (int k = 0; k < 40; k++) begin
      block_t blk;
      blk = make_block(1);
      if (k % 20 < 14) begin
        blk.lw = 2;
        blk.lh = 2;
      end
      fixed_blocks.push_back(blk);
    end
    run_tile("small blocks at the longest lag", 40, 1, 22, 10, QUANT_SDH, -1, RD_ITEM_END);
    $display("blocks taken as the block %0d before retired: %0d", LAG_MAX, lag_longest);
    checks++;
    if (lag_longest == 0) begin
      $error("no block waited for the longest lag");
      failures++;
    end

    // Back to back with an always-ready consumer
    $display("measuring throughput on dense blocks");
    load_weights(1'b1);
    meta_stall_percent = 0;
    gap_percent = 0;
    retire_delay = 1;
    release_delay = 1;
    coef_count = 0;
    eligible_count = 0;
    run_tile("throughput", 120, 0, 4, 10, QUANT_UNIFORM, -1, RD_ITEM_END);
    $display("throughput: %0d coefficients in %0d eligible cycles, %.3f a cycle", coef_count,
             eligible_count, real'(coef_count) / real'(eligible_count));
    checks++;
    if (real'(coef_count) < MinRate * real'(eligible_count)) begin
      $error("throughput below %.2f coefficients a cycle", MinRate);
      failures++;
    end

    // Dense transform-skip blocks of every allowed shape
    load_weights(1'b1);
    ts_share = 100;
    coef_count = 0;
    eligible_count = 0;
    run_tile("transform-skip throughput", 120, 0, 4, 10, QUANT_SDH, -1, RD_ITEM_END);
    $display("transform-skip throughput: %0d coefficients in %0d eligible cycles, %.3f a cycle",
             coef_count, eligible_count, real'(coef_count) / real'(eligible_count));
    checks++;
    if (real'(coef_count) < MinRate * real'(eligible_count)) begin
      $error("transform-skip throughput below %.2f coefficients a cycle", MinRate);
      failures++;
    end
    ts_share = 0;

    // Lossless frames
    $display("lossless frames");
    lossless_cases();

    $display("transform skip: %0d blocks, %0d levels checked against values worked out by hand",
             ts_blocks, ts_hand_checks);
    $display("sign hiding: %0d raised, %0d lowered, %0d moved the first position, %0d at the limit",
             fixes_up, fixes_down, fixes_new_first, fixes_at_limit);
    $display("groups at distance 3: %0d, clamped levels: %0d", distance_three, clamped);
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
