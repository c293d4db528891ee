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
  // four times a 24-bit bound taken off.
  localparam int unsigned TargetW = 36;
  localparam int unsigned CountW = 32;
  localparam int unsigned LoadW = TargetW + CountW;
  localparam int unsigned SevenW = TargetW + 3;
  localparam int unsigned ScaledW = SevenW + CountW;
  localparam int unsigned SlotW = $clog2(RETIRE_LAG);

  typedef enum logic [2:0] {
    StIdle,
    StTarget,
    StMultiply,
    StCompare,
    StDecide
  } state_e;

  // Tile constants
  logic signed [TargetW-1:0] reserve_cap_q;
  logic [CountW-1:0] tile_coefs_q;

  // Block and event counts
  logic [CountW-1:0] block_q;
  logic [CountW-1:0] retired_q;
  logic [CountW-1:0] wbounds_q;
  logic [QP_W-1:0] qp_q;
  logic [WBOUND_W-1:0] wmax_q;
  logic [CountW-1:0] done_coefs_q;
  logic [RETIRE_LAG-1:0][BITPOS_W-1:0] bitpos_q;
  logic [RETIRE_LAG-1:0][10:0] stored_q;
  logic [SlotW-1:0] block_slot;
  logic [SlotW-1:0] retire_slot;
  logic past_lag;

  assign block_slot = block_q[SlotW-1:0];
  assign retire_slot = retired_q[SlotW-1:0];
  assign past_lag = (block_q >= CountW'(RETIRE_LAG));

  // Decision engine state
  state_e state_q;
  logic result_valid_q;
  logic [QP_W-1:0] result_qp_q;
  logic [WBOUND_W-1:0] result_wmax_q;
  logic [WBOUND_W-1:0] used_wmax_q;
  logic row_start_q;
  logic [BITPOS_W-1:0] position_q;
  logic [CountW-1:0] done_next_q;
  logic signed [TargetW-1:0] target_q;
  logic signed [TargetW-1:0] high_water_q;
  logic signed [LoadW-1:0] load_q;
  logic signed [LoadW-1:0] plan_q;
  logic signed [ScaledW-1:0] plan_seven_q;
  logic above_plan_q;
  logic below_plan_q;
  logic above_water_q;
  logic engine_start;
  logic fresh;
  logic mul_start;
  logic load_done;
  logic plan_done;
  logic signed [LoadW-1:0] load_product;
  logic signed [LoadW-1:0] plan_product;
  logic plan_seven_done;
  logic signed [ScaledW-1:0] plan_seven_product;
  logic signed [SevenW-1:0] target_seven;
  logic [CountW-1:0] done_coefs_next;

  assign done_coefs_next = done_coefs_q + CountW'(stored_q[block_slot]);

  // A result stays good only while no larger bound has come in since it started
  assign fresh = result_valid_q && (result_wmax_q == wmax_q);

  // Start once block k-4 has retired and the bounds up to block k-2 are in
  assign engine_start = (state_q == StIdle) && past_lag && block_valid_i && !fresh &&
      (retired_q + CountW'(RETIRE_LAG - 1) >= block_q) && (wbounds_q + 1'b1 >= block_q);

  // Hand out the QP of block k
  assign qp_valid_o = !past_lag || (fresh && (wbounds_q >= block_q));
  assign qp_o = past_lag ? result_qp_q : qp_q;

  // Latch the inputs and form T
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      used_wmax_q <= '0;
      row_start_q <= 1'b0;
      position_q <= '0;
      done_next_q <= '0;
      target_q <= '0;
      high_water_q <= '0;
      above_plan_q <= 1'b0;
      above_water_q <= 1'b0;
      plan_seven_q <= '0;
      below_plan_q <= 1'b0;
      load_q <= '0;
      plan_q <= '0;
      result_valid_q <= 1'b0;
      result_qp_q <= '0;
      result_wmax_q <= '0;
    end else if (tile_start_i) begin
      state_q <= StIdle;
      result_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (engine_start) begin
            state_q <= StTarget;
            used_wmax_q <= wmax_q;
            row_start_q <= block_hdr_i.row_start;
            position_q <= bitpos_q[block_slot];
            done_next_q <= done_coefs_next;
            target_q <= reserve_cap_q - TargetW'({wmax_q, 2'b00});
          end
        end

        // High-water mark at seven eighths of T
        StTarget: begin
          high_water_q <= target_q - (target_q >>> 3);
          state_q <= StMultiply;
        end

        StMultiply: begin
          above_water_q <= ($signed(TargetW'(position_q)) > high_water_q);
          if (load_done) begin
            load_q <= load_product;
          end
          if (plan_done) begin
            plan_q <= plan_product;
            plan_seven_q <= plan_seven_product;
            state_q <= StCompare;
          end
        end

        // Compare with the trajectory and with seven eighths of it
        StCompare: begin
          above_plan_q <= (load_q > plan_q);
          below_plan_q <= ((ScaledW'(load_q) <<< 3) < plan_seven_q);
          state_q <= StDecide;
        end

        default: begin
          result_valid_q <= 1'b1;
          result_wmax_q <= used_wmax_q;
          result_qp_q <= qp_q;
          if ((row_start_q && above_plan_q) || above_water_q) begin
            if (qp_q != QP_W'(QP_MAX)) begin
              result_qp_q <= qp_q + 1'b1;
            end
          end else if (row_start_q && below_plan_q) begin
            if (qp_q != '0) begin
              result_qp_q <= qp_q - 1'b1;
            end
          end
          state_q <= StIdle;
        end
      endcase

      if (block_take_i) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  // P Ctile, T D and 7 T D side by side. The third product saves a wide
  // subtract after the multipliers, which missed the clock.
  assign mul_start = (state_q == StTarget);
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
      .done_o   (plan_seven_done),
      .product_o(plan_seven_product)
  );

  // Track blocks, retirements and bounds of the tile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_cap_q <= '0;
      tile_coefs_q <= '0;
      block_q <= '0;
      retired_q <= '0;
      wbounds_q <= '0;
      qp_q <= '0;
      wmax_q <= '0;
      done_coefs_q <= '0;
      bitpos_q <= '0;
      stored_q <= '0;
    end else if (tile_start_i) begin
      reserve_cap_q <= TargetW'({tile_job_i.dst_bytes, 3'b000}) -
          TargetW'(8 * SLOT_PREFIX_BYTES + ESCAPE_BITS);
      tile_coefs_q <= tile_job_i.coef_count;
      block_q <= '0;
      retired_q <= '0;
      wbounds_q <= '0;
      qp_q <= tile_job_i.qp;
      wmax_q <= '0;
      done_coefs_q <= '0;
      bitpos_q <= '0;
      stored_q <= '0;
    end else begin
      if (block_take_i) begin
        block_q <= block_q + 1'b1;
        qp_q <= qp_o;
        stored_q[block_slot] <= block_hdr_i.stored;
        if (past_lag) begin
          done_coefs_q <= done_coefs_next;
        end
      end
      if (retire_valid_i) begin
        retired_q <= retired_q + 1'b1;
        bitpos_q[retire_slot] <= retire_i.bitpos;
      end
      if (wbound_valid_i) begin
        wbounds_q <= wbounds_q + 1'b1;
        if (wbound_i > wmax_q) begin
          wmax_q <= wbound_i;
        end
      end
    end
  end

  // Only the cap, coefficient count and start QP of the job matter here
  logic unused_job;
  assign unused_job = ^{tile_job_i, block_hdr_i};

  `SCP_ASSERT(take_when_valid, block_take_i |-> qp_valid_o && block_valid_i)
  // Steps are checked one bit wider, so a wrap past 0 or 63 fails
  `SCP_ASSERT(
      qp_one_step_in_range,
      block_take_i |-> ({1'b0, qp_o} == {1'b0, qp_q}) || ({1'b0, qp_o} == {1'b0, qp_q} + 7'd1) || ({1'b0, qp_o} + 7'd1 == {1'b0, qp_q}))
  `SCP_ASSERT(retirement_wait,
              block_take_i && past_lag |-> (retired_q + CountW'(RETIRE_LAG - 1) >= block_q))
  `SCP_ASSERT(bounds_before_block, block_take_i && past_lag |-> (wbounds_q == block_q))
  `SCP_ASSERT(no_bound_ahead, wbound_valid_i |-> (wbounds_q < block_q))
  `SCP_ASSERT(result_not_stale, block_take_i && past_lag |-> (result_wmax_q == wmax_q))
  `SCP_ASSERT(valid_holds, qp_valid_o && !block_take_i && !tile_start_i |=> qp_valid_o)
  `SCP_ASSERT(products_together, plan_done == plan_seven_done && plan_done == load_done)
  `SCP_ASSERT_KNOWN(qp_valid_known, qp_valid_o)
  `SCP_COVER(qp_rises, block_take_i && (qp_o == qp_q + 1'b1))
  `SCP_COVER(qp_falls, block_take_i && (qp_o == qp_q - 1'b1))
  `SCP_COVER(high_water_rise, state_q == StDecide && above_water_q && !row_start_q)
  `SCP_COVER(result_restarted, result_valid_q && !fresh && state_q == StIdle)

endmodule
