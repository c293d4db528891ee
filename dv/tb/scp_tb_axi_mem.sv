// AXI4 subordinate memory

module scp_tb_axi_mem #(
    parameter int unsigned AXI_DATA_W = 256
) (
           scp_tb_if                    bus,
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        axi_awvalid_i,
    output logic                        axi_awready_o,
    input  logic     [             3:0] axi_awid_i,
    input  logic     [            39:0] axi_awaddr_i,
    input  logic     [             7:0] axi_awlen_i,
    input  logic                        axi_wvalid_i,
    output logic                        axi_wready_o,
    input  logic     [  AXI_DATA_W-1:0] axi_wdata_i,
    input  logic     [AXI_DATA_W/8-1:0] axi_wstrb_i,
    input  logic                        axi_wlast_i,
    output logic                        axi_bvalid_o,
    input  logic                        axi_bready_i,
    output logic     [             3:0] axi_bid_o,
    output logic     [             1:0] axi_bresp_o,
    input  logic                        axi_arvalid_i,
    output logic                        axi_arready_o,
    input  logic     [             3:0] axi_arid_i,
    input  logic     [            39:0] axi_araddr_i,
    input  logic     [             7:0] axi_arlen_i,
    output logic                        axi_rvalid_o,
    input  logic                        axi_rready_i,
    output logic     [             3:0] axi_rid_o,
    output logic     [  AXI_DATA_W-1:0] axi_rdata_o,
    output logic     [             1:0] axi_rresp_o,
    output logic                        axi_rlast_o
);

  import scp_tb_pkg::*;

  localparam int unsigned BeatBytes = AXI_DATA_W / 8;
  localparam int unsigned Words = AXI_DATA_W / 64;
  localparam int unsigned WriteLimit = 16;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     done;
    longint unsigned due;
    bit              error;
  } burst_t;

  scp_tb_rng rng;

  // Outstanding work
  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  longint unsigned cycle;
  int unsigned read_beats;
  int unsigned write_beats;
  int unsigned dropped;

  function automatic bit hits_error(longint unsigned addr, int unsigned bytes, bit is_write);
    for (int i = 0; i < bus.error_ranges; i++) begin
      if ((is_write ? bus.error_on_write[i] : bus.error_on_read[i]) && addr <= bus.error_high[i] &&
          addr + longint'(bytes) > bus.error_low[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // W ready is low for the first write_hold_cycles of every period
  function automatic bit write_held();
    if (bus.write_hold_cycles == 0) return 1'b0;
    return cycle % (longint'(bus.write_hold_cycles) + longint'(bus.write_open_cycles)) <
        longint'(bus.write_hold_cycles);
  endfunction

  function automatic longint unsigned latency();
    return longint'(rng.between(bus.min_latency, bus.max_latency));
  endfunction

  function automatic int unsigned outstanding();
    return reads.size() + writes.size() + responses.size();
  endfunction

  // Pick a read beat: the oldest burst of each ID competes, so IDs interleave
  function automatic int pick_read();
    int candidates[$];
    bit [15:0] seen;
    seen = '0;
    foreach (reads[i]) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.below(candidates.size())];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_beat(longint unsigned addr);
    logic [AXI_DATA_W-1:0] data;
    for (int w = 0; w < Words; w++) begin
      data[64*w+:64] = scp_mem_read64(addr + 8 * w);
    end
    return data;
  endfunction

  function automatic void write_beat(longint unsigned addr, logic [AXI_DATA_W-1:0] data,
                                     logic [AXI_DATA_W/8-1:0] strb);
    for (int w = 0; w < Words; w++) begin
      if (strb[8*w+:8] != 0) scp_mem_write64(addr + 8 * w, data[64*w+:64], strb[8*w+:8]);
    end
  endfunction

  int read_index;

  // Frames whose regions may be written, newest last
  scp_tb_write_region frames[$];
  longint unsigned stray_bytes;

  function automatic void register_frames();
    scp_tb_write_region region;
    while (bus.submitted.size() != 0) begin
      region = new(bus.submitted.pop_front());
      for (int i = frames.size() - 1; i >= 0; i--) begin
        if (frames[i].overlaps(region)) frames.delete(i);
      end
      frames.push_back(region);
    end
  endfunction

  // Every strobed byte must lie in a region of a frame submitted since reset
  function automatic void check_beat(longint unsigned addr, logic [AXI_DATA_W-1:0] data,
                                     logic [AXI_DATA_W/8-1:0] strb);
    longint unsigned first_stray;
    int unsigned strays;
    int owner;
    string fault;
    strays = 0;
    first_stray = 0;
    for (longint unsigned b = 0; b < BeatBytes; b++) begin
      if (!strb[b]) continue;
      owner = -1;
      for (int i = frames.size() - 1; i >= 0; i--) begin
        if (frames[i].allows(addr + b)) begin
          owner = i;
          break;
        end
      end
      if (owner < 0) begin
        if (strays == 0) first_stray = addr + b;
        strays++;
      end else if (frames[owner].note(addr + b, data[8*b+:8])) begin
        fault = frames[owner].slot_fault();
        if (fault != "") $error("axi_mem: %s", fault);
      end
    end
    if (strays != 0) begin
      stray_bytes += longint'(strays);
      $error("axi_mem: %0d bytes of the write beat at 0x%0h fall outside every frame's regions, first at 0x%0h",
             strays, addr, first_stray);
    end
  endfunction

  // Seed from the test's own seed
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed ^ 32'h5A5A_0F0F);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Drop everything in flight, as the block does
      dropped <= dropped + outstanding();
      reads.delete();
      writes.delete();
      responses.delete();
      frames.delete();
      axi_awready_o <= 1'b0;
      axi_wready_o <= 1'b0;
      axi_arready_o <= 1'b0;
      axi_bvalid_o <= 1'b0;
      axi_rvalid_o <= 1'b0;
      axi_bid_o <= '0;
      axi_bresp_o <= RespOkay;
      axi_rid_o <= '0;
      axi_rdata_o <= '0;
      axi_rresp_o <= RespOkay;
      axi_rlast_o <= 1'b0;
      read_index = -1;
    end else begin
      cycle++;
      register_frames();

      // Accept read addresses
      if (axi_arvalid_i && axi_arready_o) begin
        burst_t burst;
        burst.id = axi_arid_i;
        burst.addr = longint'(axi_araddr_i);
        burst.beats = int'(axi_arlen_i) + 1;
        burst.done = 0;
        burst.due = cycle + latency();
        burst.error = hits_error(burst.addr, burst.beats * BeatBytes, 1'b0);
        if (bus.hold_cycles != 0 && burst.addr <= bus.hold_high &&
            burst.addr + longint'(burst.beats * BeatBytes) > bus.hold_low) begin
          burst.due += longint'(bus.hold_cycles);
        end
        reads.push_back(burst);
      end
      axi_arready_o <= rng.chance(bus.ready_percent);

      // Retire the read beat just taken
      if (axi_rvalid_o && axi_rready_i) begin
        read_beats++;
        // Count the beat when write data waits or every write response is outstanding
        if ((axi_wvalid_i && !axi_wready_o) || writes.size() + responses.size() >= WriteLimit) begin
          bus.blocked_read_beats++;
        end
        reads[read_index].done++;
        if (reads[read_index].done == reads[read_index].beats) reads.delete(read_index);
        read_index = -1;
      end

      // Offer the next read beat
      if (!axi_rvalid_o || axi_rready_i) begin
        read_index = rng.chance(bus.gap_percent) ? -1 : pick_read();
        if (read_index >= 0) begin
          axi_rvalid_o <= 1'b1;
          axi_rid_o <= reads[read_index].id;
          axi_rdata_o <= read_beat(reads[read_index].addr + reads[read_index].done * BeatBytes);
          if (bus.error_per_beat) begin
            axi_rresp_o <= hits_error(reads[read_index].addr + reads[read_index].done * BeatBytes, BeatBytes,
                                      1'b0) ? RespSlverr : RespOkay;
          end else begin
            axi_rresp_o <= reads[read_index].error ? RespSlverr : RespOkay;
          end
          axi_rlast_o <= (reads[read_index].done + 1 == reads[read_index].beats);
        end else begin
          axi_rvalid_o <= 1'b0;
          axi_rlast_o  <= 1'b0;
        end
      end

      // Accept write addresses
      if (axi_awvalid_i && axi_awready_o) begin
        burst_t burst;
        burst.id = axi_awid_i;
        burst.addr = longint'(axi_awaddr_i);
        burst.beats = int'(axi_awlen_i) + 1;
        burst.done = 0;
        burst.due = 0;
        burst.error = hits_error(burst.addr, burst.beats * BeatBytes, 1'b1);
        writes.push_back(burst);
        if (burst.addr == bus.record_watch && bus.record_issued == 0) begin
          bus.record_issued = bus.cycles;
        end
      end
      axi_awready_o <= rng.chance(bus.ready_percent);

      // Store write data against the oldest open burst
      if (axi_wvalid_i && axi_wready_o) begin
        write_beats++;
        if (writes.size() == 0) begin
          $error("axi_mem: write beat with no write address accepted");
        end else begin
          check_beat(writes[0].addr + writes[0].done * BeatBytes, axi_wdata_i, axi_wstrb_i);
          if (!writes[0].error) begin
            write_beat(writes[0].addr + writes[0].done * BeatBytes, axi_wdata_i, axi_wstrb_i);
          end
          writes[0].done++;
          if (axi_wlast_i) begin
            writes[0].due = cycle + latency() + longint'(bus.write_response_delay);
            responses.push_back(writes[0]);
            writes.delete(0);
          end
        end
      end
      axi_wready_o <= rng.chance(bus.ready_percent) && !write_held();

      // Return write responses in order
      if (axi_bvalid_o && axi_bready_i) begin
        if (axi_bresp_o == RespSlverr) begin
          bus.write_errors++;
          bus.write_error_last = bus.cycles;
        end
        responses.delete(0);
      end
      if (!axi_bvalid_o || axi_bready_i) begin
        if (responses.size() > 0 && responses[0].due <= cycle && !rng.chance(bus.gap_percent)) begin
          axi_bvalid_o <= 1'b1;
          axi_bid_o <= responses[0].id;
          axi_bresp_o <= responses[0].error ? RespSlverr : RespOkay;
        end else begin
          axi_bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
