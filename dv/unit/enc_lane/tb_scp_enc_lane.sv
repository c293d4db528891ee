// Encoder lane unit testbench

module tb_scp_enc_lane;
  import scp_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned TableRows = 128;
  localparam int unsigned TileCycles = 20_000;

  logic clk;
  logic rst_n;

  frame_cfg_t cfg;
  logic job_valid;
  logic job_ready;
  tile_job_t job;
  logic rpt_valid;
  logic rpt_ready;
  tile_report_t rpt;
  logic rd_req_valid;
  logic rd_req_ready;
  rd_req_t rd_req;
  logic rd_item_valid;
  logic rd_item_ready;
  rd_item_t rd_item;
  logic rd_abort;
  logic tbl_req;
  logic tbl_gnt;
  logic tbl_beat_valid;
  table_beat_t tbl_beat;
  logic sub_valid;
  logic sub_ready;
  sub_bytes_t sub;
  logic sub_done;
  logic [31:0] sub_len;

  scp_enc_lane u_lane (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .scale_wr_valid_i (1'b0),
      .scale_wr_i       ('0),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .rpt_valid_o      (rpt_valid),
      .rpt_ready_i      (rpt_ready),
      .rpt_o            (rpt),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_item_valid_i  (rd_item_valid),
      .rd_item_ready_o  (rd_item_ready),
      .rd_item_i        (rd_item),
      .rd_abort_o       (rd_abort),
      .tbl_req_o        (tbl_req),
      .tbl_gnt_i        (tbl_gnt),
      .tbl_beat_valid_i (tbl_beat_valid),
      .tbl_beat_i       (tbl_beat),
      .sub_valid_o      (sub_valid),
      .sub_ready_i      (sub_ready),
      .sub_o            (sub),
      .sub_done_i       (sub_done),
      .sub_len_i        (sub_len),
      .sub_overflow_i   (1'b0),
      .perf_q_coefs_o   (),
      .perf_q_eligible_o(),
      .perf_c_bins_o    (),
      .perf_c_eligible_o(),
      .perf_q_counted_o (),
      .perf_c_counted_o ()
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  // Test state
  int unsigned seed;
  int failures;
  int checks;
  int cycle;
  logic [31:0] table_words[4*TableRows];
  rd_item_t items[$];
  bit range_open;
  int grant_delay;
  int beat_percent;
  int gap_percent;
  bit copy_active;
  int copy_count;
  int copy_end_cycle;
  int error_cycle;
  int tile_end_cycle;
  int sub_count;
  bit report_seen;
  int report_cycle;
  tile_report_t report;
  int early_ends;
  int tiles_passed;
  int tiles_failed;

  // Lossless tiles: flagged blocks, start QP 4, and the QPs the rate controller hands out
  bit lossless;
  int tile_cap;
  int qp_lowest;
  int qp_highest;
  int qps_taken;

  // Blocks of a tile drawn from this seed when it is not zero, so that a tile can be repeated
  int unsigned content_seed;

  function automatic int next_random();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return int'(seed & 32'h7fff_ffff);
  endfunction

  function automatic int pick(int low, int high);
    return low + (next_random() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return pick(0, 99) < percent;
  endfunction

  // Count cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Send the table copy as the register block does, after a grant delay and with gaps
  initial begin
    tbl_gnt = 1'b0;
    tbl_beat_valid = 1'b0;
    tbl_beat = '0;
    forever begin
      @(negedge clk);
      if (tbl_req && rst_n) begin
        copy_active = 1'b1;
        copy_count++;
        repeat (grant_delay) @(negedge clk);
        tbl_gnt = 1'b1;
        for (int row = 0; row < TableRows; row++) begin
          while (!chance(
              beat_percent
          )) begin
            tbl_beat_valid = 1'b0;
            @(negedge clk);
          end
          tbl_beat.row = CTX_BANK_IDX_W'(row);
          for (int j = 0; j < 4; j++) tbl_beat.entries[32*j+:32] = table_words[4*row+j];
          tbl_beat_valid = 1'b1;
          @(negedge clk);
        end
        tbl_beat_valid = 1'b0;
        tbl_gnt = 1'b0;
        copy_active = 1'b0;
        copy_end_cycle = cycle;
      end
    end
  end

  // Accept the read request and deliver the tile's items
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_item_valid <= 1'b0;
      rd_item <= '0;
      range_open <= 1'b0;
    end else begin
      rd_req_ready <= rd_req_valid && !rd_req_ready && (pick(0, 3) == 0);
      if (rd_req_valid && rd_req_ready) begin
        range_open <= 1'b1;
        if (rd_req.mode != RD_MODE_BLOCK) begin
          $error("read request not in block mode: %p", rd_req);
          failures++;
        end
      end
      if (rd_item_valid && rd_item_ready) begin
        rd_item_valid <= 1'b0;
        if (rd_item.kind == RD_ITEM_RERR) begin
          error_cycle <= cycle;
        end
      end
      if ((!rd_item_valid || rd_item_ready) && items.size() != 0 && range_open && !chance(
              gap_percent
          )) begin
        rd_item <= items[0];
        rd_item_valid <= 1'b1;
        if (items[0].kind != RD_ITEM_DATA && items[0].kind != RD_ITEM_HEADER) begin
          range_open <= 1'b0;
        end
        void'(items.pop_front());
      end
    end
  end

  // Take the substream as the packer does and return its length
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_ready <= 1'b0;
      sub_done  <= 1'b0;
      sub_len   <= '0;
      sub_count <= 0;
    end else begin
      sub_ready <= pick(0, 9) != 0;
      sub_done  <= 1'b0;
      if (sub_valid && sub_ready) begin
        sub_count <= sub_count + int'(sub.count);
        if (sub.tile_end) begin
          sub_done <= 1'b1;
          sub_len <= 32'(sub_count + int'(sub.count));
          sub_count <= 0;
          tile_end_cycle <= cycle;
          if (copy_active) early_ends++;
        end
      end
    end
  end

  // Take reports, never while the tile's table copy still streams
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_ready <= 1'b0;
    end else begin
      rpt_ready <= pick(0, 3) != 0;
      if (rpt_valid && rpt_ready) begin
        checks++;
        if (copy_active) begin
          $error("tile %0d reported while its table copy streams", rpt.tile);
          failures++;
        end
        report = rpt;
        report_cycle = cycle;
        report_seen = 1'b1;
      end
    end
  end

  // Record the QP of every block the rate controller hands to the quantizer
  always @(posedge clk) begin
    if (rst_n && u_lane.u_rc.block_take_i) begin
      qps_taken++;
      if (int'(u_lane.u_rc.qp_o) < qp_lowest) qp_lowest = int'(u_lane.u_rc.qp_o);
      if (int'(u_lane.u_rc.qp_o) > qp_highest) qp_highest = int'(u_lane.u_rc.qp_o);
    end
  end

  // Cap check reference. The first form of block k leaves the room
  // C - 32 - 8 (K - 1 - k) - P(k-4) - W(k-3) - W(k-2) - W(k-1) for W(k). In a lossless frame a
  // block that fails it is checked again once block k - 1 has retired, against the room
  // C - 32 - 8 (K - 1 - k) - P(k-1), and only that check may start the tail escape.
  longint cap_wbound[$];
  longint cap_position[$];
  longint cap_dst;
  longint cap_blocks;
  bit cap_lossless;
  int cap_popped;
  int cap_escape_at;
  int cap_checks;
  int cap_second_fits;
  int cap_second_escapes;
  int cap_second_first_block;
  int cap_first_escapes;
  int cap_second_waits;
  int cap_second_kept;

  function automatic longint cap_room(int k, bit second);
    longint room;
    room = 8 * cap_dst - 8 * SLOT_PREFIX_BYTES - ESCAPE_BITS - RAW_HEADER_BITS * (cap_blocks - 1 - k);
    if (second) begin
      if (k >= 1) room -= cap_position[k-1];
    end else begin
      if (k >= 4) room -= cap_position[k-4];
      for (int j = k - 3; j < k; j++) begin
        if (j >= 0) room -= cap_wbound[j];
      end
    end
    return room;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || u_lane.tile_start) begin
      cap_wbound.delete();
      cap_position.delete();
      cap_dst = longint'(u_lane.tile_job.dst_bytes);
      cap_blocks = longint'(u_lane.tile_job.block_count);
      cap_lossless = (cfg.quant == QUANT_LOSSLESS);
      cap_popped = 0;
      cap_escape_at = -1;
    end else begin
      // Check block k against the form that the rule picks, once that form's retirement is in
      if (u_lane.u_bin.u_block.u_cap.check_valid_o && cap_escape_at < 0) begin
        longint room;
        bit second;
        cap_checks++;
        if (cap_wbound.size() <= cap_popped) begin
          $error("cap check of block %0d before its bound", cap_popped);
          failures++;
        end else begin
          second = cap_lossless && cap_wbound[cap_popped] > cap_room(cap_popped, 1'b0);
          if (cap_position.size() < (second ? cap_popped : cap_popped - 3)) begin
            $error("cap check of block %0d after %0d retirements", cap_popped, cap_position.size());
            failures++;
          end else begin
            room = cap_room(cap_popped, second);
            if (room != longint'(u_lane.u_bin.u_block.u_cap.room_q) ||
                (cap_wbound[cap_popped] <= room) != u_lane.u_bin.u_block.u_cap.fits_o) begin
              $error("cap check of block %0d: room %0d, fits %0d, expected room %0d (%s form)",
                     cap_popped, longint'(u_lane.u_bin.u_block.u_cap.room_q),
                     u_lane.u_bin.u_block.u_cap.fits_o, room, second ? "second" : "first");
              failures++;
            end
          end
        end
      end

      // Count the decisions of the taken blocks
      if (u_lane.u_bin.cap_pop && cap_escape_at < 0) begin
        bit second;
        second = cap_lossless && cap_wbound[cap_popped] > cap_room(cap_popped, 1'b0);
        if (second && u_lane.u_bin.u_block.u_cap.fits_o) cap_second_fits++;
        if (second && !u_lane.u_bin.u_block.u_cap.fits_o) cap_second_escapes++;
        if (second && cap_popped == 0) cap_second_first_block++;
        if (second && u_lane.u_bin.u_block.u_cap.check_bounds_kept_q) cap_second_kept++;
        if (!second && !u_lane.u_bin.u_block.u_cap.fits_o) cap_first_escapes++;
        if (!u_lane.u_bin.u_block.u_cap.fits_o) cap_escape_at = cap_popped;
        cap_popped++;
      end
      if (u_lane.u_bin.u_block.u_cap.second_q && !u_lane.u_bin.u_block.u_cap.position_ready &&
          cap_escape_at < 0) begin
        cap_second_waits++;
      end
      if (u_lane.meta_valid && u_lane.meta_ready && !u_lane.meta.no_block) begin
        cap_wbound.push_back(longint'(u_lane.meta.wbound));
      end
      if (u_lane.retire_valid) cap_position.push_back(longint'(u_lane.retire.bitpos));
    end
  end

  // Queue one 4x4 luma block with a few nonzero coefficients, flagged in a lossless frame
  function automatic void push_block(bit row_start);
    rd_item_t item;
    item.kind = RD_ITEM_HEADER;
    item.data = '0;
    item.data[7:0] = 8'd2;
    item.data[15:8] = 8'd2;
    item.data[24] = row_start;
    item.data[24+HDR_FLAG_TS] = lossless;
    item.data[47:32] = 16'd16;
    items.push_back(item);
    for (int row = 0; row < 4; row++) begin
      item.kind = RD_ITEM_DATA;
      for (int j = 0; j < 4; j++) begin
        item.data[16*j+:16] = (pick(0, 2) == 0) ? 16'(pick(-300, 300)) : 16'd0;
      end
      items.push_back(item);
    end
  endfunction

  // Offer a tile and wait for its report. The next job is offered as soon as the
  // report leaves, as the scheduler does for a free lane.
  task automatic run_tile(string name, int blocks, int error_after, int delay, int percent);
    int failures_before = failures;
    int unsigned kept_seed;
    rd_item_t last;
    grant_delay  = delay;
    beat_percent = percent;
    items.delete();
    kept_seed = seed;
    if (content_seed != 0) seed = content_seed;
    for (int k = 0; k < blocks && k != error_after; k++) begin
      push_block(k == 0 || lossless);
    end
    if (content_seed != 0) seed = kept_seed;
    last.kind = (error_after >= 0) ? RD_ITEM_RERR : RD_ITEM_END;
    last.data = '0;
    items.push_back(last);
    error_cycle = -1;
    tile_end_cycle = -1;
    report_seen = 1'b0;
    qp_lowest = 64;
    qp_highest = -1;
    qps_taken = 0;

    $display("[%0d] %s: %0d blocks, read error after %0d, grant after %0d cycles, beats on %0d%%",
             cycle, name, blocks, error_after, delay, percent);
    job_valid <= 1'b1;
    job.tile <= TILE_IDX_W'(pick(0, 63));
    job.src_addr <= addr_t'(pick(0, 1 << 16) * 8);
    job.src_bytes <= 32'(8 * items.size());
    job.block_count <= 32'(blocks);
    job.coef_count <= 32'(16 * blocks);
    job.dst_addr <= '0;
    job.dst_bytes <= 32'(tile_cap);
    job.qp <= lossless ? QP_W'(LOSSLESS_QP) : QP_W'(pick(10, 40));
    do @(posedge clk); while (!(job_valid && job_ready));
    job_valid <= 1'b0;

    for (int wait_cycles = 0; !report_seen; wait_cycles++) begin
      if (wait_cycles == TileCycles) begin
        $error("%s: no report after %0d cycles", name, TileCycles);
        failures++;
        tiles_failed++;
        return;
      end
      @(posedge clk);
    end

    // Check the report
    checks++;
    if (error_after >= 0 && !report.status[TS_READ_ERR]) begin
      $error("%s: read error missing from the report, status %b", name, report.status);
      failures++;
    end
    // The tail escape follows the cap check reference, and an escape makes a lossless tile lossy.
    // Otherwise the lossy bit of a lossless tile depends on the QPs that rate control chose.
    if (error_after < 0 && report.status[TS_ESCAPED] != (cap_escape_at >= 0)) begin
      $error("%s: escape bit %0d, the cap checks escaped at block %0d", name,
             report.status[TS_ESCAPED], cap_escape_at);
      failures++;
    end
    if (error_after < 0 && cap_escape_at >= 0 && report.escaped != 32'(blocks - cap_escape_at)) begin
      $error("%s: report counts %0d escaped blocks from block %0d of %0d", name, report.escaped,
             cap_escape_at, blocks);
      failures++;
    end
    if (lossless && cap_escape_at >= 0 && !report.status[TS_LOSSY]) begin
      $error("%s: an escaped lossless tile is not marked lossy", name);
      failures++;
    end
    report.status[TS_ESCAPED] = 1'b0;
    if (lossless) report.status[TS_LOSSY] = 1'b0;
    if (error_after < 0 && report.status != '0) begin
      $error("%s: unexpected report status %b", name, report.status);
      failures++;
    end
    if (report.blocks != 32'((error_after >= 0) ? error_after : blocks)) begin
      $error("%s: report counts %0d blocks", name, report.blocks);
      failures++;
    end
    if (report.bytes != sub_len) begin
      $error("%s: report gives %0d bytes, substream had %0d", name, report.bytes, sub_len);
      failures++;
    end
    $display("[%0d] %s: read error at %0d, substream end at %0d, copy end at %0d, report at %0d",
             cycle, name, error_cycle, tile_end_cycle, copy_end_cycle, report_cycle);
    if (cap_escape_at >= 0) begin
      $display("[%0d] %s: %0d bytes, tail escape at block %0d", cycle, name, report.bytes,
               cap_escape_at);
    end
    if (qps_taken != 0) begin
      $display("[%0d] %s: block QPs %0d to %0d", cycle, name, qp_lowest, qp_highest);
    end
    if (lossless && qps_taken != 0 && qp_lowest < int'(LOSSLESS_QP)) begin
      $error("%s: a lossless block took QP %0d", name, qp_lowest);
      failures++;
    end
    if (failures == failures_before) begin
      $display("[%0d] %s: passed", cycle, name);
      tiles_passed++;
    end else begin
      tiles_failed++;
    end
  endtask

  // The same 40 blocks lossless at a large cap, which gives their length L, then at caps from
  // 0.5 L to 1.3 L, where the four bounds of the first form no longer fit and the second form
  // decides, and at 48 bytes, where block 0 fails both forms. The lossy frames repeat the caps.
  localparam int CapTiles = 17;
  localparam int CapPercent[7] = '{50, 70, 85, 95, 105, 115, 130};

  task automatic run_cap_tiles();
    int length;
    int second_fits;
    int second_escapes;
    int second_first_block;
    int second_kept;
    int first_escapes;
    int waits;
    string name;
    content_seed = seed | 1;
    cfg.quant = QUANT_LOSSLESS;
    cfg.rice = RICE_W'(pick(1, 8));
    lossless = 1'b1;
    tile_cap = 65536;
    run_tile("cap length, lossless", 40, -1, pick(0, 100), pick(20, 100));
    length = int'(report.bytes);
    second_fits = cap_second_fits;
    second_escapes = cap_second_escapes;
    second_first_block = cap_second_first_block;
    second_kept = cap_second_kept;
    first_escapes = cap_first_escapes;
    waits = cap_second_waits;
    foreach (CapPercent[i]) begin
      tile_cap = length * CapPercent[i] / 100;
      name = $sformatf("lossless at %0d%% of %0d bytes", CapPercent[i], length);
      run_tile(name, 40, -1, pick(0, 100), pick(20, 100));
    end
    tile_cap = 48;
    run_tile("lossless at 48 bytes", 40, -1, pick(0, 100), pick(20, 100));
    $display("lossless near the cap: %0d second checks fit, %0d escaped, %0d at block 0",
             cap_second_fits - second_fits, cap_second_escapes - second_escapes,
             cap_second_first_block - second_first_block);
    $display("lossless near the cap: %0d cycles waited, %0d second checks with every bound kept",
             cap_second_waits - waits, cap_second_kept - second_kept);
    if (cap_second_fits == second_fits || cap_second_escapes == second_escapes ||
        cap_second_first_block == second_first_block || cap_first_escapes != first_escapes ||
        cap_second_kept == second_kept) begin
      $error("lossless tiles near the cap missed a case of the second form");
      failures++;
      tiles_failed++;
    end

    // Lossy frames at the same caps
    lossless = 1'b0;
    cfg.quant = QUANT_SDH;
    second_fits = cap_second_fits;
    second_escapes = cap_second_escapes;
    foreach (CapPercent[i]) begin
      tile_cap = length * CapPercent[i] / 100;
      name = $sformatf("lossy at %0d%% of %0d bytes", CapPercent[i], length);
      run_tile(name, 40, -1, pick(0, 100), pick(20, 100));
    end
    tile_cap = 48;
    run_tile("lossy at 48 bytes", 40, -1, pick(0, 100), pick(20, 100));
    $display("lossy near the cap: %0d escapes on the first form",
             cap_first_escapes - first_escapes);
    if (cap_second_fits != second_fits || cap_second_escapes != second_escapes ||
        cap_first_escapes == first_escapes) begin
      $error("lossy tiles near the cap took a second form or never escaped");
      failures++;
      tiles_failed++;
    end
    content_seed = 0;
    tile_cap = 65536;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (seed == 0) seed = 1;
    failures = 0;
    checks = 0;
    cycle = 0;
    copy_count = 0;
    copy_end_cycle = -1;
    copy_active = 1'b0;
    early_ends = 0;
    tiles_passed = 0;
    tiles_failed = 0;
    gap_percent = 10;
    beat_percent = 100;
    lossless = 1'b0;
    tile_cap = 65536;
    content_seed = 0;
    cap_checks = 0;
    cap_second_fits = 0;
    cap_second_escapes = 0;
    cap_second_first_block = 0;
    cap_first_escapes = 0;
    cap_second_waits = 0;
    cap_second_kept = 0;
    grant_delay = 0;
    for (int i = 0; i < 4 * TableRows; i++) begin
      table_words[i] = 32'(next_random());
      table_words[i][14:0] = 15'(pick(1024, 31743));
    end
    cfg = '0;
    cfg.dir = DIR_ENCODE;
    cfg.chroma = CHROMA_420;
    cfg.quant = QUANT_SDH;
    cfg.bit_depth = 5'd10;
    cfg.init_qp = QP_W'(24);
    cfg.budget_bits = 32'd1_000_000;
    job_valid = 1'b0;
    job = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Read error on the first word while the copy waits for its grant
    run_tile("error first, grant late", 3, 0, 400, 100);
    run_tile("small tile after it", 2, -1, 0, 100);

    // Read error on the first word while the copy streams slowly
    run_tile("error first, slow beats", 2, 0, 0, 20);
    run_tile("error first again", 1, 0, 50, 30);
    run_tile("error after one block", 3, 1, 300, 50);
    run_tile("small tile", 3, -1, 10, 60);

    // Error tiles back to back with random copy timing
    for (int t = 0; t < 6; t++) begin
      run_tile($sformatf("random error tile %0d", t), pick(1, 3), 0, pick(0, 500), pick(10, 100));
    end
    run_tile("last small tile", 2, -1, pick(0, 100), pick(20, 100));

    // Lossless tiles: far under a large cap every row-start fall is held at QP 4, and far over a
    // small cap the QP rises from 4
    cfg.quant = QUANT_LOSSLESS;
    cfg.rice  = RICE_W'(pick(1, 8));
    cfg.ts_en = 1'b1;
    lossless  = 1'b1;
    run_tile("lossless, large cap", 40, -1, pick(0, 100), pick(20, 100));
    if (qps_taken != 40 || qp_highest != int'(LOSSLESS_QP)) begin
      $error("lossless, large cap: %0d blocks at QPs %0d to %0d, all 40 at QP 4 expected",
             qps_taken, qp_lowest, qp_highest);
      failures++;
      tiles_failed++;
    end
    // The transform-skip enable has no effect on a lossless frame
    cfg.ts_en = 1'b0;
    tile_cap  = 256;
    run_tile("lossless, small cap", 40, -1, pick(0, 100), pick(20, 100));
    if (qp_highest <= int'(LOSSLESS_QP)) begin
      $error("lossless, small cap: no QP above 4");
      failures++;
      tiles_failed++;
    end
    lossless  = 1'b0;
    tile_cap  = 65536;
    cfg.quant = QUANT_SDH;
    run_tile("small tile after lossless", 2, -1, pick(0, 100), pick(20, 100));

    run_cap_tiles();

    repeat (20) @(posedge clk);
    if (copy_count != 16 + CapTiles) begin
      $error("%0d table copies for %0d tiles", copy_count, 16 + CapTiles);
      failures++;
    end
    $display("%0d checks, %0d substreams ended while their copy streamed", checks, early_ends);
    $display("%0d cycles of cap checks", cap_checks);
    if (failures != 0 && tiles_failed == 0) tiles_failed = 1;
    $display("%0d passed, %0d failed", tiles_passed, tiles_failed);
    $finish;
  end

endmodule
