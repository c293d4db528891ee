// Read slot table and return path

module scp_dma_rd_slots
  import scp_pkg::*;
#(
    parameter  int unsigned NUM_CLIENTS = 5,
    parameter  int unsigned AXI_DATA_W  = 128,
    parameter  int unsigned LAND_IDX_W  = 7,
    parameter  int unsigned SLOT_CAP    = 8,
    localparam int unsigned ClientW     = $clog2(NUM_CLIENTS),
    localparam int unsigned SlotW       = $clog2(READ_SLOTS),
    localparam int unsigned CapW        = $clog2(SLOT_CAP + 1),
    localparam int unsigned LenW        = $clog2(AXI_BURST_BEATS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot allocation
    output logic                  free_valid_o,
    output logic [     SlotW-1:0] free_slot_o,
    input  logic                  alloc_i,
    input  logic [     SlotW-1:0] alloc_slot_i,
    input  logic [   ClientW-1:0] alloc_client_i,
    input  logic [LAND_IDX_W-1:0] alloc_base_i,
    input  logic [      LenW-1:0] alloc_beats_i,

    // Per-client discard and occupancy
    input  logic [NUM_CLIENTS-1:0]           flush_i,
    output logic [NUM_CLIENTS-1:0][CapW-1:0] outstanding_o,

    // AXI read data channel
    input  logic                  axi_rvalid_i,
    output logic                  axi_rready_o,
    input  logic [  AXI_ID_W-1:0] axi_rid_i,
    input  logic [AXI_DATA_W-1:0] axi_rdata_i,
    input  logic [           1:0] axi_rresp_i,
    input  logic                  axi_rlast_i,

    // Landing buffer write
    output logic [NUM_CLIENTS-1:0] land_we_o,
    output logic [ LAND_IDX_W-1:0] land_addr_o,
    output logic [ AXI_DATA_W-1:0] land_data_o,
    output logic                   land_err_o
);

  `include "scp_assert.svh"

  logic [ READ_SLOTS-1:0]                 busy_q;
  logic [ READ_SLOTS-1:0]                 discard_q;
  logic [ READ_SLOTS-1:0][   ClientW-1:0] owner_q;
  logic [ READ_SLOTS-1:0][LAND_IDX_W-1:0] wptr_q;
  logic [ READ_SLOTS-1:0][      LenW-1:0] beats_left_q;

  logic                                   rready_q;
  logic                                   r_valid_q;
  logic [      SlotW-1:0]                 r_slot_q;
  logic [ AXI_DATA_W-1:0]                 r_data_q;
  logic                                   r_err_q;
  logic                                   r_last_q;

  logic [    ClientW-1:0]                 r_owner;
  logic                                   r_free;
  logic                                   alloc_flush;

  logic [NUM_CLIENTS-1:0][      CapW-1:0] outstanding_q;

  // Select the allocating client's flush
  always_comb begin
    alloc_flush = 1'b0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      alloc_flush |= flush_i[c] && (32'(alloc_client_i) == c);
    end
  end

  // Find the lowest free slot
  always_comb begin
    free_valid_o = 1'b0;
    free_slot_o  = '0;
    for (int i = READ_SLOTS - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        free_valid_o = 1'b1;
        free_slot_o  = SlotW'(i);
      end
    end
  end

  // Register the returned beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
      r_slot_q  <= '0;
      r_err_q   <= 1'b0;
      r_last_q  <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= axi_rvalid_i && rready_q;
      if (axi_rvalid_i && rready_q) begin
        r_slot_q <= SlotW'(axi_rid_i);
        r_err_q  <= (axi_rresp_i != 2'b00);
        r_last_q <= axi_rlast_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_rvalid_i && rready_q) begin
      r_data_q <= axi_rdata_i;
    end
  end

  assign axi_rready_o = rready_q;

  // Steer the beat to its reserved landing place
  assign r_owner = owner_q[r_slot_q];
  assign r_free = r_valid_q && r_last_q;

  always_comb begin
    land_we_o = '0;
    if (r_valid_q && !discard_q[r_slot_q]) begin
      land_we_o[r_owner] = 1'b1;
    end
  end

  assign land_addr_o = wptr_q[r_slot_q];
  assign land_data_o = r_data_q;
  assign land_err_o  = r_err_q;

  // Update slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      discard_q    <= '0;
      owner_q      <= '0;
      wptr_q       <= '0;
      beats_left_q <= '0;
    end else begin
      for (int unsigned s = 0; s < READ_SLOTS; s++) begin
        for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
          if (busy_q[s] && flush_i[c] && (32'(owner_q[s]) == c)) begin
            discard_q[s] <= 1'b1;
          end
        end
      end
      if (r_valid_q) begin
        wptr_q[r_slot_q]       <= wptr_q[r_slot_q] + 1'b1;
        beats_left_q[r_slot_q] <= beats_left_q[r_slot_q] - 1'b1;
        if (r_last_q) begin
          busy_q[r_slot_q] <= 1'b0;
        end
      end
      if (alloc_i) begin
        busy_q[alloc_slot_i]       <= 1'b1;
        discard_q[alloc_slot_i]    <= alloc_flush;
        owner_q[alloc_slot_i]      <= alloc_client_i;
        wptr_q[alloc_slot_i]       <= alloc_base_i;
        beats_left_q[alloc_slot_i] <= alloc_beats_i;
      end
    end
  end

  // Count slots held by each client
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        outstanding_q[c] <= outstanding_q[c]
            + CapW'(alloc_i && (32'(alloc_client_i) == c))
            - CapW'(r_free && (32'(r_owner) == c));
      end
    end
  end

  assign outstanding_o = outstanding_q;

`ifndef SYNTHESIS
  logic [SlotW:0] busy_count;
  logic [SlotW:0] held_count;
  logic           flush_at_alloc;

  assign flush_at_alloc = alloc_i && alloc_flush;

  always_comb begin
    busy_count = '0;
    held_count = '0;
    for (int unsigned s = 0; s < READ_SLOTS; s++) begin
      busy_count += (SlotW + 1)'(busy_q[s]);
    end
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      held_count += (SlotW + 1)'(outstanding_q[c]);
    end
  end

  `SCP_ASSERT(rready_high, rready_q |=> axi_rready_o)
  `SCP_ASSERT(alloc_free_slot, alloc_i |-> !busy_q[alloc_slot_i])
  `SCP_ASSERT(alloc_client_range, alloc_i |-> (32'(alloc_client_i) < NUM_CLIENTS))
  `SCP_ASSERT(alloc_beats_range,
              alloc_i |-> (alloc_beats_i != '0) && (alloc_beats_i <= LenW'(AXI_BURST_BEATS)))
  `SCP_ASSERT(alloc_in_flush_discards, flush_at_alloc |=> discard_q[$past(alloc_slot_i)])
  `SCP_ASSERT(beat_to_busy_slot, r_valid_q |-> busy_q[r_slot_q])
  `SCP_ASSERT(beat_slot_in_range, r_valid_q |-> (32'(r_slot_q) < READ_SLOTS))
  `SCP_ASSERT(last_beat_matches_len,
              r_valid_q |-> (r_last_q == (beats_left_q[r_slot_q] == LenW'(1))))
  `SCP_ASSERT(slot_ownership_exclusive, busy_count == held_count)
  `SCP_ASSERT_KNOWN(rvalid_known, axi_rvalid_i)
  `SCP_COVER(alloc_in_flush, flush_at_alloc)

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : gen_client_checks
    `SCP_ASSERT(outstanding_no_underflow,
                r_free && (32'(r_owner) == c) |-> (outstanding_q[c] != '0))
    `SCP_ASSERT(outstanding_within_cap, outstanding_q[c] <= CapW'(SLOT_CAP))
  end
`endif

endmodule
