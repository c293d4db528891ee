// Decoder parser unit testbench

module tb_bacd;
  import scp_pkg::*;
  import scp_bacd_pkg::*;

  localparam int unsigned TileTimeout = 400000;
  localparam longint unsigned SrcBase = 64'h10_0000_0000;
  localparam longint unsigned DstBase = 64'h20_0000_0000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Parser with the lane's context memory
  frame_cfg_t cfg;
  logic job_valid, job_ready;
  tile_job_t job;
  logic rpt_valid, rpt_ready;
  tile_report_t rpt;
  logic rd_req_valid, rd_req_ready;
  rd_req_t rd_req;
  logic rd_item_valid, rd_item_ready;
  rd_item_t rd_item;
  logic rd_abort;
  logic init_start, init_done;
  logic tbl_req, tbl_gnt, tbl_beat_valid;
  table_beat_t tbl_beat;
  logic [1:0] ctx_rd_en;
  logic [1:0][CTX_IDX_W-1:0] ctx_rd_idx;
  ctx_entry_t [1:0] ctx_rd_entry;
  logic ctx_wr_en;
  logic [CTX_IDX_W-1:0] ctx_wr_idx;
  ctx_entry_t ctx_wr_entry;
  logic deq_tile_valid;
  addr_t deq_tile_addr;
  logic deq_valid, deq_ready;
  logic deq_hdr_en;
  dec_block_t deq_hdr;
  logic [1:0] deq_lvl_en;
  dec_level_t [1:0] deq_lvl;
  logic deq_commit, deq_drop, deq_tile_end;
  logic deq_tile_done;
  logic bw_idle, bw_err;
  logic [2:0] perf_bins;
  logic perf_eligible;

`ifdef LANE
  // Watch the parser outputs inside the whole lane
  logic scale_wr_valid;
  scale_wr_t scale_wr;
  logic bw_base_valid;
  addr_t bw_base;
  logic bw_item_valid, bw_item_ready;
  bw_item_t bw_item;

  scp_dec_lane #(
      .AXI_DATA_W(256)
  ) u_lane (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .scale_wr_valid_i (scale_wr_valid),
      .scale_wr_i       (scale_wr),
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
      .bw_base_valid_o  (bw_base_valid),
      .bw_base_o        (bw_base),
      .bw_item_valid_o  (bw_item_valid),
      .bw_item_ready_i  (bw_item_ready),
      .bw_item_o        (bw_item),
      .bw_idle_i        (bw_idle),
      .bw_err_i         (bw_err),
      .perf_d_bins_o    (perf_bins),
      .perf_d_eligible_o(perf_eligible)
  );

  assign deq_tile_valid = u_lane.deq_tile_valid;
  assign deq_tile_addr = u_lane.deq_tile_addr;
  assign deq_valid = u_lane.deq_valid;
  assign deq_ready = u_lane.deq_ready;
  assign deq_hdr_en = u_lane.deq_hdr_en;
  assign deq_hdr = u_lane.deq_hdr;
  assign deq_lvl_en = u_lane.deq_lvl_en;
  assign deq_lvl = u_lane.deq_lvl;
  assign deq_commit = u_lane.deq_commit;
  assign deq_drop = u_lane.deq_drop;
  assign deq_tile_end = u_lane.deq_tile_end;
  assign deq_tile_done = u_lane.deq_tile_done;
`else
  scp_bacd u_bacd (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .rpt_valid_o     (rpt_valid),
      .rpt_ready_i     (rpt_ready),
      .rpt_o           (rpt),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_req_o        (rd_req),
      .rd_item_valid_i (rd_item_valid),
      .rd_item_ready_o (rd_item_ready),
      .rd_item_i       (rd_item),
      .rd_abort_o      (rd_abort),
      .init_start_o    (init_start),
      .init_done_i     (init_done),
      .ctx_rd_en_o     (ctx_rd_en),
      .ctx_rd_idx_o    (ctx_rd_idx),
      .ctx_rd_entry_i  (ctx_rd_entry),
      .ctx_wr_en_o     (ctx_wr_en),
      .ctx_wr_idx_o    (ctx_wr_idx),
      .ctx_wr_entry_o  (ctx_wr_entry),
      .deq_tile_valid_o(deq_tile_valid),
      .deq_tile_addr_o (deq_tile_addr),
      .deq_valid_o     (deq_valid),
      .deq_ready_i     (deq_ready),
      .deq_hdr_en_o    (deq_hdr_en),
      .deq_hdr_o       (deq_hdr),
      .deq_lvl_en_o    (deq_lvl_en),
      .deq_lvl_o       (deq_lvl),
      .deq_commit_o    (deq_commit),
      .deq_drop_o      (deq_drop),
      .deq_tile_end_o  (deq_tile_end),
      .deq_tile_done_i (deq_tile_done),
      .bw_idle_i       (bw_idle),
      .bw_err_i        (bw_err),
      .perf_bins_o     (perf_bins),
      .perf_eligible_o (perf_eligible)
  );

  logic pkt_ready_unused, cpkt_valid_unused;
  coder_pkt_t cpkt_unused;

  scp_ctx #(
      .DECODER(1'b1)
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
      .pkt_valid_i     (1'b0),
      .pkt_ready_o     (pkt_ready_unused),
      .pkt_i           ('0),
      .cpkt_valid_o    (cpkt_valid_unused),
      .cpkt_ready_i    (1'b0),
      .cpkt_o          (cpkt_unused),
      .dec_rd_en_i     (ctx_rd_en),
      .dec_rd_idx_i    (ctx_rd_idx),
      .dec_rd_entry_o  (ctx_rd_entry),
      .dec_wr_en_i     (ctx_wr_en),
      .dec_wr_idx_i    (ctx_wr_idx),
      .dec_wr_entry_i  (ctx_wr_entry)
  );

`endif

  // Random source and knobs
  int unsigned rng_state;

  function automatic int unsigned next_rand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned n);
    return (n == 0) ? 0 : next_rand() % n;
  endfunction

  function automatic bit gap_draw();
    return rand_below(100) < 20;
  endfunction

  int unsigned item_gap_pct;
  int unsigned deq_stall_pct;
  int unsigned bw_busy_pct;

  // Context table
  logic [31:0] table_word[TABLE_ENTRIES];
  int unsigned ctx_p0[TABLE_ENTRIES];
  int unsigned ctx_p1[TABLE_ENTRIES];
  int unsigned ctx_s0[TABLE_ENTRIES];
  int unsigned ctx_s1[TABLE_ENTRIES];

  function automatic void make_table();
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      int unsigned prob = rand_below(32768);
      int unsigned s0 = 1 + rand_below(7);
      int unsigned s1 = 4 + rand_below(6);
      if (rand_below(50) == 0) s0 = 0;
      table_word[i] = {8'h00, 4'(s1), 4'(s0), 1'b0, 15'(prob)};
    end
  endfunction

  // Grant the table copy and stream its 128 beats
  initial begin
    tbl_gnt = 1'b0;
    tbl_beat_valid = 1'b0;
    tbl_beat = '0;
    forever begin
      @(posedge clk);
      if (tbl_req && !tbl_gnt) begin
        repeat (rand_below(4)) @(posedge clk);
        tbl_gnt <= 1'b1;
        for (int row = 0; row < 128 && rst_n; row++) begin
          tbl_beat_valid <= 1'b1;
          tbl_beat.row   <= 7'(row);
          for (int j = 0; j < 4; j++) tbl_beat.entries[32*j+:32] <= table_word[4*row+j];
          @(posedge clk);
          while (rst_n && gap_draw()) begin
            tbl_beat_valid <= 1'b0;
            @(posedge clk);
          end
        end
        tbl_beat_valid <= 1'b0;
        tbl_gnt <= 1'b0;
        @(posedge clk);
      end
    end
  end

  int errors;

  // Behavioural encoder
  byte unsigned stream[$];
  longint unsigned enc_low;
  int enc_range;
  int enc_bits_left;
  int enc_buffered;
  int enc_buffered_byte;
  int bit_acc;
  int bit_fill;
  longint unsigned bins_coded;

  // Substream bits that the decoder has read after each bin: nine to start, then every
  // renormalization shift and bypass bin. An end-of-tile bin of 1 reads none.
  int dec_need;

  // Bin of block mark_block (or the sign of level mark_key) whose substream bits mark_need
  // records, for a cut right after it
  typedef enum int {
    MarkNone,
    MarkSign,
    MarkWidth,
    MarkHeightFirst,
    MarkHeight,
    MarkQpOnes
  } mark_e;

  mark_e mark_kind;
  int mark_block;
  int mark_key;
  int mark_need;

  function automatic void mark_after(int k, mark_e kind);
    if (k == mark_block && mark_kind == kind) mark_need = dec_need;
  endfunction

  function automatic void emit(int value);
    stream.push_back(8'(value));
  endfunction

  function automatic void put_bit(int b);
    bit_acc = (bit_acc << 1) | (b & 1);
    bit_fill++;
    if (bit_fill == 8) begin
      emit(bit_acc);
      bit_acc  = 0;
      bit_fill = 0;
    end
  endfunction

  function automatic void enc_reset();
    enc_low = 0;
    enc_range = 510;
    enc_bits_left = 23;
    enc_buffered = 0;
    enc_buffered_byte = 'hFF;
    bit_acc = 0;
    bit_fill = 0;
    dec_need = 9;
    mark_need = -1;
  endfunction

  function automatic void put_out();
    if (enc_bits_left < 12) begin
      int lead;
      lead = int'(enc_low >> (24 - enc_bits_left));
      enc_bits_left += 8;
      enc_low &= 64'hFFFF_FFFF >> enc_bits_left;
      if (lead == 'hFF) begin
        enc_buffered++;
      end else if (enc_buffered > 0) begin
        int carry;
        carry = lead >> 8;
        emit(enc_buffered_byte + carry);
        for (int i = 0; i < enc_buffered - 1; i++) emit(('hFF + carry) & 'hFF);
        enc_buffered = 1;
        enc_buffered_byte = lead & 'hFF;
      end else begin
        enc_buffered = 1;
        enc_buffered_byte = lead;
      end
    end
  endfunction

  function automatic void enc_ctx(int idx, int b);
    int p, mps, q, rlps;
    p = int'((ctx_p0[idx] + ctx_p1[idx]) >> 1);
    mps = p >> 14;
    q = (mps != 0) ? 32767 - p : p;
    rlps = (((enc_range >> 5) * (q >> 9)) >> 1) + 4;
    enc_range -= rlps;
    if (b != mps) begin
      int n;
      n = 0;
      while ((rlps << n) < 256) n++;
      enc_low   = (enc_low + longint'(enc_range)) << n;
      enc_range = rlps << n;
      enc_bits_left -= n;
      dec_need += n;
    end else if (enc_range < 256) begin
      enc_low <<= 1;
      enc_range <<= 1;
      enc_bits_left -= 1;
      dec_need += 1;
    end
    put_out();
    ctx_p0[idx] = ctx_p0[idx] - (ctx_p0[idx] >> ctx_s0[idx]) + ((b != 0) ? (32767 >> ctx_s0[idx]) : 0);
    ctx_p1[idx] = ctx_p1[idx] - (ctx_p1[idx] >> ctx_s1[idx]) + ((b != 0) ? (32767 >> ctx_s1[idx]) : 0);
    bins_coded++;
  endfunction

  function automatic void enc_bypass(int b);
    enc_low <<= 1;
    if (b != 0) enc_low += longint'(enc_range);
    enc_bits_left -= 1;
    dec_need += 1;
    put_out();
    bins_coded++;
  endfunction

  function automatic void enc_bypass_bits(int value, int count);
    for (int i = count - 1; i >= 0; i--) enc_bypass((value >> i) & 1);
  endfunction

  function automatic void enc_term(int b);
    enc_range -= 2;
    if (b != 0) begin
      enc_low += longint'(enc_range);
      enc_low <<= 7;
      enc_range = 256;
      enc_bits_left -= 7;
    end else if (enc_range < 256) begin
      enc_low <<= 1;
      enc_range <<= 1;
      enc_bits_left -= 1;
      dec_need += 1;
    end
    put_out();
    bins_coded++;
  endfunction

  function automatic void enc_flush();
    int count;
    longint unsigned value;
    if ((enc_low >> (32 - enc_bits_left)) != 0) begin
      emit(enc_buffered_byte + 1);
      for (int i = 0; i < enc_buffered - 1; i++) emit('h00);
      enc_low -= longint'(1) << (32 - enc_bits_left);
    end else begin
      if (enc_buffered > 0) emit(enc_buffered_byte);
      for (int i = 0; i < enc_buffered - 1; i++) emit('hFF);
    end
    count = 24 - enc_bits_left;
    value = enc_low >> 8;
    for (int i = count - 1; i >= 0; i--) put_bit(int'((value >> i) & 1));
    put_bit(1);
    while (bit_fill != 0) put_bit(0);
  endfunction

  function automatic void enc_exp_golomb(int value, int k);
    int u;
    u = value;
    while (u >= (1 << k)) begin
      enc_bypass(1);
      u -= (1 << k);
      k++;
    end
    enc_bypass(0);
    enc_bypass_bits(u, k);
  endfunction

  function automatic void enc_rice(int value, int m);
    if ((value >> m) < 6) begin
      for (int i = 0; i < (value >> m); i++) enc_bypass(1);
      enc_bypass(0);
      enc_bypass_bits(value & ((1 << m) - 1), m);
    end else begin
      for (int i = 0; i < 6; i++) enc_bypass(1);
      enc_exp_golomb(value - (6 << m), m + 1);
    end
  endfunction

  // Tile content and expected decoder output
  localparam int unsigned MaxBlocks = 256;

  int blk_count;
  int blk_lw[MaxBlocks];
  int blk_lh[MaxBlocks];
  int blk_comp[MaxBlocks];
  int blk_row[MaxBlocks];
  int blk_qp[MaxBlocks];
  int blk_cbf[MaxBlocks];
  int blk_nonzero[MaxBlocks];
  int blk_ts[MaxBlocks];
  bit ts_on;
  int bad_escape_key;
  int level_of[int];
  int state_of[int];
  int escape_at;
  int blk_need[MaxBlocks];
  bit check_content;
  int tile_qp;
  int quant_mode;
  int chroma_fmt;
  bit lossless;
  int rice_k;

  function automatic int pos_key(int k, int x, int y);
    return (k << 12) | (y << 6) | x;
  endfunction

  function automatic int levels_at(int k, int x, int y);
    int key;
    key = pos_key(k, x, y);
    return level_of.exists(key) ? level_of[key] : 0;
  endfunction

  function automatic int iabs(int v);
    return (v < 0) ? -v : v;
  endfunction

  // Diagonal scan of a w x h array, as packed (y << 8) | x
  function automatic void diag_scan(int w, int h, ref int order[$]);
    order.delete();
    for (int d = 0; d <= w + h - 2; d++) begin
      for (int x = 0; x < w; x++) begin
        int y;
        y = d - x;
        if (y >= 0 && y < h) order.push_back((y << 8) | x);
      end
    end
  endfunction

  int group_idx_table[32] = '{
      0,
      1,
      2,
      3,
      4,
      4,
      5,
      5,
      6,
      6,
      6,
      6,
      7,
      7,
      7,
      7,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      9,
      9,
      9,
      9,
      9,
      9,
      9,
      9
  };
  int min_in_group[10] = '{0, 1, 2, 3, 4, 6, 8, 12, 16, 24};

  function automatic int last_ctx(int base, int chroma, int l, int i);
    int off, sh;
    if (chroma != 0) begin
      off = 20;
      sh  = (l - 2 < 2) ? l - 2 : 2;
    end else begin
      case (l)
        2: off = 0;
        3: off = 3;
        4: off = 6;
        5: off = 10;
        default: off = 15;
      endcase
      sh = (l == 2) ? 0 : 1;
    end
    return base + off + (i >> sh);
  endfunction

  function automatic int rice_of(int a);
    return (a < 7) ? 0 : (a < 14) ? 1 : (a < 28) ? 2 : 3;
  endfunction

  function automatic int tcq_step(int s, int parity);
    int table_next[4][2] = '{'{0, 2}, '{2, 0}, '{1, 3}, '{3, 1}};
    return table_next[s][parity];
  endfunction

  // Encode the residual of block k and record the TCQ state of every nonzero level
  function automatic void enc_residual(int k);
    int ws, hs, wg, hg, n_total, chroma;
    int gorder[$];
    int porder[$];
    int last_s, last_x, last_y, lg, ln;
    int budget, s;
    int p1map[32][32];
    int cg[8][8];
    bit pass1_on;
    ws = (blk_lw[k] > 5) ? 32 : (1 << blk_lw[k]);
    hs = (blk_lh[k] > 5) ? 32 : (1 << blk_lh[k]);
    wg = ws / 4;
    hg = hs / 4;
    n_total = ws * hs;
    chroma = (blk_comp[k] != 0) ? 1 : 0;
    diag_scan(wg, hg, gorder);
    diag_scan(4, 4, porder);
    for (int y = 0; y < 32; y++) for (int x = 0; x < 32; x++) p1map[y][x] = 0;
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) cg[y][x] = 0;

    // Last position
    last_s = -1;
    for (int g = 0; g < wg * hg; g++) begin
      for (int n = 0; n < 16; n++) begin
        int x, y;
        x = (gorder[g] & 255) * 4 + (porder[n] & 255);
        y = (gorder[g] >> 8) * 4 + (porder[n] >> 8);
        if (levels_at(k, x, y) != 0) begin
          last_s = 16 * g + n;
          last_x = x;
          last_y = y;
        end
      end
    end
    lg = last_s / 16;
    ln = last_s % 16;
    begin
      int px, py, cmx, cmy;
      px  = group_idx_table[last_x];
      py  = group_idx_table[last_y];
      cmx = group_idx_table[ws-1];
      cmy = group_idx_table[hs-1];
      for (int i = 0; i < px; i++) enc_ctx(last_ctx(CTX_LAST_X, chroma, blk_lw[k], i), 1);
      if (px < cmx) enc_ctx(last_ctx(CTX_LAST_X, chroma, blk_lw[k], px), 0);
      for (int i = 0; i < py; i++) enc_ctx(last_ctx(CTX_LAST_Y, chroma, blk_lh[k], i), 1);
      if (py < cmy) enc_ctx(last_ctx(CTX_LAST_Y, chroma, blk_lh[k], py), 0);
      if (px > 3) enc_bypass_bits(last_x - min_in_group[px], (px >> 1) - 1);
      if (py > 3) enc_bypass_bits(last_y - min_in_group[py], (py >> 1) - 1);
    end

    budget = (7 * n_total) >> 2;
    s = 0;
    pass1_on = 1'b1;
    for (int g = lg; g >= 0; g--) begin
      int gx, gy, flag, start;
      int pass1[$];
      int pass3[$];
      bit sig_seen;
      gx   = gorder[g] & 255;
      gy   = gorder[g] >> 8;
      flag = 0;
      for (int n = 0; n < 16; n++) begin
        if (levels_at(k, gx * 4 + (porder[n] & 255), gy * 4 + (porder[n] >> 8)) != 0) flag = 1;
      end
      if (g == lg || g == 0) begin
        flag = 1;
      end else begin
        int nb;
        nb = ((gx + 1 < wg) ? cg[gy][gx+1] : 0) | ((gy + 1 < hg) ? cg[gy+1][gx] : 0);
        enc_ctx(CTX_CGF + 2 * chroma + nb, flag);
      end
      cg[gy][gx] = flag;
      if (flag == 0) begin
        if (quant_mode == 2) for (int i = 0; i < 16; i++) s = tcq_step(s, 0);
        continue;
      end

      // Pass 1
      start = (g == lg) ? ln : 15;
      sig_seen = 1'b0;
      for (int n = start; n >= 0; n--) begin
        int x, y, q, sig, gt1, par, gt3, p1, psum, excess, d;
        x = gx * 4 + (porder[n] & 255);
        y = gy * 4 + (porder[n] >> 8);
        if (!(pass1_on && budget >= 4)) begin
          pass1_on = 1'b0;
          pass3.push_back(n);
          continue;
        end
        q = iabs(levels_at(k, x, y));
        psum = 0;
        excess = 0;
        d = x + y;
        for (int t = 0; t < 5; t++) begin
          int tx, ty, v;
          tx = x + ((t == 0 || t == 4) ? 1 : (t == 1) ? 2 : 0);
          ty = y + ((t == 2 || t == 4) ? 1 : (t == 3) ? 2 : 0);
          v  = (tx < ws && ty < hs) ? p1map[ty][tx] : 0;
          psum += v;
          excess += (v > 1) ? v - 1 : 0;
        end
        sig = (q > 0) ? 1 : 0;
        if (!((g == lg && n == ln) || (n == 0 && g > 0 && g < lg && !sig_seen))) begin
          int fs, tt;
          fs = ((1 + psum) >> 1 > 3) ? 3 : (1 + psum) >> 1;
          tt = (s > 0) ? s - 1 : 0;
          if (chroma == 0)
            enc_ctx(CTX_SIG_LUMA + 12 * tt + fs + ((d < 2) ? 8 : (d < 5) ? 4 : 0), sig);
          else enc_ctx(CTX_SIG_CHROMA + 8 * tt + fs + ((d < 2) ? 4 : 0), sig);
          budget--;
        end
        gt1 = 0;
        par = 0;
        gt3 = 0;
        if (sig != 0) begin
          int o, fg;
          sig_seen = 1'b1;
          fg = (excess > 4) ? 4 : excess;
          if (g == lg && n == ln) o = 0;
          else if (chroma == 0) o = fg + ((d == 0) ? 16 : (d < 3) ? 11 : (d < 10) ? 6 : 1);
          else o = fg + ((d == 0) ? 6 : 1);
          o += 21 * chroma;
          gt1 = (q > 1) ? 1 : 0;
          enc_ctx(CTX_GT1 + o, gt1);
          budget--;
          if (gt1 != 0) begin
            par = (q - 2) & 1;
            gt3 = (q > 3) ? 1 : 0;
            enc_ctx(CTX_PAR + o, par);
            enc_ctx(CTX_GT3 + o, gt3);
            budget -= 2;
          end
        end
        p1 = sig + gt1 + par + 2 * gt3;
        p1map[y][x] = p1;
        if (q != 0) state_of[pos_key(k, x, y)] = s;
        if (quant_mode == 2) s = tcq_step(s, p1 & 1);
        pass1.push_back(n);
      end

      // Pass 2
      foreach (pass1[i]) begin
        int x, y, q;
        x = gx * 4 + (porder[pass1[i]] & 255);
        y = gy * 4 + (porder[pass1[i]] >> 8);
        q = iabs(levels_at(k, x, y));
        if (q > 3) begin
          int a;
          a = 0;
          for (int t = 0; t < 5; t++) begin
            int tx, ty;
            tx = x + ((t == 0 || t == 4) ? 1 : (t == 1) ? 2 : 0);
            ty = y + ((t == 2 || t == 4) ? 1 : (t == 3) ? 2 : 0);
            if (tx < ws && ty < hs) a += iabs(levels_at(k, tx, ty));
          end
          enc_rice((q - 4) >> 1, (a - 20 < 0) ? 0 : rice_of(a - 20));
        end
      end

      // Pass 3
      foreach (pass3[i]) begin
        int x, y, q, a, m, pos0;
        x = gx * 4 + (porder[pass3[i]] & 255);
        y = gy * 4 + (porder[pass3[i]] >> 8);
        q = iabs(levels_at(k, x, y));
        a = 0;
        for (int t = 0; t < 5; t++) begin
          int tx, ty;
          tx = x + ((t == 0 || t == 4) ? 1 : (t == 1) ? 2 : 0);
          ty = y + ((t == 2 || t == 4) ? 1 : (t == 3) ? 2 : 0);
          if (tx < ws && ty < hs) a += iabs(levels_at(k, tx, ty));
        end
        m = rice_of(a);
        pos0 = ((s < 2) ? 1 : 2) << m;
        enc_rice((q == 0) ? pos0 : (q <= pos0) ? q - 1 : q, m);
        if (q != 0) state_of[pos_key(k, x, y)] = s;
        if (quant_mode == 2) s = tcq_step(s, q & 1);
      end

      // Pass 4
      begin
        int f, l, sum;
        f   = -1;
        l   = -1;
        sum = 0;
        for (int n = 0; n < 16; n++) begin
          int v;
          v = levels_at(k, gx * 4 + (porder[n] & 255), gy * 4 + (porder[n] >> 8));
          if (v != 0) begin
            if (f < 0) f = n;
            l = n;
            sum += iabs(v);
          end
        end
        for (int n = 15; n >= 0; n--) begin
          int v;
          v = levels_at(k, gx * 4 + (porder[n] & 255), gy * 4 + (porder[n] >> 8));
          if (v == 0) continue;
          if (quant_mode == 1 && l - f > 3 && n == f) begin
            if (((sum & 1) != 0) != (v < 0))
              $display("ERROR: testbench built a group that breaks hiding");
            continue;
          end
          enc_bypass((v < 0) ? 1 : 0);
          if (mark_kind == MarkSign && pos_key(
                  k, gx * 4 + (porder[n] & 255), gy * 4 + (porder[n] >> 8)
              ) == mark_key)
            mark_need = dec_need;
        end
      end
    end
  endfunction


  // Rice parameter of a transform-skip block: 1, or in a lossless frame
  // max(1, k - (max(qp, 4) - 4) div 6)
  function automatic int ts_param(int k);
    int qp, m;
    if (!lossless) return 1;
    qp = (blk_qp[k] < 4) ? 4 : blk_qp[k];
    m  = rice_k - (qp - 4) / 6;
    return (m < 1) ? 1 : m;
  endfunction

  // Rice value with the block's parameter, or an escape with 15 ones in its Exp-Golomb part
  function automatic void enc_ts_rice(int k, int x, int y, int value);
    if (pos_key(k, x, y) == bad_escape_key) begin
      for (int i = 0; i < 6 + 15; i++) enc_bypass(1);
      enc_bypass(0);
      return;
    end
    enc_rice(value, ts_param(k));
  endfunction

  // Encode a transform-skip residual in forward group and position order
  function automatic void enc_ts_residual(int k);
    int ws, hs, wg, hg, n_total, chroma, budget;
    int gorder[$];
    int porder[$];
    int cg[8][8];
    bit coded_any;
    bit bypass_on;
    ws = 1 << blk_lw[k];
    hs = 1 << blk_lh[k];
    wg = ws / 4;
    hg = hs / 4;
    n_total = ws * hs;
    chroma = (blk_comp[k] != 0) ? 1 : 0;
    diag_scan(wg, hg, gorder);
    diag_scan(4, 4, porder);
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) cg[y][x] = 0;
    budget = (7 * n_total) >> 2;
    coded_any = 1'b0;
    bypass_on = 1'b0;
    for (int g = 0; g < wg * hg; g++) begin
      int gx, gy, flag;
      int pass2 [ $];
      int pass3 [ $];
      int bypass[ $];
      int flags [16];
      gx   = gorder[g] & 255;
      gy   = gorder[g] >> 8;
      flag = 0;
      for (int n = 0; n < 16; n++) begin
        if (levels_at(k, gx * 4 + (porder[n] & 255), gy * 4 + (porder[n] >> 8)) != 0) flag = 1;
      end

      // Coded-group flag, inferred for the last group after empty ones
      if (g == wg * hg - 1 && !coded_any) begin
        flag = 1;
      end else begin
        int left, above;
        left  = (gx > 0) ? cg[gy][gx-1] : 0;
        above = (gy > 0) ? cg[gy-1][gx] : 0;
        enc_ctx(CTX_TS_CGF + 3 * chroma + left + above, flag);
      end
      cg[gy][gx] = flag;
      if (flag == 0) continue;
      coded_any = 1'b1;

      // Pass 1
      for (int n = 0; n < 16; n++) begin
        int x, y, q, a, b, u, v;
        x = gx * 4 + (porder[n] & 255);
        y = gy * 4 + (porder[n] >> 8);
        q = levels_at(k, x, y);
        if (bypass_on || budget < 4) begin
          bypass_on = 1'b1;
          bypass.push_back(n);
          continue;
        end
        a = (x > 0) ? levels_at(k, x - 1, y) : 0;
        b = (y > 0) ? levels_at(k, x, y - 1) : 0;
        a = (a > 0) ? 1 : (a < 0) ? -1 : 0;
        b = (b > 0) ? 1 : (b < 0) ? -1 : 0;
        u = ((a != 0) ? 1 : 0) + ((b != 0) ? 1 : 0);
        if ((a == 0 && b == 0) || a == -b) v = 0;
        else if (a >= 0 && b >= 0) v = 1;
        else v = 2;
        enc_ctx(CTX_TS_SIG + 3 * chroma + u, (q != 0) ? 1 : 0);
        budget--;
        if (q != 0) begin
          state_of[pos_key(k, x, y)] = 0;
          enc_ctx(CTX_TS_SIGN + 3 * chroma + v, (q < 0) ? 1 : 0);
          enc_ctx(CTX_TS_GT1 + 3 * chroma + u, (iabs(q) > 1) ? 1 : 0);
          budget -= 2;
          if (iabs(q) > 1) begin
            enc_ctx(CTX_TS_PAR + chroma, (iabs(q) - 2) & 1);
            budget--;
            pass2.push_back(n);
          end
        end
      end

      // Pass 2
      foreach (pass2[i]) begin
        int n, q, j;
        int gtx_ctx[4] = '{CTX_TS_GT3, CTX_TS_GT5, CTX_TS_GT7, CTX_TS_GT9};
        bit ended;
        n = pass2[i];
        q = iabs(levels_at(k, gx * 4 + (porder[n] & 255), gy * 4 + (porder[n] >> 8)));
        j = 0;
        ended = 1'b0;
        if (budget >= 4) begin
          for (int t = 0; t < 4 && !ended; t++) begin
            int bin;
            bin = (q > 3 + 2 * t) ? 1 : 0;
            enc_ctx(gtx_ctx[t] + chroma, bin);
            budget--;
            j++;
            if (bin == 0) ended = 1'b1;
          end
        end
        flags[n] = j;
        if (!ended) pass3.push_back(n);
      end

      // Pass 3
      foreach (pass3[i]) begin
        int n, x, y, q;
        n = pass3[i];
        x = gx * 4 + (porder[n] & 255);
        y = gy * 4 + (porder[n] >> 8);
        q = iabs(levels_at(k, x, y));
        enc_ts_rice(k, x, y, (q - 2 - 2 * flags[n]) >> 1);
      end

      // Bypass pass
      foreach (bypass[i]) begin
        int n, x, y, q;
        n = bypass[i];
        x = gx * 4 + (porder[n] & 255);
        y = gy * 4 + (porder[n] >> 8);
        q = levels_at(k, x, y);
        enc_ts_rice(k, x, y, iabs(q));
        if (q != 0) begin
          state_of[pos_key(k, x, y)] = 0;
          enc_bypass((q < 0) ? 1 : 0);
        end
      end
    end
  endfunction

  // Encode the whole tile
  function automatic void enc_tile();
    int prev_qp;
    stream.delete();
    enc_reset();
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      ctx_p0[i] = table_word[i][14:0];
      ctx_p1[i] = table_word[i][14:0];
      ctx_s0[i] = table_word[i][19:16];
      ctx_s1[i] = table_word[i][23:20];
    end
    prev_qp = tile_qp;
    for (int k = 0; k < blk_count; k++) begin
      int delta;
      if (k == escape_at) begin
        enc_term(1);
        enc_flush();
        if (stream.size() != (dec_need + 7) / 8) begin
          $display("ERROR: the escape flush ends at byte %0d, the decoder aligns to byte %0d",
                   stream.size(), (dec_need + 7) / 8);
          errors++;
        end
        for (int j = k; j < blk_count; j++) begin
          emit(5 * (blk_lw[j] - 2) + (blk_lh[j] - 2) + (blk_comp[j] << 5) + (blk_row[j] << 7));
          blk_need[j] = 8 * stream.size();
        end
        return;
      end
      enc_term(0);
      enc_ctx(CTX_ROW_START, blk_row[k]);
      enc_bypass_bits(blk_lw[k] - 2, 3);
      mark_after(k, MarkWidth);
      enc_bypass_bits((blk_lh[k] - 2) >> 2, 1);
      mark_after(k, MarkHeightFirst);
      enc_bypass_bits(blk_lh[k] - 2, 2);
      mark_after(k, MarkHeight);
      enc_bypass_bits(blk_comp[k], 2);
      delta = blk_qp[k] - prev_qp;
      if (k == mark_block && mark_kind == MarkQpOnes) begin
        // QP change prefix of six ones
        enc_ctx(CTX_QP_DELTA, 1);
        enc_bypass(0);
        for (int i = 0; i < 6; i++) enc_bypass(1);
        mark_after(k, MarkQpOnes);
        enc_bypass(0);
        enc_bypass_bits(0, 6);
      end else begin
        enc_ctx(CTX_QP_DELTA, (delta != 0) ? 1 : 0);
        if (delta != 0) begin
          enc_bypass((delta < 0) ? 1 : 0);
          enc_exp_golomb(iabs(delta) - 1, 0);
        end
      end
      prev_qp = blk_qp[k];
      enc_ctx(CTX_CBF + ((blk_comp[k] != 0) ? 1 : 0), blk_cbf[k]);
      if (blk_cbf[k] != 0 && ts_on && !lossless && blk_lw[k] <= 5 && blk_lh[k] <= 5)
        enc_ctx(CTX_TS_FLAG + ((blk_comp[k] != 0) ? 1 : 0), blk_ts[k]);
      if (blk_cbf[k] != 0 && blk_ts[k] != 0) enc_ts_residual(k);
      else if (blk_cbf[k] != 0) enc_residual(k);
      blk_need[k] = dec_need;
    end
    enc_term(1);
    enc_flush();
  endfunction

  // Block generators
  function automatic int stored_of(int k);
    return ((blk_lw[k] > 5) ? 32 : (1 << blk_lw[k])) * ((blk_lh[k] > 5) ? 32 : (1 << blk_lh[k]));
  endfunction

  function automatic int pick_comp();
    if (chroma_fmt == 0) return 0;
    return rand_below(3);
  endfunction

  // Overlay-like transform-skip block: flat areas, sharp edges and few distinct levels
  function automatic void gen_ts_block(int k, int style);
    int ws, hs, palette[4];
    bit any;
    blk_lw[k] = 2 + rand_below(4);
    blk_lh[k] = 2 + rand_below(4);
    blk_comp[k] = pick_comp();
    blk_row[k] = rand_below(2);
    blk_cbf[k] = 1;
    blk_ts[k] = 1;
    ws = 1 << blk_lw[k];
    hs = 1 << blk_lh[k];
    for (int i = 0; i < 4; i++) begin
      int r;
      r = rand_below(100);
      if (style == 2 && r < 30) palette[i] = 1 + rand_below(32768);
      else if (r < 30) palette[i] = 1;
      else if (r < 55) palette[i] = 2 + rand_below(4);
      else if (r < 80) palette[i] = 6 + rand_below(20);
      else palette[i] = 26 + rand_below(1000);
      if (rand_below(2) != 0) palette[i] = -palette[i];
      if (palette[i] == 32768) palette[i] = -32768;
    end
    any = 1'b0;
    if (style == 1) begin
      // Dense small residual
      for (int y = 0; y < hs; y++) begin
        for (int x = 0; x < ws; x++) begin
          int v;
          if (rand_below(100) < 25) continue;
          v = 1 + rand_below(12);
          if (rand_below(2) != 0) v = -v;
          level_of[pos_key(k, x, y)] = v;
          any = 1'b1;
        end
      end
    end else begin
      // Rectangles of palette levels over a zero background
      for (int r = 0; r < 1 + rand_below(4); r++) begin
        int x0, y0, x1, y1, v;
        x0 = rand_below(ws);
        y0 = rand_below(hs);
        x1 = x0 + rand_below(ws - x0);
        y1 = y0 + rand_below(hs - y0);
        v  = palette[rand_below(4)];
        for (int y = y0; y <= y1; y++) begin
          for (int x = x0; x <= x1; x++) begin
            level_of[pos_key(k, x, y)] = v;
            any = 1'b1;
          end
        end
      end
      for (int e = 0; e < rand_below(6); e++) begin
        level_of[pos_key(k, rand_below(ws), rand_below(hs))] = palette[rand_below(4)];
      end
    end
    if (!any) level_of[pos_key(k, rand_below(ws), rand_below(hs))] = -2;
  endfunction

  // Random levels of varied density, with the sign-hiding rule kept
  function automatic void gen_random_block(int k, int density_pct, int big_pct);
    int ws, hs, porder[$], gorder[$];
    blk_lw[k] = 2 + rand_below(5);
    blk_lh[k] = 2 + rand_below(5);
    blk_comp[k] = pick_comp();
    blk_row[k] = rand_below(2);
    blk_cbf[k] = (rand_below(100) < 90) ? 1 : 0;
    blk_ts[k] = 0;
    ws = (blk_lw[k] > 5) ? 32 : (1 << blk_lw[k]);
    hs = (blk_lh[k] > 5) ? 32 : (1 << blk_lh[k]);
    if (blk_cbf[k] != 0) begin
      bit any;
      any = 1'b0;
      for (int y = 0; y < hs; y++) begin
        for (int x = 0; x < ws; x++) begin
          int v, r;
          if (rand_below(100) >= density_pct || (x + y > 4 && rand_below(3) == 0)) continue;
          r = rand_below(100);
          if (r < big_pct) v = 1 + rand_below(32768);
          else if (r < 60) v = 1;
          else if (r < 80) v = 2 + rand_below(3);
          else v = 1 + rand_below(40);
          if (rand_below(2) != 0) v = -v;
          if (v == 32768) v = -32768;
          level_of[pos_key(k, x, y)] = v;
          any = 1'b1;
        end
      end
      if (!any)
        level_of[pos_key(k, rand_below(ws), rand_below(hs))] = (rand_below(2) != 0) ? 3 : -1;
    end
    if (quant_mode == 1) begin
      diag_scan(ws / 4, hs / 4, gorder);
      diag_scan(4, 4, porder);
      foreach (gorder[g]) begin
        int f, l, sum, fx, fy;
        f   = -1;
        l   = -1;
        sum = 0;
        for (int n = 0; n < 16; n++) begin
          int x, y, v;
          x = (gorder[g] & 255) * 4 + (porder[n] & 255);
          y = (gorder[g] >> 8) * 4 + (porder[n] >> 8);
          v = levels_at(k, x, y);
          if (v != 0) begin
            if (f < 0) begin
              f  = n;
              fx = x;
              fy = y;
            end
            l = n;
            sum += iabs(v);
          end
        end
        if (f >= 0 && l - f > 3) begin
          int key, v;
          key = pos_key(k, fx, fy);
          v   = iabs(level_of[key]);
          if ((sum & 1) != 0) begin
            level_of[key] = -v;
          end else begin
            if (v == 32768) v = 32766;
            level_of[key] = v;
          end
        end
      end
    end
  endfunction

  // Draw a dense synthetic block and quantize it uniformly at QP 4, bit depth 10, flat weights.
  // The listed shape mix adds up to 105%, so 16x8 and 8x16 share the last 5% here.
  function automatic void gen_dense_block(int k);
    int r, ws, hs, beta, gamma, shift;
    longint qs;
    int qs_table[2][6] = '{
        '{26214, 23302, 20560, 18396, 16384, 14564},
        '{18396, 16384, 14564, 13107, 11651, 10280}
    };
    r = next_rand() % 100;
    if (r < 10) {blk_lw[k], blk_lh[k]} = {32'd2, 32'd2};
    else if (r < 30) {blk_lw[k], blk_lh[k]} = {32'd3, 32'd3};
    else if (r < 55) {blk_lw[k], blk_lh[k]} = {32'd4, 32'd4};
    else if (r < 80) {blk_lw[k], blk_lh[k]} = {32'd5, 32'd5};
    else if (r < 85) {blk_lw[k], blk_lh[k]} = {32'd6, 32'd6};
    else if (r < 90) {blk_lw[k], blk_lh[k]} = {32'd3, 32'd2};
    else if (r < 95) {blk_lw[k], blk_lh[k]} = {32'd2, 32'd3};
    else if (r < 98) {blk_lw[k], blk_lh[k]} = {32'd4, 32'd3};
    else {blk_lw[k], blk_lh[k]} = {32'd3, 32'd4};
    blk_comp[k] = (k % 4 < 2) ? 0 : (k % 4 == 2) ? 1 : 2;
    blk_row[k] = (k % 8 == 0) ? 1 : 0;
    blk_qp[k] = 4;
    blk_ts[k] = 0;
    ws = (blk_lw[k] > 5) ? 32 : (1 << blk_lw[k]);
    hs = (blk_lh[k] > 5) ? 32 : (1 << blk_lh[k]);
    beta = (blk_lw[k] + blk_lh[k] + 1) / 2;
    gamma = 2 * beta - blk_lw[k] - blk_lh[k];
    qs = qs_table[gamma][4];
    shift = 41 + 0 - 10 - beta;
    blk_cbf[k] = 0;
    for (int y = 0; y < hs; y++) begin
      for (int x = 0; x < ws; x++) begin
        int amp, c, sgn;
        longint a, mag;
        amp = 4095 >> (((x + y) >> 3 > 8) ? 8 : (x + y) >> 3);
        c   = int'(next_rand() % (amp + 1));
        sgn = int'(next_rand() & 1);
        a   = longint'(c) * qs * 4096;
        mag = (a + (longint'(171) << (shift - 9))) >> shift;
        if (mag > 32767) mag = 32767;
        if (mag != 0) begin
          level_of[pos_key(k, x, y)] = (sgn != 0) ? -int'(mag) : int'(mag);
          blk_cbf[k] = 1;
        end
      end
    end
  endfunction

  // Serve the read as 8-byte words from the aligned start, with random gaps. The word
  // with the read error ends the read, after rerr_delay cycles for a late burst.
  longint unsigned src_addr;
  int src_len;
  int served_len;
  bit force_rerr;
  int rerr_word;
  int rerr_delay;
  int rerr_wait;
  bit rd_open;
  longint unsigned rd_word_addr;
  longint unsigned rd_end_addr;
  bit rd_end_sent;
  int rd_words;

  function automatic byte unsigned mem_byte(longint unsigned a);
    int index;
    index = int'(a - src_addr);
    if (a >= src_addr && index < stream.size()) return stream[index];
    return 8'(next_rand());
  endfunction

  initial begin
    rd_req_ready = 1'b0;
    rd_item_valid = 1'b0;
    rd_item = '0;
    rd_open = 1'b0;
    forever begin
      @(posedge clk);
      rd_req_ready <= 1'b0;
      if (!rst_n) begin
        rd_open = 1'b0;
        rd_item_valid <= 1'b0;
        continue;
      end
      if (rd_abort) begin
        rd_open = 1'b0;
        rd_item_valid <= 1'b0;
        continue;
      end
      if (rd_item_valid && rd_item_ready) begin
        rd_item_valid <= 1'b0;
        if (rd_item.kind != RD_ITEM_DATA) rd_open = 1'b0;
      end
      if (rd_req_valid && !rd_req_ready && !rd_open && rand_below(3) == 0) begin
        rd_req_ready <= 1'b1;
        if (rd_req.addr != src_addr || rd_req.bytes != 32'(served_len) ||
            rd_req.mode != RD_MODE_RAW) begin
          $display("ERROR: read request %h/%0d differs from the job", rd_req.addr, rd_req.bytes);
        end
        rd_open = 1'b1;
        rd_word_addr = {rd_req.addr[AXI_ADDR_W-1:3], 3'b000};
        rd_end_addr = rd_req.addr + rd_req.bytes;
        rd_end_sent = 1'b0;
        rd_words = 0;
        rerr_wait = rerr_delay;
      end else if (rd_open && force_rerr && rd_words == rerr_word && rerr_wait > 0) begin
        rerr_wait--;
      end else if (rd_open && (!rd_item_valid || rd_item_ready) && rand_below(
              100
          ) >= item_gap_pct) begin
        if (force_rerr && rd_words == rerr_word) begin
          rd_item_valid <= 1'b1;
          rd_item.kind  <= RD_ITEM_RERR;
          rd_item.data  <= '0;
        end else if (rd_word_addr < rd_end_addr) begin
          logic [63:0] word;
          for (int i = 0; i < 8; i++) word[8*i+:8] = mem_byte(rd_word_addr + longint'(i));
          rd_item_valid <= 1'b1;
          rd_item.kind  <= RD_ITEM_DATA;
          rd_item.data  <= word;
          rd_word_addr += 8;
          rd_words++;
        end else if (!rd_end_sent) begin
          rd_item_valid <= 1'b1;
          rd_item.kind  <= RD_ITEM_END;
          rd_item.data  <= '0;
          rd_end_sent = 1'b1;
        end
      end
    end
  end

  // Dequantizer-side sink and checker
  int got_blocks;
  int got_bytes;
  bit got_tile_end;
  bit cur_open;
  dec_block_t cur_hdr;
  int cur_levels[int];
  bit tile_base_seen;
  longint unsigned perf_bins_sum;
  longint unsigned perf_eligible_sum;

  function automatic void check_block();
    int k, count;
    k = got_blocks;
    if (!check_content) return;
    if (k >= blk_count) begin
      $display("ERROR: block %0d committed past the tile's %0d blocks", k, blk_count);
      errors++;
      return;
    end
    if (cur_hdr.hdr.log2w != 3'(blk_lw[k]) || cur_hdr.hdr.log2h != 3'(blk_lh[k]) ||
        cur_hdr.hdr.comp != comp_e'(blk_comp[k]) || cur_hdr.hdr.row_start != blk_row[k][0] ||
        cur_hdr.hdr.stored != 11'(stored_of(
            k
        ))) begin
      $display(
          "ERROR: block %0d header differs: got %0dx%0d comp %0d row %0d stored %0d, expected %0dx%0d comp %0d row %0d",
          k, cur_hdr.hdr.log2w, cur_hdr.hdr.log2h, cur_hdr.hdr.comp, cur_hdr.hdr.row_start,
          cur_hdr.hdr.stored, blk_lw[k], blk_lh[k], blk_comp[k], blk_row[k]);
      errors++;
    end
    if (cur_hdr.hdr.ts != ((k < escape_at || escape_at < 0) && blk_cbf[k] != 0 && blk_ts[k] != 0))
    begin
      $display("ERROR: block %0d transform-skip flag %0d, expected %0d", k, cur_hdr.hdr.ts,
               blk_ts[k]);
      errors++;
    end
    if (k < escape_at || escape_at < 0) begin
      if (cur_hdr.zero != (blk_cbf[k] == 0) || cur_hdr.qp != 6'(blk_qp[k])) begin
        $display("ERROR: block %0d zero flag or QP differs: got %p", k, cur_hdr);
        errors++;
      end
    end else if (!cur_hdr.zero) begin
      $display("ERROR: escaped block %0d is not marked zero", k);
      errors++;
    end
    count = 0;
    foreach (level_of[key]) begin
      if ((key >> 12) == k && (k < escape_at || escape_at < 0)) count++;
    end
    if (count != cur_levels.size()) begin
      $display("ERROR: block %0d has %0d levels, expected %0d", k, cur_levels.size(), count);
      errors++;
    end
    foreach (cur_levels[key]) begin
      int want;
      want = level_of.exists(key) ? level_of[key] : 0;
      if ((cur_levels[key] & 'hFFFF) != (want & 'hFFFF) || (state_of.exists(
              key
          ) && ((cur_levels[key] >> 16) & 3) != state_of[key])) begin
        $display("ERROR: block %0d level at (%0d,%0d) got %0d state %0d, expected %0d state %0d",
                 k, key & 63, (key >> 6) & 63, $signed(16'(cur_levels[key])),
                 (cur_levels[key] >> 16) & 3, want, state_of.exists(key) ? state_of[key] : -1);
        errors++;
      end
    end
  endfunction

  initial begin
`ifndef LANE
    deq_ready = 1'b0;
    deq_tile_done = 1'b0;
`endif
    bw_idle = 1'b1;
    bw_err  = 1'b0;
    forever begin
      @(posedge clk);
`ifndef LANE
      deq_tile_done <= 1'b0;
`endif
      bw_idle <= (rand_below(100) >= bw_busy_pct);
      if (perf_eligible) perf_eligible_sum++;
      perf_bins_sum += perf_bins;
      if (deq_tile_valid) tile_base_seen = 1'b1;
      if (deq_valid && deq_ready) begin
        if (deq_hdr_en) begin
          if (cur_open) begin
            $display("ERROR: header while block %0d is open", got_blocks);
            errors++;
          end
          cur_open = 1'b1;
          cur_hdr  = deq_hdr;
          cur_levels.delete();
        end
        for (int i = 0; i < 2; i++) begin
          if (deq_lvl_en[i]) begin
            int key;
            key = pos_key(got_blocks, int'(deq_lvl[i].x), int'(deq_lvl[i].y));
            if (!cur_open || cur_levels.exists(key) || deq_lvl[i].level == '0) begin
              $display("ERROR: level at (%0d,%0d) repeated, zero or outside a block", deq_lvl[i].x,
                       deq_lvl[i].y);
              errors++;
            end
            cur_levels[key] = int'({deq_lvl[i].state, deq_lvl[i].level});
          end
        end
        if (deq_commit) begin
          check_block();
          got_blocks++;
          got_bytes += 8 + 2 * int'(cur_hdr.hdr.stored);
          cur_open = 1'b0;
        end
        if (deq_drop) begin
          cur_open = 1'b0;
        end
        if (deq_tile_end) begin
          got_tile_end = 1'b1;
`ifndef LANE
          fork
            begin
              repeat (1 + rand_below(20)) @(posedge clk);
              deq_tile_done <= 1'b1;
            end
          join_none
`endif
        end
      end
`ifndef LANE
      deq_ready <= (rand_below(100) >= deq_stall_pct);
`endif
    end
  end

`ifdef LANE
  // Block writer sink and equation (4) reference
  int weight_tbl[3][8][8];
  bit scaling_on;
  int bit_depth;
  bw_item_t items[$];
  addr_t base_got;
  int base_count;

  initial begin
    bw_item_ready = 1'b0;
    scale_wr_valid = 1'b0;
    scale_wr = '0;
    base_count = 0;
    forever begin
      @(posedge clk);
      if (bw_base_valid) begin
        base_got = bw_base;
        base_count++;
      end
      if (bw_item_valid && bw_item_ready) items.push_back(bw_item);
      bw_item_ready <= (rand_below(100) >= deq_stall_pct);
    end
  end

  task automatic send_weights();
    scaling_on = (rand_below(2) != 0);
    bit_depth  = 8 + rand_below(9);
    for (int c = 0; c < 3; c++) begin
      for (int r = 0; r < 8; r++) begin
        scale_wr_valid <= 1'b1;
        scale_wr.comp  <= comp_e'(c);
        scale_wr.row   <= 3'(r);
        for (int col = 0; col < 8; col++) begin
          weight_tbl[c][r][col] = (rand_below(8) == 0) ? 255 : 1 + rand_below(255);
          scale_wr.weights[8*col+:8] <= 8'(weight_tbl[c][r][col]);
        end
        @(posedge clk);
      end
    end
    scale_wr_valid <= 1'b0;
  endtask

  function automatic int dequant(int k, int x, int y);
    int a_tbl[2][6] = '{'{40, 45, 51, 57, 64, 72}, '{57, 64, 72, 80, 90, 102}};
    int q, beta, gamma, b, p, m, w, key;
    longint qq, t;
    if ((escape_at >= 0 && k >= escape_at) || blk_cbf[k] == 0) return 0;
    q = levels_at(k, x, y);
    if (q == 0) return 0;
    key   = pos_key(k, x, y);
    beta  = (blk_lw[k] + blk_lh[k] + 1) / 2;
    gamma = 2 * beta - blk_lw[k] - blk_lh[k];
    if (blk_ts[k] != 0) begin
      // Equation (5), with the QP floor of transform skip
      int qp_floor;
      qp_floor = (blk_qp[k] < 4) ? 4 : blk_qp[k];
      t = ((longint'(a_tbl[0][qp_floor%6]) << (qp_floor / 6 + 4)) * longint'(q) + 512) >>> 10;
      if (t > 32767) t = 32767;
      if (t < -32768) t = -32768;
      return int'(t);
    end
    if (quant_mode == 2) begin
      qq = 2 * longint'(q) - ((state_of[key] >> 1) * ((q > 0) ? 1 : -1));
      b  = bit_depth + beta - 4;
      p  = (blk_qp[k] + 1) / 6;
      m  = (blk_qp[k] + 1) % 6;
    end else begin
      qq = q;
      b  = bit_depth + beta - 5;
      p  = blk_qp[k] / 6;
      m  = blk_qp[k] % 6;
    end
    w = scaling_on ? weight_tbl[blk_comp[k]][(y<<3)>>blk_lh[k]][(x<<3)>>blk_lw[k]] : 16;
    t = (longint'(w) * (longint'(a_tbl[gamma][m]) << p) * qq + ((longint'(1) << b) >>> 1)) >>> b;
    if (t > 32767) t = 32767;
    if (t < -32768) t = -32768;
    return int'(t);
  endfunction

  // Compare the written items of the committed blocks, then the closing END
  function automatic void check_items(string name, int blocks, bit content);
    int at;
    at = 0;
    if (!content) begin
      if (items.size() != got_bytes / 8 + 1 || items[items.size()-1].kind != BW_ITEM_END) begin
        $display("ERROR: %s: %0d items written for %0d bytes", name, items.size(), got_bytes);
        errors++;
      end
      return;
    end
    if (base_count != 1 || base_got != addr_t'(DstBase)) begin
      $display("ERROR: %s: block writer base %h seen %0d times", name, base_got, base_count);
      errors++;
    end
    for (int k = 0; k < blocks; k++) begin
      int ws, hs;
      logic [63:0] want;
      ws = (blk_lw[k] > 5) ? 32 : (1 << blk_lw[k]);
      hs = (blk_lh[k] > 5) ? 32 : (1 << blk_lh[k]);
      want = {
        16'd0,
        16'(ws * hs),
        6'd0,
        1'(lossless || ((escape_at < 0 || k < escape_at) && blk_cbf[k] != 0 && blk_ts[k] != 0)),
        1'(blk_row[k]),
        8'(blk_comp[k]),
        8'(blk_lh[k]),
        8'(blk_lw[k])
      };
      if (at >= items.size() || items[at].kind != BW_ITEM_HEADER ||
          (content && items[at].data != want)) begin
        $display("ERROR: %s: block %0d header item missing or wrong", name, k);
        errors++;
        return;
      end
      at++;
      for (int y = 0; y < hs; y++) begin
        for (int x = 0; x < ws; x += 4) begin
          for (int j = 0; j < 4; j++) want[16*j+:16] = 16'(dequant(k, x + j, y));
          if (at >= items.size() || items[at].kind != BW_ITEM_DATA ||
              (content && items[at].data != want)) begin
            $display("ERROR: %s: block %0d row %0d x %0d got %h expected %h", name, k, y, x,
                     (at < items.size()) ? items[at].data : 64'hx, want);
            errors++;
            return;
          end
          at++;
        end
      end
    end
    if (at != items.size() - 1 || items[at].kind != BW_ITEM_END) begin
      $display("ERROR: %s: %0d items written, expected %0d and an END", name, items.size(), at + 1);
      errors++;
    end
  endfunction
`endif

  // Tests
  int passed;
  int failed;

  typedef enum int {
    CutNone,
    CutTruncate,
    CutCorrupt,
    CutShortDst,
    CutExtraBlock,
    CutReadError,
    CutReset,
    CutBadLevel
  } damage_e;

  int bad_block;
  tile_status_t bad_status;
  int model_tiles;

  // Cut of the substream: the good bytes ahead of the end or of the first word with a read
  // error (cut_bytes below 0 draws them), the burst delay (below 0 draws it), whether the
  // tile content stays for another run, and bytes past the coded data that the tile's
  // length takes in
  int cut_bytes;
  int cut_delay;
  bit keep_tile;
  int tail_bytes;

  // A cut of a tile whose decode error is decided ahead of the cut, with the tile's decoded
  // bytes (below 0 for all of its blocks)
  bit cut_decided;
  int dst_override;

  // Whether the parser stopped the tile, and whether it stopped for a bit past its window
  bit stop_seen;
  bit stop_missing;

  // Blocks, status and final QP of a tile whose substream ends after good_bytes bytes
  function automatic void expect_cut(input int good_bytes, input bit read_error, output int blocks,
                                     output tile_status_t status, output int final_qp);
    int avail;
    avail  = 8 * good_bytes;
    blocks = 0;
    if (avail >= 9) begin
      while (blocks < blk_count && blk_need[blocks] <= avail) blocks++;
    end
    status   = '0;
    final_qp = tile_qp;
    for (int k = 0; k < blocks && (k < escape_at || escape_at < 0); k++) begin
      final_qp = blk_qp[k];
      if (lossless && blk_qp[k] > 4) status[TS_LOSSY] = 1'b1;
    end
    if (escape_at >= 0 && avail >= 9 && blocks >= escape_at) begin
      status[TS_ESCAPED] = 1'b1;
      if (lossless) status[TS_LOSSY] = 1'b1;
    end
    if (avail < 9 || blocks < blk_count) begin
      if (read_error) status[TS_READ_ERR] = 1'b1;
      else status[TS_DECODE_ERR] = 1'b1;
    end
  endfunction

  // Reference model encoder of a whole tile
  import "DPI-C" function void tb_model_tile_start(
    input int table_words[512],
    input int ts_enable,
    input int quant,
    input int chroma,
    input int tile_qp,
    input int rice
  );
  import "DPI-C" function void tb_model_block(
    input int lw,
    input int lh,
    input int comp,
    input int row_start,
    input int qp,
    input int cbf,
    input int ts,
    input int levels[1024]
  );
  import "DPI-C" function int tb_model_tile_end();
  import "DPI-C" function int tb_model_byte(input int index);

  // Encode the tile with the model and compare its bytes with the testbench encoder's
  function automatic int model_compare(string name);
    int words [512];
    int count;
    int last;
    for (int i = 0; i < TABLE_ENTRIES; i++) words[i] = int'(table_word[i]);
    tb_model_tile_start(words, int'(ts_on), quant_mode, chroma_fmt, tile_qp, rice_k);
    last = (escape_at >= 0) ? escape_at : blk_count;
    for (int k = 0; k < last; k++) begin
      int levels[1024];
      int ws, hs;
      ws = (blk_lw[k] > 5) ? 32 : (1 << blk_lw[k]);
      hs = (blk_lh[k] > 5) ? 32 : (1 << blk_lh[k]);
      for (int i = 0; i < 1024; i++) levels[i] = 0;
      for (int y = 0; y < hs; y++) for (int x = 0; x < ws; x++) levels[y*ws+x] = levels_at(k, x, y);
      tb_model_block(blk_lw[k], blk_lh[k], blk_comp[k], blk_row[k], blk_qp[k], blk_cbf[k],
                     blk_ts[k], levels);
    end
    count = tb_model_tile_end();
    if (count + blk_count - last != stream.size()) begin
      $display("ERROR: %s: the model codes %0d bytes ahead of the raw headers, the testbench %0d",
               name, count, stream.size() - (blk_count - last));
      return 1;
    end
    for (int i = 0; i < count; i++) begin
      if (tb_model_byte(i) != int'(stream[i])) begin
        $display("ERROR: %s: byte %0d is %h in the model's stream and %h in the testbench's", name,
                 i, tb_model_byte(i), stream[i]);
        return 1;
      end
    end
    model_tiles++;
    return 0;
  endfunction

  // Decode one tile and compare with the model
  task automatic run_tile(input string name, input damage_e damage);
    int start_errors;
    int dst_total;
    int cycles;
    int tile_id;
    int expect_blocks;
    int good_bytes;
    start_errors = errors;
    tile_id = rand_below(64);
    for (int k = 0; k < blk_count; k++) begin
      if (lossless) blk_ts[k] = 1;
      if (!ts_on || blk_lw[k] > 5 || blk_lh[k] > 5) blk_ts[k] = 0;
    end
    enc_tile();
    if (damage != CutBadLevel && !cut_decided && model_compare(name) != 0) errors++;
    dst_total = 0;
    for (int k = 0; k < blk_count; k++) dst_total += 8 + 2 * stored_of(k);
    if (dst_override >= 0) dst_total = dst_override;
    src_addr = SrcBase + longint'(rand_below(4096));
    served_len = stream.size() + tail_bytes;
    force_rerr = 1'b0;
    rerr_delay = 0;
    expect_blocks = blk_count;
    good_bytes = stream.size();
    case (damage)
      CutTruncate: begin
        served_len = (cut_bytes >= 0) ? cut_bytes : rand_below(stream.size());
        good_bytes = served_len;
      end
      CutCorrupt: begin
        int at;
        at = rand_below(stream.size());
        stream[at] = stream[at] ^ 8'(1 + rand_below(255));
      end
      CutShortDst: dst_total = rand_below(dst_total);
      CutReadError: begin
        int words;
        // Place the word boundary at the cut, or draw the word, which can hold only bits
        // that the decoder never reads
        if (cut_bytes >= 0) begin
          src_addr  = SrcBase + 8 * longint'(rand_below(512)) + longint'((8 - cut_bytes % 8) % 8);
          rerr_word = int'((src_addr + longint'(cut_bytes) - (src_addr & ~64'h7)) >> 3);
        end else begin
          words = int'(((src_addr + longint'(served_len) + 7) >> 3) - (src_addr >> 3));
          rerr_word = int'(rand_below(words));
        end
        good_bytes = int'((src_addr & ~64'h7) + 8 * longint'(rerr_word) - src_addr);
        if (good_bytes < 0) good_bytes = 0;
        if (cut_delay >= 0) rerr_delay = cut_delay;
        else if (rand_below(2) != 0) rerr_delay = 500 + int'(rand_below(4000));
        force_rerr = 1'b1;
      end
      default: ;
    endcase
    check_content = (damage != CutCorrupt);
    got_blocks = 0;
    got_bytes = 0;
    got_tile_end = 1'b0;
    cur_open = 1'b0;
    tile_base_seen = 1'b0;
    stop_seen = 1'b0;
    stop_missing = 1'b0;

    job = '0;
    job.tile = 6'(tile_id);
    job.src_addr = addr_t'(src_addr);
    job.src_bytes = 32'(served_len);
    job.block_count = 32'(blk_count + ((damage == CutExtraBlock) ? 1 : 0));
    job.dst_addr = addr_t'(DstBase);
    job.dst_bytes = 32'(dst_total);
    job.qp = 6'(tile_qp);
    cfg = '0;
    cfg.dir = DIR_DECODE;
    cfg.quant = quant_e'(quant_mode);
    cfg.chroma = chroma_e'(chroma_fmt);
    cfg.ts_en = ts_on;
    cfg.rice = RICE_W'(rice_k);

`ifdef LANE
    items.delete();
    base_count = 0;
    send_weights();
    cfg.bit_depth  = 5'(bit_depth);
    cfg.scaling_en = scaling_on;
`endif
    @(posedge clk);
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;

    // Reset the lane in mid-tile and let the next test show that it recovered
    if (damage == CutReset) begin
      repeat (20 + rand_below(1500)) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      repeat (40) @(posedge clk);
      passed++;
      $display("PASS %s (reset in mid-tile)", name);
      level_of.delete();
      state_of.delete();
      return;
    end

    cycles = 0;
    rpt_ready <= 1'b0;
    while (!(rpt_valid && rpt_ready)) begin
      @(posedge clk);
      rpt_ready <= rpt_valid && (rand_below(4) != 0);
      cycles++;
      if (cycles > TileTimeout) begin
        $display("ERROR: %s: no report after %0d cycles", name, cycles);
        errors++;
        break;
      end
    end
    rpt_ready <= 1'b0;

    if (cycles <= TileTimeout) begin
      if (!got_tile_end || !tile_base_seen) begin
        $display("ERROR: %s: tile end or tile base missing", name);
        errors++;
      end
      if (rpt.tile != 6'(tile_id) || rpt.bytes != 32'(served_len) || rpt.first_qp != 6'(tile_qp) ||
          rpt.blocks != 32'(got_blocks) || rpt.decoded_bytes != 32'(got_bytes)) begin
        $display("ERROR: %s: report %p disagrees with %0d blocks and %0d bytes seen", name, rpt,
                 got_blocks, got_bytes);
        errors++;
      end
`ifdef LANE
      check_items(name, got_blocks, check_content);
`endif
      if (got_bytes > dst_total) begin
        $display("ERROR: %s: %0d bytes written past the tile's %0d", name, got_bytes, dst_total);
        errors++;
      end
      if (damage == CutNone) begin
        int final_qp;
        tile_status_t want_status;
        final_qp = tile_qp;
        want_status = (escape_at >= 0) ? 8'(1 << TS_ESCAPED) : 8'h00;
        for (int k = 0; k < blk_count && (k < escape_at || escape_at < 0); k++) begin
          final_qp = blk_qp[k];
          if (lossless && blk_qp[k] > 4) want_status[TS_LOSSY] = 1'b1;
        end
        if (lossless && escape_at >= 0) want_status[TS_LOSSY] = 1'b1;
        if (rpt.status != want_status ||
            got_blocks != blk_count || rpt.final_qp != 6'(final_qp) ||
            rpt.escaped != 32'((escape_at >= 0) ? blk_count - escape_at : 0)) begin
          $display("ERROR: %s: clean tile reported %p after %0d blocks", name, rpt, got_blocks);
          errors++;
        end
      end else if (damage == CutTruncate || damage == CutReadError) begin
        int want_blocks;
        int want_qp;
        int want_escaped;
        tile_status_t want_status;
        expect_cut(good_bytes, damage == CutReadError, want_blocks, want_status, want_qp);
        if (cut_decided) begin
          want_status[TS_READ_ERR]   = 1'b0;
          want_status[TS_DECODE_ERR] = 1'b1;
          if (want_blocks != bad_block) begin
            $display("ERROR: %s: the cut leaves %0d blocks ahead of the error, expected %0d", name,
                     want_blocks, bad_block);
            errors++;
          end
          if (!stop_seen || stop_missing) begin
            $display("ERROR: %s: the decided error was taken as a bit past the window", name);
            errors++;
          end
        end
        want_escaped = (escape_at >= 0 && want_blocks > escape_at) ? want_blocks - escape_at : 0;
        if (got_blocks != want_blocks || rpt.status != want_status ||
            rpt.final_qp != 6'(want_qp) || rpt.escaped != 32'(want_escaped)) begin
          $display(
              "ERROR: %s: %0d blocks, status %h, final QP %0d, %0d escaped, expected %0d, %h, %0d, %0d (%0d good bytes of %0d, burst delay %0d)",
              name, got_blocks, rpt.status, rpt.final_qp, rpt.escaped, want_blocks, want_status,
              want_qp, want_escaped, good_bytes, stream.size(), rerr_delay);
          errors++;
        end
      end else if (damage != CutCorrupt) begin
        if (!rpt.status[TS_DECODE_ERR] && !rpt.status[TS_READ_ERR]) begin
          $display("ERROR: %s: damaged tile reported no error (%p)", name, rpt);
          errors++;
        end
        if (damage == CutBadLevel && (got_blocks != bad_block || rpt.status != bad_status)) begin
          $display("ERROR: %s: %0d blocks written and status %h, expected %0d blocks and status %h",
                   name, got_blocks, rpt.status, bad_block, bad_status);
          errors++;
        end
      end
    end else begin
      // Recover the lane for the next test
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      repeat (3) @(posedge clk);
    end

    if (errors == start_errors) begin
      passed++;
      $display("PASS %s (%0d blocks, %0d written, %0d bytes, %0d cycles)", name, blk_count,
               got_blocks, stream.size(), cycles);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
    if (!keep_tile) begin
      level_of.delete();
      state_of.delete();
    end
    bad_escape_key = -1;
    bad_status = 8'(1 << TS_DECODE_ERR);
  endtask

  // Cut the tile around the last byte of chosen blocks, at the start and past the last
  // block, each by truncation and by a read error returned early and late, and expect every
  // block whose bits lie before the cut
  task automatic run_cuts(input string base, input int picks);
    int cuts [$];
    int last;
    for (int k = 0; k < blk_count; k++) begin
      if (lossless) blk_ts[k] = 1;
      if (!ts_on || blk_lw[k] > 5 || blk_lh[k] > 5) blk_ts[k] = 0;
    end
    enc_tile();
    cuts.push_back(0);
    cuts.push_back(1);
    for (int i = 0; i < picks && blk_count > 0; i++) begin
      int k;
      k = (i == 0) ? blk_count - 1 : int'(rand_below(blk_count));
      cuts.push_back((blk_need[k] + 7) / 8);
      cuts.push_back((blk_need[k] + 7) / 8 - 1);
      cuts.push_back((blk_need[k] + 7) / 8 + 1);
    end
    last = stream.size();
    cuts.push_back(last);
    cuts = cuts.unique();
    keep_tile = 1'b1;
    foreach (cuts[i]) begin
      if (cuts[i] < 0 || cuts[i] > last) continue;
      // Give the tile bytes past its coded data, which the decoder never reads, to cut at
      cut_bytes  = cuts[i];
      tail_bytes = (cut_bytes == last) ? 1 + int'(rand_below(16)) : 0;
      $sformat(test_name, "%s_cut%0d_truncated", base, cut_bytes);
      run_tile(test_name, CutTruncate);
      cut_delay = 0;
      $sformat(test_name, "%s_cut%0d_read_error_early", base, cut_bytes);
      run_tile(test_name, CutReadError);
      cut_delay = 4000;
      $sformat(test_name, "%s_cut%0d_read_error_late", base, cut_bytes);
      run_tile(test_name, CutReadError);
    end
    keep_tile  = 1'b0;
    cut_bytes  = -1;
    cut_delay  = -1;
    tail_bytes = 0;
    level_of.delete();
    state_of.delete();
  endtask

  // Build a random tile
  function automatic void build_random(int count, int density, int big_pct, int escape_pct);
    int qp;
    blk_count = count;
    tile_qp = rand_below(64);
    qp = tile_qp;
    for (int k = 0; k < count; k++) begin
      gen_random_block(k, density, big_pct);
      if (rand_below(3) == 0) begin
        qp = qp + int'(rand_below(11)) - 5;
        if (rand_below(20) == 0) qp = rand_below(64);
        qp = (qp < 0) ? 0 : (qp > 63) ? 63 : qp;
      end
      blk_qp[k] = qp;
    end
    escape_at = (rand_below(100) < escape_pct) ? int'(rand_below(count)) : -1;
  endfunction

  function automatic void build_dense(int count);
    blk_count = count;
    tile_qp = 4;
    quant_mode = 0;
    chroma_fmt = 2;
    for (int k = 0; k < count; k++) gen_dense_block(k);
    escape_at = -1;
  endfunction

  // Transform-skip cycle counts of the parser
`ifdef LANE
  `define TB_BACD u_lane.u_bacd
`else
  `define TB_BACD u_bacd
`endif

  // Note the parser's stop
  always @(posedge clk) begin
    if (rst_n && `TB_BACD.error && !stop_seen) begin
      stop_seen = 1'b1;
      stop_missing = `TB_BACD.bits_missing;
    end
  end

  longint unsigned ts_state_cycles;
  longint unsigned ts_ctx_cycles;
  longint unsigned ts_ctx_bins;
  longint unsigned ts_ctx_waits;
  longint unsigned ts_bins;
  longint unsigned ts_blocks;

  always @(posedge clk) begin
    if (rst_n && (`TB_BACD.state_q inside {[StTsFlag : StTsAbsSign]})) begin
      ts_state_cycles++;
      if (`TB_BACD.fire && !`TB_BACD.error) ts_bins += `TB_BACD.bin_count;
      if (`TB_BACD.state_q inside {[StTsGroupFlag : StTsGtx]}) begin
        ts_ctx_cycles++;
        if (`TB_BACD.fire && !`TB_BACD.error) ts_ctx_bins++;
        else if (!(`TB_BACD.bits_ok && `TB_BACD.out_free)) ts_ctx_waits++;
      end
      if (`TB_BACD.state_q == StTsFlag && `TB_BACD.fire && `TB_BACD.ctx_bin) ts_blocks++;
    end
  end

  function automatic void ts_counts_clear();
    ts_state_cycles = 0;
    ts_ctx_cycles = 0;
    ts_ctx_bins = 0;
    ts_ctx_waits = 0;
    ts_bins = 0;
    ts_blocks = 0;
  endfunction

  // Put one 4x4 transform-skip block of a single level ahead of the damaged block
  function automatic void ts_lead_block(int k);
    blk_lw[k] = 2;
    blk_lh[k] = 3;
    blk_comp[k] = 0;
    blk_row[k] = 1;
    blk_qp[k] = tile_qp;
    blk_cbf[k] = 1;
    blk_ts[k] = 1;
    level_of[pos_key(k, 1, 6)] = -7;
  endfunction

  // A 4x4 transform-skip block whose budget runs out at position 7
  function automatic void ts_spent_block(int k);
    blk_lw[k]   = 2;
    blk_lh[k]   = 2;
    blk_comp[k] = 0;
    blk_row[k]  = 0;
    blk_qp[k]   = tile_qp;
    blk_cbf[k]  = 1;
    blk_ts[k]   = 1;
    for (int y = 0; y < 4; y++) for (int x = 0; x < 4; x++) level_of[pos_key(k, x, y)] = 2;
  endfunction

  // Build a tile of transform-skip and other blocks
  function automatic void build_ts(int count, int ts_pct, int style, int escape_pct);
    blk_count = count;
    tile_qp   = rand_below(64);
    for (int k = 0; k < count; k++) begin
      if (rand_below(100) < ts_pct) gen_ts_block(k, (style < 0) ? int'(rand_below(3)) : style);
      else gen_random_block(k, 5 + rand_below(60), 1);
      blk_qp[k] = tile_qp;
    end
    escape_at = (rand_below(100) < escape_pct) ? int'(rand_below(count)) : -1;
  endfunction

  // Residual-like lossless block: levels spread over an amplitude drawn per block, with the
  // extremes of the signed 16-bit range now and then
  function automatic void gen_ll_block(int k, int amp);
    int ws, hs, density;
    blk_lw[k] = 2 + rand_below(4);
    blk_lh[k] = 2 + rand_below(4);
    blk_comp[k] = pick_comp();
    blk_row[k] = rand_below(2);
    blk_cbf[k] = 0;
    blk_ts[k] = 1;
    ws = 1 << blk_lw[k];
    hs = 1 << blk_lh[k];
    density = (rand_below(4) == 0) ? 10 : 60 + rand_below(41);
    for (int y = 0; y < hs; y++) begin
      for (int x = 0; x < ws; x++) begin
        int v;
        if (rand_below(100) >= density) continue;
        v = int'(rand_below(amp + 1));
        if (rand_below(50) == 0) v = 32767;
        if (rand_below(2) != 0) v = -v;
        if (rand_below(200) == 0) v = -32768;
        if (v == 0) continue;
        level_of[pos_key(k, x, y)] = v;
        blk_cbf[k] = 1;
      end
    end
  endfunction

  // Build a lossless tile: QP 4 at the start, then steps at row starts, and about one block in
  // ten empty
  function automatic void build_ll(int count, int qp_max, int escape_pct);
    int qp;
    int amps[6] = '{1, 6, 40, 300, 4000, 32767};
    blk_count = count;
    tile_qp = 4;
    qp = 4;
    for (int k = 0; k < count; k++) begin
      if (rand_below(10) == 0) begin
        blk_lw[k]   = 2 + rand_below(4);
        blk_lh[k]   = 2 + rand_below(4);
        blk_comp[k] = pick_comp();
        blk_row[k]  = 1;
        blk_cbf[k]  = 0;
        blk_ts[k]   = 1;
      end else begin
        gen_ll_block(k, amps[rand_below(6)]);
      end
      if (blk_row[k] != 0 && qp_max > 4) begin
        qp = qp + int'(rand_below(7)) - 3;
        qp = (qp < 4) ? 4 : (qp > qp_max) ? qp_max : qp;
      end
      blk_qp[k] = qp;
    end
    escape_at = (rand_below(100) < escape_pct) ? int'(rand_below(count)) : -1;
  endfunction

  // One lossless block of every Rice parameter from k down to 1: QP 4 + 6 j for block j,
  // dense and wide enough that pass 3 and the bypass pass both reach the escape
  function automatic void build_ll_rice(int k_param);
    blk_count = 8;
    tile_qp   = 4;
    for (int k = 0; k < 8; k++) begin
      blk_lw[k]   = 2 + (k % 3);
      blk_lh[k]   = 2 + ((k + 1) % 3);
      blk_comp[k] = k % 3;
      blk_row[k]  = 1;
      blk_qp[k]   = 4 + 6 * k;
      blk_cbf[k]  = 1;
      blk_ts[k]   = 1;
      for (int y = 0; y < (1 << blk_lh[k]); y++) begin
        for (int x = 0; x < (1 << blk_lw[k]); x++) begin
          int v;
          case ((x + 3 * y + k) % 5)
            0: v = 2 + 2 * (6 << ts_param_of(k_param, blk_qp[k])) + rand_below(8);
            1: v = (6 << ts_param_of(k_param, blk_qp[k])) + rand_below(4);
            2: v = 32767 - rand_below(100);
            3: v = rand_below(4);
            default: v = rand_below(1 << ts_param_of(k_param, blk_qp[k]));
          endcase
          if (((x ^ y) & 1) != 0) v = -v;
          if (v != 0) level_of[pos_key(k, x, y)] = v;
        end
      end
    end
    escape_at = -1;
  endfunction

  function automatic int ts_param_of(int k_param, int qp);
    int m;
    m = k_param - (((qp < 4) ? 4 : qp) - 4) / 6;
    return (m < 1) ? 1 : m;
  endfunction

  int unsigned seed;
  string test_name;

  // Stop block 3 with a decode error whose bin ends a byte, and cut the tile right after that
  // bin by truncation and by a read error returned early and late. The step of the bin or the
  // next one still needs bits past the cut, and the tile must stop with the decode error after
  // blocks 0 to 2. The other blocks are drawn again until the bin ends a byte.
  task automatic run_decided(input string base, input mark_e kind, input int lw, input int lh,
                             input bit short_dst);
    bit found;
    found = 1'b0;
    for (int tries = 0; tries < 400 && !found; tries++) begin
      level_of.delete();
      state_of.delete();
      blk_count = 5;
      tile_qp   = lossless ? 4 : 10 + int'(rand_below(40));
      for (int k = 0; k < blk_count; k++) begin
        if (k == 3) continue;
        if (lossless) gen_ll_block(k, 40);
        else gen_random_block(k, 5 + int'(rand_below(50)), 0);
        blk_qp[k] = tile_qp;
      end
      blk_lw[3]   = lw;
      blk_lh[3]   = lh;
      blk_comp[3] = 0;
      blk_row[3]  = 0;
      blk_qp[3]   = tile_qp;
      blk_cbf[3]  = 0;
      blk_ts[3]   = lossless;
      if (kind == MarkSign) begin
        // A positive 32768 ahead of one more sign of its group
        blk_cbf[3] = 1;
        level_of[pos_key(3, 3, 3)] = 32768;
        level_of[pos_key(3, 1, 0)] = -3;
        mark_key = pos_key(3, 3, 3);
      end
      for (int k = 0; k < blk_count; k++) begin
        if (lossless) blk_ts[k] = 1;
        if (!ts_on || blk_lw[k] > 5 || blk_lh[k] > 5) blk_ts[k] = 0;
      end
      escape_at  = -1;
      mark_kind  = kind;
      mark_block = 3;
      enc_tile();
      found = (mark_need > 0 && mark_need % 8 == 0);
    end
    if (!found) begin
      $display("ERROR: %s: no tile drawn puts the deciding bin at the end of a byte", base);
      failed++;
      return;
    end

    // Leave block 3 two bytes short of room
    dst_override = -1;
    if (short_dst) begin
      dst_override = 0;
      for (int k = 0; k < 4; k++) dst_override += 8 + 2 * stored_of(k);
      dst_override -= 2;
    end
    bad_block   = 3;
    cut_decided = 1'b1;
    keep_tile   = 1'b1;
    cut_bytes   = mark_need / 8;
    tail_bytes  = 0;
    for (int run = 0; run < 3; run++) begin
      cut_delay = (run == 2) ? 4000 : 0;
      $sformat(test_name, "%s_cut%0d_%s", base, cut_bytes,
               (run == 0) ? "truncated" : (run == 1) ? "read_error_early" : "read_error_late");
      run_tile(test_name, (run == 0) ? CutTruncate : CutReadError);
    end
    cut_decided  = 1'b0;
    keep_tile    = 1'b0;
    cut_bytes    = -1;
    cut_delay    = -1;
    dst_override = -1;
    mark_kind    = MarkNone;
    mark_block   = -1;
    level_of.delete();
    state_of.delete();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed == 0) ? 32'h1234_5678 : seed;
    passed = 0;
    failed = 0;
    errors = 0;
    job_valid = 1'b0;
    job = '0;
    rpt_ready = 1'b0;
    cfg = '0;
    item_gap_pct = 20;
    deq_stall_pct = 10;
    bw_busy_pct = 10;
    ts_on = 1'b0;
    lossless = 1'b0;
    rice_k = 0;
    bad_escape_key = -1;
    bad_status = 8'(1 << TS_DECODE_ERR);
    model_tiles = 0;
    cut_bytes = -1;
    cut_delay = -1;
    keep_tile = 1'b0;
    tail_bytes = 0;
    cut_decided = 1'b0;
    dst_override = -1;
    mark_kind = MarkNone;
    mark_block = -1;
    mark_key = -1;
    make_table();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Run one small block in each quantizer mode, then an empty tile
    for (int mode = 0; mode < 3; mode++) begin
      quant_mode = mode;
      chroma_fmt = 1;
      blk_count = 1;
      tile_qp = 30;
      blk_lw[0] = 2;
      blk_lh[0] = 2;
      blk_comp[0] = 0;
      blk_row[0] = 1;
      blk_qp[0] = 31;
      blk_cbf[0] = 1;
      level_of[pos_key(0, 0, 0)] = 5;
      level_of[pos_key(0, 1, 0)] = -1;
      level_of[pos_key(0, 3, 2)] = (mode == 1) ? 2 : -2;
      escape_at = -1;
      $sformat(test_name, "directed_4x4_mode%0d", mode);
      run_tile(test_name, CutNone);
    end
    blk_count = 0;
    escape_at = -1;
    run_tile("directed_empty_tile", CutNone);

    // Run the largest levels
    quant_mode = 0;
    chroma_fmt = 3;
    blk_count = 2;
    tile_qp = 63;
    for (int k = 0; k < 2; k++) begin
      blk_lw[k]   = 6;
      blk_lh[k]   = 2 + k;
      blk_comp[k] = k;
      blk_row[k]  = 0;
      blk_qp[k]   = 0;
      blk_cbf[k]  = 1;
    end
    level_of[pos_key(0, 31, 3)] = -32768;
    level_of[pos_key(0, 0, 0)]  = 32767;
    level_of[pos_key(1, 5, 7)]  = -32768;
    level_of[pos_key(1, 6, 7)]  = 12345;
    run_tile("directed_level_limits", CutNone);

    // Escape at the first and at a middle block
    for (int at = 0; at < 2; at++) begin
      quant_mode = 0;
      chroma_fmt = 0;
      build_random(6, 30, 2, 0);
      escape_at = at * 3;
      $sformat(test_name, "directed_escape_at_%0d", escape_at);
      run_tile(test_name, CutNone);
    end

    // Run random tiles in every mode and chroma format
    for (int t = 0; t < 24; t++) begin
      quant_mode = t % 3;
      chroma_fmt = (t / 3) % 4;
      item_gap_pct = rand_below(60);
      deq_stall_pct = rand_below(50);
      build_random(1 + rand_below(12), 5 + rand_below(90), rand_below(4), 20);
      $sformat(test_name, "random_%0d_mode%0d_chroma%0d", t, quant_mode, chroma_fmt);
      run_tile(test_name, CutNone);
    end

    // Damage or reset tiles, which must report an error or recover and never hang
    for (int t = 0; t < 18; t++) begin
      damage_e damage;
      damage = damage_e'(1 + (t % 6));
      quant_mode = t % 3;
      chroma_fmt = 2;
      item_gap_pct = 10;
      deq_stall_pct = 10;
      build_random(2 + rand_below(6), 40, 1, 10);
      $sformat(test_name, "damaged_%0d_%s", t, damage.name());
      run_tile(test_name, damage);
    end

    // Cut tiles at block ends: forty blocks of 4x4 to 8x8, then mixed shapes and escapes
    for (int t = 0; t < 4; t++) begin
      quant_mode = t % 3;
      chroma_fmt = 1 + t % 3;
      item_gap_pct = rand_below(40);
      deq_stall_pct = rand_below(30);
      if (t == 0) begin
        build_random(40, 30, 1, 0);
        for (int k = 0; k < 40; k++) begin
          while (blk_lw[k] > 3 || blk_lh[k] > 3) begin
            int stale[$];
            stale.delete();
            foreach (level_of[key]) if ((key >> 12) == k) stale.push_back(key);
            foreach (stale[i]) level_of.delete(stale[i]);
            gen_random_block(k, 30, 1);
          end
        end
      end else begin
        build_random(4 + rand_below(10), 20 + rand_below(60), 1, (t == 3) ? 100 : 0);
      end
      $sformat(test_name, "cut_%0d_mode%0d", t, quant_mode);
      run_cuts(test_name, 3);
    end

    // Measure bins per cycle on dense streams with an always-ready output
    item_gap_pct = 0;
    deq_stall_pct = 0;
    bw_busy_pct = 0;
    perf_bins_sum = 0;
    perf_eligible_sum = 0;
    for (int t = 0; t < 4; t++) begin
      build_dense(12);
      $sformat(test_name, "dense_%0d", t);
      run_tile(test_name, CutNone);
    end
    $display("dense streams: %0d bins in %0d eligible cycles, %0.3f bins a cycle", perf_bins_sum,
             perf_eligible_sum, real'(perf_bins_sum) / real'(perf_eligible_sum));

    // Transform-skip tiles
    ts_on = 1'b1;
    item_gap_pct = 20;
    deq_stall_pct = 10;
    bw_busy_pct = 10;
    ts_counts_clear();

    // One 4x4 group, inferred coded, with each pass
    quant_mode = 0;
    chroma_fmt = 1;
    blk_count = 1;
    tile_qp = 30;
    blk_lw[0] = 2;
    blk_lh[0] = 2;
    blk_comp[0] = 0;
    blk_row[0] = 1;
    blk_qp[0] = 30;
    blk_cbf[0] = 1;
    blk_ts[0] = 1;
    level_of[pos_key(0, 0, 0)] = 1;
    level_of[pos_key(0, 1, 0)] = -3;
    level_of[pos_key(0, 2, 0)] = 12;
    level_of[pos_key(0, 0, 1)] = -1;
    level_of[pos_key(0, 3, 3)] = 2;
    escape_at = -1;
    run_tile("ts_directed_4x4", CutNone);

    // Three empty groups ahead of the inferred last group, the same-bank pair of the map
    blk_count = 2;
    for (int k = 0; k < 2; k++) begin
      blk_lw[k]   = 3;
      blk_lh[k]   = 3;
      blk_comp[k] = k;
      blk_row[k]  = 0;
      blk_qp[k]   = 30;
      blk_cbf[k]  = 1;
      blk_ts[k]   = 1;
    end
    level_of[pos_key(0, 4, 4)] = 9;
    level_of[pos_key(0, 7, 7)] = -1;
    level_of[pos_key(1, 5, 6)] = -2;
    run_tile("ts_directed_inferred_last", CutNone);

    // The left neighbour two groups back in an 8x8 block and seven groups back in a 32x32 one
    blk_count = 2;
    for (int k = 0; k < 2; k++) begin
      blk_lw[k]   = 3 + 2 * k;
      blk_lh[k]   = 3 + 2 * k;
      blk_comp[k] = 0;
      blk_row[k]  = k;
      blk_qp[k]   = 30;
      blk_cbf[k]  = 1;
      blk_ts[k]   = 1;
    end
    level_of[pos_key(0, 3, 5)] = -4;
    level_of[pos_key(0, 3, 7)] = 6;
    level_of[pos_key(0, 4, 5)] = 1;
    level_of[pos_key(0, 4, 7)] = -1;
    for (int y = 0; y < 32; y++) begin
      level_of[pos_key(1, 3, y)] = (y % 3 == 0) ? -5 : (y % 3 == 1) ? 1 : 0;
      if (level_of[pos_key(1, 3, y)] == 0) level_of.delete(pos_key(1, 3, y));
      level_of[pos_key(1, 4, y)] = (y % 2 == 0) ? 2 : -1;
    end
    run_tile("ts_directed_left_far", CutNone);

    // Budget spent in the middle of a group, and the narrow shapes
    blk_count = 3;
    ts_spent_block(0);
    for (int k = 1; k < 3; k++) begin
      blk_lw[k]   = (k == 1) ? 2 : 5;
      blk_lh[k]   = (k == 1) ? 5 : 2;
      blk_comp[k] = 2;
      blk_row[k]  = 0;
      blk_qp[k]   = 30;
      blk_cbf[k]  = 1;
      blk_ts[k]   = 1;
      for (int i = 0; i < 32; i++) begin
        int x, y;
        x = (k == 1) ? i % 4 : i;
        y = (k == 1) ? i : i % 4;
        level_of[pos_key(k, x, y)] = (i % 5 == 0) ? -(3 + i) : 1 + (i % 4);
      end
    end
    run_tile("ts_directed_budget_and_narrow", CutNone);

    // Level limits in pass 3 and in the bypass pass
    blk_count = 2;
    ts_spent_block(0);
    ts_spent_block(1);
    level_of[pos_key(0, 0, 0)] = 32767;
    level_of[pos_key(0, 1, 0)] = -32768;
    level_of[pos_key(0, 3, 3)] = 32767;
    level_of[pos_key(0, 2, 3)] = -32768;
    level_of[pos_key(1, 3, 3)] = 0;
    level_of.delete(pos_key(1, 3, 3));
    level_of[pos_key(1, 3, 2)] = 1;
    run_tile("ts_directed_level_limits", CutNone);

    // Enabled frame whose blocks carry a flag of 0, and 64-wide blocks that carry none
    for (int t = 0; t < 2; t++) begin
      quant_mode = t + 1;
      chroma_fmt = 2;
      build_random(8, 30, 1, 0);
      $sformat(test_name, "ts_enabled_no_ts_mode%0d", quant_mode);
      run_tile(test_name, CutNone);
    end

    // Random tiles mixing transform-skip and other blocks, in every mode and chroma format
    for (int t = 0; t < 30; t++) begin
      quant_mode = t % 3;
      chroma_fmt = (t / 3) % 4;
      item_gap_pct = rand_below(60);
      deq_stall_pct = rand_below(50);
      build_ts(1 + rand_below(10), 70, -1, 15);
      $sformat(test_name, "ts_random_%0d_mode%0d_chroma%0d", t, quant_mode, chroma_fmt);
      run_tile(test_name, CutNone);
    end
    item_gap_pct  = 10;
    deq_stall_pct = 10;

    // Levels outside the signed 16-bit range and an escape with 15 ones stop the tile
    for (int t = 0; t < 4; t++) begin
      quant_mode = 0;
      chroma_fmt = 1;
      blk_count = 3;
      tile_qp = 20;
      ts_lead_block(0);
      ts_spent_block(1);
      ts_lead_block(2);
      bad_block = 1;
      escape_at = -1;
      case (t)
        0: begin
          for (int y = 0; y < 4; y++) for (int x = 0; x < 4; x++) level_of.delete(pos_key(1, x, y));
          level_of[pos_key(1, 0, 0)] = 32768;
        end
        1: level_of[pos_key(1, 3, 3)] = 40000;
        2: level_of[pos_key(1, 3, 3)] = 32768;
        default: begin
          level_of[pos_key(1, 0, 0)] = 100;
          bad_escape_key = pos_key(1, 0, 0);
        end
      endcase
      $sformat(test_name, "ts_error_%0d", t);
      run_tile(test_name, CutBadLevel);
    end

    // Damaged transform-skip tiles must report an error or recover and never hang
    for (int t = 0; t < 12; t++) begin
      damage_e damage;
      damage = damage_e'(1 + (t % 6));
      quant_mode = t % 3;
      chroma_fmt = 2;
      build_ts(2 + rand_below(6), 80, -1, 10);
      $sformat(test_name, "ts_damaged_%0d_%s", t, damage.name());
      run_tile(test_name, damage);
    end
    for (int t = 0; t < 2; t++) begin
      quant_mode = t;
      chroma_fmt = 2;
      build_ts(4 + rand_below(6), 80, -1, (t == 1) ? 100 : 0);
      $sformat(test_name, "ts_cut_%0d", t);
      run_cuts(test_name, 2);
    end
    $display(
        "transform-skip tiles: %0d blocks, %0d context bins in %0d context cycles (%0d waiting for bits or output), %0d bins in %0d cycles",
        ts_blocks, ts_ctx_bins, ts_ctx_cycles, ts_ctx_waits, ts_bins, ts_state_cycles);

    // Measure dense transform-skip blocks with an always-ready output
    item_gap_pct  = 0;
    deq_stall_pct = 0;
    bw_busy_pct   = 0;
    for (int style = 0; style < 2; style++) begin
      ts_counts_clear();
      quant_mode = 0;
      chroma_fmt = 2;
      blk_count = 8;
      tile_qp = 30;
      for (int k = 0; k < blk_count; k++) begin
        gen_ts_block(k, style);
        blk_qp[k] = 30;
      end
      escape_at = -1;
      $sformat(test_name, "ts_dense_style%0d", style);
      run_tile(test_name, CutNone);
      $display(
          "%s: %0d blocks, %0d context bins in %0d context cycles (%0d waiting), %0d bins in %0d cycles, %0.3f bins a cycle",
          test_name, ts_blocks, ts_ctx_bins, ts_ctx_cycles, ts_ctx_waits, ts_bins, ts_state_cycles,
          real'(ts_bins) / real'(ts_state_cycles));
      if (ts_ctx_bins + ts_ctx_waits != ts_ctx_cycles) begin
        $display("ERROR: %s: %0d context cycles took no bin without waiting", test_name,
                 ts_ctx_cycles - ts_ctx_bins - ts_ctx_waits);
        failed++;
      end
    end

    // One 16x16 block of every kind of pass, counted alone
    ts_counts_clear();
    blk_count   = 1;
    blk_lw[0]   = 4;
    blk_lh[0]   = 4;
    blk_comp[0] = 0;
    blk_row[0]  = 1;
    blk_qp[0]   = 30;
    blk_cbf[0]  = 1;
    blk_ts[0]   = 1;
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        int v;
        v = ((x / 4 + y / 4) % 3 == 0) ? 0 : ((x + y) % 7 == 0) ? -37 : 1 + ((x * 3 + y) % 4);
        if (v != 0) level_of[pos_key(0, x, y)] = v;
      end
    end
    run_tile("ts_block_16x16", CutNone);
    $display(
        "ts_block_16x16: %0d context bins in %0d context cycles, %0d bins in %0d cycles of the block",
        ts_ctx_bins, ts_ctx_cycles, ts_bins, ts_state_cycles);
    ts_on = 1'b0;

    // Lossless tiles: transform-skip syntax with no flag, and the Rice parameter of the QP
    ts_on = 1'b1;
    lossless = 1'b1;
    quant_mode = 3;
    item_gap_pct = 20;
    deq_stall_pct = 10;
    bw_busy_pct = 10;

    // One 4x4 block inferred coded, an empty block, and two groups of an 8x4 block
    for (int t = 0; t < 2; t++) begin
      rice_k = 1 + 7 * t;
      chroma_fmt = 1;
      blk_count = 3;
      tile_qp = 4;
      for (int k = 0; k < 3; k++) begin
        blk_lw[k]   = (k == 2) ? 3 : 2;
        blk_lh[k]   = 2;
        blk_comp[k] = k;
        blk_row[k]  = (k == 0) ? 1 : 0;
        blk_qp[k]   = 4;
        blk_cbf[k]  = (k == 1) ? 0 : 1;
        blk_ts[k]   = 1;
      end
      level_of[pos_key(0, 0, 0)] = 1;
      level_of[pos_key(0, 1, 0)] = -3;
      level_of[pos_key(0, 2, 0)] = 300;
      level_of[pos_key(0, 3, 3)] = -32768;
      level_of[pos_key(2, 6, 1)] = 17;
      escape_at = -1;
      $sformat(test_name, "ll_directed_inferred_k%0d", rice_k);
      run_tile(test_name, CutNone);
    end

    // Every Rice parameter from k down to 1 with escapes in pass 3 and the bypass pass
    for (int k_param = 1; k_param <= 8; k_param++) begin
      rice_k = k_param;
      chroma_fmt = 3;
      build_ll_rice(k_param);
      $sformat(test_name, "ll_rice_k%0d", rice_k);
      run_tile(test_name, CutNone);
    end

    // Lossy status from a QP above 4 and from the tail escape, and none from a QP below 4
    for (int t = 0; t < 4; t++) begin
      rice_k = 1 + rand_below(8);
      chroma_fmt = 2;
      build_ll(6, 4, 0);
      case (t)
        0: blk_qp[3] = 5;
        1: escape_at = 2;
        2: for (int k = 2; k < 6; k++) blk_qp[k] = 3 - k / 2;
        default: ;
      endcase
      $sformat(test_name, "ll_lossy_%0d", t);
      run_tile(test_name, CutNone);
    end

    // Random lossless tiles, with QP steps, escapes and every chroma format
    for (int t = 0; t < 20; t++) begin
      rice_k = 1 + rand_below(8);
      chroma_fmt = t % 4;
      item_gap_pct = rand_below(60);
      deq_stall_pct = rand_below(50);
      build_ll(1 + rand_below(12), (t % 2 == 0) ? 4 : 63, 20);
      $sformat(test_name, "ll_random_%0d_k%0d_chroma%0d", t, rice_k, chroma_fmt);
      run_tile(test_name, CutNone);
    end
    item_gap_pct  = 10;
    deq_stall_pct = 10;

    // A 64 dimension in a coded or raw header stops the tile
    for (int t = 0; t < 4; t++) begin
      rice_k = 4;
      chroma_fmt = 1;
      build_ll(5, 4, 0);
      blk_lw[2] = (t % 2 == 0) ? 6 : 2 + rand_below(4);
      blk_lh[2] = (t % 2 == 0) ? 2 + rand_below(5) : 6;
      blk_qp[2] = 4;
      for (int y = 0; y < 64; y++) for (int x = 0; x < 64; x++) level_of.delete(pos_key(2, x, y));
      blk_cbf[2] = 1;
      level_of[pos_key(2, 1, 1)] = 5;
      bad_block = 2;
      bad_status = 8'(1 << TS_DECODE_ERR);
      if (t >= 2) begin
        escape_at  = t - 2;
        bad_status = bad_status | 8'(1 << TS_ESCAPED) | 8'(1 << TS_LOSSY);
      end
      $sformat(test_name, "ll_dim64_%0s_%0d", (t < 2) ? "coded" : "raw", t);
      run_tile(test_name, CutBadLevel);
    end

    // An escape with 15 ones and a level past the range at the extreme parameters
    for (int t = 0; t < 4; t++) begin
      rice_k = (t % 2 == 0) ? 1 : 8;
      chroma_fmt = 1;
      blk_count = 3;
      tile_qp = 4;
      ts_lead_block(0);
      ts_spent_block(1);
      ts_lead_block(2);
      // Only a written block above QP 4 makes the tile lossy, never the block that fails
      for (int k = 0; k < 3; k++) blk_qp[k] = 4;
      blk_qp[0]  = (t == 1 || t == 2) ? 5 : 4;
      blk_qp[1]  = 5;
      bad_block  = 1;
      bad_status = 8'(1 << TS_DECODE_ERR) | ((blk_qp[0] > 4) ? 8'(1 << TS_LOSSY) : 8'h00);
      escape_at  = -1;
      if (t < 2) begin
        level_of[pos_key(1, 0, 0)] = 3000;
        bad_escape_key = pos_key(1, 0, 0);
      end else begin
        level_of[pos_key(1, 3, 3)] = -40000;
      end
      $sformat(test_name, "ll_error_%0d_k%0d", t, rice_k);
      run_tile(test_name, CutBadLevel);
    end

    // Damaged lossless tiles must report an error or recover and never hang
    for (int t = 0; t < 6; t++) begin
      damage_e damage;
      damage = damage_e'(1 + t);
      rice_k = 1 + rand_below(8);
      chroma_fmt = 2;
      build_ll(2 + rand_below(6), 40, 10);
      $sformat(test_name, "ll_damaged_%0d_%s", t, damage.name());
      run_tile(test_name, damage);
    end

    for (int t = 0; t < 2; t++) begin
      rice_k = 1 + rand_below(8);
      chroma_fmt = 2;
      build_ll(4 + rand_below(6), 40, (t == 1) ? 100 : 0);
      $sformat(test_name, "ll_cut_%0d", t);
      run_cuts(test_name, 2);
    end

    // Dense lossless blocks take one context bin a cycle, counted with an always-ready output
    item_gap_pct  = 0;
    deq_stall_pct = 0;
    bw_busy_pct   = 0;
    ts_counts_clear();
    rice_k = 6;
    chroma_fmt = 2;
    build_ll(10, 4, 0);
    run_tile("ll_dense", CutNone);
    $display(
        "ll_dense: %0d context bins in %0d context cycles (%0d waiting), %0d bins in %0d cycles, %0.3f bins a cycle",
        ts_ctx_bins, ts_ctx_cycles, ts_ctx_waits, ts_bins, ts_state_cycles,
        real'(ts_bins) / real'(ts_state_cycles));
    if (ts_ctx_bins + ts_ctx_waits != ts_ctx_cycles) begin
      $display("ERROR: ll_dense: %0d context cycles took no bin without waiting",
               ts_ctx_cycles - ts_ctx_bins - ts_ctx_waits);
      failed++;
    end
    lossless = 1'b0;
    ts_on = 1'b0;
    rice_k = 0;
    quant_mode = 0;

    // Decode errors decided by the last bit ahead of the cut, with bins of the same step or of
    // the next one past it
    item_gap_pct = 20;
    deq_stall_pct = 10;
    bw_busy_pct = 10;
    chroma_fmt = 1;
    for (int c = 0; c < 8; c++) begin
      string base;
      mark_e kind;
      int lw;
      int lh;
      bit short_dst;
      lw = 2;
      lh = 2;
      short_dst = 1'b0;
      case (c)
        0: begin
          base = "decided_sign_pair";
          kind = MarkSign;
        end
        1: begin
          base = "decided_width";
          kind = MarkWidth;
          lw   = 7 + int'(rand_below(3));
          lh   = 2 + int'(rand_below(5));
        end
        2: begin
          base = "decided_width_next_step";
          kind = MarkHeightFirst;
          lw   = 7 + int'(rand_below(3));
        end
        3: begin
          base = "decided_height";
          kind = MarkHeight;
          lw   = 2 + int'(rand_below(5));
          lh   = 7 + int'(rand_below(3));
        end
        4: begin
          base = "decided_room";
          kind = MarkHeight;
          lw = 4;
          lh = 4;
          short_dst = 1'b1;
        end
        5: begin
          base = "decided_qp_prefix";
          kind = MarkQpOnes;
        end
        6: begin
          base = "decided_ll_width";
          kind = MarkWidth;
          lw   = 6;
          lh   = 2 + int'(rand_below(4));
        end
        default: begin
          base = "decided_ll_height";
          kind = MarkHeight;
          lw   = 2 + int'(rand_below(4));
          lh   = 6;
        end
      endcase

      // The last two cases run in a lossless frame
      if (c == 6) begin
        ts_on = 1'b1;
        lossless = 1'b1;
        quant_mode = 3;
        rice_k = 4;
      end
      run_decided(base, kind, lw, lh, short_dst);
    end
    lossless = 1'b0;
    ts_on = 1'b0;
    rice_k = 0;
    quant_mode = 0;

    $display("%0d tiles coded alike by the testbench and the reference model", model_tiles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scp_bacd unit test failed");
    $finish;
  end

endmodule
