// Binary arithmetic decoder datapath

module scp_bacd_engine
  import scp_pkg::*;
(
    input  logic       [   RANGE_W-1:0]              range_i,
    input  logic       [   RANGE_W-1:0]              offset_i,
    input  logic       [          15:0]              peek_i,
    input  ctx_entry_t                               entry_i,
    output logic                                     ctx_bin_o,
    output logic       [   RANGE_W-1:0]              ctx_range_o,
    output logic       [   RANGE_W-1:0]              ctx_offset_o,
    output logic       [           3:0]              ctx_bits_o,
    output logic       [BYPASS_MAX-1:0]              byp_bins_o,
    output logic       [BYPASS_MAX-1:0][RANGE_W-1:0] byp_offset_o,
    output logic                                     term_bin_o,
    output logic       [   RANGE_W-1:0]              term_range_o,
    output logic       [   RANGE_W-1:0]              term_offset_o,
    output logic       [           3:0]              term_bits_o
);

  `include "scp_assert.svh"

  localparam int unsigned MaxShift = 6;

  // Context bin
  logic [PROB_W-1:0] prob;
  logic mps;
  logic [RANGE_W-1:0] rlps;
  logic [RANGE_W-1:0] rmps;
  logic lps;
  logic [RANGE_W-1:0] sub_range;
  logic [RANGE_W-1:0] sub_offset;
  logic [2:0] shift;
  logic [RANGE_W+MaxShift-1:0] refill;

  always_comb begin
    prob = ctx_prob(entry_i.prob0, entry_i.prob1);
    mps = prob[PROB_W-1];
    rlps = RANGE_W'(ctx_rlps(range_i, prob));
    rmps = range_i - rlps;
    lps = (offset_i >= rmps);
    sub_range = lps ? rlps : rmps;
    sub_offset = lps ? offset_i - rmps : offset_i;

    // Count the shifts that bring the range back to 256 or more
    shift = 3'(MaxShift);
    for (int k = MaxShift - 1; k >= 0; k--) begin
      if (sub_range[RANGE_W-1-k]) begin
        shift = 3'(k);
      end
    end

    refill = {sub_offset, peek_i[15-:MaxShift]} >> (3'(MaxShift) - shift);
    ctx_bin_o = lps ? !mps : mps;
    ctx_range_o = sub_range << shift;
    ctx_offset_o = refill[RANGE_W-1:0];
    ctx_bits_o = 4'(shift);
  end

  // Bypass bins, each offset taken after its bin
  always_comb begin
    logic [  RANGE_W:0] wide;
    logic [RANGE_W-1:0] offset;
    offset = offset_i;
    for (int k = 0; k < BYPASS_MAX; k++) begin
      wide = {offset, peek_i[15-k]};
      byp_bins_o[k] = (wide >= {1'b0, range_i});
      if (byp_bins_o[k]) begin
        wide = wide - {1'b0, range_i};
      end
      offset = wide[RANGE_W-1:0];
      byp_offset_o[k] = offset;
    end
  end

  // Terminate bin
  logic [RANGE_W-1:0] term_range;

  always_comb begin
    term_range = range_i - RANGE_W'(2);
    term_bin_o = (offset_i >= term_range);
    term_range_o = term_range;
    term_offset_o = offset_i;
    term_bits_o = '0;
    if (!term_bin_o && !term_range[RANGE_W-1]) begin
      term_range_o  = term_range << 1;
      term_offset_o = {offset_i[RANGE_W-2:0], peek_i[15]};
      term_bits_o   = 4'd1;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{peek_i[15-BYPASS_MAX:0], entry_i.shift0, entry_i.shift1,
                         refill[RANGE_W+MaxShift-1:RANGE_W]};

endmodule
