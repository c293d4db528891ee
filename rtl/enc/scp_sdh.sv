// Sign-hiding parity adjuster

module scp_sdh
  import scp_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  frame_cfg_t                  cfg_i,
    input  logic                        item_valid_i,
    output logic                        item_ready_o,
    input  tq_item_t                    item_i,
    output logic                        pool_wr_valid_o,
    output pool_wr_t                    pool_wr_o,
    input  logic                        pool_release_valid_i,
    input  logic        [POOL_ADDR_W:0] pool_release_words_i,
    output logic                        meta_valid_o,
    input  logic                        meta_ready_i,
    output block_meta_t                 meta_o
);

  `include "scp_assert.svh"

  localparam int unsigned CostW = 12;
  localparam int unsigned CandW = 5;
  localparam int unsigned SumW = 10;
  localparam int unsigned FixedW = 14;
  localparam int unsigned RiceExtraW = 3;
  localparam int unsigned ExtraW = 7;

  // Raster index inside a group of each scan position
  localparam logic [3:0] RasterOfScan[16] = '{
      4'd0,
      4'd4,
      4'd1,
      4'd8,
      4'd5,
      4'd2,
      4'd12,
      4'd9,
      4'd6,
      4'd3,
      4'd13,
      4'd10,
      4'd7,
      4'd14,
      4'd11,
      4'd15
  };

  typedef struct packed {
    tq_item_e                kind;
    logic [GROUP_WORD_W-1:0] levels;
    logic [15:0]             coef_neg;
    logic [RiceExtraW-1:0]   rice_extra;
    block_meta_t             meta;
  } body_t;

  typedef struct packed {
    logic                    valid;
    logic signed [CostW-1:0] cost;
    logic [CandW-1:0]        index;
  } cand_t;

  function automatic cand_t cheaper(input cand_t first, input cand_t second);
    // The earlier candidate wins a tie
    if (first.valid && (!second.valid || first.cost <= second.cost)) begin
      return first;
    end
    return second;
  endfunction

  function automatic logic [4:0] bit_length(input logic [15:0] value);
    logic [4:0] length;
    length = '0;
    for (int i = 0; i < 16; i++) begin
      if (value[i]) begin
        length = 5'(i + 1);
      end
    end
    return length;
  endfunction

  logic advance;
  logic alive_q;
  logic lossless_q;
  logic [RICE_W-1:0] rice_q;

  // Take no item in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Register the frame mode and Rice parameter, latched long before the first item
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lossless_q <= 1'b0;
      rice_q     <= RICE_W'(RICE_MIN);
    end else begin
      lossless_q <= (cfg_i.quant == QUANT_LOSSLESS);
      rice_q     <= cfg_i.rice;
    end
  end

  // Find the block's Rice parameter mt from its QP. A zero position takes 5 + mt bits, that is
  // mt - 1 more than with the lossy parameter.
  logic [RICE_W-1:0] item_rice;

  assign item_rice = ts_rice(lossless_q, rice_q, item_i.meta.qp);

  // Register the received item
  logic                    a_valid_q;
  body_t                   a_body_q;
  logic  [GROUP_IDX_W-1:0] a_group_q;
  logic  [      16*10-1:0] a_residuals_q;

  assign item_ready_o = advance && alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (advance) begin
      a_valid_q <= item_valid_i && alive_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_valid_i && item_ready_o) begin
      a_body_q.kind       <= item_i.kind;
      a_body_q.levels     <= item_i.levels;
      a_body_q.coef_neg   <= item_i.coef_neg;
      a_body_q.rice_extra <= RiceExtraW'(item_rice - RICE_W'(1));
      a_body_q.meta       <= item_i.meta;
      a_group_q           <= item_i.group;
      a_residuals_q       <= item_i.residuals;
    end
  end

  // Find the first and last nonzero positions and the parity
  logic  [15:0]       nonzero;
  logic  [15:0][15:0] magnitude;
  logic  [15:0]       level_neg;
  logic  [15:0]       coef_neg;
  logic  [15:0][ 9:0] residual;
  logic  [ 3:0]       first;
  logic  [ 3:0]       last;
  logic  [ 3:0]       second;
  logic  [ 3:0]       penultimate;
  logic               parity;
  logic               last_group;
  logic               hide;
  logic               fix;
  logic               skip;
  cand_t [31:0]       cand;

  always_comb begin
    for (int n = 0; n < 16; n++) begin
      logic [15:0] level;
      level = a_body_q.levels[RasterOfScan[n]*LEVEL_W+:LEVEL_W];
      nonzero[n] = (level != '0);
      level_neg[n] = level[15];
      magnitude[n] = level[15] ? 16'(-level) : level;
      coef_neg[n] = a_body_q.coef_neg[RasterOfScan[n]];
      residual[n] = a_residuals_q[RasterOfScan[n]*10+:10];
    end
  end

  always_comb begin
    first       = '0;
    last        = '0;
    second      = '0;
    penultimate = '0;
    parity      = 1'b0;
    for (int n = 15; n >= 0; n--) begin
      if (nonzero[n]) begin
        first = 4'(n);
      end
    end
    for (int n = 0; n < 16; n++) begin
      if (nonzero[n]) begin
        last = 4'(n);
      end
      parity ^= magnitude[n][0];
    end
    for (int n = 15; n >= 0; n--) begin
      if (nonzero[n] && 4'(n) != first) begin
        second = 4'(n);
      end
    end
    for (int n = 0; n < 16; n++) begin
      if (nonzero[n] && 4'(n) != last) begin
        penultimate = 4'(n);
      end
    end
  end

  assign last_group = (a_body_q.kind == TQ_ITEM_GROUP) && (a_group_q == a_body_q.meta.last_group);
  // Pass transform-skip groups unchanged
  assign hide = (cfg_i.quant == QUANT_SDH) && (a_body_q.kind == TQ_ITEM_GROUP) && (|nonzero)
      && (last - first > 4'd3) && !a_body_q.meta.hdr.ts;
  assign fix = hide && (parity != level_neg[first]);

  // Price every single-step change and keep those after which the rule holds
  always_comb begin
    for (int n = 0; n < 16; n++) begin
      logic signed [CostW-1:0] r;
      logic at_limit;
      logic keeps_ends;
      r = CostW'($signed(residual[n]));
      at_limit = (magnitude[n] == (coef_neg[n] ? 16'd32768 : 16'd32767));

      cand[2*(15-n)].index = CandW'(2 * (15 - n));
      cand[2*(15-n)].cost = CostW'(128) - r + (nonzero[n] ? CostW'(0) : CostW'(256));
      cand[2*(15-n)].valid = fix && !at_limit
          && !(last_group && 4'(n) > a_body_q.meta.last_n)
          && (4'(n) >= first || coef_neg[n] == level_neg[first]);

      if (magnitude[n] != 16'd1) begin
        keeps_ends = 1'b1;
      end else if (4'(n) == last) begin
        keeps_ends = ({1'b0, penultimate} - {1'b0, first} > 5'd3);
      end else if (4'(n) == first) begin
        keeps_ends = ({1'b0, last} - {1'b0, second} > 5'd3)
            && (level_neg[second] == level_neg[first]);
      end else begin
        keeps_ends = 1'b1;
      end
      cand[2*(15-n)+1].index = CandW'(2 * (15 - n) + 1);
      cand[2*(15-n)+1].cost = CostW'(128) + r;
      cand[2*(15-n)+1].valid = fix && nonzero[n] && keeps_ends
          && !(last_group && 4'(n) == a_body_q.meta.last_n && magnitude[n] == 16'd1);
    end
  end

  // Register the candidates
  logic                    b_valid_q;
  body_t                   b_body_q;
  logic                    b_fix_q;
  cand_t [           31:0] b_cand_q;
  logic  [GROUP_IDX_W-1:0] b_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (advance) begin
      b_valid_q <= a_valid_q && !skip;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      b_body_q  <= a_body_q;
      b_group_q <= a_group_q;
      b_fix_q   <= fix;
      b_cand_q  <= cand;
    end
  end

  // Reduce 32 candidates to four
  cand_t [3:0] quarter;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      cand_t level1[4];
      cand_t level2[2];
      for (int j = 0; j < 4; j++) begin
        level1[j] = cheaper(b_cand_q[8*i+2*j], b_cand_q[8*i+2*j+1]);
      end
      level2[0]  = cheaper(level1[0], level1[1]);
      level2[1]  = cheaper(level1[2], level1[3]);
      quarter[i] = cheaper(level2[0], level2[1]);
    end
  end

  // Register the four finalists
  logic                    c_valid_q;
  body_t                   c_body_q;
  logic                    c_fix_q;
  cand_t [            3:0] c_quarter_q;
  logic  [GROUP_IDX_W-1:0] c_group_q;
  cand_t                   choice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (advance) begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      c_body_q    <= b_body_q;
      c_group_q   <= b_group_q;
      c_fix_q     <= b_fix_q;
      c_quarter_q <= quarter;
    end
  end

  assign choice = cheaper(
      cheaper(c_quarter_q[0], c_quarter_q[1]), cheaper(c_quarter_q[2], c_quarter_q[3])
  );

  // Register the chosen change
  logic                    d_valid_q;
  body_t                   d_body_q;
  logic                    d_change_q;
  logic  [      CandW-1:0] d_index_q;
  logic  [GROUP_IDX_W-1:0] d_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else if (advance) begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      d_body_q   <= c_body_q;
      d_group_q  <= c_group_q;
      d_change_q <= c_fix_q && choice.valid;
      d_index_q  <= choice.index;
    end
  end

  // Send an item that needs no change straight to the final levels while no item is in the
  // search, which keeps the order. Without sign hiding no item enters the search at all.
  assign skip = !fix && !b_valid_q && !c_valid_q && !d_valid_q;

  // Apply it with the sign of the coefficient
  logic [GROUP_WORD_W-1:0] applied;

  always_comb begin
    logic [ 3:0] raster;
    logic [15:0] level;
    logic [15:0] size;
    logic        neg;
    raster = RasterOfScan[4'(4'd15 - d_index_q[4:1])];
    level  = d_body_q.levels[raster*LEVEL_W+:LEVEL_W];
    neg    = d_body_q.coef_neg[raster];
    size   = level[15] ? 16'(-level) : level;
    size   = d_index_q[0] ? size - 16'd1 : size + 16'd1;
    applied = d_body_q.levels;
    if (d_change_q) begin
      applied[raster*LEVEL_W+:LEVEL_W] = neg ? 16'(-size) : size;
    end
  end

  // Register the final levels
  logic                    e_valid_q;
  body_t                   e_body_q;
  logic  [GROUP_IDX_W-1:0] e_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else if (advance) begin
      e_valid_q <= skip ? a_valid_q : d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (skip) begin
        e_body_q  <= a_body_q;
        e_group_q <= a_group_q;
      end else begin
        e_body_q        <= d_body_q;
        e_body_q.levels <= applied;
        e_group_q       <= d_group_q;
      end
    end
  end

  // Bound the bypass bins of the group's positions up to the last one. The zeros are also
  // counted apart and their mt - 1 extra bits added in the next stage, which keeps the
  // per-position sum on constants.
  logic [  SumW-1:0] bypass_sum;
  logic [       4:0] zero_count;
  logic [ExtraW-1:0] zero_extra;
  logic [FixedW-1:0] fixed_bits;

  always_comb begin
    logic e_last_group;
    e_last_group = (e_group_q == e_body_q.meta.last_group);
    bypass_sum   = '0;
    zero_count   = '0;
    for (int n = 0; n < 16; n++) begin
      logic [15:0] level;
      logic [15:0] size;
      level = e_body_q.levels[RasterOfScan[n]*LEVEL_W+:LEVEL_W];
      size  = level[15] ? 16'(-level) : level;
      if (!(e_last_group && 4'(n) > e_body_q.meta.last_n)) begin
        bypass_sum += (size == '0) ? SumW'(6) : SumW'(12) + SumW'({bit_length(size), 1'b0});
        zero_count += 5'(size == '0);
      end
    end
  end

  assign zero_extra = ExtraW'(zero_count) * ExtraW'(e_body_q.rice_extra);

  // Count the context bins of the bound
  always_comb begin
    logic [10:0] positions;
    logic [10:0] budget;
    logic [12:0] coded;
    logic [12:0] limit;
    positions = {e_body_q.meta.last_group, e_body_q.meta.last_n} + 11'd1;
    budget = 11'((14'(e_body_q.meta.hdr.stored) * 14'd7) >> 2);
    limit = (13'({positions, 2'b00}) < 13'(budget)) ? 13'({positions, 2'b00}) : 13'(budget);
    // Transform-skip blocks add their context bins group by group after stage f
    if (e_body_q.meta.hdr.ts) begin
      limit = '0;
    end
    coded = 13'd32 + 13'(e_body_q.meta.last_group) + 13'd1 + limit;
    fixed_bits = FixedW'(coded) * FixedW'(7) + FixedW'(40);
  end

  // Bound the context bins of a transform-skip group, none when it is not coded. The sum is
  // taken a stage early so that stage f only adds it to the block's total.
  logic        group_coded;
  logic [ 7:0] group_bins;
  logic [10:0] group_ctx_bits;

  always_comb begin
    group_coded = |e_body_q.levels;
    group_bins  = '0;
    for (int n = 0; n < 16; n++) begin
      logic [15:0] level;
      logic [15:0] size;
      level = e_body_q.levels[n*LEVEL_W+:LEVEL_W];
      size  = level[15] ? 16'(-level) : level;
      if (size == '0) begin
        group_bins += 8'd1;
      end else if (size == 16'd1) begin
        group_bins += 8'd3;
      end else if (size < 16'd4) begin
        group_bins += 8'd5;
      end else if (size < 16'd6) begin
        group_bins += 8'd6;
      end else if (size < 16'd8) begin
        group_bins += 8'd7;
      end else begin
        group_bins += 8'd8;
      end
    end
  end

  assign group_ctx_bits = {group_bins, 3'b000} - 11'(group_bins);

  // Write the pool or hand over the metadata
  logic               f_valid_q;
  logic               f_group_coded_q;
  logic  [      10:0] f_group_ctx_q;
  body_t              f_body_q;
  logic  [  SumW-1:0] f_sum_q;
  logic  [ExtraW-1:0] f_extra_q;
  logic  [FixedW-1:0] f_fixed_q;
  logic               f_group;
  logic               f_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
    end else if (advance) begin
      f_valid_q <= e_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      f_body_q <= e_body_q;
      f_sum_q <= bypass_sum;
      f_extra_q <= zero_extra;
      f_fixed_q <= fixed_bits;
      f_group_coded_q <= group_coded;
      f_group_ctx_q <= group_ctx_bits;
    end
  end

  assign f_group = f_valid_q && (f_body_q.kind == TQ_ITEM_GROUP);
  assign f_block = f_valid_q && (f_body_q.kind == TQ_ITEM_BLOCK);

  // Level pool credits and write pointer
  logic        [  POOL_ADDR_W:0] credit_q;
  logic        [POOL_ADDR_W-1:0] wr_ptr_q;
  logic        [   WBOUND_W-1:0] bypass_acc_q;
  logic        [     FixedW-1:0] ts_bits_acc_q;
  logic                          meta_valid_q;
  block_meta_t                   meta_q;
  logic                          meta_free;
  logic                          stall;

  assign meta_free = !meta_valid_q || meta_ready_i;
  assign stall = (f_group && credit_q == '0) || (f_block && !meta_free);
  assign advance = !stall;

  assign pool_wr_valid_o = f_group && (credit_q != '0);
  assign pool_wr_o.addr = wr_ptr_q;
  assign pool_wr_o.levels = f_body_q.levels;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= (POOL_ADDR_W + 1)'(POOL_WORDS);
      wr_ptr_q <= '0;
    end else begin
      credit_q <= credit_q - (POOL_ADDR_W + 1)'(pool_wr_valid_o)
          + (pool_release_valid_i ? pool_release_words_i : '0);
      if (pool_wr_valid_o) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
    end
  end

  // Limit the block's context bins to its budget, 49 N / 4 bits
  logic [FixedW-1:0] ts_budget_bits;
  logic [FixedW-1:0] ts_sum;

  assign ts_budget_bits = FixedW'((16'(f_body_q.meta.hdr.stored) * 16'd49) >> 2);
  assign ts_sum = ts_bits_acc_q + FixedW'(f_group_ctx_q);

  // Send the block's metadata after its last group write
  block_meta_t meta_next;

  always_comb begin
    meta_next = f_body_q.meta;
    meta_next.base = wr_ptr_q - POOL_ADDR_W'({1'b0, f_body_q.meta.last_group} + 7'd1);
    if (f_body_q.meta.no_block) begin
      meta_next.wbound = '0;
    end else if (!f_body_q.meta.cbf) begin
      meta_next.wbound = WBOUND_W'(264);
    end else begin
      meta_next.wbound = WBOUND_W'(f_fixed_q) + bypass_acc_q + WBOUND_W'(ts_bits_acc_q);
    end
    if (f_body_q.meta.no_block || !f_body_q.meta.cbf) begin
      meta_next.base = wr_ptr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_acc_q  <= '0;
      ts_bits_acc_q <= '0;
      meta_valid_q  <= 1'b0;
      meta_q        <= '0;
    end else begin
      if (meta_ready_i) begin
        meta_valid_q <= 1'b0;
      end
      if (f_block && meta_free) begin
        meta_valid_q  <= 1'b1;
        meta_q        <= meta_next;
        bypass_acc_q  <= '0;
        ts_bits_acc_q <= '0;
      end else if (pool_wr_valid_o && !f_body_q.meta.hdr.ts) begin
        bypass_acc_q <= bypass_acc_q + WBOUND_W'(f_sum_q);
      end else if (pool_wr_valid_o && f_group_coded_q) begin
        bypass_acc_q  <= bypass_acc_q + WBOUND_W'(f_sum_q) + WBOUND_W'(f_extra_q);
        ts_bits_acc_q <= (ts_sum > ts_budget_bits) ? ts_budget_bits : ts_sum;
      end
    end
  end

  assign meta_valid_o = meta_valid_q;
  assign meta_o = meta_q;

  // Only the quantizer mode and Rice parameter are read, and signs are settled before the last
  // stage
  logic unused_bits;
  assign unused_bits = ^{cfg_i, choice.cost, f_body_q.coef_neg, f_body_q.rice_extra};

  `SCP_ASSERT_HANDSHAKE(item_hs, item_valid_i, item_ready_o, item_i)
  `SCP_ASSERT_HANDSHAKE(meta_hs, meta_valid_o, meta_ready_i, meta_o)
  `SCP_ASSERT(credit_bound, credit_q <= (POOL_ADDR_W + 1)'(POOL_WORDS))
  `SCP_ASSERT(release_bound,
              pool_release_valid_i |-> 32'(credit_q) + 32'(pool_release_words_i) <= POOL_WORDS)
  `SCP_ASSERT(change_exists, c_valid_q && c_fix_q |-> choice.valid)
  `SCP_ASSERT_KNOWN(item_ready_known, item_ready_o)
  `SCP_ASSERT_KNOWN(pool_wr_valid_known, pool_wr_valid_o)
  `SCP_ASSERT_KNOWN(meta_valid_known, meta_valid_o)
  `SCP_COVER(parity_fixed, advance && d_valid_q && d_change_q)
  `SCP_COVER(lowered, advance && d_valid_q && d_change_q && d_index_q[0])
  `SCP_COVER(credit_stall, f_group && credit_q == '0)
  `SCP_ASSERT(ts_unchanged, d_valid_q && d_body_q.meta.hdr.ts |-> !d_change_q)
  `SCP_ASSERT(
      ts_bound_span,
      f_block && f_body_q.meta.cbf && f_body_q.meta.hdr.ts |-> f_body_q.meta.last_n == 4'd15 && 32'(f_body_q.meta.last_group) + 1 == 32'(f_body_q.meta.hdr.stored >> 4))
  `SCP_ASSERT(ts_bound_coded,
              f_block && f_body_q.meta.cbf && f_body_q.meta.hdr.ts |-> ts_bits_acc_q != '0)
  `SCP_ASSERT(ts_bound_budget, ts_bits_acc_q <= FixedW'(12544))
  // Every block of a lossless frame is transform skip with mt of 1 to 8, and other frames add
  // no extra zero bits
  `SCP_ASSERT(lossless_ts,
              a_valid_q && lossless_q && (a_body_q.kind == TQ_ITEM_GROUP) |-> a_body_q.meta.hdr.ts)
  `SCP_ASSERT(
      rice_range,
      item_valid_i && item_ready_o |-> (item_rice >= RICE_W'(RICE_MIN)) && (item_rice <= RICE_W'(RICE_MAX)))
  `SCP_ASSERT(lossy_no_extra, a_valid_q && !lossless_q |-> a_body_q.rice_extra == '0)
  `SCP_ASSERT(extra_only_ts, pool_wr_valid_o && !f_body_q.meta.hdr.ts |-> f_extra_q == '0)
  // A coded group holds at most 15 zeros
  `SCP_COVER(ts_extra_widest, pool_wr_valid_o && f_group_coded_q && (f_extra_q == ExtraW'(15 * 7)))
  `SCP_COVER(ts_bound_at_budget,
             pool_wr_valid_o && f_body_q.meta.hdr.ts && f_group_coded_q && ts_sum > ts_budget_bits)
  `SCP_COVER(ts_group_uncoded, pool_wr_valid_o && f_body_q.meta.hdr.ts && !f_group_coded_q)
  `SCP_COVER(
      ts_group_passed,
      advance && a_valid_q && a_body_q.meta.hdr.ts && (cfg_i.quant == QUANT_SDH) && (|nonzero) && (last - first > 4'd3) && (parity != level_neg[first]))
  `SCP_COVER(search_skipped, advance && a_valid_q && skip && (cfg_i.quant == QUANT_SDH))
  `SCP_COVER(behind_search, advance && a_valid_q && !fix && !skip)

endmodule
