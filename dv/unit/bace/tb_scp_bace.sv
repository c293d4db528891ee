// Arithmetic encoder unit testbench

module tb_scp_bace;
  import scp_pkg::*;

  localparam int unsigned ClockPeriod = 10;

  `include "scp_ref_coder.svh"

  logic clk;
  logic rst_n;
  logic pkt_valid;
  logic pkt_ready;
  coder_pkt_t pkt;
  logic sub_valid;
  logic sub_ready;
  sub_bytes_t sub;
  logic retire_valid;
  retire_t retire;
  logic [2:0] perf_bins;
  logic perf_eligible;

  scp_bace u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pkt_valid_i    (pkt_valid),
      .pkt_ready_o    (pkt_ready),
      .pkt_i          (pkt),
      .sub_valid_o    (sub_valid),
      .sub_ready_i    (sub_ready),
      .sub_o          (sub),
      .escape_i       (1'b0),
      .raw_valid_i    (1'b0),
      .raw_ready_o    (),
      .raw_byte_i     ('0),
      .raw_last_i     (1'b0),
      .retire_valid_o (retire_valid),
      .retire_o       (retire),
      .perf_bins_o    (perf_bins),
      .perf_eligible_o(perf_eligible),
      .perf_counted_o ()
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  // Stimulus and expectations
  coder_pkt_t send_q[$];
  byte unsigned expect_bytes[$];
  int expect_tiles[$];
  longint unsigned expect_retire[$];
  byte unsigned got_bytes[$];
  ref_coder model;

  int unsigned seed;
  int unsigned valid_percent;
  int unsigned ready_percent;
  int tile_errors;
  int retire_errors;
  int tiles_checked;
  int passed;
  int failed;
  longint unsigned bins_coded;
  longint unsigned eligible_cycles;

  function automatic int unsigned next_random();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return seed;
  endfunction

  function automatic coder_pkt_t random_packet(int unsigned skew);
    coder_pkt_t  p;
    int unsigned r;
    p = '0;
    r = next_random() % 100;
    if (r < 4) begin
      p.term_valid = 1'b1;
      p.term_bin   = 1'b0;
    end else begin
      p.ctx_valid = (next_random() % 10) < 8;
      case (skew)
        0: p.prob = PROB_W'(next_random());
        1: p.prob = PROB_W'(next_random() % 600);
        default: p.prob = PROB_W'(32767 - next_random() % 600);
      endcase
      if (next_random() % 4 == 0) begin
        p.ctx_bin = 1'(next_random());
      end else begin
        p.ctx_bin = (next_random() % 32768) < p.prob;
      end
      p.byp_count = 3'(next_random() % 5);
      p.byp_bins  = 4'(next_random()) & 4'((5'd1 << p.byp_count) - 1);
    end
    p.block_end = (next_random() % 8) == 0;
    if (!p.ctx_valid) p.ctx_bin = 1'b0;
    if (!p.ctx_valid) p.prob = '0;
    return p;
  endfunction

  function automatic coder_pkt_t end_packet();
    coder_pkt_t p;
    p = '0;
    p.term_valid = 1'b1;
    p.term_bin = 1'b1;
    p.flush = 1'b1;
    p.block_end = 1'(next_random());
    return p;
  endfunction

  function automatic coder_pkt_t bypass_packet(bit [3:0] bin_bits, int count);
    coder_pkt_t p;
    p = '0;
    p.byp_count = 3'(count);
    p.byp_bins = bin_bits;
    return p;
  endfunction

  // Queue a packet and feed the model
  function automatic void queue_packet(coder_pkt_t p);
    model.code(p);
    if (p.block_end) expect_retire.push_back(model.bitpos);
    send_q.push_back(p);
  endfunction

  function automatic void close_tile();
    queue_packet(end_packet());
    foreach (model.bytes[i]) expect_bytes.push_back(model.bytes[i]);
    expect_tiles.push_back(model.bytes.size());
    model.start();
  endfunction

  function automatic void random_tile(int length, int unsigned skew);
    for (int i = 0; i < length; i++) queue_packet(random_packet(skew));
    close_tile();
  endfunction

  // Bypass packets built bin by bin against the model state. After the run
  // the last bin either carries (finish 1), drops below the boundary
  // (finish 2), or the run is left for the flush (finish 0).
  function automatic void straddle_packets(int run_bins, int finish);
    coder_pkt_t p;
    int count;
    bit done;
    bit b;
    longint unsigned boundary;
    longint unsigned middle;
    p = '0;
    count = 0;
    done = 1'b0;
    for (int i = 0; !done; i++) begin
      boundary = 64'd1 << (33 - model.bits_left);
      middle = (model.low << 1) + model.range;
      b = model.straddle_bin();
      if (i >= run_bins) begin
        if (finish == 0) begin
          break;
        end else if (finish == 1 && middle >= boundary) begin
          b = 1'b1;
          done = 1'b1;
        end else if (finish == 2 && middle <= boundary) begin
          b = 1'b0;
          done = 1'b1;
        end
      end
      model.bypass_bin(b);
      p.byp_bins = {p.byp_bins[2:0], b};
      count++;
      if (count == 4) begin
        p.byp_count = 3'd4;
        send_q.push_back(p);
        p = '0;
        count = 0;
      end
    end
    if (count != 0) begin
      p.byp_count = 3'(count);
      send_q.push_back(p);
    end
  endfunction

  // Random packets until the interval sits across the carry boundary
  function automatic bit reach_straddle(int limit);
    for (int i = 0; i < limit; i++) begin
      queue_packet(random_packet(next_random() % 3));
      if (model.straddling() && model.buffered > 0 && model.buffered_byte != 8'hff) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Drive packets
  initial begin
    pkt_valid = 1'b0;
    pkt = '0;
  end

  always @(posedge clk) begin
    automatic bit taken = pkt_valid && pkt_ready && rst_n;
    if (taken) void'(send_q.pop_front());
    if (!pkt_valid || taken || !rst_n) begin
      if (send_q.size() != 0 && rst_n && (next_random() % 100) < valid_percent) begin
        pkt_valid <= 1'b1;
        pkt <= send_q[0];
      end else begin
        pkt_valid <= 1'b0;
        pkt <= '0;
      end
    end
    sub_ready <= (next_random() % 100) < ready_percent;
    if (rst_n && perf_eligible) begin
      eligible_cycles++;
      bins_coded += perf_bins;
    end
  end

  // Check bytes and retire positions
  always @(posedge clk) begin
    if (rst_n && sub_valid && sub_ready) begin
      for (int j = 0; j < int'(sub.count); j++) got_bytes.push_back(sub.data[8*j+:8]);
      if (sub.tile_end) begin
        int length;
        int first_diff;
        if (expect_tiles.size() == 0) begin
          $display("ERROR: unexpected tile of %0d bytes", got_bytes.size());
          tile_errors++;
        end else begin
          length = expect_tiles.pop_front();
          first_diff = -1;
          for (int k = 0; k < length; k++) begin
            if (first_diff < 0 && (k >= got_bytes.size() || got_bytes[k] != expect_bytes[0])) begin
              first_diff = k;
            end
            void'(expect_bytes.pop_front());
          end
          if (first_diff >= 0 || got_bytes.size() != length) begin
            tile_errors++;
            $display("ERROR: tile %0d: got %0d bytes, expected %0d, first difference at byte %0d",
                     tiles_checked, got_bytes.size(), length, first_diff);
          end
        end
        tiles_checked++;
        got_bytes.delete();
      end
    end
    if (rst_n && retire_valid) begin
      if (expect_retire.size() == 0) begin
        $display("ERROR: unexpected retire at bit %0d", retire.bitpos);
        retire_errors++;
      end else if (64'(retire.bitpos) != expect_retire.pop_front()) begin
        $display("ERROR: retire at bit %0d differs from the reference", retire.bitpos);
        retire_errors++;
      end
    end
  end

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    send_q.delete();
    expect_tiles.delete();
    expect_bytes.delete();
    expect_retire.delete();
    got_bytes.delete();
    model.start();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_queued(string name, int timeout);
    int cycles;
    tile_errors = 0;
    retire_errors = 0;
    cycles = 0;
    while ((send_q.size() != 0 || expect_tiles.size() != 0) && cycles < timeout) begin
      @(posedge clk);
      cycles++;
    end
    repeat (4) @(posedge clk);
    if (cycles >= timeout) begin
      $display("ERROR: %s: timed out with %0d packets and %0d tiles left", name, send_q.size(),
               expect_tiles.size());
      tile_errors++;
    end
    if (expect_retire.size() != 0) begin
      $display("ERROR: %s: %0d retire events missing", name, expect_retire.size());
      retire_errors++;
    end
    if (tile_errors == 0 && retire_errors == 0) begin
      passed++;
      $display("PASS %s (%0d cycles)", name, cycles);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    int n;
    bit found;
    longint unsigned run_bytes;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'h1234_5678;
    if (seed == 0) seed = 1;
    model = new();
    rst_n = 1'b0;
    sub_ready = 1'b0;
    valid_percent = 100;
    ready_percent = 100;
    passed = 0;
    failed = 0;
    tiles_checked = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Empty tile and back-to-back tiles
    random_tile(0, 0);
    random_tile(0, 0);
    random_tile(1, 0);
    run_queued("empty_tiles", 1000);

    // Terminate bins of 0 between context bins
    for (int t = 0; t < 4; t++) begin
      for (int i = 0; i < 50; i++) begin
        coder_pkt_t p;
        p = random_packet(0);
        queue_packet(p);
        p = '0;
        p.term_valid = 1'b1;
        queue_packet(p);
      end
      close_tile();
    end
    run_queued("terminate", 5000);

    // Long 0xFF run resolved by a carry, by no carry, and by the flush
    for (int variant = 0; variant < 3; variant++) begin
      found = 1'b0;
      for (int attempt = 0; attempt < 200 && !found; attempt++) begin
        model.start();
        send_q.delete();
        expect_retire.delete();
        found = reach_straddle(4000);
      end
      if (!found) begin
        $display("ERROR: no straddling state found for the carry test");
        failed++;
        break;
      end
      n = 8 * (300 + 37 * variant);
      straddle_packets(n, (variant + 1) % 3);
      run_bytes = model.buffered;
      if (variant != 2) begin
        for (int i = 0; i < 20; i++) queue_packet(random_packet(0));
      end
      $display("run variant %0d: %0d bytes buffered, %0d resolved by a carry", variant, run_bytes,
               model.longest_carry_run);
      if (run_bytes < longint'(n / 8) || (variant == 0 && model.longest_carry_run < run_bytes)) begin
        $display("ERROR: the 0xFF run is not as intended");
        failed++;
      end
      close_tile();
      run_queued($sformatf("carry_run_%0d", variant), 20000);
    end

    // Random tiles with backpressure on both sides
    valid_percent = 70;
    ready_percent = 60;
    for (int t = 0; t < 40; t++) random_tile(int'(next_random() % 300), next_random() % 3);
    run_queued("random_backpressure", 200000);

    // Skewed probabilities make long runs and large LPS shifts
    valid_percent = 90;
    ready_percent = 30;
    for (int t = 0; t < 10; t++) random_tile(2000, 1 + t % 2);
    run_queued("random_skewed", 400000);

    // Reset in the middle of a tile, then a clean tile
    valid_percent = 100;
    ready_percent = 50;
    random_tile(3000, 0);
    repeat (200) @(posedge clk);
    reset_dut();
    random_tile(500, 0);
    run_queued("reset_mid_tile", 100000);

    // Throughput with an always-ready output
    valid_percent = 100;
    ready_percent = 100;
    bins_coded = 0;
    eligible_cycles = 0;
    for (int t = 0; t < 4; t++) random_tile(2000, 0);
    run_queued("throughput", 100000);
    $display("coder rate %0d.%02d bins a cycle", bins_coded / eligible_cycles,
             (bins_coded * 100 / eligible_cycles) % 100);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scp_bace unit test failed");
    $finish;
  end

endmodule
