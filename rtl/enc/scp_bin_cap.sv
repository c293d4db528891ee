// Cap check before each block

module scp_bin_cap
  import scp_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     tile_start_i,
    input  tile_job_t                tile_job_i,
    input  logic                     head_valid_i,
    input  logic      [WBOUND_W-1:0] head_wbound_i,
    input  logic                     arrive_valid_i,
    input  logic      [WBOUND_W-1:0] arrive_wbound_i,
    input  logic                     pop_i,
    input  logic                     retire_valid_i,
    input  retire_t                  retire_i,
    input  logic                     escape_start_i,
    output logic                     check_valid_o,
    output logic                     fits_o,
    output logic                     escaped_o
);

  `include "scp_assert.svh"

  // The capacity is below 2^32 bits, and the raw-header reserve of a 32-bit
  // block count needs 35.
  localparam int unsigned NeedW = 40;
  localparam int unsigned CountW = 32;
  localparam int unsigned SlotW = $clog2(CAP_LAG);
  localparam int unsigned Stages = 3;
  localparam int unsigned AgeW = $clog2(Stages + 1);

  localparam int unsigned RoomW = NeedW + 2;

  logic [NeedW-1:0] capacity_q;
  logic [NeedW-1:0] reserve_q;
  logic signed [RoomW-1:0] spendable_q;
  logic loading_q;
  logic [CountW-1:0] popped_q;
  logic [CountW-1:0] retired_q;
  logic [CAP_LAG-2:0][WBOUND_W-1:0] wbound_q;
  logic [CAP_LAG-1:0][BITPOS_W-1:0] bitpos_q;
  logic [SlotW-1:0] head_slot;
  logic [SlotW-1:0] retire_slot;
  logic past_lag;
  logic position_ready;
  logic [BITPOS_W-1:0] position;

  assign head_slot = popped_q[SlotW-1:0];
  assign retire_slot = retired_q[SlotW-1:0];
  assign past_lag = (popped_q >= CountW'(CAP_LAG));
  assign position = past_lag ? bitpos_q[head_slot] : '0;

  // The quantizer runs up to eight blocks ahead of the retirements, so the head can be block k
  // before block k - 4 has retired. Its check waits for that retirement.
  assign position_ready = !past_lag || (retired_q + CountW'(CAP_LAG - 1) >= popped_q);

  // Track the tile's blocks, bounds and retirements
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capacity_q <= '0;
      reserve_q <= '0;
      spendable_q <= '0;
      loading_q <= 1'b0;
      popped_q <= '0;
      retired_q <= '0;
      wbound_q <= '0;
      bitpos_q <= '0;
    end else if (tile_start_i) begin
      capacity_q <= NeedW'({tile_job_i.dst_bytes, 3'b000}) - NeedW'(8 * SLOT_PREFIX_BYTES);
      reserve_q <= NeedW'({tile_job_i.block_count, 3'b000}) + NeedW'(ESCAPE_BITS - RAW_HEADER_BITS);
      loading_q <= 1'b1;
      popped_q <= '0;
      retired_q <= '0;
      wbound_q <= '0;
      bitpos_q <= '0;
    end else begin
      // Take the reserve for the escape and the raw headers of the later blocks from the
      // capacity a cycle after the tile start, to keep the job's ports off the subtraction
      loading_q <= 1'b0;
      if (loading_q) begin
        spendable_q <= RoomW'(capacity_q) - RoomW'(reserve_q);
      end
      if (pop_i) begin
        popped_q <= popped_q + 1'b1;
        spendable_q <= spendable_q + RoomW'(RAW_HEADER_BITS);
        wbound_q <= {wbound_q[CAP_LAG-3:0], head_wbound_i};
      end
      if (retire_valid_i) begin
        retired_q <= retired_q + 1'b1;
        bitpos_q[retire_slot] <= retire_i.bitpos;
      end
    end
  end

  // Keep the room left for the head's own bound, two stages behind the tile's state, and compare
  // the head's bound with it. A block that enters an empty queue is compared as it enters, so a
  // block that the retirement wait held back is checked by the time it reaches the head. Each
  // stage takes one subtraction, to keep the 42-bit carries apart.
  logic [AgeW-1:0] age_q;
  logic [WBOUND_W+1:0] recent_q;
  logic signed [RoomW-1:0] avail_q;
  logic signed [RoomW-1:0] room_q;
  logic head_seen_q;
  logic fits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q       <= '0;
      recent_q    <= '0;
      avail_q     <= '0;
      room_q      <= '0;
      head_seen_q <= 1'b0;
      fits_q      <= 1'b0;
    end else begin
      if (tile_start_i || loading_q || pop_i || !position_ready) begin
        age_q <= '0;
      end else if (age_q != AgeW'(Stages)) begin
        age_q <= age_q + 1'b1;
      end
      head_seen_q <= ((head_valid_i && !pop_i) || arrive_valid_i) && !tile_start_i;
      recent_q <= (WBOUND_W + 2)'(wbound_q[0]) + (WBOUND_W + 2)'(wbound_q[1])
          + (WBOUND_W + 2)'(wbound_q[2]);
      avail_q <= spendable_q - RoomW'(position);
      room_q <= avail_q - RoomW'(recent_q);
      fits_q <= ($signed(RoomW'(arrive_valid_i ? arrive_wbound_i : head_wbound_i)) <= room_q);
    end
  end

  assign check_valid_o = head_valid_i && head_seen_q && (age_q == AgeW'(Stages));
  assign fits_o = fits_q;

  // Escape level for the coder, from the tail flag of 1 to the next tile
  logic escaped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      escaped_q <= 1'b0;
    end else if (tile_start_i) begin
      escaped_q <= 1'b0;
    end else if (escape_start_i) begin
      escaped_q <= 1'b1;
    end
  end

  assign escaped_o = escaped_q;

  // Other job fields belong to the quantizer
  logic unused_job;
  assign unused_job = ^tile_job_i;

  `SCP_ASSERT(retired_before_check, check_valid_o |-> position_ready)
  // Block k - 1 left only after block k - 5 retired, so the head waits for block k - 4 alone
  `SCP_ASSERT(wait_one_retirement,
              head_valid_i && past_lag |-> (retired_q + CountW'(CAP_LAG) >= popped_q))
  `SCP_ASSERT(pop_after_check, pop_i |-> check_valid_o)
  `SCP_ASSERT(no_pop_while_loading, loading_q |-> !pop_i)
  `SCP_ASSERT(arrival_at_empty_head, arrive_valid_i |-> !head_valid_i && !pop_i)
  `SCP_ASSERT(
      head_position_settled,
      retire_valid_i && head_valid_i && position_ready && !escaped_q |-> retire_slot != head_slot)
  `SCP_ASSERT(position_within_cap,
              retire_valid_i |-> (NeedW'(retire_i.bitpos) + NeedW'(ESCAPE_BITS) <= capacity_q))
  `SCP_COVER(cap_reached, check_valid_o && !fits_o)
  `SCP_COVER(check_waits_retirement, head_valid_i && !position_ready)

endmodule
