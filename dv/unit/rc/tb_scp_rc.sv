// Rate controller unit testbench

module tb_scp_rc;
  import scp_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned MaxBlocks = 64;
  localparam int unsigned QpLatency = 11;

  typedef logic signed [127:0] wide_t;

  logic clk;
  logic rst_n;
  logic tile_start;
  tile_job_t tile_job;
  logic block_valid;
  block_hdr_t block_hdr;
  logic block_take;
  logic qp_valid;
  logic [QP_W-1:0] qp;
  logic retire_valid;
  retire_t retire;
  logic wbound_valid;
  logic [WBOUND_W-1:0] wbound;
  logic lossless;

  scp_rc u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .tile_start_i  (tile_start),
      .tile_job_i    (tile_job),
      .lossless_i    (lossless),
      .block_valid_i (block_valid),
      .block_hdr_i   (block_hdr),
      .block_take_i  (block_take),
      .qp_valid_o    (qp_valid),
      .qp_o          (qp),
      .retire_valid_i(retire_valid),
      .retire_i      (retire),
      .wbound_valid_i(wbound_valid),
      .wbound_i      (wbound)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  int unsigned seed;
  int passed;
  int failed;
  int errors;
  longint unsigned cycle;
  int rises;
  int falls;
  int water_rises;
  int water_held;
  int at_max;
  int at_min;
  int floor_held;
  int lead_rises;
  int lead_held;
  int sum_reserves;
  int peak_reserves;
  int reserve_switches;
  int latency_max;
  int latency_checked;
  int lag_seen[5];

  // Late thresholds and queued decisions, which the lane's own timing never makes
  int late_seen;
  int queued_seen;

  always @(posedge clk) begin
    if (rst_n && retire_valid && u_dut.backlog_q == 0 && !u_dut.threshold_valid_q[u_dut.retire_slot]) begin
      late_seen++;
    end
    if (rst_n && u_dut.backlog_q > 1) queued_seen++;
  end

  // Tile under test
  int block_count;
  longint unsigned cap_bytes;
  longint unsigned coef_count;
  int start_qp;
  int unsigned stored[MaxBlocks];
  bit row_start[MaxBlocks];
  int unsigned bound[MaxBlocks];
  longint unsigned position[MaxBlocks];
  int expect_qp[MaxBlocks];
  int hand_qp[MaxBlocks];
  int lag[MaxBlocks];
  bit running;

  // Lane timing of the tile
  longint take_cycle[MaxBlocks];
  longint bound_due[MaxBlocks];
  longint retire_due[MaxBlocks];
  longint retire_cycle[MaxBlocks];
  longint offer_cycle[MaxBlocks];
  bit qp_seen[MaxBlocks];

  function automatic int unsigned next_random();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return seed;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return next_random() % limit;
  endfunction

  function automatic int unsigned between(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function automatic longint unsigned wide_random(longint unsigned limit);
    longint unsigned value;
    value = {next_random(), next_random()};
    return value % limit;
  endfunction

  // Lags of the tile: the shortest window from 4 to 8 blocks that ends at block k and holds 128
  // stored coefficients, with positions below 0 counting 128, and at most one block shorter
  // than the lag of the block before
  function automatic void find_lags();
    int previous;
    previous = 4;
    for (int k = 0; k < block_count; k++) begin
      longint unsigned sum;
      int fit;
      sum = 0;
      fit = 8;
      for (int d = 1; d <= 8; d++) begin
        sum += (k - d + 1 >= 0) ? longint'(stored[k-d+1]) : 128;
        if (d >= 4 && sum >= 128 && fit == 8) fit = d;
      end
      lag[k] = (fit > previous - 1) ? fit : previous - 1;
      previous = lag[k];
    end
  endfunction

  // Block whose retirement block k waits for
  function automatic int back_of(int k);
    return k - lag[k];
  endfunction

  // QP of block j: the reference's own while the tile runs, the QPs by hand before it
  function automatic int coded_qp(int j);
    return running ? expect_qp[j] : hand_qp[j];
  endfunction

  // Reserve of block j over the bounds of blocks j - 3 to j, with blocks below 0 left out: their
  // sum when block j is at QP 4 or below, else four times the largest, and the bound of block j
  // alone in a lossless tile
  function automatic wide_t reserve_of(int back);
    wide_t sum;
    wide_t peak;
    if (lossless) return wide_t'(bound[back]);
    sum  = 0;
    peak = 0;
    for (int j = back - 3; j <= back; j++) begin
      if (j >= 0) begin
        sum += wide_t'(bound[j]);
        if (wide_t'(bound[j]) > peak) peak = wide_t'(bound[j]);
      end
    end
    return (coded_qp(back) <= 4) ? sum : 4 * peak;
  endfunction

  // Target of block k: C - 32 less the reserve of block j(k)
  function automatic wide_t target_of(int k);
    return wide_t'(8 * (cap_bytes - 4)) - 32 - reserve_of(back_of(k));
  endfunction

  // Reference QP of block k from the rate-control rule, with the QPs of blocks 0 to k - 1 in
  // expect_qp. A rise is a QP above the block before, whatever its cause.
  function automatic int reference_qp(int k, int previous);
    wide_t done;
    wide_t target;
    wide_t load;
    wide_t plan;
    wide_t lead;
    wide_t mark;
    wide_t bits;
    bit recent;
    bit up;
    bit down;
    bit inside_lead;
    int back;
    back = back_of(k);
    if (back < 0) return start_qp;

    // Count the reserves used and the changes between them
    if (!lossless) begin
      if (coded_qp(back) <= 4) sum_reserves++;
      else peak_reserves++;
      if (back > 0 && ((coded_qp(back) <= 4) != (coded_qp(back - 1) <= 4))) reserve_switches++;
    end

    done = 0;
    for (int j = 0; j <= back; j++) done += wide_t'(stored[j]);
    target = target_of(k);
    bits = wide_t'(position[back]);
    load = bits * wide_t'(coef_count);
    plan = target * done;
    lead = target * (done * 16 + wide_t'(coef_count));
    mark = target * (done * 9 + wide_t'(coef_count));
    recent = 1'b0;
    for (int j = back + 1; j < k; j++) begin
      if (expect_qp[j] > expect_qp[j-1]) recent = 1'b1;
    end

    // Row start against the trajectory, from QP 4 or below a sixteenth of the target ahead of it
    up = 1'b0;
    down = 1'b0;
    inside_lead = 1'b0;
    if (row_start[k]) begin
      if (previous <= 4 ? load * 16 > lead : load > plan) up = 1'b1;
      else if (load * 8 < plan * 7) down = 1'b1;
      if (previous <= 4 && up) lead_rises++;
      inside_lead = previous <= 4 && !up && load > plan;
    end

    // Past the target, or above the high-water mark with no rise since block j
    if (bits > target || (!recent && load * 8 > mark)) begin
      if (!up) water_rises++;
      up = 1'b1;
    end else if (recent && load * 8 > mark && !up) begin
      water_held++;
    end
    if (inside_lead && !up) lead_held++;
    // A lossless tile never falls below QP 4
    if (up && previous < 63) return previous + 1;
    if (!up && down && previous > (lossless ? 4 : 0)) return previous - 1;
    if (!up && down && lossless) floor_held++;
    return previous;
  endfunction

  // Draw a tile: shape, cap, pace of its bits and bounds
  task automatic draw_tile(int mode);
    longint unsigned capacity;
    longint unsigned total;
    longint unsigned pace;
    longint unsigned bits;
    int unsigned kind;
    int unsigned sizes;
    block_count = int'(between((mode == 2) ? 12 : 1, MaxBlocks - 8));
    kind = below(8);
    cap_bytes = (kind == 0) ? longint'(between(8, 200)) :
        (kind == 1) ? longint'(between(1 << 24, (1 << 29) - 1)) : longint'(between(200, 1 << 20));
    capacity = 8 * (cap_bytes - 4);
    coef_count = 0;

    // Half the tiles hold runs of small blocks, which stretch the lag up to eight blocks
    sizes = below(4);
    for (int k = 0; k < block_count; k++) begin
      if (below(6) == 0) stored[k] = 0;
      else if (sizes == 0) stored[k] = 16;
      else if (sizes == 1) stored[k] = (below(8) == 0) ? between(64, 1024) : 16 << below(2);
      else stored[k] = between(16, 1024);
      row_start[k] = (k == 0) || (below(3) == 0);
      bound[k] = (below(4) == 0) ? between(264, 58312) : between(264, 4000);
      coef_count += stored[k];
    end
    if (below(6) == 0) coef_count = wide_random(64'hFFFF_FFFF) + 1;
    start_qp = (below(4) == 0) ? ((below(2) == 0) ? int'(between(0, 2)) : int'(between(61, 63))) :
        int'(below(64));
    if (lossless) start_qp = 4;

    // Bits end between a third and 1.6 times the capacity
    total = capacity * between(30, 160) / 100;
    bits = 0;
    for (int k = 0; k < block_count; k++) begin
      pace = total / longint'(block_count);
      pace = pace * between(40, 160) / 100;
      bits += pace;
      if (bits > 64'hFFFF_FFFF) bits = 64'hFFFF_FFFF;
      position[k] = bits;
    end
  endtask

  // Run one tile through the controller with lane-like timing, drawn unless directed
  task automatic run_tile(int mode, bit directed = 1'b0);
    int taken;
    int offered;
    int bounds_sent;
    int retired;
    int previous;
    longint last_bound;
    longint last_retire;
    longint offer_at;
    bit abort;
    int abort_after;

    if (!directed) draw_tile(mode);
    find_lags();
    running = 1'b1;
    qp_seen = '{default: 1'b0};
    abort = (mode == 1) && (below(4) == 0);
    abort_after = int'(between(1, block_count));
    @(negedge clk);
    tile_job = '0;
    tile_job.dst_bytes = 32'(cap_bytes);
    tile_job.coef_count = 32'(coef_count);
    tile_job.qp = QP_W'(start_qp);
    tile_job.block_count = 32'(block_count);
    tile_start = 1'b1;
    @(posedge clk);
    cycle++;
    #1 tile_start = 1'b0;

    taken = 0;
    offered = -1;
    bounds_sent = 0;
    retired = 0;
    previous = start_qp;
    last_bound = 0;
    last_retire = 0;
    offer_at = longint'(cycle) + between(0, 3);
    while (retired < block_count) begin
      @(negedge clk);
      block_take = 1'b0;
      wbound_valid = 1'b0;
      retire_valid = 1'b0;

      // Offer the next block after a short gap
      block_valid = (taken < block_count) && (longint'(cycle) >= offer_at);
      if (block_valid) begin
        if (offered != taken) begin
          offered = taken;
          offer_cycle[taken] = longint'(cycle);
        end
        block_hdr = '0;
        block_hdr.stored = 11'(stored[taken]);
        block_hdr.row_start = row_start[taken];
      end

      // Let the QP settle, since its valid follows the header's lag
      #1;

      // Take it once its QP is valid and block j(k) has retired
      if (block_valid && qp_valid && retired > back_of(taken) && below(4) != 0) begin
        block_take = 1'b1;
        expect_qp[taken] = reference_qp(taken, previous);
        if (int'(qp) != expect_qp[taken]) begin
          errors++;
          if (errors < 10) begin
            $display("[tb] tile block %0d: QP %0d, expected %0d (previous %0d, row start %0b)", taken,
                     qp, expect_qp[taken], previous, row_start[taken]);
          end
        end
        if (expect_qp[taken] > previous) rises++;
        if (expect_qp[taken] < previous) falls++;
        if (expect_qp[taken] == 63) at_max++;
        if (expect_qp[taken] == 0) at_min++;
        if (back_of(taken) >= 0) lag_seen[lag[taken]-4]++;
        previous = expect_qp[taken];
        take_cycle[taken] = longint'(cycle);

        // Schedule its bound and its retirement, both in order
        bound_due[taken] = longint'(cycle) + between(1, 12);
        if (bound_due[taken] <= last_bound) bound_due[taken] = last_bound + 1;
        last_bound = bound_due[taken];
        retire_due[taken] = bound_due[taken] + ((mode == 2) ? between(14, 30) : between(1, 30));
        if (mode == 0 && below(3) == 0) retire_due[taken] = bound_due[taken] + 1;
        if (retire_due[taken] <= last_retire) begin
          retire_due[taken] = last_retire + ((mode == 2) ? 12 : 1);
        end
        last_retire = retire_due[taken];
        offer_at = longint'(cycle) + 1 + ((mode == 2) ? 0 : between(0, 6));
      end

      // Bounds and retirements as they fall due
      if (bounds_sent < taken + block_take && bound_due[bounds_sent] <= longint'(cycle)) begin
        wbound_valid = 1'b1;
        wbound = WBOUND_W'(bound[bounds_sent]);
      end
      if (retired < bounds_sent && retire_due[retired] <= longint'(cycle)) begin
        retire_valid = 1'b1;
        retire.bitpos = 32'(position[retired]);
      end

      // Latency of the QP after the retirement of block j(k), with block k waiting
      if (mode == 2 && block_valid && qp_valid && back_of(taken) >= 0 && !qp_seen[taken]) begin
        int back;
        back = back_of(taken);
        qp_seen[taken] = 1'b1;
        if (retired > back && offer_cycle[taken] <= retire_cycle[back] &&
            take_cycle[taken-1] <= retire_cycle[back]) begin
          latency_checked++;
          if (int'(longint'(cycle) - retire_cycle[back]) > latency_max) begin
            latency_max = int'(longint'(cycle) - retire_cycle[back]);
          end
        end
      end

      @(posedge clk);
      cycle++;
      if (block_take) taken++;
      if (wbound_valid) bounds_sent++;
      if (retire_valid) begin
        retire_cycle[retired] = longint'(cycle) - 1;
        retired++;
      end
      #1;
      if (abort && taken >= abort_after) break;
    end
    @(negedge clk);
    block_valid = 1'b0;
    block_take = 1'b0;
    wbound_valid = 1'b0;
    retire_valid = 1'b0;
    running = 1'b0;
    repeat (between(0, 3)) @(posedge clk);
  endtask

  // Directed tiles

  longint target_bits;

  // Tile of equal blocks with W = 264 everywhere and the cap that gives the target T once four
  // blocks have retired, or from block 0 in a lossless tile
  task automatic flat_tile(int blocks, int unsigned each, longint bits_target, longint unsigned ctile,
                           int qp);
    block_count = blocks;
    target_bits = bits_target;
    cap_bytes = longint'((bits_target + 32 + (lossless ? 1 : 4) * 264) / 8 + 4);
    coef_count = ctile;
    start_qp = qp;
    for (int k = 0; k < blocks; k++) begin
      stored[k] = each;
      row_start[k] = (k == 0);
      bound[k] = 264;
      position[k] = 0;
      hand_qp[k] = qp;
    end
    find_lags();
  endtask

  // Bits of the trajectory and of the high-water mark at block k, rounded down
  function automatic longint unsigned stored_before(int k);
    longint unsigned done;
    done = 0;
    for (int j = 0; j <= back_of(k); j++) done += stored[j];
    return done;
  endfunction

  function automatic longint unsigned trajectory_bits(int k);
    return longint'(target_of(k) * wide_t'(stored_before(k)) / wide_t'(coef_count));
  endfunction

  function automatic longint unsigned lead_bits(int k);
    wide_t sum;
    sum = wide_t'(stored_before(k)) * 16 + wide_t'(coef_count);
    return longint'(target_of(k) * sum / (wide_t'(coef_count) * 16));
  endfunction

  function automatic longint unsigned mark_bits(int k);
    wide_t sum;
    sum = wide_t'(stored_before(k)) * 9 + wide_t'(coef_count);
    return longint'(target_of(k) * sum / (wide_t'(coef_count) * 8));
  endfunction

  // Bits of block j, 50 above the mark at the block j + d that reads them and at most the target
  function automatic longint unsigned above_mark(int j, int d = 4);
    longint unsigned bits;
    bits = mark_bits(j + d) + 50;
    return (bits > longint'(target_of(j + d))) ? longint'(target_of(j + d)) : bits;
  endfunction

  // Whether 50 bits above the mark at block k stay at or under its target
  function automatic bit mark_under_target(int k);
    return mark_bits(k) + 50 <= longint'(target_of(k));
  endfunction

  // Rise by hand at block `from`, which lifts every later block
  task automatic hand_rise(int from);
    for (int k = from; k < block_count; k++) hand_qp[k] = (hand_qp[k] < 63) ? hand_qp[k] + 1 : 63;
  endtask

  // Fall by hand at block `from`, which lowers every later block
  task automatic hand_fall(int from);
    for (int k = from; k < block_count; k++) hand_qp[k] = hand_qp[k] - 1;
  endtask

  // Run the directed tile and compare the controller and the reference with the QPs by hand
  task automatic run_directed(string name);
    int hand_errors;
    errors = 0;
    hand_errors = 0;
    run_tile(0, 1'b1);
    for (int k = 0; k < block_count; k++) begin
      if (expect_qp[k] != hand_qp[k]) begin
        hand_errors++;
        if (hand_errors < 4) begin
          $display("[tb] %s block %0d: reference QP %0d, %0d by hand", name, k, expect_qp[k],
                   hand_qp[k]);
        end
      end
    end
    $display("[tb] %s: QP %0d to %0d over %0d blocks", name, start_qp, expect_qp[block_count-1],
             block_count);
    report(name, errors == 0 && hand_errors == 0);
  endtask

  task automatic directed_cases();

    // Block 0 runs 233 bits over the trajectory, which is above 9/8 of it but under the mark
    flat_tile(12, 64, 8000, 768, 24);
    for (int j = 0; j < 12; j++) position[j] = trajectory_bits(j + 4) + 233;
    run_directed("costly block 0 below the mark");

    // Bits above the mark and under the target until block 27: a rise every fourth block
    flat_tile(32, 64, 16000, 2048, 24);
    for (int j = 0; j < 32; j++) position[j] = above_mark(j);
    for (int k = 4; k < 32; k += 4) begin
      if (mark_under_target(k)) hand_rise(k);
    end
    run_directed("above the mark, once in four blocks");

    // Past the target from block 0: a rise at every block, held at 63 in the second tile
    for (int t = 0; t < 2; t++) begin
      flat_tile(20, 64, 16000, 1280, (t == 0) ? 30 : 60);
      for (int j = 0; j < 20; j++) position[j] = target_bits + 50 * (j + 1);
      for (int k = 4; k < 20; k++) hand_rise(k);
      run_directed((t == 0) ? "past the target, every block" : "past the target, held at 63");
    end

    // Row-start rise at block 4 on the trajectory's side of the mark holds blocks 5 to 7
    flat_tile(16, 64, 16000, 1024, 24);
    row_start[4] = 1'b1;
    position[0] = trajectory_bits(4) + 100;
    for (int j = 1; j < 16; j++) position[j] = above_mark(j);
    hand_rise(4);
    hand_rise(8);
    hand_rise(12);
    run_directed("row-start rise holds the mark");

    // Row-start rise at block 6 counts although block 4 rose at the mark
    flat_tile(16, 64, 16000, 1024, 24);
    row_start[6] = 1'b1;
    for (int j = 0; j < 16; j++) position[j] = above_mark(j);
    hand_rise(4);
    hand_rise(6);
    hand_rise(10);
    hand_rise(14);
    run_directed("row-start rise after a mark rise");

    // A decision to rise at 63 is no rise: block 4 holds 63, block 5 falls at a row start, and
    // block 6 above the mark rises again since none of blocks 3 to 5 rose
    flat_tile(8, 224, 16000, 1600, 63);
    stored[0] = 16;
    stored[1] = 464;
    stored[2] = 0;
    row_start[5] = 1'b1;
    position[0] = 2240;
    position[1] = 3200;
    position[2] = 8000;
    position[3] = 10500;
    for (int j = 4; j < 8; j++) position[j] = 11000 + 100 * j;
    for (int k = 5; k < 8; k++) hand_qp[k] = (k == 5) ? 62 : 63;
    run_directed("rise held at 63 is no rise");

    // Products near 2^67: a 2^32 - 5 byte cap, Ctile = T / 8 and P = 9 D + Ctile on the mark.
    // Blocks of 16 coefficients stretch the lag to eight, so block 8 decides first, with four
    // times the bound of block 0 as the reserve.
    flat_tile(9, 16, 8 * 64'd4294967151, 64'd4294967151, 40);
    for (int j = 0; j < 9; j++) position[j] = 64'hFFFF_FFFF;
    run_directed("on the mark at 67 bits");

    // One bit above it, with Ctile one less
    flat_tile(9, 16, 8 * 64'd4294967150, 64'd4294967150, 40);
    for (int j = 0; j < 9; j++) position[j] = 64'hFFFF_FFFF;
    hand_rise(8);
    run_directed("above the mark at 67 bits");

    // Blocks of 16 coefficients above the mark: a lag of eight, and a rise every eighth block
    flat_tile(48, 16, 16000, 768, 24);
    for (int j = 0; j < 48; j++) position[j] = (j + 8 < 48) ? above_mark(j, 8) : 0;
    for (int k = 8; k < 48; k += 8) begin
      if (mark_under_target(k)) hand_rise(k);
    end
    run_directed("above the mark, once in eight blocks");

    // A large block 12 shortens the lag by one a block, from 8 to 4 at block 15, and the lag
    // then grows back to 8. Block k rises when block j(k) is past the target, here when j is
    // odd. Blocks 12 to 15 read blocks 5, 7, 9 and 11, skipping four verdicts, and blocks 15
    // to 19 all read block 11.
    flat_tile(24, 16, 16000, 1400, 24);
    stored[12] = 1024;
    find_lags();
    for (int j = 0; j < 24; j++) position[j] = (j % 2 == 1) ? target_bits + 100 : 0;
    foreach (hand_qp[k]) begin
      if (k < 24) hand_qp[k] = 24;
    end
    for (int k = 9; k < 24; k++) begin
      if (k == 10 || k == 20 || k == 22) hand_qp[k] = hand_qp[k-1];
      else hand_qp[k] = hand_qp[k-1] + 1;
    end
    run_directed("lag held by its floor");
  endtask

  // Row-start rise from QP 4 on the edge of the lead, 16 P Ctile = T (16 D + Ctile), at block 7.
  // Block 3 holds P = 5000 with T = 16000, D = 256 and Ctile = 1024, which is 5/16 of T, above
  // the trajectory and under the mark.
  task automatic lead_tile(int qp, longint unsigned bits);
    flat_tile(8, 64, 16000, 1024, qp);
    row_start[7] = 1'b1;
    position[3] = bits;
  endtask

  // Tile of one block of 1024 coefficients and empty blocks with unequal bounds. D = Ctile, so
  // only the target raises the QP and only a row start below 7/8 of the trajectory lowers it.
  // The lag grows to 8 at block 7, and from block 8 on block k reads block k - 8.
  task automatic reserve_tile(int blocks, int qp);
    int unsigned bounds[16] = '{
        3000, 700, 12000, 250, 40000, 5100, 900, 64000,
        1800, 26000, 350, 9000, 47000, 600, 15000, 2200
    };
    block_count = blocks;
    cap_bytes = 40000;
    coef_count = 1024;
    start_qp = qp;
    for (int k = 0; k < block_count; k++) begin
      stored[k] = (k == 0) ? 1024 : 0;
      row_start[k] = (k == 0);
      bound[k] = bounds[k%16];
      position[k] = 0;
      hand_qp[k] = qp;
    end
    find_lags();
  endtask

  // Put the bits of blocks `first` to `last` on the targets of the blocks that read them, or
  // `over` bits above, where each of those blocks rises
  task automatic on_targets(int first, int last, int over);
    for (int j = first; j <= last; j++) begin
      position[j] = longint'(target_of(j + 8)) + over;
      if (over > 0) hand_rise(j + 8);
    end
  endtask

  // Lossy tile from QP 4 whose blocks 8 to 15 are coded at QP 5, 5, 4, 4, 5, 5, 4 and 4, by
  // rises at blocks 8 and 12 and falls at the row starts 10 and 14. Blocks 16 to 23 read them,
  // so their reserves switch between four times the largest bound and the sum.
  task automatic switch_tile(int over);
    reserve_tile(24, 4);
    row_start[10] = 1'b1;
    row_start[14] = 1'b1;
    for (int j = 0; j < 8; j++) begin
      position[j] = longint'(target_of(j + 8));
      if (j % 4 == 0) position[j] += 1;
      if (j % 4 == 2) position[j] /= 2;
    end
    hand_rise(8);
    hand_fall(10);
    hand_rise(12);
    hand_fall(14);
    on_targets(8, 15, over);
  endtask

  task automatic reserve_lead_cases();

    // Held from QP 4 on the edge, rising one bit past it, and rising from QP 5 on the edge
    lead_tile(4, 5000);
    run_directed("QP 4 on the lead holds");
    lead_tile(4, 5001);
    hand_rise(7);
    run_directed("QP 4 one bit past the lead rises");
    lead_tile(5, 5000);
    hand_rise(7);
    run_directed("QP 5 on the lead rises");

    // The same edge in a lossless tile, whose reserve is W(j) alone
    lossless = 1'b1;
    lead_tile(4, 5000);
    run_directed("lossless: QP 4 on the lead holds");
    lead_tile(4, 5001);
    hand_rise(7);
    run_directed("lossless: QP 4 one bit past the lead rises");

    // Four unequal bounds before blocks 8 to 15, with blocks below 0 left out at the tile
    // start. On the target no block rises, and one bit above it every block from 8 rises.
    lossless = 1'b0;
    for (int qp = 5; qp >= 4; qp--) begin
      for (int over = 0; over < 2; over++) begin
        string name;
        if (qp == 5) name = "QP 5: reserve of four times the largest bound";
        else name = "QP 4: reserve of the sum of four bounds";
        if (over == 0) name = {name, ", on the target"};
        else name = {name, ", one bit past the target"};
        reserve_tile(16, qp);
        on_targets(0, 7, over);
        run_directed(name);
      end
    end

    // Reserves that follow the QP of block j, not that of block k
    switch_tile(0);
    run_directed("reserves switching with the QP of block j, on the target");
    switch_tile(1);
    run_directed("reserves switching with the QP of block j, one bit past the target");

    // A lossless reserve of the bound of block j alone
    lossless = 1'b1;
    for (int over = 0; over < 2; over++) begin
      reserve_tile(16, 4);
      on_targets(0, 7, over);
      run_directed((over == 0) ? "lossless: reserve of one bound, on the target" :
                   "lossless: reserve of one bound, one bit past the target");
    end
    lossless = 1'b0;
  endtask

  // Lossless tiles: every rule with QP 4 as the floor and the start
  task automatic lossless_cases();
    lossless = 1'b1;

    // Past the lead early, then below the trajectory: rises at rows 4 and 8, falls at rows 12
    // and 16 back to QP 4, where the falls at rows 20 to 28 are held
    for (int t = 0; t < 2; t++) begin
      lossless = (t == 0);
      flat_tile(32, 64, 16000, 2048, 4);
      for (int k = 4; k < 32; k += 4) row_start[k] = 1'b1;
      for (int j = 0; j < 32; j++) position[j] = (j < 8) ? lead_bits(j + 4) + 100 : 0;
      hand_rise(4);
      hand_rise(8);
      hand_fall(12);
      hand_fall(16);
      if (!lossless) begin
        for (int k = 20; k < 32; k += 4) hand_fall(k);
      end
      run_directed(lossless ? "lossless: ahead early, back to QP 4 and held" :
                   "lossy from QP 4: ahead early, then down to QP 1");
    end
    lossless = 1'b1;

    // Far below the trajectory with a row start at every block: QP 4 throughout
    flat_tile(16, 64, 16000, 1024, 4);
    for (int k = 0; k < 16; k++) row_start[k] = 1'b1;
    run_directed("lossless: every fall held at QP 4");

    // Above the mark and under the target: the high-water rule raises from QP 4 every fourth block
    flat_tile(32, 64, 16000, 2048, 4);
    for (int j = 0; j < 32; j++) position[j] = above_mark(j);
    for (int k = 4; k < 32; k += 4) begin
      if (mark_under_target(k)) hand_rise(k);
    end
    run_directed("lossless: above the mark, once in four blocks");

    // Past the target from block 0: a rise at every block from 4
    flat_tile(20, 64, 16000, 1280, 4);
    for (int j = 0; j < 20; j++) position[j] = target_bits + 50 * (j + 1);
    for (int k = 4; k < 20; k++) hand_rise(k);
    run_directed("lossless: past the target, every block");

    // Tiles of unequal caps back to back, each paced against its own cap. The second tile
    // runs past its own target from block 0 but stays under the first tile's mark, so it
    // rises at every block only when its own cap is used.
    flat_tile(16, 64, 40000, 1024, 4);
    for (int k = 4; k < 16; k += 4) row_start[k] = 1'b1;
    for (int j = 0; j < 16; j++) position[j] = trajectory_bits(j + 4) - 100;
    run_directed("lossless: large cap, on its trajectory");
    flat_tile(16, 64, 4000, 1024, 4);
    for (int j = 0; j < 16; j++) position[j] = target_bits + 50 * (j + 1);
    for (int k = 4; k < 16; k++) hand_rise(k);
    run_directed("lossless: small cap after a large one, past its own target");

    lossless = 1'b0;
  endtask

  task automatic report(string name, bit ok);
    if (ok) begin
      passed++;
      $display("[tb] %s: passed", name);
    end else begin
      failed++;
      $display("[tb] %s: FAILED", name);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = seed * 2654435761 + 1;
    rst_n = 1'b0;
    tile_start = 1'b0;
    tile_job = '0;
    block_valid = 1'b0;
    block_hdr = '0;
    block_take = 1'b0;
    retire_valid = 1'b0;
    retire = '0;
    wbound_valid = 1'b0;
    wbound = '0;
    lossless = 1'b0;
    running = 1'b0;
    cycle = 0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Directed tiles of the rate rule
    directed_cases();
    reserve_lead_cases();

    // Random timing, retirements back to back at times
    errors = 0;
    rises = 0;
    falls = 0;
    water_rises = 0;
    water_held = 0;
    at_max = 0;
    at_min = 0;
    late_seen = 0;
    queued_seen = 0;
    lead_rises = 0;
    lead_held = 0;
    sum_reserves = 0;
    peak_reserves = 0;
    reserve_switches = 0;
    lag_seen = '{default: 0};
    for (int t = 0; t < 600; t++) run_tile(0);
    $display("[tb] random timing: %0d rises (%0d high-water, %0d held by a recent rise), %0d falls, %0d blocks at 63, %0d at 0",
             rises, water_rises, water_held, falls, at_max, at_min);
    $display("[tb] random timing: %0d retirements before their thresholds, %0d cycles with two or more decisions queued",
             late_seen, queued_seen);
    $display("[tb] random timing: decided blocks under lags 4 to 8: %0d %0d %0d %0d %0d", lag_seen[0],
             lag_seen[1], lag_seen[2], lag_seen[3], lag_seen[4]);
    $display("[tb] random timing: %0d row-start rises from QP 4 or below past the lead, %0d held inside it",
             lead_rises, lead_held);
    $display("[tb] random timing: %0d reserves of the sum, %0d of four times the largest, %0d switches between them",
             sum_reserves, peak_reserves, reserve_switches);
    report("random timing", errors == 0 && rises > 0 && falls > 0 && water_rises > 0 && water_held > 0 &&
           at_max > 0 && at_min > 0 && late_seen > 0 && queued_seen > 0 && lag_seen[1] > 0 &&
           lag_seen[4] > 0 && lead_rises > 0 && lead_held > 0 && sum_reserves > 0 &&
           peak_reserves > 0 && reserve_switches > 0);

    // Lossless directed tiles and random lossless tiles
    lossless_cases();
    errors = 0;
    rises = 0;
    falls = 0;
    water_rises = 0;
    floor_held = 0;
    lead_rises = 0;
    lead_held = 0;
    lossless = 1'b1;
    for (int t = 0; t < 300; t++) run_tile(0);
    lossless = 1'b0;
    $display("[tb] lossless random timing: %0d rises (%0d high-water), %0d falls, %0d falls held at QP 4",
             rises, water_rises, falls, floor_held);
    $display("[tb] lossless random timing: %0d row-start rises past the lead, %0d held inside it",
             lead_rises, lead_held);
    report("lossless random timing", errors == 0 && rises > 0 && falls > 0 && water_rises > 0 &&
           floor_held > 0 && lead_rises > 0 && lead_held > 0);

    // Tiles cut short by the next tile's start
    errors = 0;
    for (int t = 0; t < 200; t++) run_tile(1);
    report("tiles cut short", errors == 0);

    // Spaced retirements with the block waiting: QP within the stated latency
    errors = 0;
    latency_max = 0;
    latency_checked = 0;
    for (int t = 0; t < 200; t++) run_tile(2);
    $display("[tb] QP at most %0d cycles after the retirement of block j(k) (%0d waits seen)",
             latency_max, latency_checked);
    report("QP latency", errors == 0 && latency_max > 0 && latency_max <= int'(QpLatency));

    $display("[tb] %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
