// Rate shadow unit testbench

module tb_scp_ctx;
  import scp_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int Contexts = 512;
  localparam int Entries = 208;
  localparam int Arrays = LAG_MAX;
  localparam int Rows = 128;
  localparam int Watchdog = 200000;

  typedef struct {
    bin_pkt_t pkt;
    int       block;
  } item_t;

  // One tile: its table and its packet stream
  class tile_c;
    logic [31:0] words[Contexts];
    item_t items[$];
    int blocks;
    int lags[$];
  endclass

  typedef enum int {
    PhIdle,
    PhRun,
    PhDrain,
    PhCopy
  } phase_e;

  logic clk;
  logic rst_n;
  frame_cfg_t cfg;
  logic init_start;
  logic init_done;
  logic tbl_req;
  logic tbl_gnt;
  logic tbl_beat_valid;
  table_beat_t tbl_beat;
  logic pkt_valid;
  logic pkt_ready;
  bin_pkt_t pkt;
  logic cpkt_valid;
  logic cpkt_ready;
  coder_pkt_t cpkt;
  ctx_entry_t [1:0] dec_entry;
  shadow_t shadow;
  logic shadow_merge;
  logic [LAG_SLOT_W-1:0] shadow_block;
  logic shadow_second;

  scp_ctx #(
      .DECODER(1'b0)
  ) u_ctx (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .init_start_i    (init_start),
      .init_done_o     (init_done),
      .tbl_req_o       (tbl_req),
      .tbl_gnt_i       (tbl_gnt),
      .tbl_beat_valid_i(tbl_beat_valid),
      .tbl_beat_i      (tbl_beat),
      .pkt_valid_i     (pkt_valid),
      .pkt_ready_o     (pkt_ready),
      .pkt_i           (pkt),
      .cpkt_valid_o    (cpkt_valid),
      .cpkt_ready_i    (cpkt_ready),
      .cpkt_o          (cpkt),
      .dec_rd_en_i     ('0),
      .dec_rd_idx_i    ('0),
      .dec_rd_entry_o  (dec_entry),
      .dec_wr_en_i     (1'b0),
      .dec_wr_idx_i    ('0),
      .dec_wr_entry_i  ('0),
      .shadow_o        (shadow),
      .shadow_merge_i  (shadow_merge),
      .shadow_block_i  (shadow_block),
      .shadow_second_i (shadow_second)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  // Reference contexts and rate shadow
  int ref_p0[Contexts];
  int ref_p1[Contexts];
  int ref_s0[Contexts];
  int ref_s1[Contexts];
  int ref_shadow[Entries];
  int ref_initial[Entries];
  bit ref_valid[Arrays][Entries];
  int ref_pq[Arrays][Entries];
  int ref_block;
  coder_pkt_t expect_q[$];

  // Sequencer state
  tile_c tile_q[$];
  tile_c tile;
  phase_e phase;
  int head;
  int merges;
  int merged;
  bit merge_step;
  int retired;
  int sent;
  int received;
  int next_row;
  int drain_wait;
  int cycles;

  // Results
  int errors;
  int passed;
  int failed;
  int checks;
  int merge_count;
  int double_merges;
  int longest_lags;
  int merged_entries;
  int stalled_cycles;

  function automatic int entry_of(int ctx);
    if (ctx < 60) return ctx;
    if (ctx >= 128 && ctx < 224) return 60 + ctx - 128;
    if (ctx >= 256 && ctx < 308) return 156 + ctx - 256;
    return -1;
  endfunction

  function automatic int prob_step(int p, int s, bit b);
    return p - (p >> s) + (b ? (32767 >> s) : 0);
  endfunction

  function automatic int quantize(int p0, int p1);
    return ((p0 + p1) >> 1) >> 9;
  endfunction

  function automatic int chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Reset the reference at the tile-start copy
  function automatic void ref_tile_start(tile_c t);
    for (int c = 0; c < Contexts; c++) begin
      int p;
      int e;
      p = t.words[c] & 32'h7fff;
      ref_p0[c] = p;
      ref_p1[c] = p;
      ref_s0[c] = (t.words[c] >> 16) & 15;
      ref_s1[c] = (t.words[c] >> 20) & 15;
      e = entry_of(c);
      if (e >= 0) begin
        ref_shadow[e]  = quantize(p, p);
        ref_initial[e] = ref_shadow[e];
      end
    end
    for (int j = 0; j < Arrays; j++) begin
      for (int e = 0; e < Entries; e++) ref_valid[j][e] = 1'b0;
    end
    ref_block = 0;
    expect_q.delete();
  endfunction

  // Code one packet in the reference
  function automatic void ref_send(bin_pkt_t p);
    coder_pkt_t c;
    c = '0;
    c.ctx_valid = p.ctx_valid;
    c.ctx_bin = p.ctx_bin;
    c.byp_count = p.byp_count;
    c.byp_bins = p.byp_bins;
    c.term_valid = p.term_valid;
    c.term_bin = p.term_bin;
    c.block_end = p.block_end;
    c.flush = p.flush;
    if (p.ctx_valid) begin
      int x;
      int e;
      x = int'(p.ctx_idx);
      c.prob = PROB_W'((ref_p0[x] + ref_p1[x]) >> 1);
      ref_p0[x] = prob_step(ref_p0[x], ref_s0[x], p.ctx_bin);
      ref_p1[x] = prob_step(ref_p1[x], ref_s1[x], p.ctx_bin);
      e = entry_of(x);
      if (e >= 0) begin
        ref_valid[ref_block%Arrays][e] = 1'b1;
        ref_pq[ref_block%Arrays][e] = quantize(ref_p0[x], ref_p1[x]);
      end
    end
    expect_q.push_back(c);
    if (p.block_end) ref_block++;
  endfunction

  function automatic void ref_merge(int j);
    for (int e = 0; e < Entries; e++) begin
      if (ref_valid[j][e]) begin
        if (ref_shadow[e] != ref_pq[j][e]) merged_entries++;
        ref_shadow[e] = ref_pq[j][e];
        ref_valid[j][e] = 1'b0;
      end
    end
    merge_count++;
  endfunction

  // Stream building
  function automatic logic [31:0] random_word();
    logic [31:0] w;
    int s0;
    int s1;
    w  = $urandom;
    s0 = chance(10) ? (chance(50) ? 0 : 15) : 1 + $urandom % 9;
    s1 = chance(10) ? (chance(50) ? 0 : 15) : 1 + $urandom % 9;
    w[19:16] = 4'(s0);
    w[23:20] = 4'(s1);
    return w;
  endfunction

  // Retirement lag of every block from its stored coefficient count, by the rule of the coding
  // specification
  function automatic void tile_lags(tile_c t, int stored[$]);
    int previous;
    previous = LAG_MIN;
    t.lags.delete();
    foreach (stored[k]) begin
      int sum;
      int fit;
      int lag;
      sum = 0;
      fit = LAG_MAX;
      for (int d = 1; d <= LAG_MAX; d++) begin
        sum += (k - d + 1 >= 0) ? stored[k-d+1] : LAG_COEFS;
        if (d >= LAG_MIN && sum >= LAG_COEFS) begin
          fit = d;
          break;
        end
      end
      lag = (fit > previous - 1) ? fit : previous - 1;
      if (lag == LAG_MAX) longest_lags++;
      t.lags.push_back(lag);
      previous = lag;
    end
  endfunction

  // Stored counts in runs of small or large blocks, so that the lag climbs to eight and falls
  function automatic void random_lags(tile_c t, int blocks);
    int stored[$];
    bit in_run;
    in_run = chance(50);
    for (int b = 0; b < blocks; b++) begin
      if (chance(15)) in_run = !in_run;
      stored.push_back(in_run ? (chance(80) ? 16 : 32) : (chance(50) ? 64 : 256 << ($urandom % 3)));
    end
    tile_lags(t, stored);
  endfunction

  function automatic void random_table(tile_c t);
    for (int c = 0; c < Contexts; c++) t.words[c] = random_word();
  endfunction

  function automatic int random_shadow_ctx();
    int e;
    e = $urandom % Entries;
    if (e < 60) return e;
    if (e < 156) return 128 + e - 60;
    return 256 + e - 156;
  endfunction

  function automatic int random_other_ctx();
    int r;
    r = $urandom % 4;
    if (r == 0) return 60 + $urandom % 68;
    if (r == 1) return 224 + $urandom % 32;
    if (r == 2) return 308 + $urandom % 76;
    return 384 + $urandom % 128;
  endfunction

  function automatic void add(tile_c t, bin_pkt_t p, int block);
    item_t it;
    it.pkt = p;
    it.block = block;
    t.items.push_back(it);
  endfunction

  function automatic bin_pkt_t ctx_packet(int ctx, bit bin);
    bin_pkt_t p;
    p = '0;
    p.ctx_valid = 1'b1;
    p.ctx_idx = CTX_IDX_W'(ctx);
    p.ctx_bin = bin;
    return p;
  endfunction

  function automatic bin_pkt_t bypass_packet();
    bin_pkt_t p;
    p = '0;
    p.byp_count = 3'(1 + $urandom % 4);
    p.byp_bins = 4'($urandom);
    return p;
  endfunction

  // Random blocks over a small set of hot contexts, so that a context is
  // written again in the same block and in the next cycle
  function automatic void random_stream(tile_c t, int blocks, bit end_inside);
    int hot[8];
    t.items.delete();
    for (int b = 0; b < blocks; b++) begin
      int packets;
      for (int h = 0; h < 8; h++) hot[h] = random_shadow_ctx();
      packets = chance(5) ? 1 : 1 + $urandom % 24;
      for (int n = 0; n < packets; n++) begin
        bin_pkt_t p;
        int r;
        r = $urandom % 100;
        if (r < 55) begin
          p = ctx_packet(hot[$urandom%8], chance(60));
        end else if (r < 75) begin
          p = ctx_packet(random_shadow_ctx(), chance(50));
        end else if (r < 85) begin
          p = ctx_packet(random_other_ctx(), chance(50));
        end else if (r < 97) begin
          p = bypass_packet();
        end else begin
          p = '0;
          p.term_valid = 1'b1;
        end
        if (p.ctx_valid && chance(40)) begin
          p.byp_count = 3'($urandom % 5);
          p.byp_bins  = 4'($urandom);
        end
        p.block_end = (n == packets - 1) && !(end_inside && b == blocks - 1);
        add(t, p, b);
      end
    end
    t.blocks = blocks;
    random_lags(t, blocks);
  endfunction

  // Cycle loop: check the state after an edge, drive, then account for the
  // handshakes of the next edge
  function automatic void check_cycle();
    int bad;
    if (phase == PhCopy && init_done) begin
      phase = tile.items.size() ? PhRun : PhDrain;
      drain_wait = 0;
    end
    if (phase == PhCopy) return;
    bad = 0;
    for (int e = 0; e < Entries; e++) begin
      if (int'(shadow[e]) != ref_shadow[e]) begin
        if (errors + bad < 10) begin
          $display("ERROR: cycle %0d: shadow entry %0d is %0d, expected %0d (block %0d, %0d merges)",
                   cycles, e, shadow[e], ref_shadow[e], ref_block, merges);
        end
        bad++;
      end
    end
    if (bad != 0) errors++;
    checks++;
  endfunction

  task automatic drive_cycle();
    int k;
    bit waiting;

    cpkt_ready = chance(75);
    init_start = 1'b0;
    shadow_merge = 1'b0;
    shadow_block = '0;
    shadow_second = 1'b0;
    merge_step = 1'b0;

    // Table beats in row order, with gaps
    tbl_gnt = 1'b0;
    tbl_beat_valid = 1'b0;
    if (tbl_req && chance(80)) begin
      tbl_gnt = 1'b1;
      tbl_beat_valid = 1'b1;
      tbl_beat.row = 7'(next_row);
      for (int j = 0; j < 4; j++) tbl_beat.entries[32*j+:32] = tile.words[4*next_row+j];
    end

    // Next tile once the lane is empty
    if (phase == PhRun && head == tile.items.size() && !pkt_valid) begin
      phase = PhDrain;
      drain_wait = $urandom % 20;
    end
    if (phase == PhDrain || phase == PhIdle) begin
      if (drain_wait > 0) begin
        drain_wait--;
      end else if (sent == received && !cpkt_valid && tile_q.size() != 0) begin
        tile = tile_q.pop_front();
        init_start = 1'b1;
        phase = PhCopy;
        head = 0;
        next_row = 0;
        return;
      end
    end

    // Before block k starts, merge blocks up to k - d(k) once they have retired. That is zero,
    // one or two blocks, and only blocks that exist take the step.
    k = merges;
    waiting = (head < tile.items.size()) && (tile.items[head].block >= k) && !pkt_valid;
    if ((phase == PhRun || phase == PhDrain) && k < tile.blocks) begin
      int newest;
      newest = k - tile.lags[k];
      if (newest < merged) begin
        merge_step = 1'b1;
      end else if (retired > newest && chance(waiting ? 40 : 8)) begin
        merge_step = 1'b1;
        shadow_merge = 1'b1;
        shadow_block = LAG_SLOT_W'(merged % Arrays);
        shadow_second = (newest == merged + 1);
      end
    end

    // Present the next packet once its block may start
    if (phase == PhRun && !pkt_valid && head < tile.items.size()) begin
      if (tile.items[head].block < merges) begin
        if (chance(70)) begin
          pkt_valid = 1'b1;
          pkt = tile.items[head].pkt;
        end
      end else begin
        stalled_cycles++;
      end
    end
  endtask

  function automatic void account_cycle();
    if (init_start) begin
      ref_tile_start(tile);
      merges = 0;
      merged = 0;
      retired = 0;
      sent = 0;
      received = 0;
    end
    if (shadow_merge) begin
      ref_merge(int'(shadow_block));
      merged++;
      if (shadow_second) begin
        ref_merge((int'(shadow_block) + 1) % Arrays);
        merged++;
        double_merges++;
      end
    end
    if (merge_step) merges++;
    if (tbl_gnt && tbl_beat_valid) next_row++;
    if (pkt_valid && pkt_ready) begin
      ref_send(pkt);
      head++;
      sent++;
    end
    if (cpkt_valid && cpkt_ready) begin
      coder_pkt_t want;
      received++;
      if (expect_q.size() == 0) begin
        $display("ERROR: cycle %0d: unexpected coder packet", cycles);
        errors++;
      end else begin
        want = expect_q.pop_front();
        if (!want.ctx_valid) want.prob = cpkt.prob;
        if (cpkt != want) begin
          $display("ERROR: cycle %0d: coder packet %h, expected %h", cycles, cpkt, want);
          errors++;
        end
      end
      if (cpkt.block_end) retired++;
    end
  endfunction

  // The packet handshake is settled after the inputs, so the loop clears
  // pkt_valid itself once the packet was taken
  initial begin
    bit taken;
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n) continue;
      cycles++;
      if (taken) pkt_valid = 1'b0;
      check_cycle();
      drive_cycle();
      #2;
      taken = pkt_valid && pkt_ready;
      account_cycle();
    end
  end

  // Scenario runner
  task automatic run(string name);
    int errors_before;
    int start;
    errors_before = errors;
    start = cycles;
    while ((tile_q.size() != 0 || phase != PhDrain || sent != received || pkt_valid)
           && cycles - start < Watchdog) begin
      @(posedge clk);
    end
    @(posedge clk);
    if (cycles - start >= Watchdog) begin
      $display("ERROR: %s: timed out", name);
      errors++;
    end
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s (%0d cycles, %0d merges so far)", name, cycles - start, merge_count);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Two tiles on one table: the first leaves every pending array full, the
  // second writes one context, so anything carried over shows at its merges
  task automatic two_tiles(bit new_table);
    tile_c tile_a;
    tile_c tile_b;
    int carried;
    int stored[$];

    tile_a = new();
    random_table(tile_a);
    for (int b = 0; b < Arrays; b++) begin
      for (int e = 0; e < Entries; e++) begin
        int c;
        c = e < 60 ? e : (e < 156 ? 128 + e - 60 : 256 + e - 156);
        add(tile_a, ctx_packet(c, (b + e) % 3 != 0), b);
      end
      tile_a.items[tile_a.items.size()-1].pkt.block_end = 1'b1;
    end
    tile_a.blocks = Arrays;
    stored.delete();
    for (int b = 0; b < Arrays; b++) stored.push_back(256);
    tile_lags(tile_a, stored);

    tile_b = new();
    if (new_table) random_table(tile_b);
    else tile_b.words = tile_a.words;
    add(tile_b, ctx_packet(5, 1'b1), 0);
    tile_b.items[0].pkt.block_end = 1'b1;
    for (int b = 1; b < Arrays; b++) begin
      bin_pkt_t p;
      p = bypass_packet();
      p.block_end = 1'b1;
      add(tile_b, p, b);
    end
    tile_b.blocks = Arrays;
    stored.delete();
    for (int b = 0; b < Arrays; b++) stored.push_back(16);
    tile_lags(tile_b, stored);

    tile_q.push_back(tile_a);
    while (tile_q.size() != 0 || phase != PhDrain || sent != received || pkt_valid
           || merged != LAG_MIN) begin
      @(posedge clk);
    end

    // Count what would carry over into the next tile
    carried = 0;
    for (int j = 0; j < Arrays; j++) begin
      for (int e = 0; e < Entries; e++) begin
        if (ref_valid[j][e] && ref_pq[j][e] != ref_initial[e]) carried++;
      end
    end
    $display("first tile ends with %0d pending entries away from the table", carried);
    if (carried == 0) begin
      $display("ERROR: the first tile leaves nothing that could carry over");
      errors++;
    end
    tile_q.push_back(tile_b);
  endtask

  int seed;

  initial begin
    tile_c t;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("scp_ctx rate shadow unit test, seed %0d", seed);

    cfg = '0;
    rst_n = 1'b0;
    init_start = 1'b0;
    tbl_gnt = 1'b0;
    tbl_beat_valid = 1'b0;
    tbl_beat = '0;
    pkt_valid = 1'b0;
    pkt = '0;
    cpkt_ready = 1'b0;
    shadow_merge = 1'b0;
    shadow_block = '0;
    shadow_second = 1'b0;
    merge_step = 1'b0;
    phase = PhIdle;
    tile = new();
    head = 0;
    merges = 0;
    merged = 0;
    retired = 0;
    sent = 0;
    received = 0;
    drain_wait = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    $display("finding 6: two tiles on one table");
    two_tiles(1'b0);
    run("two_tiles_same_table");

    $display("finding 6: two tiles on different tables");
    two_tiles(1'b1);
    run("two_tiles_new_table");

    $display("random streams, merges and tile starts");
    for (int n = 0; n < 12; n++) begin
      t = new();
      random_table(t);
      random_stream(t, 1 + $urandom % 40, chance(50));
      tile_q.push_back(t);
    end
    run("random_tiles");

    $display("long tile");
    t = new();
    random_table(t);
    random_stream(t, 300, 1'b0);
    tile_q.push_back(t);
    run("long_tile");

    $display("%0d cycles, %0d shadow checks, %0d merges changing %0d entries, %0d stalled cycles",
             cycles, checks, merge_count, merged_entries, stalled_cycles);
    $display("%0d merges of two blocks, %0d blocks at a lag of %0d", double_merges, longest_lags,
             LAG_MAX);
    if (merged_entries == 0) begin
      $display("ERROR: no merge changed the shadow");
      failed++;
    end
    if (double_merges == 0 || longest_lags == 0) begin
      $display("ERROR: no merge of two blocks or no block at the longest lag");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scp_ctx rate shadow unit test failed");
    $finish;
  end

endmodule
