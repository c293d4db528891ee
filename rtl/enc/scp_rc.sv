// Rate controller

module scp_rc
  import scp_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      tile_start_i,
    input  tile_job_t                 tile_job_i,
    input  logic                      lossless_i,
    input  logic                      block_valid_i,
    input  block_hdr_t                block_hdr_i,
    input  logic                      block_take_i,
    output logic                      qp_valid_o,
    output logic       [    QP_W-1:0] qp_o,
    input  logic                      retire_valid_i,
    input  retire_t                   retire_i,
    input  logic                      wbound_valid_i,
    input  logic       [WBOUND_W-1:0] wbound_i
);

  `include "scp_assert.svh"

  // T lies between -2^26 and 2^35, so it takes 36 signed bits. The largest
  // threshold, T (16 D + Ctile), stays below 17 * 2^67 in size and 16 P Ctile
  // below 2^68, so 73 signed bits hold both and their difference.
  localparam int unsigned TargetW = 36;
  localparam int unsigned CountW = 32;
  localparam int unsigned ProductW = TargetW + CountW + 1;
  localparam int unsigned WideW = 73;
  localparam int unsigned SlotW = LAG_SLOT_W;
  localparam int unsigned Slots = LAG_MAX;
  localparam int unsigned BacklogW = LAG_W;
  // Distance from block j(k) to the next decision, -2 to 8, kept modulo 32
  localparam int unsigned AheadW = 5;

  typedef struct packed {
    logic above_lead;
    logic above_plan;
    logic below_plan;
    logic above_water;
    logic over_target;
  } verdict_t;

  typedef struct packed {
    logic signed [WideW-1:0]   lead;
    logic signed [WideW-1:0]   plan;
    logic signed [WideW-1:0]   low;
    logic signed [WideW-1:0]   water;
    logic signed [TargetW-1:0] target;
  } threshold_t;

  // Tile constants
  logic signed [TargetW-1:0] reserve_cap_q;
  logic [CountW-1:0] tile_coefs_q;
  logic lossless_q;

  // Blocks taken, bounds, retirements and decisions of the tile
  logic [CountW-1:0] block_q;
  logic [CountW-1:0] wbounds_q;
  logic [CountW-1:0] retired_q;
  logic [CountW-1:0] decided_q;
  logic [BacklogW-1:0] backlog_q;
  logic [QP_W-1:0] qp_q;
  logic [QP_W-1:0] qp_floor_q;
  logic qp_at_floor_q;
  logic [SlotW-1:0] block_slot;
  logic [SlotW-1:0] bound_slot;
  logic [SlotW-1:0] retire_slot;
  logic [SlotW-1:0] decide_slot;

  assign block_slot  = block_q[SlotW-1:0];
  assign bound_slot  = wbounds_q[SlotW-1:0];
  assign retire_slot = retired_q[SlotW-1:0];
  assign decide_slot = decided_q[SlotW-1:0];

  // Lag d(k) of the block on offer, stepped as it is taken
  logic [LAG_W-1:0] lag_next;
  logic [LAG_W-1:0] lag;
  logic lag_valid_q;
  logic past_lag;
  logic [SlotW-1:0] verdict_slot;

  scp_lag u_lag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_start_i(tile_start_i),
      .stored_i    (block_hdr_i.stored),
      .step_i      (block_take_i),
      .lag_o       (lag_next)
  );

  // Register the lag one cycle after the header comes on offer, to keep the lag's sums off the
  // path from the header to the QP output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_valid_q <= 1'b0;
      lag <= LAG_W'(LAG_MIN);
    end else if (tile_start_i || block_take_i) begin
      lag_valid_q <= 1'b0;
    end else if (block_valid_i) begin
      lag_valid_q <= 1'b1;
      lag <= lag_next;
    end
  end

  // Find block j(k) = k - d(k), which is past the tile start when k >= d(k)
  assign past_lag = (block_q[CountW-1:LAG_W] != '0) || (block_q[LAG_W-1:0] >= lag);
  assign verdict_slot = block_slot - lag[SlotW-1:0];

  // Per-block rings, indexed by block number modulo eight
  logic [Slots-1:0][10:0] stored_q;
  logic [Slots-1:0][BITPOS_W-1:0] bitpos_q;
  threshold_t [Slots-1:0] threshold_q;
  logic [Slots-1:0] threshold_valid_q;
  verdict_t [Slots-1:0] verdict_q;

  // Bound side: T and D over blocks 0 to j as the bound of block j arrives.
  // Both reserves are formed and the QP of block j picks one, to keep the
  // select off the path from the bound to T. The capacity less the last one,
  // two and three bounds is kept, and the largest of the last three, so either
  // reserve costs the new bound one compare or subtract.
  logic [Slots-1:0] low_qp_q;
  logic [2:0][TargetW-1:0] room_q;
  logic [1:0][WBOUND_W-1:0] recent_q;
  logic [WBOUND_W-1:0] recent_max_q;
  logic [TargetW-1:0] room_base;
  logic [WBOUND_W-1:0] newer_max;
  logic [WBOUND_W-1:0] recent_max_next;
  logic [WBOUND_W-1:0] window_max;
  logic bound_low;
  logic [CountW-1:0] done_q;
  logic [CountW-1:0] done_next;
  logic signed [TargetW-1:0] sum_target;
  logic signed [TargetW-1:0] peak_target;
  logic signed [TargetW-1:0] target_next;

  // Sum of the four bounds, or the bound of block j alone in a lossless frame
  assign room_base = lossless_q ? reserve_cap_q : room_q[2];
  assign sum_target = $signed(room_base - TargetW'(wbound_i));

  // Four times the largest of the four bounds
  assign window_max = (wbound_i > recent_max_q) ? wbound_i : recent_max_q;
  assign peak_target = reserve_cap_q - TargetW'({window_max, 2'b00});

  // Largest of the last three bounds for the next one
  assign newer_max = (wbound_i > recent_q[0]) ? wbound_i : recent_q[0];
  assign recent_max_next = (newer_max > recent_q[1]) ? newer_max : recent_q[1];

  // Pick by the QP of block j, which was handed out before its bound
  assign bound_low = low_qp_q[bound_slot];
  assign target_next = (lossless_q || bound_low) ? sum_target : peak_target;
  assign done_next = done_q + CountW'(stored_q[bound_slot]);

  // Thresholds of block j, two stages after its bound. Only P(j) is missing
  // then, and the bound always comes before the retirement.
  logic prep_valid_q;
  logic [SlotW-1:0] prep_slot_q;
  logic signed [TargetW-1:0] prep_target_q;
  logic [CountW-1:0] prep_done_q;
  logic product_valid_q;
  logic [SlotW-1:0] product_slot_q;
  logic signed [TargetW-1:0] product_target_q;
  logic signed [ProductW-1:0] plan_product;
  logic signed [ProductW-1:0] cost_product;
  logic signed [ProductW-1:0] plan_product_q;
  logic signed [ProductW-1:0] cost_product_q;
  logic signed [WideW-1:0] plan_wide;
  logic signed [WideW-1:0] cost_wide;
  threshold_t threshold_new;

  assign plan_product = prep_target_q * $signed({1'b0, prep_done_q});
  assign cost_product = prep_target_q * $signed({1'b0, tile_coefs_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
      prep_slot_q <= '0;
      prep_target_q <= '0;
      prep_done_q <= '0;
      product_valid_q <= 1'b0;
      product_slot_q <= '0;
      product_target_q <= '0;
      plan_product_q <= '0;
      cost_product_q <= '0;
    end else if (tile_start_i) begin
      prep_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      // Latch T and D of block j
      prep_valid_q <= wbound_valid_i;
      if (wbound_valid_i) begin
        prep_slot_q   <= bound_slot;
        prep_target_q <= target_next;
        prep_done_q   <= done_next;
      end

      // Form T D and T Ctile
      product_valid_q <= prep_valid_q;
      if (prep_valid_q) begin
        product_slot_q   <= prep_slot_q;
        product_target_q <= prep_target_q;
        plan_product_q   <= plan_product;
        cost_product_q   <= cost_product;
      end
    end
  end

  // Scale to the thresholds: T D, 7 T D, 9 T D + T Ctile and 16 T D + T Ctile
  assign plan_wide = WideW'(plan_product_q);
  assign cost_wide = WideW'(cost_product_q);
  assign threshold_new.lead = (plan_wide <<< 4) + cost_wide;
  assign threshold_new.plan = plan_wide;
  assign threshold_new.low = (plan_wide <<< 3) - plan_wide;
  assign threshold_new.water = (plan_wide <<< 3) + plan_wide + cost_wide;
  assign threshold_new.target = product_target_q;

  // Verdict of block j, in the cycle block j retires when its thresholds are
  // in, else as soon as they are
  logic decide;
  logic [BITPOS_W-1:0] position;
  threshold_t threshold;
  logic signed [WideW-1:0] load;
  logic signed [WideW-1:0] lead_margin;
  logic signed [WideW-1:0] plan_margin;
  logic signed [WideW-1:0] low_margin;
  logic signed [WideW-1:0] water_margin;
  logic signed [TargetW:0] target_margin;
  verdict_t verdict_new;

  assign threshold = threshold_q[decide_slot];
  assign position = (backlog_q == '0) ? retire_i.bitpos : bitpos_q[decide_slot];
  assign decide = threshold_valid_q[decide_slot] && ((backlog_q != '0) || retire_valid_i);

  // Compare P Ctile with the thresholds
  assign load = WideW'(position) * WideW'(tile_coefs_q);
  assign lead_margin = $signed(threshold.lead) - (load <<< 4);
  assign plan_margin = $signed(threshold.plan) - load;
  assign low_margin = (load <<< 3) - $signed(threshold.low);
  assign water_margin = $signed(threshold.water) - (load <<< 3);
  assign target_margin = {threshold.target[TargetW-1], threshold.target} - (TargetW + 1)'(position);

  assign verdict_new.above_lead = lead_margin[WideW-1];
  assign verdict_new.above_plan = plan_margin[WideW-1];
  assign verdict_new.below_plan = low_margin[WideW-1];
  assign verdict_new.above_water = water_margin[WideW-1];
  assign verdict_new.over_target = target_margin[TargetW];

  // Step the previous QP once block k is on offer and the verdict of block
  // j(k) is in, from the live verdict when it comes in the same cycle. A
  // verdict can serve several blocks, or none when j moves on by two.
  logic result_valid_q;
  logic [QP_W-1:0] result_qp_q;
  logic result_rose_q;
  logic [LAG_MAX-2:0] rose_q;
  logic [LAG_MAX-2:0] window_mask;
  logic [AheadW-1:0] behind;
  logic [AheadW-1:0] ahead;
  logic verdict_ready;
  logic live;
  logic result_load;
  verdict_t verdict;
  logic qp_low;
  logic row_rise;
  logic rise;
  logic fall;
  logic qp_top;

  // Compare the decisions made with j(k) on five bits, since they lie within two blocks before
  // and eight after it
  assign behind = AheadW'(decided_q) - AheadW'(block_q);
  assign ahead = behind + AheadW'(lag);
  assign verdict_ready = !ahead[AheadW-1] && (ahead != '0);
  assign live = decide && (ahead == '0);
  assign verdict = live ? verdict_new : verdict_q[verdict_slot];
  assign result_load = lag_valid_q && past_lag && block_valid_i && !result_valid_q &&
      !block_take_i && (live || verdict_ready);

  // A row start from QP 4 or below rises only a sixteenth of the target ahead
  // of the trajectory, in every frame
  assign qp_low = (qp_q <= QP_W'(LOSSLESS_QP));
  assign row_rise = qp_low ? verdict.above_lead : verdict.above_plan;

  // The high-water mark counts only when the QP rose at none of blocks j + 1 to
  // k - 1, because a rise shows in P only when its block retires
  assign window_mask = ~((LAG_MAX - 1)'('1) << (lag - 1'b1));
  assign rise = verdict.over_target || (verdict.above_water && ((rose_q & window_mask) == '0)) ||
      (block_hdr_i.row_start && row_rise);
  assign fall = block_hdr_i.row_start && verdict.below_plan;
  assign qp_top = (qp_q == QP_W'(QP_MAX));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_qp_q <= '0;
      result_rose_q <= 1'b0;
    end else if (tile_start_i || block_take_i) begin
      result_valid_q <= 1'b0;
    end else if (result_load) begin
      result_valid_q <= 1'b1;
      result_qp_q <= qp_q;
      result_rose_q <= rise && !qp_top;
      if (rise) begin
        if (!qp_top) begin
          result_qp_q <= qp_q + 1'b1;
        end
      end else if (fall) begin
        if (!qp_at_floor_q) begin
          result_qp_q <= qp_q - 1'b1;
        end
      end
    end
  end

  // Hand out the QP of block k
  assign qp_valid_o = lag_valid_q && (!past_lag || result_valid_q);
  assign qp_o = past_lag ? result_qp_q : qp_q;

  // Track the tile's blocks, bounds, retirements and decisions
  logic [TargetW-1:0] reserve_cap_start;

  assign reserve_cap_start = TargetW'({tile_job_i.dst_bytes, 3'b000}) -
      TargetW'(8 * SLOT_PREFIX_BYTES + ESCAPE_BITS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_cap_q <= '0;
      tile_coefs_q <= '0;
      lossless_q <= 1'b0;
      block_q <= '0;
      wbounds_q <= '0;
      retired_q <= '0;
      decided_q <= '0;
      backlog_q <= '0;
      qp_q <= '0;
      qp_floor_q <= '0;
      qp_at_floor_q <= 1'b1;
      rose_q <= '0;
      low_qp_q <= '0;
      room_q <= '0;
      recent_q <= '0;
      recent_max_q <= '0;
      done_q <= '0;
      stored_q <= '0;
      bitpos_q <= '0;
    end else if (tile_start_i) begin
      reserve_cap_q <= reserve_cap_start;
      tile_coefs_q <= tile_job_i.coef_count;
      lossless_q <= lossless_i;
      block_q <= '0;
      wbounds_q <= '0;
      retired_q <= '0;
      decided_q <= '0;
      backlog_q <= '0;
      qp_q <= tile_job_i.qp;
      // Hold a lossless tile at QP 4 or above. Whether the QP sits at the floor is kept in a
      // register, off the path from the retirement to the next QP.
      qp_floor_q <= lossless_i ? QP_W'(LOSSLESS_QP) : '0;
      qp_at_floor_q <= (tile_job_i.qp <= (lossless_i ? QP_W'(LOSSLESS_QP) : '0));
      rose_q <= '0;
      // Blocks below 0 have no bound
      room_q <= {3{reserve_cap_start}};
      recent_q <= '0;
      recent_max_q <= '0;
      done_q <= '0;
      stored_q <= '0;
      bitpos_q <= '0;
    end else begin
      if (block_take_i) begin
        block_q <= block_q + 1'b1;
        qp_q <= qp_o;
        qp_at_floor_q <= (qp_o <= qp_floor_q);
        rose_q <= {rose_q[LAG_MAX-3:0], past_lag && result_rose_q};
        stored_q[block_slot] <= block_hdr_i.stored;
        low_qp_q[block_slot] <= (qp_o <= QP_W'(LOSSLESS_QP));
      end
      if (wbound_valid_i) begin
        wbounds_q <= wbounds_q + 1'b1;
        room_q[0] <= reserve_cap_q - TargetW'(wbound_i);
        room_q[1] <= room_q[0] - TargetW'(wbound_i);
        room_q[2] <= room_q[1] - TargetW'(wbound_i);
        recent_q <= {recent_q[0], wbound_i};
        recent_max_q <= recent_max_next;
        done_q <= done_next;
      end
      if (retire_valid_i) begin
        retired_q <= retired_q + 1'b1;
        bitpos_q[retire_slot] <= retire_i.bitpos;
      end
      if (decide) begin
        decided_q <= decided_q + 1'b1;
      end
      backlog_q <= backlog_q + BacklogW'(retire_valid_i) - BacklogW'(decide);
    end
  end

  // Keep thresholds until their decision, and the verdict of block j until
  // block j + 8 decides. Every block that uses it is taken by then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= '0;
      threshold_valid_q <= '0;
      verdict_q <= '0;
    end else if (tile_start_i) begin
      threshold_valid_q <= '0;
    end else begin
      if (product_valid_q) begin
        threshold_valid_q[product_slot_q] <= 1'b1;
        threshold_q[product_slot_q] <= threshold_new;
      end
      if (decide) begin
        threshold_valid_q[decide_slot] <= 1'b0;
        verdict_q[decide_slot] <= verdict_new;
      end
    end
  end

  // Only the cap, coefficient count and start QP of the job matter here
  logic unused_inputs;
  assign unused_inputs = ^{tile_job_i, block_hdr_i};

  `SCP_ASSERT(take_when_valid, block_take_i |-> qp_valid_o && block_valid_i)
  // Steps are checked one bit wider, so a wrap past 0 or 63 fails
  `SCP_ASSERT(
      qp_one_step_in_range,
      block_take_i |-> ({1'b0, qp_o} == {1'b0, qp_q}) || ({1'b0, qp_o} == {1'b0, qp_q} + 7'd1) || ({1'b0, qp_o} + 7'd1 == {1'b0, qp_q}))
  `SCP_ASSERT(lossless_start, tile_start_i && lossless_i |-> tile_job_i.qp == QP_W'(LOSSLESS_QP))
  `SCP_ASSERT(qp_above_floor, block_take_i |-> qp_o >= qp_floor_q)
  `SCP_ASSERT(at_floor_tracks_qp, qp_at_floor_q == (qp_q <= qp_floor_q))
  `SCP_COVER(fall_held_at_floor,
             result_load && !rise && fall && (qp_floor_q != '0) && (qp_q == qp_floor_q))
  `SCP_ASSERT(no_fall_off_row_start,
              block_take_i && !block_hdr_i.row_start |-> ({1'b0, qp_o} >= {1'b0, qp_q}))
`ifndef SYNTHESIS
  // Follow block j(k) at full width for the checks
  logic [CountW-1:0] check_back;
  logic [CountW-1:0] check_last_back_q;
  logic check_last_valid_q;
  logic signed [CountW:0] check_ahead;

  assign check_back  = block_q - CountW'(lag);
  assign check_ahead = $signed({1'b0, decided_q}) - $signed({1'b0, check_back});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_last_back_q  <= '0;
      check_last_valid_q <= 1'b0;
    end else if (tile_start_i) begin
      check_last_valid_q <= 1'b0;
    end else if (block_take_i && past_lag) begin
      check_last_back_q  <= check_back;
      check_last_valid_q <= 1'b1;
    end
  end

  // Keep the last three bounds to check both reserves
  logic [2:0][WBOUND_W-1:0] check_bound_q;
  logic [TargetW-1:0] check_reserve;
  logic [TargetW-1:0] check_window;
  logic [WBOUND_W-1:0] check_recent_max;
  logic [TargetW-1:0] check_peak;
  logic [WideW-1:0] check_lead_gap;

  assign check_reserve = reserve_cap_q - target_next;
  assign check_window = TargetW'(wbound_i) + TargetW'(check_bound_q[0]) +
      TargetW'(check_bound_q[1]) + TargetW'(check_bound_q[2]);
  assign check_lead_gap = threshold_new.lead - threshold_new.plan;

  always_comb begin
    check_recent_max = '0;
    for (int i = 0; i < 3; i++) begin
      if (check_bound_q[i] > check_recent_max) check_recent_max = check_bound_q[i];
    end
    check_peak = TargetW'((wbound_i > check_recent_max) ? wbound_i : check_recent_max) << 2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_bound_q <= '0;
    end else if (tile_start_i) begin
      check_bound_q <= '0;
    end else if (wbound_valid_i) begin
      check_bound_q <= {check_bound_q[1:0], wbound_i};
    end
  end

  // Record the block and QP handed out in each slot, and the last reserve picked
  logic [Slots-1:0] check_qp_written_q;
  logic [Slots-1:0][CountW-1:0] check_qp_block_q;
  logic [Slots-1:0][QP_W-1:0] check_qp_q;
  logic check_last_low_valid_q;
  logic check_last_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_qp_written_q <= '0;
      check_qp_block_q <= '0;
      check_qp_q <= '0;
      check_last_low_valid_q <= 1'b0;
      check_last_low_q <= 1'b0;
    end else if (tile_start_i) begin
      check_qp_written_q <= '0;
      check_last_low_valid_q <= 1'b0;
    end else begin
      if (block_take_i) begin
        check_qp_written_q[block_slot] <= 1'b1;
        check_qp_block_q[block_slot] <= block_q;
        check_qp_q[block_slot] <= qp_o;
      end
      if (wbound_valid_i) begin
        check_last_low_valid_q <= 1'b1;
        check_last_low_q <= bound_low;
      end
    end
  end
`endif

  // The QP of block j was handed out before its bound, and its slot still
  // holds it, so the select bit is that of block j
  `SCP_ASSERT(
      qp_before_bound,
      wbound_valid_i |-> check_qp_written_q[bound_slot] && (check_qp_block_q[bound_slot] == wbounds_q))
  `SCP_ASSERT(low_slot_free, block_take_i |-> (block_q - wbounds_q < CountW'(Slots)))
  `SCP_ASSERT(select_of_block,
              wbound_valid_i |-> (bound_low == (check_qp_q[bound_slot] <= QP_W'(LOSSLESS_QP))))
  // The reserve of block j is the sum of the bounds of blocks j - 3 to j at QP 4
  // or below, four times their largest above QP 4, and the bound of block j in
  // a lossless frame. It is never above four times the largest.
  `SCP_ASSERT(reserve_window_sum,
              wbound_valid_i && !lossless_q && bound_low |-> (check_reserve == check_window))
  `SCP_ASSERT(reserve_window_peak,
              wbound_valid_i && !lossless_q && !bound_low |-> (check_reserve == check_peak))
  `SCP_ASSERT(reserve_own_bound,
              wbound_valid_i && lossless_q |-> (check_reserve == TargetW'(wbound_i)))
  `SCP_ASSERT(recent_max_kept, recent_max_q == check_recent_max)
  `SCP_ASSERT(reserve_at_most_peak, wbound_valid_i |-> (check_reserve <= check_peak))
  `SCP_COVER(reserve_sum_below_peak,
             wbound_valid_i && !lossless_q && bound_low && (check_window < check_peak))
  `SCP_COVER(
      reserve_to_sum,
      wbound_valid_i && !lossless_q && check_last_low_valid_q && !check_last_low_q && bound_low)
  `SCP_COVER(
      reserve_to_peak,
      wbound_valid_i && !lossless_q && check_last_low_valid_q && check_last_low_q && !bound_low)
  // With T at or above 0 the lead threshold is at or above the plan, so a rise
  // past the lead is a rise past the trajectory
  `SCP_ASSERT(lead_above_plan,
              product_valid_q && !product_target_q[TargetW-1] |-> !check_lead_gap[WideW-1])
  `SCP_ASSERT(
      lead_verdict_above_plan,
      decide && !threshold.target[TargetW-1] && verdict_new.above_lead |-> verdict_new.above_plan)
  // A row-start rise from QP 4 or below that neither the target nor the mark
  // explains passed the lead
  `SCP_ASSERT(
      low_row_rise_past_lead,
      block_take_i && past_lag && block_hdr_i.row_start && qp_low && ({1'b0, qp_o} > {1'b0, qp_q}) && !verdict.over_target && !verdict.above_water |-> verdict.above_lead)
  `SCP_COVER(lead_holds_rise,
             result_load && block_hdr_i.row_start && qp_low && verdict.above_plan && !rise)
  `SCP_COVER(
      lead_rise,
      result_load && block_hdr_i.row_start && qp_low && verdict.above_lead && !verdict.over_target && !verdict.above_water)

  // Block k leaves only after block j(k) has retired and its verdict is in
  `SCP_ASSERT(retirement_wait, block_take_i && past_lag |-> (retired_q > check_back))
  `SCP_ASSERT(verdict_at_take, block_take_i && past_lag |-> (decided_q > check_back))
  // The five-bit distance stands for the full one, and the slot of a verdict
  // is rewritten only once every block that reads it has been taken
  `SCP_ASSERT(ahead_exact,
              lag_valid_q && block_valid_i && past_lag |-> (check_ahead == (CountW + 1)'($signed
              (ahead))))
  `SCP_ASSERT(verdict_kept, decide |-> (decided_q < block_q))
  // Past the target the QP rises at every block, and below it the high-water
  // mark raises it only after d(k) - 1 blocks without a rise
  `SCP_ASSERT(
      water_rise_spaced,
      block_take_i && past_lag && !block_hdr_i.row_start && (qp_o != qp_q) && !verdict.over_target |-> ((rose_q & window_mask) == '0))
  `SCP_ASSERT(
      over_target_rises,
      block_take_i && past_lag && verdict.over_target && (qp_q != QP_W'(QP_MAX)) |-> (qp_o != qp_q))
  `SCP_ASSERT(no_bound_ahead, wbound_valid_i |-> (wbounds_q < block_q))
  // The bound of block j is in before block j retires, so its reserve is known
  `SCP_ASSERT(bound_before_retire, retire_valid_i |-> (wbounds_q > retired_q))
  `SCP_ASSERT(decide_in_order, decide |-> (decided_q < wbounds_q) && (decided_q <= retired_q))
  `SCP_ASSERT(backlog_counts, backlog_q == BacklogW'(retired_q - decided_q))
  `SCP_ASSERT(backlog_bounded, backlog_q <= BacklogW'(LAG_MAX))
  `SCP_ASSERT(threshold_slot_free, product_valid_q |-> !threshold_valid_q[product_slot_q])
  // The lag comes from the header on offer, so the QP is valid only beside it
  `SCP_ASSERT(valid_holds,
              qp_valid_o && block_valid_i && !block_take_i && !tile_start_i |=> qp_valid_o)
  // Thresholds follow a bound after two cycles, the verdict comes in the
  // cycle of the retirement when they are in, and the QP one cycle later
  `SCP_ASSERT(thresholds_in_time,
              wbound_valid_i && !tile_start_i ##1 !tile_start_i |=> product_valid_q)
  `SCP_ASSERT(verdict_at_retire,
              retire_valid_i && (backlog_q == '0) && threshold_valid_q[retire_slot] |-> decide)
  `SCP_ASSERT(
      qp_after_retire,
      retire_valid_i && !tile_start_i && lag_valid_q && (backlog_q == '0) && threshold_valid_q[retire_slot] && past_lag && (check_back == retired_q) && block_valid_i && !block_take_i |=> qp_valid_o)
  `SCP_ASSERT(
      qp_follows_verdict,
      lag_valid_q && past_lag && verdict_ready && block_valid_i && !block_take_i && !tile_start_i |=> qp_valid_o)
  `SCP_ASSERT_KNOWN(qp_valid_known, block_valid_i ? qp_valid_o : 1'b0)
  `SCP_ASSERT(lag_registered, lag_valid_q && block_valid_i |-> lag == lag_next)
  `SCP_COVER(qp_rises, block_take_i && (qp_o == qp_q + 1'b1))
  `SCP_COVER(qp_falls, block_take_i && (qp_o == qp_q - 1'b1))
  `SCP_COVER(
      high_water_rise,
      result_load && verdict.above_water && !verdict.over_target && !block_hdr_i.row_start && ((rose_q & window_mask) == '0))
  `SCP_COVER(
      high_water_held,
      result_load && verdict.above_water && !verdict.over_target && !block_hdr_i.row_start && ((rose_q & window_mask) != '0))
  // A rise four or more blocks back that holds the mark only under a lag above four
  `SCP_COVER(
      high_water_held_long,
      result_load && verdict.above_water && !verdict.over_target && !block_hdr_i.row_start && (rose_q[2:0] == '0) && ((rose_q & window_mask) != '0))
  `SCP_COVER(over_target_after_rise, result_load && verdict.over_target && (rose_q != '0))
  `SCP_COVER(qp_at_retire, result_load && live)
  `SCP_COVER(thresholds_late,
             retire_valid_i && (backlog_q == '0) && !threshold_valid_q[retire_slot])
  `SCP_COVER(decision_queued, backlog_q > BacklogW'(1))
  `SCP_COVER(lag_longest_at_take, block_take_i && past_lag && (lag == LAG_W'(LAG_MAX)))
  // One verdict serving two blocks, and a verdict that serves none
  `SCP_COVER(verdict_reused,
             block_take_i && past_lag && check_last_valid_q && (check_back == check_last_back_q))
  `SCP_COVER(
      verdict_skipped,
      block_take_i && past_lag && check_last_valid_q && (check_back == check_last_back_q + 2))

endmodule
