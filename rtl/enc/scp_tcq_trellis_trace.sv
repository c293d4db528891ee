// Trellis traceback

module scp_tcq_trellis_trace
  import scp_pkg::*;
  import scp_tcq_trellis_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       tile_start_i,
    input  logic                       fwd_valid_i,
    output logic                       fwd_ready_o,
    input  fwd_done_t                  fwd_i,
    input  logic                       level_base_valid_i,
    input  logic [POOL_ADDR_W-1:0]     level_base_i,
    output logic                       level_take_o,
    output logic                       surv_re_o,
    output logic [SURV_ADDR_W-2:0]     surv_raddr_o,
    input  surv_word_t [1:0]           surv_rdata_i,
    output logic                       level_we_o,
    output logic [POOL_ADDR_W-1:0]     level_waddr_o,
    output logic [GROUP_WORD_W-1:0]    level_wdata_o,
    output logic                       release_valid_o,
    output logic [SURV_ADDR_W:0]       release_steps_o,
    output logic                       block_release_o,
    output logic                       done_valid_o,
    output trace_done_t                done_o
);

  `include "scp_assert.svh"

  localparam int unsigned PairW = STEP_W - 1;

  // Level of a position for every quantizer and parity, so that the late state only selects
  function automatic logic [1:0][1:0][LEVEL_W-1:0] levels_of(input logic [ZC_W-1:0] zc,
                                                             input logic neg);
    logic [1:0][1:0][LEVEL_W-1:0] levels;
    logic [ZC_W-1:0] cap;
    cap = neg ? 16'd32767 : 16'd32766;
    for (int k = 0; k < 2; k++) begin
      logic [ZC_W:0] half;
      logic [ZC_W-1:0] base;
      half = ({1'b0, zc} + 17'(k)) >> 1;
      base = (half > 17'(cap)) ? cap : half[15:0];
      for (int parity = 0; parity < 2; parity++) begin
        logic [ZC_W-1:0] level;
        level = (base[0] == parity[0]) ? base : base + 16'd1;
        levels[k][parity] = neg ? LEVEL_W'(-level) : level;
      end
    end
    return levels;
  endfunction

  // One step of the traceback, from the state at the step's end
  typedef struct packed {
    logic [1:0]         state;
    logic               uncoded;
    logic [2:0]         skip;
    logic               exit_first;
    logic               exit_second;
    logic [LEVEL_W-1:0] level_first;
    logic [LEVEL_W-1:0] level_second;
  } back_t;

  // The group coordinates of the word are read by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic back_t step_back(input surv_word_t word, input logic [1:0] entry,
                                      input logic uncoded, input logic [2:0] skip);
    back_t result;
    logic [2:0] decision;
    logic [1:0] even;
    logic [1:0] parities;
    logic [1:0] middle;
    logic [1:0][1:0][LEVEL_W-1:0] first;
    logic [1:0][1:0][LEVEL_W-1:0] second;
    first = levels_of(word.zc[0], word.neg[0]);
    second = levels_of(word.zc[1], word.neg[1]);
    result = '0;
    result.state = entry;
    result.uncoded = uncoded;
    result.skip = skip;
    decision = word.decision[entry];
    even = word.even[entry];
    parities = step_parities(decision[1:0], entry);
    middle = tcq_next(decision[1:0], parities[1]);
    if (uncoded) begin
      result.state = entry;
    end else if (skip != '0) begin
      result.skip = skip - 3'd1;
    end else if (decision < 3'd4) begin
      if (parities[1] || even[1]) begin
        result.level_first = first[decision[1]][parities[1]];
      end
      if (parities[0] || even[0]) begin
        result.level_second = second[middle[1]][parities[0]];
      end
      result.state = decision[1:0];
    end else if (decision == DEC_U_FIRST) begin
      result.level_first = first[0][entry[0]];
      if (entry[1] || even[0]) begin
        result.level_second = second[entry[0]][entry[1]];
      end
      result.exit_first = 1'b1;
      result.uncoded = 1'b1;
    end else if (decision == DEC_U_SECOND) begin
      result.level_second = second[0][entry[1]];
      result.exit_second = 1'b1;
      result.uncoded = 1'b1;
    end else if (decision == DEC_GROUP_ZERO) begin
      result.skip = 3'd7;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Read stage: two survivor words a cycle, the odd and the even step of a pair, from the last
  // pair of a job down to pair 0. The steps of a block lie from the top of its words down, and
  // blocks start on multiples of eight words, so a pair shares a row with the odd step in bank 0.
  logic                    read_q;
  logic                    read_zero_q;
  logic [STEP_W-1:0]       read_last_q;
  logic [GROUP_IDX_W-1:0]  read_start_group_q;
  logic [1:0]              read_end_q;
  logic [POOL_ADDR_W-1:0]  read_level_q;
  logic [PairW-1:0]        read_pair_q;
  logic [SURV_ADDR_W-2:0]  read_row_q;
  logic                    last_read;
  logic                    zero_block;
  logic                    start;

  // A job may enter in the cycle of the previous job's last read, so blocks follow with no gap.
  // An all-zero block spends one cycle in each stage without a read, which keeps block order.
  // The output has given every block its level words, in block order, before the job can start.
  assign last_read = read_q && (read_zero_q || (read_pair_q == '0));
  assign zero_block = fwd_i.end_choice == END_ZERO_BLOCK;
  assign fwd_ready_o = (!read_q || last_read) && level_base_valid_i;
  assign start = fwd_valid_i && fwd_ready_o;

  assign level_take_o = start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_zero_q  <= 1'b0;
      read_last_q  <= '0;
      read_start_group_q <= '0;
      read_end_q   <= '0;
      read_level_q <= '0;
      read_pair_q  <= '0;
      read_row_q   <= '0;
    end else if (tile_start_i) begin
      read_q       <= 1'b0;
      read_zero_q  <= 1'b0;
    end else begin
      if (start) begin
        read_q       <= 1'b1;
        read_zero_q  <= zero_block;
        read_last_q  <= fwd_i.last_step;
        read_start_group_q <= fwd_i.start_group;
        read_end_q   <= fwd_i.end_choice[1:0];
        read_level_q <= level_base_i;
        read_pair_q  <= PairW'(fwd_i.last_step >> 1);
        read_row_q   <= fwd_i.base[SURV_ADDR_W-1:1];
      end else if (last_read) begin
        read_q <= 1'b0;
      end else if (read_q) begin
        read_pair_q <= read_pair_q - PairW'(1);
        read_row_q  <= read_row_q + 1'b1;
      end
    end
  end

  assign surv_re_o = read_q && !read_zero_q;
  assign surv_raddr_o = read_row_q;

  // Free each pair of words as it is read, and the words of an all-zero block at once
  assign release_valid_o = read_q;
  assign release_steps_o = read_zero_q ? (SURV_ADDR_W + 1)'(read_last_q) + 1'b1
      : (SURV_ADDR_W + 1)'(2);
  assign block_release_o = last_read;

  // Data stage: the pair read in the cycle before, with its job
  logic                    data_valid_q;
  logic                    data_zero_q;
  logic [PairW-1:0]        data_pair_q;
  logic [PairW-1:0]        data_last_q;
  logic [GROUP_IDX_W-1:0]  data_start_group_q;
  logic [1:0]              data_end_q;
  logic [POOL_ADDR_W-1:0]  data_level_q;
  logic                    data_coded;
  logic                    data_first;
  logic                    finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q       <= 1'b0;
      data_zero_q        <= 1'b0;
      data_pair_q        <= '0;
      data_last_q        <= '0;
      data_start_group_q <= '0;
      data_end_q         <= '0;
      data_level_q       <= '0;
    end else if (tile_start_i) begin
      data_valid_q <= 1'b0;
      data_zero_q  <= 1'b0;
    end else begin
      data_valid_q       <= read_q;
      data_zero_q        <= read_zero_q;
      data_pair_q        <= read_pair_q;
      data_last_q        <= PairW'(read_last_q >> 1);
      data_start_group_q <= read_start_group_q;
      data_end_q         <= read_end_q;
      data_level_q       <= read_level_q;
    end
  end

  assign data_coded = data_valid_q && !data_zero_q;
  assign data_first = data_pair_q == data_last_q;
  assign finish = data_valid_q && (data_zero_q || (data_pair_q == '0));

  // Follow the survivor decisions back through the odd step, then the even step
  logic [1:0]                      state_q;
  logic                            uncoded_q;
  logic [2:0]                      skip_q;
  logic [15:0][LEVEL_W-1:0]        group_q;
  logic [MAX_GROUPS-1:0]           flags_q;
  logic [GROUP_IDX_W-1:0]          last_group_q;
  logic [3:0]                      last_n_q;
  logic [POS_W-1:0]                last_x_q;
  logic [POS_W-1:0]                last_y_q;

  logic [1:0]                      pair_in_group;
  logic [GROUP_IDX_W-1:0]          group;
  logic [1:0][3:0]                 pos_first;
  logic [1:0][3:0]                 pos_second;
  back_t                           odd_step;
  back_t                           even_step;
  logic                            exit_any;
  logic [3:0]                      exit_n;
  logic [2:0]                      exit_group_x;
  logic [2:0]                      exit_group_y;
  logic [15:0][LEVEL_W-1:0]        group_next;

  assign pair_in_group = data_pair_q[1:0];
  assign group = GROUP_IDX_W'(data_start_group_q - GROUP_IDX_W'(data_pair_q >> 2));

  // Positions of the even step [0] and the odd step [1]
  assign pos_first[0] = 4'd15 - {pair_in_group, 2'b00};
  assign pos_second[0] = 4'd14 - {pair_in_group, 2'b00};
  assign pos_first[1] = 4'd13 - {pair_in_group, 2'b00};
  assign pos_second[1] = 4'd12 - {pair_in_group, 2'b00};

  always_comb begin
    odd_step = step_back(surv_rdata_i[0], data_first ? data_end_q : state_q,
                         uncoded_q && !data_first, data_first ? '0 : skip_q);
    even_step = step_back(surv_rdata_i[1], odd_step.state, odd_step.uncoded, odd_step.skip);

    exit_any = odd_step.exit_first || odd_step.exit_second || even_step.exit_first
        || even_step.exit_second;
    exit_group_x = (odd_step.exit_first || odd_step.exit_second) ? surv_rdata_i[0].group_x
        : surv_rdata_i[1].group_x;
    exit_group_y = (odd_step.exit_first || odd_step.exit_second) ? surv_rdata_i[0].group_y
        : surv_rdata_i[1].group_y;
    if (odd_step.exit_first) begin
      exit_n = pos_first[1];
    end else if (odd_step.exit_second) begin
      exit_n = pos_second[1];
    end else if (even_step.exit_first) begin
      exit_n = pos_first[0];
    end else begin
      exit_n = pos_second[0];
    end

    group_next = (pair_in_group == 2'd3) ? '0 : group_q;
    group_next[RASTER_OF_SCAN[pos_first[1]]] = odd_step.level_first;
    group_next[RASTER_OF_SCAN[pos_second[1]]] = odd_step.level_second;
    group_next[RASTER_OF_SCAN[pos_first[0]]] = even_step.level_first;
    group_next[RASTER_OF_SCAN[pos_second[0]]] = even_step.level_second;
  end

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
    end else if (data_coded) begin
      state_q   <= even_step.state;
      uncoded_q <= even_step.uncoded;
      skip_q    <= even_step.skip;
      group_q   <= group_next;
      if (data_first) begin
        flags_q <= '0;
      end
      if (pair_in_group == 2'd0) begin
        flags_q[group] <= |group_next;
        if (data_first) begin
          flags_q <= '0;
          flags_q[group] <= |group_next;
        end
      end
      if (exit_any) begin
        last_group_q <= group;
        last_n_q     <= exit_n;
        last_x_q     <= {exit_group_x, RASTER_OF_SCAN[exit_n][1:0]};
        last_y_q     <= {exit_group_y, RASTER_OF_SCAN[exit_n][3:2]};
      end
    end
  end

  // Write each group once its first pair has been read back
  logic                    level_we;
  trace_done_t             report;

  assign level_we = data_coded && (pair_in_group == 2'd0);

  // Report the block
  always_comb begin
    report = '0;
    report.level_base = data_level_q;
    if (!data_zero_q) begin
      report.cbf = 1'b1;
      report.level_words = (GROUP_IDX_W + 1)'(data_start_group_q) + 1'b1;
      report.last_group = last_group_q;
      report.last_n = last_n_q;
      report.last_x = last_x_q;
      report.last_y = last_y_q;
      report.cg_flags = flags_q;
      if (pair_in_group == 2'd0) begin
        report.cg_flags[group] = |group_next;
      end
      if (exit_any) begin
        report.last_group = group;
        report.last_n = exit_n;
        report.last_x = {exit_group_x, RASTER_OF_SCAN[exit_n][1:0]};
        report.last_y = {exit_group_y, RASTER_OF_SCAN[exit_n][3:2]};
      end
    end
  end

  // Register the level write and the report, so that no path runs from the survivor read data
  // to an output. Both leave one cycle later, so the output still finds every level word of a
  // block written before the block's report.
  logic                    level_we_q;
  logic [POOL_ADDR_W-1:0]  level_waddr_q;
  logic [GROUP_WORD_W-1:0] level_wdata_q;
  logic                    done_valid_q;
  trace_done_t             done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_we_q   <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      level_we_q   <= level_we && !tile_start_i;
      done_valid_q <= finish && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    level_waddr_q <= data_level_q + POOL_ADDR_W'(group);
    level_wdata_q <= group_next;
    done_q        <= report;
  end

  assign level_we_o = level_we_q;
  assign level_waddr_o = level_waddr_q;
  assign level_wdata_o = level_wdata_q;
  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  `SCP_ASSERT(exit_found, finish && !data_zero_q |-> even_step.uncoded)
  `SCP_ASSERT(one_exit, data_coded |-> $countones({odd_step.exit_first, odd_step.exit_second,
      even_step.exit_first, even_step.exit_second}) <= 1)
  `SCP_ASSERT(start_at_last_read, start |-> !read_q || last_read)
  `SCP_ASSERT(job_on_row, start && !zero_block |-> fwd_i.base[2:0] == '0 && fwd_i.last_step[2:0] == 3'd7)
  `SCP_ASSERT(data_follows_read, data_coded && !data_first
      |-> data_pair_q + PairW'(1) == $past(data_pair_q))
  `SCP_ASSERT(job_starts_at_top, data_coded && data_first |-> pair_in_group == 2'd3)
  `SCP_ASSERT(level_base_given, start |-> level_base_valid_i)

endmodule
