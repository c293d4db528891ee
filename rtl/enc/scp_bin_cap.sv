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
    input  logic      [        10:0] head_stored_i,
    input  logic                     arrive_valid_i,
    input  logic      [WBOUND_W-1:0] arrive_wbound_i,
    input  logic      [        10:0] arrive_stored_i,
    input  logic                     pop_i,
    input  logic                     retire_valid_i,
    input  retire_t                  retire_i,
    input  logic                     escape_start_i,
    output logic                     check_valid_o,
    output logic                     fits_o,
    output logic                     escaped_o
);

  `include "scp_assert.svh"

  // The capacity is below 2^35 bits, and the raw-header reserve of a 32-bit
  // block count needs 35.
  localparam int unsigned NeedW = 40;
  localparam int unsigned CountW = 32;
  localparam int unsigned SlotW = LAG_SLOT_W;
  localparam int unsigned Slots = LAG_MAX;
  localparam int unsigned Lags = LAG_MAX - LAG_MIN + 1;
  localparam int unsigned Stages = 3;
  localparam int unsigned AgeW = $clog2(Stages + 1);
  // Sums of bounds are kept modulo 2^RoomW. Every room is within -2^37 to 2^35, so the
  // wrapped differences give it exactly.
  localparam int unsigned RoomW = NeedW + 2;

  logic [ NeedW-1:0] capacity_q;
  logic [ NeedW-1:0] reserve_q;
  logic [CountW-1:0] popped_q;
  logic [CountW-1:0] retired_q;
  logic [ SlotW-1:0] head_slot;
  logic [ SlotW-1:0] retire_slot;

  assign head_slot   = popped_q[SlotW-1:0];
  assign retire_slot = retired_q[SlotW-1:0];

  // Lag d(k) of the head, or of a block entering an empty queue
  logic [LAG_W-1:0] lag;
  logic [10:0] lag_stored;

  assign lag_stored = arrive_valid_i ? arrive_stored_i : head_stored_i;

  scp_lag u_lag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_start_i(tile_start_i),
      .stored_i    (lag_stored),
      .step_i      (pop_i),
      .lag_o       (lag)
  );

  // Sum S of the popped bounds, and per block j the offset Y(j) = P(j) - S(j), where S(j)
  // runs to block j. The need of block k is then Y(j) + S(k - 1) + W(k) with the reserve
  // of the raw headers. A slot holds S(j) from the pop of block j to its retirement.
  logic [RoomW-1:0] bound_sum_q;
  logic [RoomW-1:0] bound_sum_next;
  logic [Slots-1:0][RoomW-1:0] offset_q;

  assign bound_sum_next = bound_sum_q + RoomW'(head_wbound_i);

  // Track the tile's blocks, bounds and retirements
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capacity_q  <= '0;
      reserve_q   <= '0;
      popped_q    <= '0;
      retired_q   <= '0;
      bound_sum_q <= '0;
      offset_q    <= '0;
    end else if (tile_start_i) begin
      capacity_q <= NeedW'({tile_job_i.dst_bytes, 3'b000}) - NeedW'(8 * SLOT_PREFIX_BYTES);
      reserve_q <= NeedW'({tile_job_i.block_count, 3'b000}) + NeedW'(ESCAPE_BITS - RAW_HEADER_BITS);
      popped_q <= '0;
      retired_q <= '0;
      bound_sum_q <= '0;
      offset_q <= '0;
    end else begin
      if (pop_i) begin
        popped_q <= popped_q + 1'b1;
        reserve_q <= reserve_q - NeedW'(RAW_HEADER_BITS);
        bound_sum_q <= bound_sum_next;
        offset_q[head_slot] <= bound_sum_next;
      end
      if (retire_valid_i) begin
        retired_q <= retired_q + 1'b1;
        offset_q[retire_slot] <= RoomW'(retire_i.bitpos) - offset_q[retire_slot];
      end
    end
  end

  // Keep the room left for the head's own bound under each lag from LAG_MIN to LAG_MAX, two
  // stages behind the tile's state, and compare the head's bound with the room of its lag. A
  // block that enters an empty queue is compared as it enters, so a block that the retirement
  // wait held back is checked by the time it reaches the head.
  logic [AgeW-1:0] age_q;
  logic [RoomW-1:0] base_q;
  logic [Lags-1:0][RoomW-1:0] back_q;
  logic [Lags-1:0][RoomW-1:0] room_q;
  logic [Lags-1:0] fits_each;
  logic [WBOUND_W-1:0] bound;
  logic [$clog2(Lags)-1:0] lag_index;
  logic head_seen_q;
  logic fits_q;

  assign bound = arrive_valid_i ? arrive_wbound_i : head_wbound_i;
  assign lag_index = $clog2(Lags)'(lag - LAG_W'(LAG_MIN));

  always_comb begin
    for (int i = 0; i < Lags; i++) begin
      fits_each[i] = ($signed(RoomW'(bound)) <= $signed(room_q[i]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q       <= '0;
      base_q      <= '0;
      back_q      <= '0;
      room_q      <= '0;
      head_seen_q <= 1'b0;
      fits_q      <= 1'b0;
    end else begin
      if (tile_start_i || pop_i) begin
        age_q <= '0;
      end else if (age_q != AgeW'(Stages)) begin
        age_q <= age_q + 1'b1;
      end
      head_seen_q <= ((head_valid_i && !pop_i) || arrive_valid_i) && !tile_start_i;

      // Select Y(k - d), which is 0 while k - d is below 0
      base_q <= RoomW'(reserve_q) + bound_sum_q;
      for (int i = 0; i < Lags; i++) begin
        if (popped_q >= CountW'(LAG_MIN + i)) begin
          back_q[i] <= offset_q[head_slot-SlotW'(LAG_MIN+i)];
        end else begin
          back_q[i] <= '0;
        end
      end

      // Subtract from the capacity
      for (int i = 0; i < Lags; i++) begin
        room_q[i] <= RoomW'(capacity_q) - base_q - back_q[i];
      end

      // Compare under the head's lag
      fits_q <= fits_each[lag_index];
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

`ifndef SYNTHESIS
  // Follow block j(k) of the head and the retirements of three cycles before for the checks
  logic [CountW-1:0] check_back;
  logic check_past_lag;
  logic [Stages-1:0][CountW-1:0] check_retired_q;
  logic signed [RoomW-1:0] room;
  logic check_fits_q;

  assign check_back = popped_q - CountW'(lag);
  assign check_past_lag = (popped_q >= CountW'(lag));
  assign room = room_q[lag_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_retired_q <= '0;
      check_fits_q <= 1'b0;
    end else begin
      check_retired_q <= {check_retired_q[Stages-2:0], retired_q};
      check_fits_q <= ($signed(RoomW'(bound)) <= room);
    end
  end
`endif

  // Block j(k) has retired before block k reaches the head, and its position
  // has passed the three stages by the check
  `SCP_ASSERT(retired_before_check, head_valid_i && check_past_lag |-> (retired_q > check_back))
  `SCP_ASSERT(
      position_settled,
      check_valid_o && check_past_lag && !escaped_q |-> (check_retired_q[Stages-1] > check_back))
  `SCP_ASSERT(fits_by_room, check_valid_o |-> (fits_q == check_fits_q))
  // A slot holds S(j) until block j retires, and block k + 8 is not popped before block k retires
  `SCP_ASSERT(slot_not_shared, pop_i && retire_valid_i |-> (head_slot != retire_slot))
  `SCP_ASSERT(retire_after_pop, retire_valid_i |-> (retired_q < popped_q) || escaped_q)
  `SCP_ASSERT(pop_within_lag, pop_i && !escaped_q |-> (popped_q < retired_q + CountW'(LAG_MAX)))
  `SCP_ASSERT(lag_in_range, head_valid_i |-> (lag >= LAG_W'(LAG_MIN)) && (lag <= LAG_W'(LAG_MAX)))
  `SCP_ASSERT(pop_after_check, pop_i |-> check_valid_o)
  `SCP_ASSERT(arrival_at_empty_head, arrive_valid_i |-> !head_valid_i && !pop_i)
  `SCP_ASSERT(position_within_cap,
              retire_valid_i |-> (NeedW'(retire_i.bitpos) + NeedW'(ESCAPE_BITS) <= capacity_q))
  `SCP_COVER(cap_reached, check_valid_o && !fits_o)
  `SCP_COVER(cap_reached_longest_lag, check_valid_o && !fits_o && (lag == LAG_W'(LAG_MAX)))
  `SCP_COVER(check_longest_lag, pop_i && !escaped_q && check_past_lag && (lag == LAG_W'(LAG_MAX)))

endmodule
