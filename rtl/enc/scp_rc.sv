// Rate controller

module scp_rc
  import scp_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      tile_start_i,
    input  tile_job_t                 tile_job_i,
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

  // Signed widths: the bit capacity is below 2^32, so T needs 36 bits with
  // four times a 24-bit bound taken off. Nine times T D needs four bits more.
  localparam int unsigned TargetW = 36;
  localparam int unsigned CountW = 32;
  localparam int unsigned LoadW = TargetW + CountW;
  localparam int unsigned SevenW = TargetW + 3;
  localparam int unsigned ScaledW = SevenW + CountW;
  localparam int unsigned NineW = LoadW + 4;
  localparam int unsigned SlotW = $clog2(RETIRE_LAG);

  typedef struct packed {
    logic above_plan;
    logic below_plan;
    logic above_water;
  } verdict_t;

  // Tile constants
  logic signed [TargetW-1:0] reserve_cap_q;
  logic [CountW-1:0] tile_coefs_q;

  // Block, retirement, bound and decision counts
  logic [CountW-1:0] block_q;
  logic [CountW-1:0] retired_q;
  logic [CountW-1:0] wbounds_q;
  logic [CountW-1:0] issued_q;
  logic [QP_W-1:0] qp_q;
  logic [WBOUND_W-1:0] wmax_q;
  logic [WBOUND_W-1:0] wmax_next;
  logic [CountW-1:0] done_coefs_q;
  logic [CountW-1:0] done_coefs_next;
  logic [RETIRE_LAG-1:0][BITPOS_W-1:0] bitpos_q;
  logic [RETIRE_LAG-1:0][10:0] stored_q;
  logic [RETIRE_LAG-1:0][WBOUND_W-1:0] wmax_seen_q;
  logic [SlotW-1:0] block_slot;
  logic [SlotW-1:0] retire_slot;
  logic [SlotW-1:0] bound_slot;
  logic [SlotW-1:0] issue_slot;
  logic past_lag;

  assign block_slot = block_q[SlotW-1:0];
  assign retire_slot = retired_q[SlotW-1:0];
  assign bound_slot = wbounds_q[SlotW-1:0];
  assign issue_slot = issued_q[SlotW-1:0];
  assign past_lag = (block_q >= CountW'(RETIRE_LAG));
  assign wmax_next = (wbound_i > wmax_q) ? wbound_i : wmax_q;

  // Decision pipeline
  logic issue;
  logic target_valid_q;
  logic [SlotW-1:0] target_slot_q;
  logic [BITPOS_W-1:0] position_q;
  logic [CountW-1:0] done_next_q;
  logic signed [TargetW-1:0] target_q;
  logic signed [SevenW-1:0] target_seven;
  logic mul_ready;
  logic plan_ready;
  logic plan_seven_ready;
  logic mul_start;
  logic [SlotW-1:0] mul_slot_q;
  logic mul_over_target_q;
  logic load_done;
  logic plan_done;
  logic plan_seven_done;
  logic signed [LoadW-1:0] load_product;
  logic signed [LoadW-1:0] plan_product;
  logic signed [ScaledW-1:0] plan_seven_product;
  logic compare_valid_q;
  logic [SlotW-1:0] compare_slot_q;
  logic over_target_q;
  logic signed [LoadW-1:0] load_q;
  logic signed [LoadW-1:0] plan_q;
  logic signed [ScaledW-1:0] plan_seven_q;
  logic signed [NineW:0] water_margin;
  verdict_t [RETIRE_LAG-1:0] verdict_q;
  logic [RETIRE_LAG-1:0] verdict_valid_q;

  // Result for the block on offer
  logic result_valid_q;
  logic [QP_W-1:0] result_qp_q;
  verdict_t verdict;
  logic result_ready;
  logic rise;
  logic fall;

  // Block j's retirement starts the decision for block j + 4. Every input is
  // known by then, so it runs ahead of the quantizer's take of block j + 3.
  assign issue = (retired_q > issued_q) && (!target_valid_q || mul_start);
  assign done_coefs_next = done_coefs_q + CountW'(stored_q[issue_slot]);

  // Latch P(j), D and T with Wmax over blocks 0 to j
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_valid_q <= 1'b0;
      target_slot_q <= '0;
      position_q <= '0;
      done_next_q <= '0;
      target_q <= '0;
    end else if (tile_start_i) begin
      target_valid_q <= 1'b0;
    end else if (issue) begin
      target_valid_q <= 1'b1;
      target_slot_q <= issue_slot;
      position_q <= bitpos_q[issue_slot];
      done_next_q <= done_coefs_next;
      target_q <= reserve_cap_q - TargetW'({wmax_seen_q[issue_slot], 2'b00});
    end else if (mul_start) begin
      target_valid_q <= 1'b0;
    end
  end

  // P Ctile, T D and 7 T D side by side. The third product saves a wide
  // subtract after the multipliers, which missed the clock.
  assign mul_start = target_valid_q && mul_ready;
  assign target_seven = (SevenW'(target_q) <<< 3) - SevenW'(target_q);

  scp_rc_mul #(
      .A_W(TargetW),
      .B_W(CountW)
  ) u_load_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .kill_i   (tile_start_i),
      .start_i  (mul_start),
      .a_i      (TargetW'(position_q)),
      .b_i      (tile_coefs_q),
      .ready_o  (mul_ready),
      .done_o   (load_done),
      .product_o(load_product)
  );

  scp_rc_mul #(
      .A_W(TargetW),
      .B_W(CountW)
  ) u_plan_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .kill_i   (tile_start_i),
      .start_i  (mul_start),
      .a_i      (target_q),
      .b_i      (done_next_q),
      .ready_o  (plan_ready),
      .done_o   (plan_done),
      .product_o(plan_product)
  );

  scp_rc_mul #(
      .A_W(SevenW),
      .B_W(CountW)
  ) u_plan_seven_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .kill_i   (tile_start_i),
      .start_i  (mul_start),
      .a_i      (target_seven),
      .b_i      (done_next_q),
      .ready_o  (plan_seven_ready),
      .done_o   (plan_seven_done),
      .product_o(plan_seven_product)
  );

  // Keep the products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_slot_q <= '0;
      mul_over_target_q <= 1'b0;
      compare_valid_q <= 1'b0;
      compare_slot_q <= '0;
      over_target_q <= 1'b0;
      load_q <= '0;
      plan_q <= '0;
      plan_seven_q <= '0;
    end else if (tile_start_i) begin
      compare_valid_q <= 1'b0;
    end else begin
      if (mul_start) begin
        mul_slot_q <= target_slot_q;
        mul_over_target_q <= ($signed(TargetW'(position_q)) > target_q);
      end

      compare_valid_q <= plan_done;
      if (plan_done) begin
        compare_slot_q <= mul_slot_q;
        over_target_q <= mul_over_target_q;
        load_q <= load_product;
        plan_q <= plan_product;
        plan_seven_q <= plan_seven_product;
      end
    end
  end

  // Test 8 P Ctile > 9 T D as one three-operand sum, so that no adder follows the
  // multiplier's output in the cycle that keeps the products
  assign water_margin = ((NineW + 1)'(load_q) <<< 3) - ((NineW + 1)'(plan_q) <<< 3) -
                        (NineW + 1)'(plan_q);

  // Compare with the trajectory, seven eighths and nine eighths of it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q <= '0;
      verdict_valid_q <= '0;
    end else if (tile_start_i) begin
      verdict_valid_q <= '0;
    end else begin
      if (block_take_i) begin
        verdict_valid_q[block_slot] <= 1'b0;
      end
      if (compare_valid_q) begin
        verdict_valid_q[compare_slot_q] <= 1'b1;
        verdict_q[compare_slot_q].above_plan <= (load_q > plan_q);
        verdict_q[compare_slot_q].below_plan <= ((ScaledW'(load_q) <<< 3) < plan_seven_q);
        verdict_q[compare_slot_q].above_water <= over_target_q ||
            (!water_margin[NineW] && (water_margin != '0));
      end
    end
  end

  // Step the previous QP by the verdict and the block's row start
  assign verdict = verdict_q[block_slot];
  assign rise = (block_hdr_i.row_start && verdict.above_plan) || verdict.above_water;
  assign fall = block_hdr_i.row_start && verdict.below_plan;
  assign result_ready = past_lag && block_valid_i && verdict_valid_q[block_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_qp_q <= '0;
    end else if (tile_start_i || block_take_i) begin
      result_valid_q <= 1'b0;
    end else if (result_ready && !result_valid_q) begin
      result_valid_q <= 1'b1;
      result_qp_q <= qp_q;
      if (rise) begin
        if (qp_q != QP_W'(QP_MAX)) begin
          result_qp_q <= qp_q + 1'b1;
        end
      end else if (fall) begin
        if (qp_q != '0) begin
          result_qp_q <= qp_q - 1'b1;
        end
      end
    end
  end

  // Hand out the QP of block k
  assign qp_valid_o = !past_lag || result_valid_q;
  assign qp_o = past_lag ? result_qp_q : qp_q;

  // Track blocks, retirements and bounds of the tile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_cap_q <= '0;
      tile_coefs_q <= '0;
      block_q <= '0;
      retired_q <= '0;
      wbounds_q <= '0;
      issued_q <= '0;
      qp_q <= '0;
      wmax_q <= '0;
      done_coefs_q <= '0;
      bitpos_q <= '0;
      stored_q <= '0;
      wmax_seen_q <= '0;
    end else if (tile_start_i) begin
      reserve_cap_q <= TargetW'({tile_job_i.dst_bytes, 3'b000}) -
          TargetW'(8 * SLOT_PREFIX_BYTES + ESCAPE_BITS);
      tile_coefs_q <= tile_job_i.coef_count;
      block_q <= '0;
      retired_q <= '0;
      wbounds_q <= '0;
      issued_q <= '0;
      qp_q <= tile_job_i.qp;
      wmax_q <= '0;
      done_coefs_q <= '0;
      bitpos_q <= '0;
      stored_q <= '0;
      wmax_seen_q <= '0;
    end else begin
      if (block_take_i) begin
        block_q <= block_q + 1'b1;
        qp_q <= qp_o;
        stored_q[block_slot] <= block_hdr_i.stored;
      end
      if (issue) begin
        issued_q <= issued_q + 1'b1;
        done_coefs_q <= done_coefs_next;
      end
      if (retire_valid_i) begin
        retired_q <= retired_q + 1'b1;
        bitpos_q[retire_slot] <= retire_i.bitpos;
      end
      if (wbound_valid_i) begin
        wbounds_q <= wbounds_q + 1'b1;
        wmax_q <= wmax_next;
        wmax_seen_q[bound_slot] <= wmax_next;
      end
    end
  end

  // Only the cap, coefficient count and start QP of the job matter here, and
  // the three multipliers run in step
  logic unused_inputs;
  assign unused_inputs = ^{tile_job_i, block_hdr_i, load_done, plan_seven_done, plan_ready,
                           plan_seven_ready};

  `SCP_ASSERT(take_when_valid, block_take_i |-> qp_valid_o && block_valid_i)
  // Steps are checked one bit wider, so a wrap past 0 or 63 fails
  `SCP_ASSERT(
      qp_one_step_in_range,
      block_take_i |-> ({1'b0, qp_o} == {1'b0, qp_q}) || ({1'b0, qp_o} == {1'b0, qp_q} + 7'd1) || ({1'b0, qp_o} + 7'd1 == {1'b0, qp_q}))
  `SCP_ASSERT(retirement_wait,
              block_take_i && past_lag |-> (retired_q + CountW'(RETIRE_LAG - 1) >= block_q))
  `SCP_ASSERT(verdict_at_take, block_take_i && past_lag |-> verdict_valid_q[block_slot])
  `SCP_ASSERT(no_bound_ahead, wbound_valid_i |-> (wbounds_q < block_q))
  // The bound of block j is in before block j retires, so Wmax over 0 to j is known
  `SCP_ASSERT(bound_before_retire, retire_valid_i |-> (wbounds_q > retired_q))
  `SCP_ASSERT(issue_in_order, issued_q <= retired_q)
  `SCP_ASSERT(verdict_slot_free, compare_valid_q |-> !verdict_valid_q[compare_slot_q])
  `SCP_ASSERT(valid_holds, qp_valid_o && !block_take_i && !tile_start_i |=> qp_valid_o)
  `SCP_ASSERT(products_together, plan_done == plan_seven_done && plan_done == load_done)
  `SCP_ASSERT(ready_together, plan_ready == plan_seven_ready && plan_ready == mul_ready)
  // An idle pipeline gives the verdict nine cycles after the retirement, and
  // the QP follows one cycle after both the verdict and the block are there
  `SCP_ASSERT(
      verdict_in_time,
      retire_valid_i && !tile_start_i && (retired_q == issued_q) && !target_valid_q && mul_ready ##1 !tile_start_i [* 9] |-> compare_valid_q)
  `SCP_ASSERT(qp_follows_verdict, result_ready && !block_take_i && !tile_start_i |=> qp_valid_o)
  `SCP_ASSERT_KNOWN(qp_valid_known, qp_valid_o)
  `SCP_COVER(qp_rises, block_take_i && (qp_o == qp_q + 1'b1))
  `SCP_COVER(qp_falls, block_take_i && (qp_o == qp_q - 1'b1))
  `SCP_COVER(high_water_rise,
             result_ready && !result_valid_q && verdict.above_water && !block_hdr_i.row_start)
  `SCP_COVER(verdict_ahead, compare_valid_q && (compare_slot_q != block_slot))
  `SCP_COVER(decision_queued, retired_q > issued_q + 1'b1)

endmodule
