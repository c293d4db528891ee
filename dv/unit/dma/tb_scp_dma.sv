// DMA unit testbench

module tb_scp_dma;
  import scp_pkg::*;

  parameter int unsigned NUM_LANES = 2;
  parameter int unsigned AXI_DATA_W = 128;

  localparam int unsigned NUM_RD = 1 + 2 * NUM_LANES;
  localparam int unsigned NUM_WR = NUM_LANES + 1;
  localparam int unsigned STRB_W = AXI_DATA_W / 8;
  localparam int unsigned WORDS = AXI_DATA_W / 64;
  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);
  localparam longint unsigned REGION_BYTES = 64'h10_0000;
  localparam longint unsigned RD_BASE = 64'h10_0000_0000;
  localparam longint unsigned WR_BASE = 64'h20_0000_0000;
  localparam longint unsigned BW_BASE = 64'h30_0000_0000;

  // A set abandon makes every client process return at its next wait
  bit abandon = 1'b0;
  int unsigned running = 0;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  longint unsigned cycle = 0;
  int errors = 0;

  always #5 clk_i = ~clk_i;
  always @(posedge clk_i) cycle <= cycle + 1;

  // Device under test
  logic axi_awvalid_o, axi_awready_i, axi_awlock_o;
  logic [AXI_ID_W-1:0] axi_awid_o, axi_arid_o, axi_bid_i, axi_rid_i;
  logic [AXI_ADDR_W-1:0] axi_awaddr_o, axi_araddr_o;
  logic [7:0] axi_awlen_o, axi_arlen_o;
  logic [2:0] axi_awsize_o, axi_arsize_o, axi_awprot_o, axi_arprot_o;
  logic [1:0] axi_awburst_o, axi_arburst_o, axi_bresp_i, axi_rresp_i;
  logic [3:0] axi_awcache_o, axi_arcache_o, axi_awqos_o, axi_arqos_o;
  logic axi_wvalid_o, axi_wready_i, axi_wlast_o;
  logic [AXI_DATA_W-1:0] axi_wdata_o, axi_rdata_i;
  logic [STRB_W-1:0] axi_wstrb_o;
  logic axi_bvalid_i, axi_bready_o;
  logic axi_arvalid_o, axi_arready_i, axi_arlock_o;
  logic axi_rvalid_i, axi_rready_o, axi_rlast_i;
  chroma_e chroma_i;
  logic ts_en_i;
  logic lossless_i;

  logic [NUM_RD-1:0] rd_req_valid_i, rd_req_ready_o, rd_item_valid_o, rd_item_ready_i;
  logic [NUM_RD-1:0] rd_abort_i, rd_busy_o;
  rd_req_t  [NUM_RD-1:0] rd_req_i;
  rd_item_t [NUM_RD-1:0] rd_item_o;

  logic [NUM_WR-1:0] wr_cmd_valid_i, wr_cmd_ready_o, wr_data_valid_i, wr_data_ready_o;
  logic [NUM_WR-1:0] wr_last_i, wr_err_o;
  wr_cmd_t [NUM_WR-1:0] wr_cmd_i;
  logic [NUM_WR-1:0][AXI_DATA_W-1:0] wr_data_i;
  logic [NUM_WR-1:0][STRB_W-1:0] wr_strb_i;

  logic [NUM_LANES-1:0] bw_base_valid_i, bw_item_valid_i, bw_item_ready_o, bw_idle_o, bw_err_o;
  addr_t [NUM_LANES-1:0] bw_base_i;
  bw_item_t [NUM_LANES-1:0] bw_item_i;
  logic wr_idle_o;

  // Per-client drive arrays, so that each client process owns its own element
  logic rd_req_valid_drv[NUM_RD];
  rd_req_t rd_req_drv[NUM_RD];
  logic rd_item_ready_drv[NUM_RD];
  logic rd_abort_drv[NUM_RD];
  logic wr_cmd_valid_drv[NUM_WR];
  wr_cmd_t wr_cmd_drv[NUM_WR];
  logic wr_data_valid_drv[NUM_WR];
  logic [AXI_DATA_W-1:0] wr_data_drv[NUM_WR];
  logic [STRB_W-1:0] wr_strb_drv[NUM_WR];
  logic wr_last_drv[NUM_WR];
  logic bw_base_valid_drv[NUM_LANES];
  addr_t bw_base_drv[NUM_LANES];
  logic bw_item_valid_drv[NUM_LANES];
  bw_item_t bw_item_drv[NUM_LANES];

  for (genvar i = 0; i < NUM_RD; i++) begin : gen_drive_num_rd
    assign rd_req_valid_i[i] = rd_req_valid_drv[i];
    assign rd_req_i[i] = rd_req_drv[i];
    assign rd_item_ready_i[i] = rd_item_ready_drv[i];
    assign rd_abort_i[i] = rd_abort_drv[i];
  end
  for (genvar i = 0; i < NUM_WR; i++) begin : gen_drive_num_wr
    assign wr_cmd_valid_i[i] = wr_cmd_valid_drv[i];
    assign wr_cmd_i[i] = wr_cmd_drv[i];
    assign wr_data_valid_i[i] = wr_data_valid_drv[i];
    assign wr_data_i[i] = wr_data_drv[i];
    assign wr_strb_i[i] = wr_strb_drv[i];
    assign wr_last_i[i] = wr_last_drv[i];
  end
  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_drive_num_lanes
    assign bw_base_valid_i[i] = bw_base_valid_drv[i];
    assign bw_base_i[i] = bw_base_drv[i];
    assign bw_item_valid_i[i] = bw_item_valid_drv[i];
    assign bw_item_i[i] = bw_item_drv[i];
  end

  scp_dma #(
      .NUM_LANES (NUM_LANES),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_awvalid_o  (axi_awvalid_o),
      .axi_awready_i  (axi_awready_i),
      .axi_awid_o     (axi_awid_o),
      .axi_awaddr_o   (axi_awaddr_o),
      .axi_awlen_o    (axi_awlen_o),
      .axi_awsize_o   (axi_awsize_o),
      .axi_awburst_o  (axi_awburst_o),
      .axi_awlock_o   (axi_awlock_o),
      .axi_awcache_o  (axi_awcache_o),
      .axi_awprot_o   (axi_awprot_o),
      .axi_awqos_o    (axi_awqos_o),
      .axi_wvalid_o   (axi_wvalid_o),
      .axi_wready_i   (axi_wready_i),
      .axi_wdata_o    (axi_wdata_o),
      .axi_wstrb_o    (axi_wstrb_o),
      .axi_wlast_o    (axi_wlast_o),
      .axi_bvalid_i   (axi_bvalid_i),
      .axi_bready_o   (axi_bready_o),
      .axi_bid_i      (axi_bid_i),
      .axi_bresp_i    (axi_bresp_i),
      .axi_arvalid_o  (axi_arvalid_o),
      .axi_arready_i  (axi_arready_i),
      .axi_arid_o     (axi_arid_o),
      .axi_araddr_o   (axi_araddr_o),
      .axi_arlen_o    (axi_arlen_o),
      .axi_arsize_o   (axi_arsize_o),
      .axi_arburst_o  (axi_arburst_o),
      .axi_arlock_o   (axi_arlock_o),
      .axi_arcache_o  (axi_arcache_o),
      .axi_arprot_o   (axi_arprot_o),
      .axi_arqos_o    (axi_arqos_o),
      .axi_rvalid_i   (axi_rvalid_i),
      .axi_rready_o   (axi_rready_o),
      .axi_rid_i      (axi_rid_i),
      .axi_rdata_i    (axi_rdata_i),
      .axi_rresp_i    (axi_rresp_i),
      .axi_rlast_i    (axi_rlast_i),
      .chroma_i       (chroma_i),
      .ts_en_i        (ts_en_i),
      .lossless_i     (lossless_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_i       (rd_req_i),
      .rd_item_valid_o(rd_item_valid_o),
      .rd_item_ready_i(rd_item_ready_i),
      .rd_item_o      (rd_item_o),
      .rd_abort_i     (rd_abort_i),
      .rd_busy_o      (rd_busy_o),
      .wr_cmd_valid_i (wr_cmd_valid_i),
      .wr_cmd_ready_o (wr_cmd_ready_o),
      .wr_cmd_i       (wr_cmd_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_data_i      (wr_data_i),
      .wr_strb_i      (wr_strb_i),
      .wr_last_i      (wr_last_i),
      .wr_err_o       (wr_err_o),
      .wr_resp_o      (),
      .bw_base_valid_i(bw_base_valid_i),
      .bw_base_i      (bw_base_i),
      .bw_item_valid_i(bw_item_valid_i),
      .bw_item_ready_o(bw_item_ready_o),
      .bw_item_i      (bw_item_i),
      .bw_idle_o      (bw_idle_o),
      .bw_err_o       (bw_err_o),
      .wr_idle_o      (wr_idle_o)
  );

  // Read memory: a hash of the word address unless a test placed data there
  logic [63:0] rd_mem[longint unsigned];
  bit rd_err_beat[longint unsigned];
  int unsigned rd_ready_pct = 100;
  int unsigned ar_ready_pct = 70;
  int unsigned max_latency = 40;

  function automatic logic [63:0] rd_word(longint unsigned byte_addr);
    longint unsigned w = byte_addr >> 3;
    if (rd_mem.exists(w)) return rd_mem[w];
    return w * 64'h9E37_79B9_7F4A_7C15 ^ 64'h5A5A_0000_1234_0000;
  endfunction

  function automatic bit beat_err(longint unsigned byte_addr);
    return rd_err_beat.exists(byte_addr >> BEAT_SHIFT);
  endfunction

  // Ready outputs are registered, so they rise one cycle after reset ends
  logic rst_held;
  always @(posedge clk_i) rst_held <= rst_ni;

  // Memory read responder with random latency, reordering and interleaving
  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_at;
  } rd_burst_t;
  rd_burst_t rd_pending[$];

  always @(posedge clk_i) begin
    int pick;
    int candidates[$];
    if (!rst_ni) begin
      rd_pending.delete();
      axi_arready_i <= 1'b0;
      axi_rvalid_i  <= 1'b0;
    end else begin
      if (axi_arvalid_o && axi_arready_i) begin
        rd_burst_t b;
        foreach (rd_pending[i]) begin
          if (rd_pending[i].id == axi_arid_o) begin
            $error("ARID %0d reused while outstanding", axi_arid_o);
            errors++;
          end
        end
        if ((axi_araddr_o[BEAT_SHIFT+:4] + axi_arlen_o) > 15 || axi_arsize_o != BEAT_SHIFT
            || axi_arburst_o != 2'b01 || axi_arcache_o != 4'b0011
            || axi_araddr_o[BEAT_SHIFT-1:0] != 0) begin
          $error("bad AR %h len %0d", axi_araddr_o, axi_arlen_o);
          errors++;
        end
        b.id = axi_arid_o;
        b.addr = axi_araddr_o;
        b.beats = axi_arlen_o + 1;
        b.sent = 0;
        b.ready_at = cycle + 2 + $urandom_range(max_latency);
        rd_pending.push_back(b);
      end
      axi_arready_i <= ($urandom_range(99) < ar_ready_pct);

      axi_rvalid_i  <= 1'b0;
      candidates.delete();
      foreach (rd_pending[i]) begin
        if (rd_pending[i].ready_at <= cycle) candidates.push_back(i);
      end
      if (candidates.size() != 0 && $urandom_range(99) < rd_ready_pct) begin
        longint unsigned a;
        pick = candidates[$urandom_range(candidates.size()-1)];
        a = rd_pending[pick].addr + (rd_pending[pick].sent << BEAT_SHIFT);
        axi_rvalid_i <= 1'b1;
        axi_rid_i <= AXI_ID_W'(rd_pending[pick].id);
        for (int w = 0; w < WORDS; w++) axi_rdata_i[64*w+:64] <= rd_word(a + 8 * w);
        axi_rresp_i <= beat_err(a) ? 2'b10 : 2'b00;
        rd_pending[pick].sent++;
        axi_rlast_i <= (rd_pending[pick].sent == rd_pending[pick].beats);
        if (rd_pending[pick].sent == rd_pending[pick].beats) rd_pending.delete(pick);
      end
      if (rst_held && (!axi_rready_o || !axi_bready_o)) begin
        $error("RREADY or BREADY low out of reset");
        errors++;
      end
    end
  end

  // Memory write responder
  logic [7:0] wr_mem[longint unsigned];
  logic [7:0] wr_expect[longint unsigned];
  int unsigned wr_err_expect[NUM_WR + NUM_LANES];
  int unsigned wr_err_seen[NUM_WR + NUM_LANES];
  int unsigned bresp_err_pct = 0;
  int unsigned aw_ready_pct = 60;
  int unsigned w_ready_pct = 75;
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
  } wr_burst_t;
  wr_burst_t aw_queue[$];
  int unsigned w_beat = 0;
  typedef struct {
    longint unsigned addr;
    longint unsigned ready_at;
  } b_pending_t;
  b_pending_t b_queue[$];

  function automatic int owner_of(longint unsigned addr);
    if (addr >= BW_BASE) return NUM_WR + int'((addr - BW_BASE) / REGION_BYTES);
    return int'((addr - WR_BASE) / REGION_BYTES);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_queue.delete();
      b_queue.delete();
      w_beat = 0;
      axi_awready_i <= 1'b0;
      axi_wready_i  <= 1'b0;
      axi_bvalid_i  <= 1'b0;
    end else begin
      if (axi_awvalid_o && axi_awready_i) begin
        if ((axi_awaddr_o[BEAT_SHIFT+:4] + axi_awlen_o) > 15 || axi_awid_o != 0
            || axi_awsize_o != BEAT_SHIFT || axi_awburst_o != 2'b01
            || axi_awaddr_o[BEAT_SHIFT-1:0] != 0) begin
          $error("bad AW %h len %0d", axi_awaddr_o, axi_awlen_o);
          errors++;
        end
        aw_queue.push_back('{axi_awaddr_o, axi_awlen_o + 1});
      end
      if (axi_wvalid_o && axi_wready_i) begin
        if (aw_queue.size() == 0) begin
          $error("W beat before its AW");
          errors++;
        end else begin
          automatic longint unsigned a = aw_queue[0].addr + (w_beat << BEAT_SHIFT);
          for (int i = 0; i < STRB_W; i++) begin
            if (axi_wstrb_o[i]) wr_mem[a+i] = axi_wdata_o[8*i+:8];
          end
          w_beat++;
          if (axi_wlast_o != (w_beat == aw_queue[0].beats)) begin
            $error("WLAST wrong at beat %0d of %0d", w_beat, aw_queue[0].beats);
            errors++;
          end
          if (w_beat == aw_queue[0].beats) begin
            b_queue.push_back('{aw_queue[0].addr, cycle + 1 + $urandom_range(20)});
            void'(aw_queue.pop_front());
            w_beat = 0;
          end
        end
      end
      axi_awready_i <= ($urandom_range(99) < aw_ready_pct);
      axi_wready_i  <= ($urandom_range(99) < w_ready_pct);

      if (axi_bvalid_i && axi_bready_o) axi_bvalid_i <= 1'b0;
      if ((!axi_bvalid_i || axi_bready_o) && b_queue.size() != 0 && b_queue[0].ready_at <= cycle) begin
        automatic bit err = ($urandom_range(99) < bresp_err_pct);
        axi_bvalid_i <= 1'b1;
        axi_bid_i <= '0;
        axi_bresp_i <= err ? 2'b10 : 2'b00;
        if (err) wr_err_expect[owner_of(b_queue[0].addr)]++;
        void'(b_queue.pop_front());
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < NUM_WR; c++) if (wr_err_o[c]) wr_err_seen[c]++;
      for (int b = 0; b < NUM_LANES; b++) if (bw_err_o[b]) wr_err_seen[NUM_WR+b]++;
    end
  end

  // Reset keeps the port quiet
  always @(posedge clk_i) begin
    if (!rst_ni && (axi_arvalid_o || axi_awvalid_o || axi_wvalid_o || axi_rready_o
                    || axi_bready_o)) begin
      $error("AXI valid or ready high in reset");
      errors++;
    end
  end

  // Headers that only the lossless rules refuse, counted as ranges are expected
  int unsigned lossless_unflagged = 0;
  int unsigned lossless_wide = 0;
  int unsigned lossless_flagged_ok = 0;

  // Expected items of a read range
  function automatic bit header_bad(logic [63:0] w);
    block_hdr_raw_t h = block_hdr_raw_t'(w);
    if (h.log2w < 2 || h.log2w > 6 || h.log2h < 2 || h.log2h > 6) return 1;
    if (chroma_i == CHROMA_400 ? h.comp != 0 : h.comp > 2) return 1;
    if (h.flags[7:2] != 0) return 1;
    if (h.stored != ((h.log2w > 5 ? 32 : (1 << h.log2w)) * (h.log2h > 5 ? 32 : (1 << h.log2h))))
      return 1;
    // A lossless frame needs the flag on every block, and so no dimension of 64
    if (lossless_i) begin
      if (!h.flags[1]) begin
        lossless_unflagged++;
        return 1;
      end
      if (h.log2w > 5 || h.log2h > 5) begin
        lossless_wide++;
        return 1;
      end
      if (!ts_en_i) lossless_flagged_ok++;
      return 0;
    end
    return h.flags[1] && (!ts_en_i || h.log2w > 5 || h.log2h > 5);
  endfunction

  function automatic void expect_range(rd_req_t req, ref rd_item_t items[$]);
    rd_item_t it;
    longint unsigned pos;
    longint left;
    int unsigned blocks;
    items.delete();
    if (req.mode != RD_MODE_BLOCK) begin
      if (req.bytes != 0) begin
        for (longint unsigned w = req.addr >> 3; w <= (req.addr + req.bytes - 1) >> 3; w++) begin
          if (beat_err(w << 3)) begin
            items.push_back('{RD_ITEM_RERR, 64'd0});
            return;
          end
          items.push_back('{RD_ITEM_DATA, rd_word(w << 3)});
        end
      end
      items.push_back('{RD_ITEM_END, 64'd0});
      return;
    end
    pos = req.addr;
    left = req.bytes;
    blocks = req.block_count;
    forever begin
      logic [63:0] w;
      int unsigned stored;
      if (blocks == 0) begin
        items.push_back('{(left == 0) ? RD_ITEM_END : RD_ITEM_DIRERR, 64'd0});
        return;
      end
      if (left < 8) begin
        items.push_back('{RD_ITEM_DIRERR, 64'd0});
        return;
      end
      w = rd_word(pos);
      if (beat_err(pos)) begin
        items.push_back('{RD_ITEM_RERR, 64'd0});
        return;
      end
      if (header_bad(w)) begin
        items.push_back('{RD_ITEM_BADHDR, 64'd0});
        return;
      end
      stored = w[47:32];
      if (8 + 2 * stored > left) begin
        items.push_back('{RD_ITEM_DIRERR, 64'd0});
        return;
      end
      items.push_back('{RD_ITEM_HEADER, w});
      pos += 8;
      left -= 8;
      for (int unsigned i = 0; i < stored / 4; i++) begin
        if (beat_err(pos)) begin
          items.push_back('{RD_ITEM_RERR, 64'd0});
          return;
        end
        items.push_back('{RD_ITEM_DATA, rd_word(pos)});
        pos += 8;
        left -= 8;
      end
      blocks--;
    end
  endfunction

  // Place a run of random blocks and return its length in bytes
  function automatic longint unsigned place_blocks(longint unsigned base, int unsigned count);
    longint unsigned pos = base;
    for (int unsigned k = 0; k < count; k++) begin
      block_hdr_raw_t h;
      int unsigned lw = 2 + $urandom_range(($urandom_range(3) == 0) ? 4 : 1);
      int unsigned lh = 2 + $urandom_range(($urandom_range(3) == 0) ? 4 : 1);
      int unsigned stored = (lw > 5 ? 32 : (1 << lw)) * (lh > 5 ? 32 : (1 << lh));
      h = '0;
      h.log2w = 8'(lw);
      h.log2h = 8'(lh);
      h.comp = (chroma_i == CHROMA_400) ? 8'd0 : 8'($urandom_range(2));
      h.flags = 8'($urandom_range(1));
      if (ts_en_i && lw <= 5 && lh <= 5) h.flags[1] = 1'($urandom_range(1));
      // Flag nearly every block of a lossless frame, 64 dimensions included
      if (lossless_i) h.flags[1] = ($urandom_range(15) != 0);
      h.stored = 16'(stored);
      rd_mem[pos>>3] = h;
      pos += 8;
      for (int unsigned i = 0; i < stored / 4; i++) begin
        rd_mem[pos>>3] = {$urandom, $urandom};
        pos += 8;
      end
    end
    return pos - base;
  endfunction

  // Client processes drive after a rising edge and sample at the falling edge, so that
  // every simulator sees the handshake of the next rising edge
  // Read client: random ranges, faults and aborts, each checked item by item
  int unsigned ranges_done[NUM_RD];
  int unsigned items_checked = 0;

  task automatic run_reader(int c, int unsigned ranges);
    for (int unsigned r = 0; r < ranges && !abandon; r++) begin
      rd_req_t req;
      rd_item_t expected[$];
      int unsigned got;
      int unsigned abort_after;
      longint unsigned region = RD_BASE + c * REGION_BYTES + (r % 2) * (REGION_BYTES / 2);
      int unsigned fault = $urandom_range(9);
      bit done;

      begin
        longint unsigned stale[$];
        got  = 0;
        done = 0;
        stale.delete();
        foreach (rd_err_beat[k]) begin
          if ((k << BEAT_SHIFT) >= region && (k << BEAT_SHIFT) < region + REGION_BYTES / 2)
            stale.push_back(k);
        end
        foreach (stale[i]) rd_err_beat.delete(stale[i]);
      end
      req = '0;
      if (fault >= 7) begin
        req.mode  = RD_MODE_RAW;
        req.addr  = region + $urandom_range(4095);
        req.bytes = ($urandom_range(9) == 0) ? 0 : $urandom_range(3000);
      end else begin
        int unsigned count = $urandom_range(6);
        longint unsigned bytes;
        req.mode = RD_MODE_BLOCK;
        req.addr = region + 8 * $urandom_range(511);
        bytes = place_blocks(req.addr, count);
        req.bytes = 32'(bytes);
        req.block_count = count;
        if (fault == 1 && count != 0) begin
          rd_mem[(req.addr>>3)+0] = rd_mem[req.addr>>3] | 64'h0000_0000_0400_0000;
        end else if (fault == 6 && count != 0) begin
          rd_mem[(req.addr>>3)+0] = rd_mem[req.addr>>3] | 64'h0000_0000_0200_0000;
        end else if (fault == 2 && count != 0) begin
          req.block_count = count - 1;
        end else if (fault == 3) begin
          req.block_count = count + 1;
        end else if (fault == 4 && bytes > 8) begin
          req.bytes = 32'($urandom_range(bytes - 1));
        end
      end
      if (fault == 5 || fault == 9) begin
        rd_err_beat[(req.addr+$urandom_range(req.bytes))>>BEAT_SHIFT] = 1'b1;
      end
      expect_range(req, expected);
      abort_after = ($urandom_range(7) == 0) ? $urandom_range(expected.size()) :
          expected.size() + 1;

      rd_req_valid_drv[c] <= 1'b1;
      rd_req_drv[c] <= req;
      do @(negedge clk_i); while (!rd_req_ready_o[c] && !abandon);
      @(posedge clk_i);
      rd_req_valid_drv[c] <= 1'b0;

      while (!done && !abandon) begin
        if (got == abort_after) begin
          rd_abort_drv[c] <= 1'b1;
          rd_item_ready_drv[c] <= 1'b0;
          @(posedge clk_i);
          rd_abort_drv[c] <= 1'b0;
          break;
        end
        rd_item_ready_drv[c] <= ($urandom_range(3) != 0);
        @(negedge clk_i);
        if (rd_item_valid_o[c] && rd_item_ready_i[c]) begin
          rd_item_t want = expected[got];
          rd_item_t seen = rd_item_o[c];
          if (seen.kind != want.kind || ((want.kind == RD_ITEM_DATA || want.kind == RD_ITEM_HEADER)
                                         && seen.data != want.data)) begin
            $error("client %0d range %0d item %0d: got %0d/%h, want %0d/%h", c, r, got, seen.kind,
                   seen.data, want.kind, want.data);
            errors++;
            done = 1;
          end
          got++;
          items_checked++;
          if (got == expected.size()) done = 1;
        end
        @(posedge clk_i);
      end
      rd_item_ready_drv[c] <= 1'b0;
      do @(negedge clk_i); while (rd_busy_o[c] && !abandon);
      @(posedge clk_i);
      ranges_done[c]++;
    end
  endtask

  // Burst write client: commands and data run on their own
  task automatic run_writer(int c, int unsigned bursts);
    wr_cmd_t cmds[$];
    logic [AXI_DATA_W-1:0] data[$][$];
    logic [STRB_W-1:0] strb[$][$];
    for (int unsigned n = 0; n < bursts; n++) begin
      wr_cmd_t cmd;
      longint unsigned beat = (WR_BASE + c * REGION_BYTES) / STRB_W + $urandom_range(255);
      int unsigned room = 16 - (beat % 16);
      int unsigned beats = 1 + $urandom_range(room - 1);
      logic [AXI_DATA_W-1:0] d[$];
      logic [STRB_W-1:0] s[$];
      d.delete();
      s.delete();
      cmd.addr = addr_t'(beat * STRB_W);
      cmd.beats_m1 = 4'(beats - 1);
      cmds.push_back(cmd);
      for (int unsigned i = 0; i < beats; i++) begin
        logic [AXI_DATA_W-1:0] v;
        logic [STRB_W-1:0] m;
        for (int w = 0; w < AXI_DATA_W / 32; w++) v[32*w+:32] = $urandom;
        m = (i == 0 || i == beats - 1) ? STRB_W'({$urandom, $urandom, $urandom, $urandom}) : '1;
        for (int b = 0; b < STRB_W; b++) begin
          if (m[b]) wr_expect[beat*STRB_W+i*STRB_W+b] = v[8*b+:8];
        end
        d.push_back(v);
        s.push_back(m);
      end
      data.push_back(d);
      strb.push_back(s);
    end
    fork
      begin
        foreach (cmds[n]) begin
          if (abandon) break;
          while ($urandom_range(3) == 0) @(posedge clk_i);
          wr_cmd_valid_drv[c] <= 1'b1;
          wr_cmd_drv[c] <= cmds[n];
          do @(negedge clk_i); while (!wr_cmd_ready_o[c] && !abandon);
          @(posedge clk_i);
          wr_cmd_valid_drv[c] <= 1'b0;
        end
      end
      begin
        foreach (data[n]) begin
          for (int i = 0; i < data[n].size() && !abandon; i++) begin
            while ($urandom_range(4) == 0) @(posedge clk_i);
            wr_data_valid_drv[c] <= 1'b1;
            wr_data_drv[c] <= data[n][i];
            wr_strb_drv[c] <= strb[n][i];
            wr_last_drv[c] <= (i == data[n].size() - 1);
            do @(negedge clk_i); while (!wr_data_ready_o[c] && !abandon);
            @(posedge clk_i);
            wr_data_valid_drv[c] <= 1'b0;
          end
        end
      end
    join
  endtask

  // Block writer client: a base, a run of words, then a flush
  task automatic run_block_writer(int b, int unsigned tiles);
    for (int unsigned t = 0; t < tiles && !abandon; t++) begin
      longint unsigned base = BW_BASE + b * REGION_BYTES + t * 8192 + 8 * $urandom_range(63);
      int unsigned words = $urandom_range(80);
      @(posedge clk_i);
      bw_base_valid_drv[b] <= 1'b1;
      bw_base_drv[b] <= addr_t'(base);
      @(posedge clk_i);
      bw_base_valid_drv[b] <= 1'b0;
      for (int unsigned i = 0; i <= words && !abandon; i++) begin
        bw_item_t it;
        it.kind = (i == words) ? BW_ITEM_END : (i == 0 ? BW_ITEM_HEADER : BW_ITEM_DATA);
        it.data = {$urandom, $urandom};
        if (i != words) begin
          for (int k = 0; k < 8; k++) wr_expect[base+8*i+k] = it.data[8*k+:8];
        end
        while ($urandom_range(5) == 0) @(posedge clk_i);
        bw_item_valid_drv[b] <= 1'b1;
        bw_item_drv[b] <= it;
        do @(negedge clk_i); while (!bw_item_ready_o[b] && !abandon);
        @(posedge clk_i);
        bw_item_valid_drv[b] <= 1'b0;
      end
      if ($urandom_range(1) == 0) begin
        do @(negedge clk_i); while (!bw_idle_o[b] && !abandon);
        @(posedge clk_i);
      end
    end
  endtask

  // Delivery rate of one client with an always-ready consumer
  task automatic measure_rate(int c);
    rd_req_t req;
    longint unsigned first_cycle = 0;
    int unsigned words = 0;
    real rate;
    req = '0;
    req.mode = RD_MODE_RAW;
    req.addr = RD_BASE + c * REGION_BYTES + 8;
    req.bytes = 16384;
    rd_req_valid_drv[c] <= 1'b1;
    rd_req_drv[c] <= req;
    rd_item_ready_drv[c] <= 1'b1;
    do @(negedge clk_i); while (!rd_req_ready_o[c]);
    @(posedge clk_i);
    rd_req_valid_drv[c] <= 1'b0;
    forever begin
      @(negedge clk_i);
      if (rd_item_valid_o[c]) begin
        if (words == 0) first_cycle = cycle;
        if (rd_item_o[c].kind != RD_ITEM_DATA) break;
        if (rd_item_o[c].data != rd_word(req.addr + 8 * words)) begin
          $error("rate run: word %0d differs", words);
          errors++;
        end
        words++;
      end
    end
    @(posedge clk_i);
    rd_item_ready_drv[c] <= 1'b0;
    rate = real'(words) / real'(cycle - first_cycle);
    $display("client %0d delivered %0d words at %0.3f words a cycle", c, words, rate);
    if (rate < 0.95) begin
      $error("client %0d delivery rate %0.3f is below 0.95 words a cycle", c, rate);
      errors++;
    end
  endtask

  // Read client that holds its ready low until its landing buffer is full, then drains it
  task automatic fill_landing(int c);
    rd_req_t req;
    int unsigned words = 0;
    int unsigned quiet = 0;
    int unsigned beats = 0;
    int unsigned capacity = 2048 / STRB_W;
    req = '0;
    req.mode = RD_MODE_RAW;
    req.addr = RD_BASE + c * REGION_BYTES + 8 * $urandom_range(15);
    req.bytes = 16384;

    // Drop read faults left in the region by earlier phases, since this range expects none
    begin
      longint unsigned stale[$];
      foreach (rd_err_beat[k]) begin
        if ((k << BEAT_SHIFT) >= RD_BASE + c * REGION_BYTES &&
            (k << BEAT_SHIFT) < RD_BASE + (c + 1) * REGION_BYTES)
          stale.push_back(k);
      end
      foreach (stale[i]) rd_err_beat.delete(stale[i]);
    end

    rd_req_valid_drv[c] <= 1'b1;
    rd_req_drv[c] <= req;
    rd_item_ready_drv[c] <= 1'b0;
    do @(negedge clk_i); while (!rd_req_ready_o[c]);
    @(posedge clk_i);
    rd_req_valid_drv[c] <= 1'b0;

    // Wait until no burst has been issued for a while
    while (quiet < 400) begin
      @(negedge clk_i);
      if (axi_arvalid_o && axi_arready_i) begin
        beats += axi_arlen_o + 1;
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    // Room for a whole burst is needed, so the buffer stops within 16 beats of full
    $display("client %0d: %0d beats requested before its landing buffer stopped taking more", c,
             beats);
    if (beats + 16 <= capacity || beats > capacity + 1) begin
      $error("client %0d: %0d beats requested into a %0d-beat landing buffer", c, beats, capacity);
      errors++;
    end

    @(posedge clk_i);
    rd_item_ready_drv[c] <= 1'b1;
    forever begin
      @(negedge clk_i);
      if (rd_item_valid_o[c]) begin
        if (rd_item_o[c].kind != RD_ITEM_DATA) break;
        if (rd_item_o[c].data != rd_word((req.addr & ~64'h7) + 8 * words)) begin
          $error("client %0d: word %0d differs after the landing buffer filled", c, words);
          errors++;
        end
        words++;
      end
    end
    @(posedge clk_i);
    rd_item_ready_drv[c] <= 1'b0;
    if (words != 2048) begin
      $error("client %0d: %0d words after the landing buffer filled, want 2048", c, words);
      errors++;
    end
    do @(negedge clk_i); while (rd_busy_o[c]);
  endtask

  // Block writer that sends words without a gap while the write channels are held low
  int unsigned fill_taken[NUM_LANES];
  bit fill_blocked[NUM_LANES];

  task automatic fill_staging(int b, int unsigned words);
    longint unsigned base = BW_BASE + b * REGION_BYTES + 8 * $urandom_range(63);
    fill_taken[b] = 0;
    @(posedge clk_i);
    bw_base_valid_drv[b] <= 1'b1;
    bw_base_drv[b] <= addr_t'(base);
    @(posedge clk_i);
    bw_base_valid_drv[b] <= 1'b0;
    for (int unsigned i = 0; i <= words; i++) begin
      bw_item_t it;
      it.kind = (i == words) ? BW_ITEM_END : (i == 0 ? BW_ITEM_HEADER : BW_ITEM_DATA);
      it.data = {$urandom, $urandom};
      if (i != words) begin
        for (int k = 0; k < 8; k++) wr_expect[base+8*i+k] = it.data[8*k+:8];
      end
      bw_item_valid_drv[b] <= 1'b1;
      bw_item_drv[b] <= it;
      fill_blocked[b] = 1'b0;
      do begin
        @(negedge clk_i);
        if (!bw_item_ready_o[b]) fill_blocked[b] = 1'b1;
      end while (!bw_item_ready_o[b]);
      fill_taken[b]++;
      @(posedge clk_i);
      bw_item_valid_drv[b] <= 1'b0;
    end
  endtask

  task automatic fill_buffers();
    int unsigned held;
    int unsigned staged;
    aw_ready_pct = 0;
    w_ready_pct  = 0;
    fork
      fill_landing(1);
      begin
        for (int b = 0; b < NUM_LANES; b++) begin
          automatic int lane = b;
          fork
            fill_staging(lane, 48 * WORDS);
          join_none
        end

        // Hold the write channels until every writer has been refused for a while
        held = 0;
        while (held < 200) begin
          @(negedge clk_i);
          held = (bw_item_ready_o == '0) ? held + 1 : 0;
        end
        for (int b = 0; b < NUM_LANES; b++) begin
          staged = fill_taken[b] / WORDS;
          $display("block writer %0d: %0d words taken with the write channels held, %0d beats",
                   b, fill_taken[b], staged);
          if (staged < 32) begin
            $error("block writer %0d stopped after %0d beats, before its 32-beat staging was full",
                   b, staged);
            errors++;
          end
        end
        @(posedge clk_i);
        aw_ready_pct = 60;
        w_ready_pct  = 75;
        wait fork;
      end
    join
  endtask

  task automatic quiet_inputs();
    foreach (rd_req_valid_drv[i]) rd_req_valid_drv[i] <= '0;
    foreach (rd_req_drv[i]) rd_req_drv[i] <= '0;
    foreach (rd_item_ready_drv[i]) rd_item_ready_drv[i] <= '0;
    foreach (rd_abort_drv[i]) rd_abort_drv[i] <= '0;
    foreach (wr_cmd_valid_drv[i]) wr_cmd_valid_drv[i] <= '0;
    foreach (wr_cmd_drv[i]) wr_cmd_drv[i] <= '0;
    foreach (wr_data_valid_drv[i]) wr_data_valid_drv[i] <= '0;
    foreach (wr_data_drv[i]) wr_data_drv[i] <= '0;
    foreach (wr_strb_drv[i]) wr_strb_drv[i] <= '0;
    foreach (wr_last_drv[i]) wr_last_drv[i] <= '0;
    foreach (bw_base_valid_drv[i]) bw_base_valid_drv[i] <= '0;
    foreach (bw_base_drv[i]) bw_base_drv[i] <= '0;
    foreach (bw_item_valid_drv[i]) bw_item_valid_drv[i] <= '0;
    foreach (bw_item_drv[i]) bw_item_drv[i] <= '0;
  endtask

  // Client processes start together on an event and count themselves out
  event start_traffic;
  int unsigned traffic_ranges;
  int unsigned traffic_bursts;
  int unsigned traffic_tiles;

  for (genvar c = 0; c < NUM_RD; c++) begin : gen_reader
    initial begin
      forever begin
        @(start_traffic);
        run_reader(c, traffic_ranges);
        running--;
      end
    end
  end

  for (genvar c = 0; c < NUM_WR; c++) begin : gen_writer
    initial begin
      forever begin
        @(start_traffic);
        run_writer(c, traffic_bursts);
        running--;
      end
    end
  end

  for (genvar b = 0; b < NUM_LANES; b++) begin : gen_block_writer
    initial begin
      forever begin
        @(start_traffic);
        run_block_writer(b, traffic_tiles);
        running--;
      end
    end
  end

  task automatic run_traffic(int unsigned ranges, int unsigned bursts, int unsigned tiles);
    traffic_ranges = ranges;
    traffic_bursts = bursts;
    traffic_tiles = tiles;
    running = NUM_RD + NUM_WR + NUM_LANES;
    ->start_traffic;
    wait (running == 0);
  endtask

  task automatic check_writes(string phase);
    int unsigned mismatches = 0;
    int unsigned timeout = 0;
    while (!wr_idle_o && timeout < 5000) begin
      @(posedge clk_i);
      timeout++;
    end
    repeat (4) @(posedge clk_i);
    if (!wr_idle_o) begin
      $error("%s: write engine not idle", phase);
      errors++;
    end
    foreach (wr_expect[a]) begin
      if (!wr_mem.exists(a) || wr_mem[a] !== wr_expect[a]) begin
        if (mismatches < 4)
          $display(
              "%s: byte %h written %h, want %h",
              phase,
              a,
              wr_mem.exists(
                  a
              ) ? wr_mem[a] : 8'hxx,
              wr_expect[a]
          );
        mismatches++;
      end
    end
    foreach (wr_mem[a]) begin
      if (!wr_expect.exists(a)) mismatches++;
    end
    for (int c = 0; c < NUM_WR + NUM_LANES; c++) begin
      if (wr_err_seen[c] != wr_err_expect[c]) begin
        $error("%s: client %0d saw %0d write errors, want %0d", phase, c, wr_err_seen[c],
               wr_err_expect[c]);
        errors++;
      end
    end
    if (mismatches != 0) begin
      $error("%s: %0d written bytes differ", phase, mismatches);
      errors++;
    end
    $display("%s: %0d bytes written and checked, %0d read items checked", phase, wr_expect.size(),
             items_checked);
  endtask

  task automatic clear_write_books();
    wr_mem.delete();
    wr_expect.delete();
    for (int c = 0; c < NUM_WR + NUM_LANES; c++) begin
      wr_err_expect[c] = 0;
      wr_err_seen[c]   = 0;
    end
  endtask

  task automatic apply_reset();
    #1 rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
  endtask

  // Count a phase as passed when it added no error
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned errors_before = 0;

  task automatic end_phase(string name);
    if (errors == errors_before) begin
      passed++;
      $display("%s passed", name);
    end else begin
      failed++;
      $display("%s FAILED with %0d errors", name, errors - errors_before);
    end
    errors_before = errors;
  endtask

  int unsigned seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    $display("tb_scp_dma: seed %0d, %0d lanes, %0d-bit bus", seed, NUM_LANES, AXI_DATA_W);
    chroma_i = CHROMA_420;
    ts_en_i = 1'b0;
    lossless_i = 1'b0;
    quiet_inputs();
    clear_write_books();
    apply_reset();

    $display("phase 0: delivery rate");
    measure_rate(1);
    end_phase("phase 0");

    $display("phase 1: mixed traffic");
    run_traffic(40, 30, 6);
    check_writes("phase 1");
    end_phase("phase 1");

    $display("phase 2: slow memory, write errors, monochrome and transform-skip headers");
    chroma_i = CHROMA_400;
    ts_en_i = 1'b1;
    clear_write_books();
    rd_ready_pct  = 40;
    max_latency   = 150;
    bresp_err_pct = 10;
    run_traffic(20, 20, 4);
    check_writes("phase 2");
    end_phase("phase 2");

    $display("phase 3: reset in mid-traffic");
    chroma_i = CHROMA_444;
    rd_ready_pct = 100;
    max_latency = 40;
    bresp_err_pct = 0;
    fork
      run_traffic(1000, 1000, 1000);
      begin
        repeat (300 + $urandom_range(300)) @(posedge clk_i);
        #1 rst_ni = 1'b0;
        abandon = 1'b1;
      end
    join
    abandon = 1'b0;
    quiet_inputs();
    apply_reset();
    clear_write_books();
    for (int c = 0; c < NUM_RD; c++) ranges_done[c] = 0;
    run_traffic(20, 20, 4);
    check_writes("phase 3");
    end_phase("phase 3");

    $display("phase 4: full landing buffer and full block writer staging");
    clear_write_books();
    fill_buffers();
    check_writes("phase 4");
    end_phase("phase 4");

    $display("phase 5: lossless frame headers, with and without the transform-skip enable");
    chroma_i = CHROMA_420;
    lossless_i = 1'b1;
    for (int t = 0; t < 2; t++) begin
      ts_en_i = 1'(t);
      clear_write_books();
      run_traffic(20, 20, 4);
      check_writes("phase 5");
    end
    $display("phase 5: %0d unflagged and %0d 64-dimension headers refused, %0d flagged headers taken without the enable",
             lossless_unflagged, lossless_wide, lossless_flagged_ok);
    if (lossless_unflagged == 0 || lossless_wide == 0 || lossless_flagged_ok == 0) begin
      $error("phase 5: a lossless header case was never drawn");
      errors++;
    end
    lossless_i = 1'b0;
    end_phase("phase 5");

    $display("tb_scp_dma: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_scp_dma failed with seed %0d", seed);
    $finish;
  end

  // Report progress now and then
  always @(posedge clk_i) begin
    if (cycle % 20000 == 0 && cycle != 0) begin
      automatic string line = "";
      for (int c = 0; c < NUM_RD; c++) line = {line, $sformatf(" %0d", ranges_done[c])};
      $display("cycle %0d: ranges done per client%s, read items checked %0d", cycle, line,
               items_checked);
    end
  end

  initial begin
    #20000000;
    $display("tb_scp_dma: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_scp_dma timed out");
  end

endmodule
