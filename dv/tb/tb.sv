// Scorpius-CABAC top-level testbench

module tb;

  import scp_pkg::*;
  import scp_tb_pkg::*;

  parameter int unsigned NUM_LANES = 8;
  parameter int unsigned AXI_DATA_W = 256;

  localparam int unsigned BeatBytes = AXI_DATA_W / 8;

  scp_tb_if bus ();

  // AXI
  logic axi_awvalid;
  logic axi_awready;
  logic [3:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic [3:0] axi_awqos;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_DATA_W/8-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [3:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arvalid;
  logic axi_arready;
  logic [3:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic [3:0] axi_arqos;
  logic axi_rvalid;
  logic axi_rready;
  logic [3:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  // Clock
  initial bus.clk = 1'b0;
  always #1 bus.clk = ~bus.clk;

  scp_top #(
      .NUM_LANES (NUM_LANES),
      .AXI_DATA_W(AXI_DATA_W)
  ) dut (
      .clk_i        (bus.clk),
      .rst_ni       (bus.rst_n),
      .apb_psel_i   (bus.apb_psel),
      .apb_penable_i(bus.apb_penable),
      .apb_pwrite_i (bus.apb_pwrite),
      .apb_paddr_i  (bus.apb_paddr),
      .apb_pwdata_i (bus.apb_pwdata),
      .apb_pstrb_i  (bus.apb_pstrb),
      .apb_pprot_i  (bus.apb_pprot),
      .apb_prdata_o (bus.apb_prdata),
      .apb_pready_o (bus.apb_pready),
      .apb_pslverr_o(bus.apb_pslverr),
      .irq_o        (bus.irq),
      .axi_awvalid_o(axi_awvalid),
      .axi_awready_i(axi_awready),
      .axi_awid_o   (axi_awid),
      .axi_awaddr_o (axi_awaddr),
      .axi_awlen_o  (axi_awlen),
      .axi_awsize_o (axi_awsize),
      .axi_awburst_o(axi_awburst),
      .axi_awlock_o (axi_awlock),
      .axi_awcache_o(axi_awcache),
      .axi_awprot_o (axi_awprot),
      .axi_awqos_o  (axi_awqos),
      .axi_wvalid_o (axi_wvalid),
      .axi_wready_i (axi_wready),
      .axi_wdata_o  (axi_wdata),
      .axi_wstrb_o  (axi_wstrb),
      .axi_wlast_o  (axi_wlast),
      .axi_bvalid_i (axi_bvalid),
      .axi_bready_o (axi_bready),
      .axi_bid_i    (axi_bid),
      .axi_bresp_i  (axi_bresp),
      .axi_arvalid_o(axi_arvalid),
      .axi_arready_i(axi_arready),
      .axi_arid_o   (axi_arid),
      .axi_araddr_o (axi_araddr),
      .axi_arlen_o  (axi_arlen),
      .axi_arsize_o (axi_arsize),
      .axi_arburst_o(axi_arburst),
      .axi_arlock_o (axi_arlock),
      .axi_arcache_o(axi_arcache),
      .axi_arprot_o (axi_arprot),
      .axi_arqos_o  (axi_arqos),
      .axi_rvalid_i (axi_rvalid),
      .axi_rready_o (axi_rready),
      .axi_rid_i    (axi_rid),
      .axi_rdata_i  (axi_rdata),
      .axi_rresp_i  (axi_rresp),
      .axi_rlast_i  (axi_rlast)
  );

  scp_tb_axi_mem #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_mem (
      .bus          (bus),
      .clk_i        (bus.clk),
      .rst_ni       (bus.rst_n),
      .axi_awvalid_i(axi_awvalid),
      .axi_awready_o(axi_awready),
      .axi_awid_i   (axi_awid),
      .axi_awaddr_i (axi_awaddr),
      .axi_awlen_i  (axi_awlen),
      .axi_wvalid_i (axi_wvalid),
      .axi_wready_o (axi_wready),
      .axi_wdata_i  (axi_wdata),
      .axi_wstrb_i  (axi_wstrb),
      .axi_wlast_i  (axi_wlast),
      .axi_bvalid_o (axi_bvalid),
      .axi_bready_i (axi_bready),
      .axi_bid_o    (axi_bid),
      .axi_bresp_o  (axi_bresp),
      .axi_arvalid_i(axi_arvalid),
      .axi_arready_o(axi_arready),
      .axi_arid_i   (axi_arid),
      .axi_araddr_i (axi_araddr),
      .axi_arlen_i  (axi_arlen),
      .axi_rvalid_o (axi_rvalid),
      .axi_rready_i (axi_rready),
      .axi_rid_o    (axi_rid),
      .axi_rdata_o  (axi_rdata),
      .axi_rresp_o  (axi_rresp),
      .axi_rlast_o  (axi_rlast)
  );

  scp_tb_axi_monitor #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_monitor (
      .clk_i        (bus.clk),
      .rst_ni       (bus.rst_n),
      .axi_awvalid_i(axi_awvalid),
      .axi_awready_i(axi_awready),
      .axi_awid_i   (axi_awid),
      .axi_awaddr_i (axi_awaddr),
      .axi_awlen_i  (axi_awlen),
      .axi_awsize_i (axi_awsize),
      .axi_awburst_i(axi_awburst),
      .axi_awlock_i (axi_awlock),
      .axi_awcache_i(axi_awcache),
      .axi_awprot_i (axi_awprot),
      .axi_awqos_i  (axi_awqos),
      .axi_wvalid_i (axi_wvalid),
      .axi_wready_i (axi_wready),
      .axi_wdata_i  (axi_wdata),
      .axi_wstrb_i  (axi_wstrb),
      .axi_wlast_i  (axi_wlast),
      .axi_bvalid_i (axi_bvalid),
      .axi_bready_i (axi_bready),
      .axi_bid_i    (axi_bid),
      .axi_bresp_i  (axi_bresp),
      .axi_arvalid_i(axi_arvalid),
      .axi_arready_i(axi_arready),
      .axi_arid_i   (axi_arid),
      .axi_araddr_i (axi_araddr),
      .axi_arlen_i  (axi_arlen),
      .axi_arsize_i (axi_arsize),
      .axi_arburst_i(axi_arburst),
      .axi_arlock_i (axi_arlock),
      .axi_arcache_i(axi_arcache),
      .axi_arprot_i (axi_arprot),
      .axi_arqos_i  (axi_arqos),
      .axi_rvalid_i (axi_rvalid),
      .axi_rready_i (axi_rready),
      .axi_rid_i    (axi_rid),
      .axi_rdata_i  (axi_rdata),
      .axi_rresp_i  (axi_rresp),
      .axi_rlast_i  (axi_rlast),
      .outstanding_o(bus.outstanding)
  );

  // Lane performance ports
  logic [NUM_LANES-1:0][1:0] perf_q_coefs;
  logic [NUM_LANES-1:0] perf_q_eligible;
  logic [NUM_LANES-1:0][2:0] perf_c_bins;
  logic [NUM_LANES-1:0] perf_c_eligible;
  logic [NUM_LANES-1:0][2:0] perf_d_bins;
  logic [NUM_LANES-1:0] perf_d_eligible;
  logic [NUM_LANES-1:0] perf_q_counted;
  logic [NUM_LANES-1:0] perf_c_counted;
  logic [NUM_LANES-1:0] perf_d_counted;

`ifdef SCP_GATE_LEVEL
  // A netlist keeps no lane ports, so the lane counters read zero
  assign perf_q_coefs = '0;
  assign perf_q_eligible = '0;
  assign perf_c_bins = '0;
  assign perf_c_eligible = '0;
  assign perf_d_bins = '0;
  assign perf_d_eligible = '0;
  assign perf_q_counted = '0;
  assign perf_c_counted = '0;
  assign perf_d_counted = '0;
  initial bus.counted_present = 1'b0;
`else
  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_perf
    assign perf_q_coefs[i] = dut.gen_enc_lane[i].u_enc_lane.perf_q_coefs_o;
    assign perf_q_eligible[i] = dut.gen_enc_lane[i].u_enc_lane.perf_q_eligible_o;
    assign perf_c_bins[i] = dut.gen_enc_lane[i].u_enc_lane.perf_c_bins_o;
    assign perf_c_eligible[i] = dut.gen_enc_lane[i].u_enc_lane.perf_c_eligible_o;
    assign perf_d_bins[i] = dut.gen_dec_lane[i].u_dec_lane.perf_d_bins_o;
    assign perf_d_eligible[i] = dut.gen_dec_lane[i].u_dec_lane.perf_d_eligible_o;
  end

  // Take the starvation-counted cycles from the top level
  assign perf_q_counted = dut.perf_q_counted;
  assign perf_c_counted = dut.perf_c_counted;
  assign perf_d_counted = dut.perf_d_counted;
  initial bus.counted_present = 1'b1;
`endif

  // Sum lane counters
  always @(posedge bus.clk) begin
    bus.cycles++;
    if (bus.rst_n) begin
      for (int i = 0; i < NUM_LANES; i++) begin
        bus.q_coefs[i] += longint'(perf_q_coefs[i]);
        bus.q_cycles[i] += longint'(perf_q_eligible[i]);
        bus.c_bins[i] += longint'(perf_c_bins[i]);
        bus.c_cycles[i] += longint'(perf_c_eligible[i]);
        bus.d_bins[i] += longint'(perf_d_bins[i]);
        bus.d_cycles[i] += longint'(perf_d_eligible[i]);
        bus.q_counted[i] += longint'(perf_q_counted[i]);
        bus.c_counted[i] += longint'(perf_c_counted[i]);
        bus.d_counted[i] += longint'(perf_d_counted[i]);
        if (perf_q_coefs[i] != 0) begin
          if (bus.q_first[i] == 0) bus.q_first[i] = bus.cycles;
          bus.q_last[i] = bus.cycles;
        end
      end
    end
  end

`ifndef SCP_GATE_LEVEL
  // Count stored coefficients of every block a lane reads
  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_stored
    always @(posedge bus.clk) begin
      if (bus.rst_n && dut.gen_enc_lane[i].u_enc_lane.rd_item_valid_i &&
          dut.gen_enc_lane[i].u_enc_lane.rd_item_ready_o &&
          dut.gen_enc_lane[i].u_enc_lane.rd_item_i.kind == RD_ITEM_HEADER) begin
        bus.q_stored[i] += longint'(dut.gen_enc_lane[i].u_enc_lane.rd_item_i.data[47:32]);
      end
    end
  end

  // Count the bins each encoder lane's coder takes, context-coded ones by syntax element
  function automatic int syntax_kind(logic [CTX_IDX_W-1:0] ctx);
    if (ctx < CTX_GT1) return 4;
    if (ctx < CTX_PAR) return 5;
    if (ctx < CTX_GT3) return 6;
    if (ctx < CTX_LAST_X) return 7;
    if (ctx < CTX_CGF) return 2;
    if (ctx < CTX_CBF) return 3;
    if (ctx < CTX_ROW_START) return 1;
    return 0;
  endfunction

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_bins
    always @(posedge bus.clk) begin
      if (bus.rst_n && dut.gen_enc_lane[i].u_enc_lane.bin_pkt_valid &&
          dut.gen_enc_lane[i].u_enc_lane.bin_pkt_ready) begin
        if (dut.gen_enc_lane[i].u_enc_lane.bin_pkt.ctx_valid) begin
          bus.c_kind_bins[i][syntax_kind(dut.gen_enc_lane[i].u_enc_lane.bin_pkt.ctx_idx)]++;
        end
        if (dut.gen_enc_lane[i].u_enc_lane.bin_pkt.term_valid) bus.c_term_bins[i]++;
      end
      if (bus.rst_n && dut.gen_enc_lane[i].u_enc_lane.coder_pkt_valid &&
          dut.gen_enc_lane[i].u_enc_lane.coder_pkt_ready) begin
        bus.c_packets[i]++;
      end
    end
  end

  // Watch each lane's cap check for a head that waits on the retirement of block k - 4, and
  // count the cycles in which the coder's output holds its packets back
  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_cap_watch
    always @(posedge bus.clk) begin
      if (bus.rst_n && dut.gen_enc_lane[i].u_enc_lane.coder_pkt_valid &&
          !dut.gen_enc_lane[i].u_enc_lane.coder_pkt_ready) begin
        bus.coder_held[i]++;
      end
      if (bus.rst_n && dut.gen_enc_lane[i].u_enc_lane.u_bin.u_block.u_cap.head_valid_i) begin
        if (!dut.gen_enc_lane[i].u_enc_lane.u_bin.u_block.u_cap.position_ready) bus.cap_waits[i]++;
        if (dut.gen_enc_lane[i].u_enc_lane.u_bin.u_block.u_cap.popped_q >
            dut.gen_enc_lane[i].u_enc_lane.u_bin.u_block.u_cap.retired_q + bus.cap_ahead_most[i]) begin
          bus.cap_ahead_most[i] = dut.gen_enc_lane[i].u_enc_lane.u_bin.u_block.u_cap.popped_q -
              dut.gen_enc_lane[i].u_enc_lane.u_bin.u_block.u_cap.retired_q;
        end
      end
    end
  end

  // Trace every block of a tile through the encoder lane, under +block_trace
  localparam int unsigned BlockEvents = 5;
  localparam string BlockEventName[BlockEvents] = '{
      "landed",
      "taken",
      "metadata",
      "started",
      "retired"
  };
  bit block_trace;
  initial block_trace = $test$plusargs("block_trace");

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_block_trace
    longint unsigned stamp[BlockEvents][$];
    logic [31:0] landed_seen;

    always @(posedge bus.clk) begin
      if (block_trace && bus.rst_n) begin
        if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.start_q) begin
          foreach (stamp[e]) stamp[e].delete();
          landed_seen = 0;
        end
        if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.landed > landed_seen) begin
          landed_seen++;
          stamp[0].push_back(bus.cycles);
        end
        if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.block_take) stamp[1].push_back(bus.cycles);
        if (dut.gen_enc_lane[i].u_enc_lane.meta_valid && dut.gen_enc_lane[i].u_enc_lane.meta_ready &&
            !dut.gen_enc_lane[i].u_enc_lane.meta.no_block) begin
          stamp[2].push_back(bus.cycles);
        end
        if (dut.gen_enc_lane[i].u_enc_lane.u_bin.block_start) stamp[3].push_back(bus.cycles);
        if (dut.gen_enc_lane[i].u_enc_lane.retire_valid) stamp[4].push_back(bus.cycles);
        if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.tile_last) print_trace();
      end
    end

    // Print the mean cycles from each event of a block to the next, and the loop from the
    // retirement of block k - 4 to the start of block k in the quantizer
    function automatic void print_trace();
      int blocks = stamp[BlockEvents-1].size();
      real step[BlockEvents];
      real loop;
      for (int e = 0; e < BlockEvents; e++) begin
        if (stamp[e].size() < blocks) blocks = stamp[e].size();
      end
      step = '{default: 0.0};
      loop = 0.0;
      for (int k = 8; k < blocks; k++) begin
        for (int e = 1; e < BlockEvents; e++) step[e] += real'(stamp[e][k]) - real'(stamp[e-1][k]);
        step[0] += real'(stamp[1][k]) - real'(stamp[1][k-1]);
        loop += real'(stamp[1][k]) - real'(stamp[BlockEvents-1][k-4]);
      end
      $display("[tb] lane %0d block trace of %0d blocks, mean cycles from the event before:", i,
               blocks);
      for (int e = 1; e < BlockEvents; e++) begin
        $display("[tb]   lane %0d %-9s %7.2f", i, BlockEventName[e], step[e] / real'(blocks - 8));
      end
      $display("[tb]   lane %0d from retirement of k-4 to take of k %.2f, between takes %.2f", i,
               loop / real'(blocks - 8), step[0] / real'(blocks - 8));
    endfunction
  end
  // Watch the read channel and the encoder lanes' landing buffers
  localparam int unsigned LandIdxW = $clog2(2048 / BeatBytes);
  logic [NUM_LANES-1:0] read_q_window;
  logic [NUM_LANES-1:0] read_q_room;
  logic [NUM_LANES-1:0] read_q_wait_met;
  logic [NUM_LANES-1:0] read_land_data;
  logic [NUM_LANES-1:0] read_land_reserved;
  logic [NUM_LANES-1:0] read_burst_pending;

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_read_watch
    assign read_q_window[i] = dut.gen_enc_lane[i].u_enc_lane.u_tcq.perf_window_q ||
        dut.gen_enc_lane[i].u_enc_lane.u_tcq.rd_req_valid_o;
    assign read_q_room[i] = !(dut.gen_enc_lane[i].u_enc_lane.u_tcq.item_valid_o &&
                              !dut.gen_enc_lane[i].u_enc_lane.u_tcq.item_ready_i);
    assign read_q_wait_met[i] = !dut.gen_enc_lane[i].u_enc_lane.u_tcq.retire_wait;
    assign read_land_data[i] = dut.u_dma.gen_rd_client[1+i].u_landing.beat_valid_q ||
        dut.u_dma.gen_rd_client[1+i].u_landing.filled_q[
        dut.u_dma.gen_rd_client[1+i].u_landing.drain_q[LandIdxW-1:0]];
    assign read_land_reserved[i] = dut.u_dma.gen_rd_client[1+i].u_landing.used != '0;
    assign read_burst_pending[i] = dut.u_dma.u_rd_issue.phase_q[1+i] == 2'd3;
  end

  scp_tb_read_monitor #(
      .NUM_LANES(NUM_LANES)
  ) u_read_monitor (
      .bus            (bus),
      .clk_i          (bus.clk),
      .rst_ni         (bus.rst_n),
      .axi_arvalid_i  (axi_arvalid),
      .axi_arready_i  (axi_arready),
      .axi_rvalid_i   (axi_rvalid),
      .axi_rready_i   (axi_rready),
      .slots_busy_i   (dut.u_dma.u_rd_slots.busy_q),
      .q_window_i     (read_q_window),
      .q_room_i       (read_q_room),
      .q_wait_met_i   (read_q_wait_met),
      .land_data_i    (read_land_data),
      .land_reserved_i(read_land_reserved),
      .burst_pending_i(read_burst_pending),
      .slot_free_i    (dut.u_dma.slot_free_valid)
  );

  // Count decoder tiles stopped with reads of their substream still outstanding
  initial bus.aborts_present = 1'b1;
  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_aborts
    always @(posedge bus.clk) begin
      if (bus.rst_n && dut.rd_abort[1+NUM_LANES+i] && dut.u_dma.outstanding[1+NUM_LANES+i] != 0) begin
        bus.d_aborts_in_flight[i]++;
        if (int'(dut.u_dma.outstanding[1+NUM_LANES+i]) > bus.d_abort_slots[i]) begin
          bus.d_abort_slots[i] = int'(dut.u_dma.outstanding[1+NUM_LANES+i]);
        end
      end
    end
  end

  // Break the quantizer's counted idle cycles down by cause, under +stall_detail
  localparam int unsigned StallKinds = 12;
  localparam string StallName[StallKinds] = '{
      "output or trellis",
      "block not taken",
      "group walk",
      "rate control",
      "landing, data",
      "landing, reads out",
      "landing, no read",
      "pool full",
      "no header, reads out",
      "no header, no read",
      "drain",
      "other"
  };
  bit stall_detail;
  initial stall_detail = $test$plusargs("stall_detail");

  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_stalls
    longint unsigned stalls[StallKinds];
    longint unsigned busy;
    int kind;

    always @(posedge bus.clk) begin
      if (stall_detail && bus.rst_n) begin
        if (perf_q_counted[i] && perf_q_coefs[i] != 0) busy++;
        if (perf_q_counted[i] && perf_q_coefs[i] == 0) begin
          if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.u_quant.active_q) kind = 0;
          else if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.rec_valid) kind = 1;
          else if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.prep_busy) kind = 2;
          else if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.state_q != 2'd1) kind = 10;
          else if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.block_valid &&
                   dut.gen_enc_lane[i].u_enc_lane.u_tcq.landed >
                   dut.gen_enc_lane[i].u_enc_lane.u_tcq.prep_index_q) kind = 3;
          else if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.block_valid &&
                   dut.gen_enc_lane[i].u_enc_lane.rd_item_valid_i) kind = 4;
          else if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.block_valid)
            kind = (dut.u_dma.outstanding[1+i] != 0) ? 5 : 6;
          else if (dut.gen_enc_lane[i].u_enc_lane.rd_item_valid_i &&
                   !dut.gen_enc_lane[i].u_enc_lane.rd_item_ready_o) kind = 7;
          else if (!dut.gen_enc_lane[i].u_enc_lane.rd_item_valid_i)
            kind = (dut.u_dma.outstanding[1+i] != 0) ? 8 : 9;
          else kind = 11;
          stalls[kind]++;
        end
        if (dut.gen_enc_lane[i].u_enc_lane.u_tcq.tile_last) begin
          $display("[tb] lane %0d tile end at cycle %0d: %0d issuing cycles", i, bus.cycles, busy);
          for (int k = 0; k < StallKinds; k++) begin
            if (stalls[k] != 0) $display("[tb]   lane %0d idle, %-18s %8d", i, StallName[k], stalls[k]);
            stalls[k] = 0;
          end
          busy = 0;
        end
      end
    end
  end
`endif

`ifdef SCP_GATE_LEVEL
  // The level monitors read lane ports, which a netlist does not keep
  initial bus.levels_present = 1'b0;
`else
  initial bus.levels_present = 1'b1;

  // Level monitors
  for (genvar i = 0; i < NUM_LANES; i++) begin : gen_monitor
    scp_tb_enc_monitor u_enc_monitor (
        .clk_i          (bus.clk),
        .rst_ni         (bus.rst_n),
        .job_valid_i    (dut.gen_enc_lane[i].u_enc_lane.job_valid_i),
        .job_ready_i    (dut.gen_enc_lane[i].u_enc_lane.job_ready_o),
        .job_i          (dut.gen_enc_lane[i].u_enc_lane.job_i),
        .pool_wr_valid_i(dut.gen_enc_lane[i].u_enc_lane.u_sdh.pool_wr_valid_o),
        .pool_wr_i      (dut.gen_enc_lane[i].u_enc_lane.u_sdh.pool_wr_o),
        .meta_valid_i   (dut.gen_enc_lane[i].u_enc_lane.u_sdh.meta_valid_o),
        .meta_ready_i   (dut.gen_enc_lane[i].u_enc_lane.u_sdh.meta_ready_i),
        .meta_i         (dut.gen_enc_lane[i].u_enc_lane.u_sdh.meta_o)
    );

    scp_tb_dec_monitor u_dec_monitor (
        .clk_i          (bus.clk),
        .rst_ni         (bus.rst_n),
        .job_valid_i    (dut.gen_dec_lane[i].u_dec_lane.job_valid_i),
        .job_ready_i    (dut.gen_dec_lane[i].u_dec_lane.job_ready_o),
        .job_i          (dut.gen_dec_lane[i].u_dec_lane.job_i),
        .bw_item_valid_i(dut.gen_dec_lane[i].u_dec_lane.bw_item_valid_o),
        .bw_item_ready_i(dut.gen_dec_lane[i].u_dec_lane.bw_item_ready_i),
        .bw_item_i      (dut.gen_dec_lane[i].u_dec_lane.bw_item_o)
    );
  end
`endif

  // Check ports quiet in reset, from the second edge of a reset. A random start
  // can leave an internal reset net low with no falling edge, so its flops only
  // take their reset values at the first clock edge.
  // An x counts as high, which only a four-state run of a netlist can show.
  logic rst_n_previous = 1'b1;
  always @(posedge bus.clk) begin
    if (!bus.rst_n && !rst_n_previous) begin
      if (bus.apb_pready !== 1'b0) $error("tb: PREADY %b while reset is asserted", bus.apb_pready);
      if ({axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready} !== 5'b0) begin
        $error(
            "tb: AXI output not low in reset: ARVALID %b AWVALID %b WVALID %b RREADY %b BREADY %b",
            axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready);
      end
    end
    rst_n_previous <= bus.rst_n;
  end

  // Check control outputs known out of reset
  always @(posedge bus.clk) begin
    if (bus.rst_n && rst_n_previous && $isunknown(
            {axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready, bus.apb_pready,
             bus.apb_pslverr, bus.irq}
        )) begin
      $error("tb: control output unknown: AR %b AW %b W %b R %b B %b PREADY %b PSLVERR %b IRQ %b",
             axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready, bus.apb_pready,
             bus.apb_pslverr, bus.irq);
    end
  end

  // Test
  scp_tb_env env;
  string test_name;
  int unsigned seed;
  longint unsigned timeout_cycles;

  // Watchdog
  always @(posedge bus.clk) begin
    if (bus.cycles > timeout_cycles) begin
      $fatal(1, "TEST FAILED %s seed %0d: watchdog after %0d cycles", test_name, seed, bus.cycles);
    end
  end

  // Give every asynchronous reset a falling edge before the first clock edge
  initial begin
    bus.rst_n = 1'b1;
    #0.001 bus.rst_n = 1'b0;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 3_000_000;
    $display("[tb] %s seed %0d, %0d lanes, %0d-bit AXI", test_name, seed, NUM_LANES, AXI_DATA_W);
    env = new(bus, test_name, seed, NUM_LANES, BeatBytes);

    // Check with rate control and the cap check on
    scp_model_set_option(OPT_RATE_CONTROL, 1);
    scp_model_set_option(OPT_CAP_CHECK, 1);
    scp_model_set_option(OPT_MAX_PRINT, 8);
    scp_mem_reset();
    scp_model_reset_tables();
    env.bus_idle();

    #0.002 env.reset_block(8);

    env.run_test(test_name);

    if (env.errors != 0) begin
      $fatal(1, "TEST FAILED %s seed %0d: %0d errors", test_name, seed, env.errors);
    end
    $display("TEST PASSED %s seed %0d in %0d cycles", test_name, seed, bus.cycles);
    $finish;
  end

endmodule
