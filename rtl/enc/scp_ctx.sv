// Context memory

module scp_ctx
  import scp_pkg::*;
#(
    parameter bit DECODER = 1'b0
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  frame_cfg_t                                  cfg_i,
    input  logic                                        init_start_i,
    output logic                                        init_done_o,
    output logic                                        tbl_req_o,
    input  logic                                        tbl_gnt_i,
    input  logic                                        tbl_beat_valid_i,
    input  table_beat_t                                 tbl_beat_i,
    input  logic                                        pkt_valid_i,
    output logic                                        pkt_ready_o,
    input  bin_pkt_t                                    pkt_i,
    output logic                                        cpkt_valid_o,
    input  logic                                        cpkt_ready_i,
    output coder_pkt_t                                  cpkt_o,
    input  logic        [           1:0]                dec_rd_en_i,
    input  logic        [           1:0][CTX_IDX_W-1:0] dec_rd_idx_i,
    output ctx_entry_t  [           1:0]                dec_rd_entry_o,
    input  logic                                        dec_wr_en_i,
    input  logic        [ CTX_IDX_W-1:0]                dec_wr_idx_i,
    input  ctx_entry_t                                  dec_wr_entry_i,
    output shadow_t                                     shadow_o,
    input  logic                                        shadow_merge_i,
    input  logic        [LAG_SLOT_W-1:0]                shadow_block_i,
    // The merge takes the block after shadow_block_i as well
    input  logic                                        shadow_second_i
);

  `include "scp_assert.svh"

  // Each bank is split four ways on idx[1:0] so that a table beat, which
  // carries four neighbouring entries of one bank, is written in one cycle.
  localparam int unsigned Ways = TABLE_COPY_ENTRIES;
  localparam int unsigned WayDepth = CTX_PER_BANK / Ways;
  localparam int unsigned WayAddrW = $clog2(WayDepth);
  localparam int unsigned EntryW = $bits(ctx_entry_t);
  localparam int unsigned RowsLast = CTX_PER_BANK * CTX_BANKS / Ways - 1;
  localparam int unsigned RowW = $clog2(RowsLast + 1);

  typedef logic [CTX_IDX_W-1:0] ctx_idx_t;

  // Helpers take a whole index or entry and use part of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] bank_of(input ctx_idx_t idx);
    return idx[CTX_IDX_W-1-:2];
  endfunction

  function automatic logic [1:0] way_of(input ctx_idx_t idx);
    return idx[1:0];
  endfunction

  function automatic logic [WayAddrW-1:0] addr_of(input ctx_idx_t idx);
    return idx[CTX_BANK_IDX_W-1:2];
  endfunction

  // Shadow entries: sig, then gt1-par-gt3, then last position to coded block
  localparam int unsigned ShadowSig = 60;
  localparam int unsigned ShadowGtx = 96;
  localparam int unsigned ShadowLast = 52;

  function automatic ctx_idx_t shadow_ctx(input int unsigned entry);
    if (entry < ShadowSig) begin
      return ctx_idx_t'(CTX_SIG_LUMA + entry);
    end else if (entry < ShadowSig + ShadowGtx) begin
      return ctx_idx_t'(CTX_GT1 + entry - ShadowSig);
    end
    return ctx_idx_t'(CTX_LAST_X + entry - ShadowSig - ShadowGtx);
  endfunction

  function automatic logic ctx_has_shadow(input ctx_idx_t idx);
    return (idx < ctx_idx_t'(CTX_SIG_LUMA + ShadowSig))
        || (idx >= ctx_idx_t'(CTX_GT1) && idx < ctx_idx_t'(CTX_GT1 + ShadowGtx))
        || (idx >= ctx_idx_t'(CTX_LAST_X) && idx < ctx_idx_t'(CTX_LAST_X + ShadowLast));
  endfunction

  // Quantized probability seen by the trellis rates
  function automatic logic [PQ_W-1:0] pq_of(input ctx_entry_t entry);
    logic [PROB_W-1:0] prob;
    prob = ctx_prob(entry.prob0, entry.prob1);
    return prob[PROB_W-1-:PQ_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The frame configuration carries nothing this unit needs
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // Table copy
  logic copy_q;
  logic done_q;
  logic [RowW-1:0] beat_count_q;
  logic copy_we;
  logic copy_last;

  assign copy_we   = copy_q && tbl_gnt_i && tbl_beat_valid_i;
  assign copy_last = copy_we && (beat_count_q == RowW'(RowsLast));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= 1'b0;
      done_q <= 1'b0;
      beat_count_q <= '0;
    end else if (init_start_i) begin
      copy_q <= 1'b1;
      done_q <= 1'b0;
      beat_count_q <= '0;
    end else if (copy_we) begin
      beat_count_q <= beat_count_q + 1'b1;
      if (copy_last) begin
        copy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign tbl_req_o   = copy_q;
  assign init_done_o = done_q;

  // Read and update requests
  logic [1:0] rd_en;
  ctx_idx_t [1:0] rd_idx;
  logic upd_we;
  ctx_idx_t upd_idx;
  ctx_entry_t upd_entry;

  // Memory ways
  logic [CTX_BANKS-1:0][Ways-1:0][EntryW-1:0] way_rdata;

  for (genvar b = 0; b < CTX_BANKS; b++) begin : gen_bank
    logic sel0;
    logic sel1;
    ctx_idx_t bank_rd_idx;

    assign sel0 = rd_en[0] && (bank_of(rd_idx[0]) == 2'(b));
    assign sel1 = rd_en[1] && (bank_of(rd_idx[1]) == 2'(b));
    assign bank_rd_idx = sel0 ? rd_idx[0] : rd_idx[1];

    for (genvar j = 0; j < Ways; j++) begin : gen_way
      logic we;
      logic [WayAddrW-1:0] waddr;
      ctx_entry_t wdata;
      logic re;

      // Select copy or update write
      always_comb begin
        if (copy_we) begin
          we = (tbl_beat_i.row[RowW-1-:2] == 2'(b));
          waddr = tbl_beat_i.row[WayAddrW-1:0];
          wdata = ctx_from_table(tbl_beat_i.entries[32*j+:32]);
        end else begin
          we = upd_we && (bank_of(upd_idx) == 2'(b)) && (way_of(upd_idx) == 2'(j));
          waddr = addr_of(upd_idx);
          wdata = upd_entry;
        end
      end

      assign re = (sel0 || sel1) && (way_of(bank_rd_idx) == 2'(j));

      scp_ram_1r1w #(
          .DEPTH(WayDepth),
          .WIDTH(EntryW)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (we),
          .waddr_i(waddr),
          .wdata_i(wdata),
          .re_i   (re),
          .raddr_i(addr_of(bank_rd_idx)),
          .rdata_o(way_rdata[b][j])
      );
    end
  end

  // Track reads and the latest write
  ctx_idx_t [1:0] rd_idx_q;
  logic fwd_valid_q;
  ctx_idx_t fwd_idx_q;
  ctx_entry_t fwd_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_idx_q <= '0;
      fwd_valid_q <= 1'b0;
      fwd_idx_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (rd_en[k]) begin
          rd_idx_q[k] <= rd_idx[k];
        end
      end
      if (init_start_i || copy_q) begin
        fwd_valid_q <= 1'b0;
      end else if (upd_we) begin
        fwd_valid_q <= 1'b1;
        fwd_idx_q   <= upd_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_we) begin
      fwd_entry_q <= upd_entry;
    end
  end

  // Return the latest value of each read
  logic [1:0] fwd_hit;
  ctx_entry_t [1:0] rd_entry;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      fwd_hit[k] = fwd_valid_q && (fwd_idx_q == rd_idx_q[k]);
      if (fwd_hit[k]) begin
        rd_entry[k] = fwd_entry_q;
      end else begin
        rd_entry[k] = ctx_entry_t'(way_rdata[bank_of(rd_idx_q[k])][way_of(rd_idx_q[k])]);
      end
    end
  end

  if (DECODER) begin : gen_decoder
    assign rd_en = dec_rd_en_i;
    assign rd_idx = dec_rd_idx_i;
    assign upd_we = dec_wr_en_i;
    assign upd_idx = dec_wr_idx_i;
    assign upd_entry = dec_wr_entry_i;
    assign dec_rd_entry_o = rd_entry;

    // Tie off the encoder stage
    assign pkt_ready_o = 1'b0;
    assign cpkt_valid_o = 1'b0;
    assign cpkt_o = '0;

    // The decoder has no trellis, so the shadow is left out
    assign shadow_o = '0;

    logic unused_pkt;
    assign unused_pkt = ^{pkt_valid_i, pkt_i, cpkt_ready_i, shadow_merge_i, shadow_block_i,
                          shadow_second_i};

    `SCP_ASSERT(dec_rd_banks,
                dec_rd_en_i[0] && dec_rd_en_i[1] |-> (bank_of(
                    dec_rd_idx_i[0]
                ) != bank_of(
                    dec_rd_idx_i[1]
                )) || (dec_rd_idx_i[0] == dec_rd_idx_i[1]))
    `SCP_ASSERT(dec_wr_not_copying, dec_wr_en_i |-> !copy_q)
    `SCP_ASSERT(dec_rd_not_copying, |dec_rd_en_i |-> !copy_q)
    `SCP_ASSERT(no_packets, !pkt_valid_i)
  end else begin : gen_encoder
    logic s1_valid_q;
    bin_pkt_t s1_pkt_q;
    logic out_valid_q;
    coder_pkt_t out_pkt_q;
    logic advance;
    logic take;
    ctx_entry_t entry;

    assign advance = !out_valid_q || cpkt_ready_i;
    assign pkt_ready_o = done_q && (!s1_valid_q || advance);
    assign take = pkt_valid_i && pkt_ready_o;

    // Read the context of an accepted packet
    assign rd_en = {1'b0, take && pkt_i.ctx_valid};
    assign rd_idx = {ctx_idx_t'(0), pkt_i.ctx_idx};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s1_valid_q <= 1'b0;
        s1_pkt_q   <= '0;
      end else if (take) begin
        s1_valid_q <= 1'b1;
        s1_pkt_q   <= pkt_i;
      end else if (advance) begin
        s1_valid_q <= 1'b0;
      end
    end

    // Probability out, update back
    assign entry = rd_entry[0];
    assign upd_we = s1_valid_q && advance && s1_pkt_q.ctx_valid;
    assign upd_idx = s1_pkt_q.ctx_idx;
    assign upd_entry = ctx_update(entry, s1_pkt_q.ctx_bin);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
        out_pkt_q   <= '0;
      end else if (advance) begin
        out_valid_q <= s1_valid_q;
        if (s1_valid_q) begin
          out_pkt_q.ctx_valid <= s1_pkt_q.ctx_valid;
          out_pkt_q.prob <= s1_pkt_q.ctx_valid ? ctx_prob(entry.prob0, entry.prob1) : '0;
          out_pkt_q.ctx_bin <= s1_pkt_q.ctx_bin;
          out_pkt_q.byp_count <= s1_pkt_q.byp_count;
          out_pkt_q.byp_bins <= s1_pkt_q.byp_bins;
          out_pkt_q.term_valid <= s1_pkt_q.term_valid;
          out_pkt_q.term_bin <= s1_pkt_q.term_bin;
          out_pkt_q.block_end <= s1_pkt_q.block_end;
          out_pkt_q.flush <= s1_pkt_q.flush;
        end
      end
    end

    assign cpkt_valid_o = out_valid_q;
    assign cpkt_o = out_pkt_q;
    assign dec_rd_entry_o = '0;

    logic unused_dec;
    assign unused_dec = ^{dec_rd_en_i, dec_rd_idx_i, dec_wr_en_i, dec_wr_idx_i, dec_wr_entry_i,
                          rd_entry[1]};

    // Rate shadow
    logic [LAG_SLOT_W-1:0] block_q;
    logic pend_valid_q;
    ctx_idx_t pend_ctx_q;
    logic [LAG_SLOT_W-1:0] pend_block_q;
    logic [PQ_W-1:0] pend_pq;
    logic [SHADOW_ENTRIES-1:0] write_hits;
    logic [LAG_SLOT_W-1:0] merge_next;
    logic [LAG_MAX-1:0] merge_first_sel;
    logic [LAG_MAX-1:0] merge_next_sel;

    // Record a pending write one cycle after its update, from the forwarding
    // register, to keep the probability sum out of the read-modify-write loop.
    // A block is merged only after its retirement, which comes later still.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        block_q <= '0;
        pend_valid_q <= 1'b0;
        pend_ctx_q <= '0;
        pend_block_q <= '0;
      end else if (init_start_i) begin
        block_q <= '0;
        pend_valid_q <= 1'b0;
      end else begin
        pend_valid_q <= upd_we && ctx_has_shadow(upd_idx);
        if (upd_we) begin
          pend_ctx_q   <= upd_idx;
          pend_block_q <= block_q;
        end
        if (s1_valid_q && advance && s1_pkt_q.block_end) begin
          block_q <= block_q + 1'b1;
        end
      end
    end

    assign pend_pq = pq_of(fwd_entry_q);

    // Decode the merged slots once for every entry
    assign merge_next = shadow_block_i + 1'b1;
    assign merge_first_sel = shadow_merge_i ? (LAG_MAX'(1) << shadow_block_i) : '0;
    assign merge_next_sel = (shadow_merge_i && shadow_second_i) ? (LAG_MAX'(1) << merge_next) : '0;

    for (genvar e = 0; e < SHADOW_ENTRIES; e++) begin : gen_entry
      localparam ctx_idx_t Ctx = shadow_ctx(e);
      localparam int unsigned TableLsb = 32 * (int'(Ctx) % TABLE_COPY_ENTRIES);

      logic [LAG_MAX-1:0] valid_q;
      logic [LAG_MAX-1:0][PQ_W-1:0] pq_q;
      logic [PQ_W-1:0] shadow_q;
      logic copy_hit;
      logic [PQ_W-1:0] table_pq;
      logic take_first;
      logic take_next;
      logic [PQ_W-1:0] first_pq;
      logic [PQ_W-1:0] next_pq;

      // Both estimates start from the table estimate, so its top bits are pq
      assign copy_hit = copy_we && (tbl_beat_i.row == Ctx[CTX_IDX_W-1:2]);
      assign table_pq = tbl_beat_i.entries[TableLsb+PROB_W-1-:PQ_W];
      assign write_hits[e] = pend_valid_q && (pend_ctx_q == Ctx);

      // Pick the merged values. Of two blocks merged together the newer one's write wins.
      always_comb begin
        first_pq = '0;
        next_pq  = '0;
        for (int b = 0; b < LAG_MAX; b++) begin
          first_pq |= merge_first_sel[b] ? pq_q[b] : '0;
          next_pq |= merge_next_sel[b] ? pq_q[b] : '0;
        end
      end

      assign take_first = |(merge_first_sel & valid_q);
      assign take_next  = |(merge_next_sel & valid_q);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q  <= '0;
          shadow_q <= '0;
        end else begin
          if (init_start_i) begin
            valid_q <= '0;
          end else begin
            valid_q <= valid_q & ~merge_first_sel & ~merge_next_sel;
            if (write_hits[e]) begin
              valid_q[pend_block_q] <= 1'b1;
            end
          end
          if (copy_hit) begin
            shadow_q <= table_pq;
          end else if (take_next) begin
            shadow_q <= next_pq;
          end else if (take_first) begin
            shadow_q <= first_pq;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (write_hits[e]) begin
          pq_q[pend_block_q] <= pend_pq;
        end
      end

      assign shadow_o[e] = shadow_q;
    end

`ifndef SYNTHESIS
    // Count ended and merged blocks of the tile
    int unsigned check_blocks_q;
    int unsigned check_merges_q;
    int unsigned check_pend_q;
    int unsigned merge_last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_blocks_q <= 0;
        check_merges_q <= 0;
        check_pend_q   <= 0;
      end else if (init_start_i) begin
        check_blocks_q <= 0;
        check_merges_q <= 0;
      end else begin
        if (s1_valid_q && advance && s1_pkt_q.block_end) begin
          check_blocks_q <= check_blocks_q + 1;
        end
        if (shadow_merge_i) begin
          check_merges_q <= check_merges_q + (shadow_second_i ? 2 : 1);
        end
        if (upd_we) begin
          check_pend_q <= check_blocks_q;
        end
      end
    end

    assign merge_last = check_merges_q + (shadow_second_i ? 1 : 0);

    // A merge takes the oldest unmerged blocks, after their ends and before block
    // merge_last + LAG_MAX can start
    `SCP_ASSERT(merge_not_copying, shadow_merge_i |-> !init_start_i && !copy_q)
    `SCP_ASSERT(merge_in_order, shadow_merge_i |-> shadow_block_i == LAG_SLOT_W'(check_merges_q))
    `SCP_ASSERT(merge_after_end, shadow_merge_i |-> check_blocks_q > merge_last)
    `SCP_ASSERT(merge_not_passed, shadow_merge_i |-> check_blocks_q <= merge_last + LAG_MAX)
    `SCP_ASSERT(merge_not_written,
                shadow_merge_i |-> !(s1_valid_q && (block_q == shadow_block_i
                || (shadow_second_i && block_q == merge_next)))
                && !(pend_valid_q && (pend_block_q == shadow_block_i
                || (shadow_second_i && pend_block_q == merge_next))))
    // Block b + LAG_MAX shares the pending slot of block b, so block b must be merged first
    `SCP_ASSERT(slot_not_reused, pend_valid_q |-> check_pend_q < check_merges_q + LAG_MAX)
    `SCP_ASSERT(pending_has_entry, pend_valid_q |-> $onehot(write_hits))
    `SCP_ASSERT_KNOWN(shadow_known, shadow_o)
    `SCP_COVER(shadow_merged, shadow_merge_i && check_merges_q >= LAG_MIN)
    `SCP_COVER(shadow_merged_two, shadow_merge_i && shadow_second_i)
    `SCP_COVER(slot_wrapped, pend_valid_q && check_pend_q >= LAG_MAX)
`endif

    `SCP_ASSERT_HANDSHAKE(cpkt_hs, cpkt_valid_o, cpkt_ready_i, cpkt_o)
    `SCP_ASSERT_HANDSHAKE(pkt_hs, pkt_valid_i, pkt_ready_o, pkt_i)
    `SCP_ASSERT(init_when_empty, init_start_i |-> !s1_valid_q && !out_valid_q)
    // A tile's table copy must end before the next tile starts its own, or the
    // second copy restarts its rows under the first
    `SCP_ASSERT(copy_not_restarted, init_start_i |-> !copy_q)
    `SCP_ASSERT_KNOWN(cpkt_known, cpkt_valid_o ? cpkt_o : '0)
  end

  `SCP_ASSERT(copy_beat_order, copy_we |-> (tbl_beat_i.row == CTX_BANK_IDX_W'(beat_count_q)))
  `SCP_ASSERT(copy_no_update, copy_q |-> !upd_we)
  `SCP_ASSERT(beat_while_copying, tbl_gnt_i && tbl_beat_valid_i |-> copy_q)
  `SCP_COVER(copy_done, copy_last)
  `SCP_COVER(forward_used, fwd_hit[0])

endmodule
