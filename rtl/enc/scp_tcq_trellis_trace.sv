// Trellis traceback

module scp_tcq_trellis_trace
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     tile_start_i,
    input  logic                     fwd_valid_i,
    output logic                     fwd_ready_o,
    input  fwd_done_t                fwd_i,
    input  logic                     level_free_i,
    output logic                     surv_re_o,
    output logic [SURV_ADDR_W-1:0]   surv_raddr_o,
    input  surv_word_t               surv_rdata_i,
    output logic                     level_we_o,
    output logic [POOL_ADDR_W-1:0]   level_waddr_o,
    output logic [GROUP_WORD_W-1:0]  level_wdata_o,
    output logic                     release_valid_o,
    output logic [SURV_ADDR_W:0]     release_steps_o,
    output logic                     done_valid_o,
    output trace_done_t              done_o
);

  `include "scp_assert.svh"

  function automatic logic [LEVEL_W-1:0] level_of(input logic [ZC_W-1:0] zc, input logic neg,
                                                  input logic k, input logic parity);
    logic [ZC_W:0] half;
    logic [ZC_W-1:0] cap;
    logic [ZC_W-1:0] base;
    logic [ZC_W-1:0] level;
    half = ({1'b0, zc} + 17'(k)) >> 1;
    cap = neg ? 16'd32767 : 16'd32766;
    base = (half > 17'(cap)) ? cap : half[15:0];
    level = (base[0] == parity) ? base : base + 16'd1;
    return neg ? LEVEL_W'(-level) : level;
  endfunction

  // Job and read pointer
  logic                    run_q;
  logic                    level_slot_q;
  fwd_done_t               job_q;
  logic [STEP_W-1:0]       read_step_q;
  logic                    reading_q;
  logic                    data_valid_q;
  logic [STEP_W-1:0]       data_step_q;
  logic                    start;
  logic                    zero_block;
  logic                    finish;

  assign zero_block = fwd_i.end_choice == END_ZERO_BLOCK;
  assign fwd_ready_o = !run_q && level_free_i;
  assign start = fwd_valid_i && fwd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      level_slot_q <= 1'b0;
      job_q        <= '0;
      read_step_q  <= '0;
      reading_q    <= 1'b0;
      data_valid_q <= 1'b0;
      data_step_q  <= '0;
    end else if (tile_start_i) begin
      run_q        <= 1'b0;
      level_slot_q <= 1'b0;
      reading_q    <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= reading_q;
      data_step_q  <= read_step_q;
      if (start) begin
        job_q        <= fwd_i;
        run_q        <= !zero_block;
        reading_q    <= !zero_block;
        read_step_q  <= fwd_i.last_step;
        level_slot_q <= !level_slot_q;
      end else if (reading_q) begin
        if (read_step_q == '0) begin
          reading_q <= 1'b0;
        end else begin
          read_step_q <= read_step_q - STEP_W'(1);
        end
      end
      if (finish) begin
        run_q <= 1'b0;
      end
    end
  end

  assign surv_re_o = reading_q;
  assign surv_raddr_o = job_q.base + SURV_ADDR_W'(read_step_q);

  // Free the block's survivor words when its traceback ends, or at once for an all-zero block
  assign release_valid_o = (start && zero_block) || finish;
  assign release_steps_o = start ? (SURV_ADDR_W + 1)'(fwd_i.last_step) + 1'b1
      : (SURV_ADDR_W + 1)'(job_q.last_step) + 1'b1;

  // Follow the survivor decisions back to the start of the block
  logic [1:0]                      state_q;
  logic                            uncoded_q;
  logic [2:0]                      skip_q;
  logic [15:0][LEVEL_W-1:0]        group_q;
  logic [MAX_GROUPS-1:0]           flags_q;
  logic [GROUP_IDX_W-1:0]          last_group_q;
  logic [3:0]                      last_n_q;
  logic [POS_W-1:0]                last_x_q;
  logic [POS_W-1:0]                last_y_q;

  logic [2:0]                      step_in_group;
  logic [GROUP_IDX_W-1:0]          group;
  logic [3:0]                      pos_first;
  logic [3:0]                      pos_second;
  logic [LEVEL_W-1:0]              level_first;
  logic [LEVEL_W-1:0]              level_second;
  logic [1:0]                      state_next;
  logic                            uncoded_next;
  logic [2:0]                      skip_next;
  logic                            exit_first;
  logic                            exit_second;
  logic [15:0][LEVEL_W-1:0]        group_next;
  logic [1:0]                      entry_state;

  assign step_in_group = data_step_q[2:0];
  assign group = GROUP_IDX_W'(job_q.start_group - GROUP_IDX_W'(data_step_q >> 3));
  assign pos_first = 4'd15 - {step_in_group, 1'b0};
  assign pos_second = 4'd14 - {step_in_group, 1'b0};
  assign entry_state = (data_step_q == job_q.last_step) ? job_q.end_choice[1:0] : state_q;

  always_comb begin
    logic [2:0] decision;
    logic [1:0] even;
    logic [1:0] parities;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [1:0] middle;
    /* verilator lint_on UNUSEDSIGNAL */
    level_first = '0;
    level_second = '0;
    state_next = entry_state;
    uncoded_next = uncoded_q && (data_step_q != job_q.last_step);
    skip_next = (data_step_q == job_q.last_step) ? '0 : skip_q;
    exit_first = 1'b0;
    exit_second = 1'b0;
    decision = surv_rdata_i.decision[entry_state];
    even = surv_rdata_i.even[entry_state];
    parities = '0;
    middle = '0;
    if (uncoded_next) begin
      state_next = entry_state;
    end else if (skip_next != '0) begin
      skip_next = skip_next - 3'd1;
    end else if (decision < 3'd4) begin
      parities = step_parities(decision[1:0], entry_state);
      middle = tcq_next(decision[1:0], parities[1]);
      if (parities[1] || even[1]) begin
        level_first = level_of(surv_rdata_i.zc[0], surv_rdata_i.neg[0], decision[1],
                               parities[1]);
      end
      if (parities[0] || even[0]) begin
        level_second = level_of(surv_rdata_i.zc[1], surv_rdata_i.neg[1], middle[1],
                                parities[0]);
      end
      state_next = decision[1:0];
    end else if (decision == DEC_U_FIRST) begin
      level_first = level_of(surv_rdata_i.zc[0], surv_rdata_i.neg[0], 1'b0, entry_state[0]);
      if (entry_state[1] || even[0]) begin
        level_second = level_of(surv_rdata_i.zc[1], surv_rdata_i.neg[1], entry_state[0],
                                entry_state[1]);
      end
      exit_first = 1'b1;
      uncoded_next = 1'b1;
    end else if (decision == DEC_U_SECOND) begin
      level_second = level_of(surv_rdata_i.zc[1], surv_rdata_i.neg[1], 1'b0, entry_state[1]);
      exit_second = 1'b1;
      uncoded_next = 1'b1;
    end else if (decision == DEC_GROUP_ZERO) begin
      skip_next = 3'd7;
    end
    group_next = (step_in_group == 3'd7) ? '0 : group_q;
    group_next[RASTER_OF_SCAN[pos_first]] = level_first;
    group_next[RASTER_OF_SCAN[pos_second]] = level_second;
  end

  assign finish = data_valid_q && (data_step_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '0;
      uncoded_q    <= 1'b0;
      skip_q       <= '0;
      group_q      <= '0;
      flags_q      <= '0;
      last_group_q <= '0;
      last_n_q     <= '0;
      last_x_q     <= '0;
      last_y_q     <= '0;
    end else if (data_valid_q) begin
      state_q   <= state_next;
      uncoded_q <= uncoded_next;
      skip_q    <= skip_next;
      group_q   <= group_next;
      if (data_step_q == job_q.last_step) begin
        flags_q <= '0;
      end
      if (step_in_group == 3'd0) begin
        flags_q[group] <= |group_next;
        if (data_step_q == job_q.last_step) begin
          flags_q <= '0;
          flags_q[group] <= |group_next;
        end
      end
      if (exit_first || exit_second) begin
        logic [3:0] raster;
        raster = RASTER_OF_SCAN[exit_first ? pos_first : pos_second];
        last_group_q <= group;
        last_n_q     <= exit_first ? pos_first : pos_second;
        last_x_q     <= {surv_rdata_i.group_x, raster[1:0]};
        last_y_q     <= {surv_rdata_i.group_y, raster[3:2]};
      end
    end
  end

  // Write each group once its first step has been read back
  assign level_we_o = data_valid_q && (step_in_group == 3'd0);
  assign level_waddr_o = {level_slot_q, group};
  assign level_wdata_o = group_next;

  // Report the block
  always_comb begin
    done_o = '0;
    done_o.slot = start ? !level_slot_q : level_slot_q;
    if (!start) begin
      done_o.cbf = 1'b1;
      done_o.last_group = last_group_q;
      done_o.last_n = last_n_q;
      done_o.last_x = last_x_q;
      done_o.last_y = last_y_q;
      done_o.cg_flags = flags_q;
      if (step_in_group == 3'd0) begin
        done_o.cg_flags[group] = |group_next;
      end
      if (exit_first || exit_second) begin
        done_o.last_group = group;
        done_o.last_n = exit_first ? pos_first : pos_second;
        done_o.last_x = {surv_rdata_i.group_x, RASTER_OF_SCAN[done_o.last_n][1:0]};
        done_o.last_y = {surv_rdata_i.group_y, RASTER_OF_SCAN[done_o.last_n][3:2]};
      end
    end
  end

  assign done_valid_o = (start && zero_block) || finish;

  `SCP_ASSERT(exit_found, finish |-> uncoded_next)
  `SCP_ASSERT(no_double_done, !(start && zero_block && finish))
  `SCP_ASSERT(single_job, start |-> !run_q)

endmodule
