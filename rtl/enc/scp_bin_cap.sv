// Cap check before each block

module scp_bin_cap
  import scp_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     tile_start_i,
    input  tile_job_t                tile_job_i,
    input  logic                     lossless_i,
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
  logic second_q;
  logic first_read_q;
  logic [BITPOS_W-1:0] second_bitpos_q;
  logic position_ready;
  logic [BITPOS_W-1:0] position;

  assign head_slot = popped_q[SlotW-1:0];
  assign retire_slot = retired_q[SlotW-1:0];
  assign past_lag = (popped_q >= CountW'(CAP_LAG));

  // Read P(k-4) for the first form and P(k-1) for the second. Each comes from a register that
  // is zero while its form is not in use, to keep the form's select off the subtraction.
  assign position = (first_read_q ? bitpos_q[head_slot] : '0) | second_bitpos_q;

  // The quantizer runs up to eight blocks ahead of the retirements, so the head can be block k
  // before block k - 4 has retired. Its first form waits for that retirement, and its second
  // for the retirement of block k - 1. The raw headers after an escape retire blocks that were
  // never taken, so the count can pass the blocks taken there.
  assign position_ready = second_q ? (retired_q >= popped_q) :
      (!past_lag || (retired_q + CountW'(CAP_LAG - 1) >= popped_q));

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
  logic formed;
  logic recheck;

  assign formed  = head_valid_i && head_seen_q && (age_q == AgeW'(Stages));

  // A lossless head that fails the first form is not reported. It waits for block k - 1 to
  // retire and is formed again from P(k-1) alone, and that form decides the escape.
  assign recheck = formed && lossless_i && !second_q && !fits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q           <= '0;
      second_q        <= 1'b0;
      first_read_q    <= 1'b0;
      second_bitpos_q <= '0;
      recent_q        <= '0;
      avail_q         <= '0;
      room_q          <= '0;
      head_seen_q     <= 1'b0;
      fits_q          <= 1'b0;
    end else begin
      if (tile_start_i || loading_q || pop_i || recheck || !position_ready) begin
        age_q <= '0;
      end else if (age_q != AgeW'(Stages)) begin
        age_q <= age_q + 1'b1;
      end
      if (tile_start_i || pop_i) begin
        second_q <= 1'b0;
      end else if (recheck) begin
        second_q <= 1'b1;
      end

      // Select the position of the form in use
      if (tile_start_i) begin
        first_read_q <= 1'b0;
      end else if (pop_i) begin
        first_read_q <= (popped_q + 1'b1 >= CountW'(CAP_LAG));
      end else if (recheck) begin
        first_read_q <= 1'b0;
      end

      // Follow the retirements up to block k - 1. Block 0 takes the zero that the tile start
      // left in the slot of block -1.
      if (tile_start_i || pop_i) begin
        second_bitpos_q <= '0;
      end else if (retire_valid_i && (second_q || recheck)) begin
        second_bitpos_q <= retire_i.bitpos;
      end else if (recheck) begin
        second_bitpos_q <= bitpos_q[SlotW'(popped_q-1'b1)];
      end

      head_seen_q <= ((head_valid_i && !pop_i) || arrive_valid_i) && !tile_start_i;
      if (second_q) begin
        recent_q <= '0;
      end else begin
        recent_q <= (WBOUND_W + 2)'(wbound_q[0]) + (WBOUND_W + 2)'(wbound_q[1])
            + (WBOUND_W + 2)'(wbound_q[2]);
      end
      avail_q <= spendable_q - RoomW'(position);
      room_q  <= avail_q - RoomW'(recent_q);
      fits_q  <= ($signed(RoomW'(arrive_valid_i ? arrive_wbound_i : head_wbound_i)) <= room_q);
    end
  end

  assign check_valid_o = formed && (fits_q || second_q || !lossless_i);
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

`ifndef SYNTHESIS
  // Room of the failed first form, and whether every block retired in the tile kept its bound
  logic signed [RoomW-1:0] check_first_room_q;
  logic [CAP_LAG-1:0][WBOUND_W-1:0] check_wbound_q;
  logic check_bounds_kept_q;
  logic [BITPOS_W:0] check_retire_limit;

  assign check_retire_limit = (BITPOS_W + 1)'(bitpos_q[SlotW'(retire_slot - 1'b1)])
      + (BITPOS_W + 1)'(check_wbound_q[retire_slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_first_room_q  <= '0;
      check_wbound_q      <= '0;
      check_bounds_kept_q <= 1'b0;
    end else if (tile_start_i) begin
      check_bounds_kept_q <= 1'b1;
    end else begin
      if (recheck) begin
        check_first_room_q <= room_q;
      end
      if (pop_i) begin
        check_wbound_q[head_slot] <= head_wbound_i;
      end
      if (retire_valid_i && !escaped_q &&
          (BITPOS_W + 1)'(retire_i.bitpos) > check_retire_limit) begin
        check_bounds_kept_q <= 1'b0;
      end
    end
  end

  // P(k-1) <= P(k-4) + W(k-3) + W(k-2) + W(k-1) while the bounds hold, so the second form
  // passes wherever the first did
  `SCP_ASSERT(
      second_room_not_less,
      check_valid_o && second_q && !escaped_q && check_bounds_kept_q |-> room_q >= check_first_room_q)
`endif

  `SCP_ASSERT(retired_before_check, check_valid_o |-> position_ready)
  // Block k - 1 left only after block k - 5 retired, or block k - 2 after a second form, so the
  // first form waits for block k - 4 alone
  `SCP_ASSERT(wait_one_retirement,
              head_valid_i && past_lag |-> (retired_q + CountW'(CAP_LAG) >= popped_q))
  `SCP_ASSERT(pop_after_check, pop_i |-> check_valid_o)
  `SCP_ASSERT(no_pop_while_loading, loading_q |-> !pop_i)
  `SCP_ASSERT(arrival_at_empty_head, arrive_valid_i |-> !head_valid_i && !pop_i)
  `SCP_ASSERT(
      head_position_settled,
      retire_valid_i && head_valid_i && position_ready && !escaped_q |-> !second_q && retire_slot != head_slot)
  `SCP_ASSERT(position_within_cap,
              retire_valid_i |-> (NeedW'(retire_i.bitpos) + NeedW'(ESCAPE_BITS) <= capacity_q))
  // Second form of the cap check
  `SCP_ASSERT(first_failure_not_reported, recheck |-> !check_valid_o && !pop_i)
  `SCP_ASSERT(second_after_first_failed, $rose(second_q) |-> $past(formed && lossless_i && !fits_q))
  `SCP_ASSERT(second_in_lossless_frame, check_valid_o && second_q |-> lossless_i)
  `SCP_ASSERT(no_pop_while_second_waits, second_q && !check_valid_o |-> !pop_i)
  `SCP_ASSERT(second_after_retirement,
              check_valid_o && second_q && !escaped_q |-> (retired_q == popped_q))
  `SCP_ASSERT(first_read_tracks, first_read_q == (past_lag && !second_q))
  `SCP_ASSERT(second_position_clear, !second_q |-> (second_bitpos_q == '0))
  `SCP_ASSERT(
      second_position_of_block_before,
      second_q && position_ready && !escaped_q |-> second_bitpos_q == ((popped_q == '0) ? '0 : bitpos_q[SlotW'(popped_q-1'b1)]))
  `SCP_COVER(cap_reached, check_valid_o && !fits_o)
  `SCP_COVER(check_waits_retirement, head_valid_i && !position_ready)
  `SCP_COVER(second_form_waits, head_valid_i && second_q && !position_ready && !escaped_q)
  `SCP_COVER(second_form_fits, check_valid_o && second_q && fits_o && !escaped_q)
  `SCP_COVER(second_form_escapes, check_valid_o && second_q && !fits_o && !escaped_q)
  `SCP_COVER(second_form_first_block, check_valid_o && second_q && popped_q == '0)

endmodule
