// Read burst issue

module scp_dma_rd_issue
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

    // Range requests
    input  logic    [NUM_CLIENTS-1:0] open_i,
    input  rd_req_t [NUM_CLIENTS-1:0] req_i,
    input  logic    [NUM_CLIENTS-1:0] flush_i,
    output logic    [NUM_CLIENTS-1:0] active_o,

    // Landing space and slot occupancy
    input logic [NUM_CLIENTS-1:0][  LAND_IDX_W:0] land_free_i,
    input logic [NUM_CLIENTS-1:0][LAND_IDX_W-1:0] land_base_i,
    input logic [NUM_CLIENTS-1:0][      CapW-1:0] outstanding_i,
    input logic                                   slot_free_valid_i,
    input logic [      SlotW-1:0]                 slot_free_i,

    // Slot allocation and landing reservation
    output logic                   alloc_o,
    output logic [      SlotW-1:0] alloc_slot_o,
    output logic [    ClientW-1:0] alloc_client_o,
    output logic [ LAND_IDX_W-1:0] alloc_base_o,
    output logic [       LenW-1:0] alloc_beats_o,
    output logic [NUM_CLIENTS-1:0] reserve_o,

    // AXI read address channel
    output logic                  axi_arvalid_o,
    input  logic                  axi_arready_i,
    output logic [  AXI_ID_W-1:0] axi_arid_o,
    output logic [AXI_ADDR_W-1:0] axi_araddr_o,
    output logic [           7:0] axi_arlen_o,
    output logic [           2:0] axi_arsize_o,
    output logic [           1:0] axi_arburst_o,
    output logic                  axi_arlock_o,
    output logic [           3:0] axi_arcache_o,
    output logic [           2:0] axi_arprot_o,
    output logic [           3:0] axi_arqos_o
);

  `include "scp_assert.svh"

  localparam int unsigned BeatShift = $clog2(AXI_DATA_W / 8);
  localparam int unsigned BeatAddrW = AXI_ADDR_W - BeatShift;
  localparam int unsigned BurstShift = $clog2(AXI_BURST_BEATS);

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_COUNT,
    ISSUE_SPLIT,
    ISSUE_BURST
  } issue_state_e;

  issue_state_e [NUM_CLIENTS-1:0]                phase_q;
  logic         [NUM_CLIENTS-1:0][BeatAddrW-1:0] beat_q;
  logic         [NUM_CLIENTS-1:0][BeatAddrW-1:0] last_q;
  logic         [NUM_CLIENTS-1:0][BeatAddrW-1:0] rest_q;
  logic         [NUM_CLIENTS-1:0][     LenW-1:0] len_q;

  logic         [NUM_CLIENTS-1:0]                eligible;
  logic         [NUM_CLIENTS-1:0]                gnt;
  logic         [    ClientW-1:0]                gnt_idx;
  logic                                          gnt_valid;
  logic                                          issue;
  logic         [ LAND_IDX_W-1:0]                win_base;
  logic         [       LenW-1:0]                win_len;
  logic         [  BeatAddrW-1:0]                win_beat;

  logic                                          alloc_q;
  logic         [      SlotW-1:0]                alloc_slot_q;
  logic         [    ClientW-1:0]                alloc_client_q;
  logic         [ LAND_IDX_W-1:0]                alloc_base_q;
  logic         [       LenW-1:0]                alloc_beats_q;
  logic         [NUM_CLIENTS-1:0]                reserve_q;

  logic                                          ar_valid_q;
  logic         [      SlotW-1:0]                ar_id_q;
  logic         [  BeatAddrW-1:0]                ar_beat_q;
  logic         [       LenW-1:0]                ar_len_q;

  // Offer a burst when its landing space and a slot are free
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : gen_eligible
    assign eligible[c] = (phase_q[c] == ISSUE_BURST) && !flush_i[c]
        && (land_free_i[c] >= (LAND_IDX_W + 1)'(len_q[c]))
        && (outstanding_i[c] < CapW'(SLOT_CAP));
    assign active_o[c] = (phase_q[c] != ISSUE_IDLE) || reserve_q[c];
  end

  scp_rr_arb #(
      .WIDTH(NUM_CLIENTS)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .take_i     (issue),
      .gnt_valid_o(gnt_valid),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx)
  );

  // Issue at most one burst every other cycle so that arready stays off the grant path
  assign issue = gnt_valid && slot_free_valid_i && !ar_valid_q;

  // Register the allocation
  // The slot table and the landing buffer see an issue one cycle late. The AR register is
  // full in that cycle, so no second issue can read the landing space or slots before they
  // count the first one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q        <= 1'b0;
      alloc_slot_q   <= '0;
      alloc_client_q <= '0;
      alloc_base_q   <= '0;
      alloc_beats_q  <= '0;
      reserve_q      <= '0;
    end else begin
      alloc_q   <= issue;
      reserve_q <= issue ? gnt : '0;
      if (issue) begin
        alloc_slot_q   <= slot_free_i;
        alloc_client_q <= gnt_idx;
        alloc_base_q   <= win_base;
        alloc_beats_q  <= win_len;
      end
    end
  end

  assign alloc_o = alloc_q;
  assign alloc_slot_o = alloc_slot_q;
  assign alloc_client_o = alloc_client_q;
  assign alloc_base_o = alloc_base_q;
  assign alloc_beats_o = alloc_beats_q;
  assign reserve_o = reserve_q;

  // Select the winner's burst with the one-hot grant
  always_comb begin
    win_base = '0;
    win_len  = '0;
    win_beat = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      win_base |= gnt[c] ? land_base_i[c] : '0;
      win_len |= gnt[c] ? len_q[c] : '0;
      win_beat |= gnt[c] ? beat_q[c] : '0;
    end
  end

  // Split each range into bursts
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : gen_split
    logic [LenW-1:0] to_boundary;
    logic [LenW-1:0] first_len;
    logic [LenW-1:0] next_len;
    logic [BeatAddrW-1:0] end_beat;

    assign end_beat = BeatAddrW'((req_i[c].addr + AXI_ADDR_W'(req_i[c].bytes) - AXI_ADDR_W'(1))
                                 >> BeatShift);
    assign to_boundary = LenW'(AXI_BURST_BEATS) - LenW'(beat_q[c][BurstShift-1:0]);
    assign first_len = (rest_q[c] < BeatAddrW'(to_boundary)) ? LenW'(rest_q[c]) : to_boundary;
    assign next_len = (rest_q[c] < BeatAddrW'(AXI_BURST_BEATS))
        ? LenW'(rest_q[c]) : LenW'(AXI_BURST_BEATS);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[c] <= ISSUE_IDLE;
        beat_q[c]  <= '0;
        last_q[c]  <= '0;
        rest_q[c]  <= '0;
        len_q[c]   <= '0;
      end else if (flush_i[c]) begin
        phase_q[c] <= ISSUE_IDLE;
      end else begin
        unique case (phase_q[c])
          ISSUE_IDLE: begin
            if (open_i[c] && (req_i[c].bytes != '0)) begin
              beat_q[c]  <= req_i[c].addr[AXI_ADDR_W-1:BeatShift];
              last_q[c]  <= end_beat;
              phase_q[c] <= ISSUE_COUNT;
            end
          end
          ISSUE_COUNT: begin
            rest_q[c]  <= last_q[c] - beat_q[c] + BeatAddrW'(1);
            phase_q[c] <= ISSUE_SPLIT;
          end
          ISSUE_SPLIT: begin
            len_q[c]   <= first_len;
            rest_q[c]  <= rest_q[c] - BeatAddrW'(first_len);
            phase_q[c] <= ISSUE_BURST;
          end
          ISSUE_BURST: begin
            if (issue && gnt[c]) begin
              beat_q[c] <= {beat_q[c][BeatAddrW-1:BurstShift] + 1'b1, BurstShift'(0)};
              len_q[c]  <= next_len;
              rest_q[c] <= rest_q[c] - BeatAddrW'(next_len);
              if (rest_q[c] == '0) begin
                phase_q[c] <= ISSUE_IDLE;
              end
            end
          end
          default: phase_q[c] <= ISSUE_IDLE;
        endcase
      end
    end
  end

  // Hold the read address until accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_beat_q  <= '0;
      ar_len_q   <= '0;
    end else begin
      if (axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
      if (issue) begin
        ar_valid_q <= 1'b1;
        ar_id_q    <= slot_free_i;
        ar_beat_q  <= win_beat;
        ar_len_q   <= win_len;
      end
    end
  end

  assign axi_arvalid_o = ar_valid_q;
  assign axi_arid_o = AXI_ID_W'(ar_id_q);
  assign axi_araddr_o = {ar_beat_q, BeatShift'(0)};
  assign axi_arlen_o = 8'(ar_len_q - 1'b1);
  assign axi_arsize_o = 3'(BeatShift);
  assign axi_arburst_o = 2'b01;
  assign axi_arlock_o = 1'b0;
  assign axi_arcache_o = 4'b0011;
  assign axi_arprot_o = 3'b000;
  assign axi_arqos_o = 4'b0000;

  `SCP_ASSERT_HANDSHAKE(ar_hs, axi_arvalid_o, axi_arready_i, {axi_arid_o, axi_araddr_o, axi_arlen_o
                        })
  `SCP_ASSERT(
      ar_within_burst_window,
      axi_arvalid_o |-> (32'(ar_beat_q[BurstShift-1:0]) + 32'(axi_arlen_o) < AXI_BURST_BEATS))
  `SCP_ASSERT(ar_len_nonzero, axi_arvalid_o |-> (ar_len_q != '0))
  `SCP_ASSERT(grant_onehot, $onehot0(reserve_o))
  `SCP_ASSERT(alloc_matches_reserve, alloc_o == (reserve_o != '0))
  `SCP_ASSERT(no_issue_behind_alloc, alloc_q |-> !issue)
  `SCP_ASSERT(alloc_follows_ar,
              issue |=> alloc_o && axi_arvalid_o && (axi_arid_o == AXI_ID_W'(alloc_slot_o)))
  `SCP_COVER(ar_back_pressure, axi_arvalid_o && !axi_arready_i)

endmodule
