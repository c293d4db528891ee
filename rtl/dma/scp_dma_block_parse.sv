// Read range delivery and block header check

module scp_dma_block_parse
  import scp_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input chroma_e chroma_i,
    input logic    ts_en_i,
    input logic    lossless_i,

    // Range control
    input  logic    open_i,
    input  rd_req_t req_i,
    input  logic    abort_i,
    output logic    stop_o,
    output logic    busy_o,

    // Words from the landing buffer
    input  logic        word_valid_i,
    input  logic [63:0] word_i,
    input  logic        word_err_i,
    output logic        word_take_o,

    // Client delivery
    output logic     item_valid_o,
    input  logic     item_ready_i,
    output rd_item_t item_o
);

  `include "scp_assert.svh"

  localparam int unsigned LeftW = 33;
  localparam int unsigned DataLeftW = 9;
  localparam int unsigned OutDepth = 2;

  logic                           open_q;
  rd_mode_e                       mode_q;
  logic           [    LeftW-1:0] left_q;
  logic           [         31:0] blocks_left_q;
  logic           [DataLeftW-1:0] data_left_q;

  block_hdr_raw_t                 hdr;
  logic                           hdr_bad;
  logic                           ts_bad;
  logic                           ts_wide;
  logic           [          3:0] stored_w;
  logic           [          3:0] stored_h;
  logic           [         15:0] shape_stored;
  logic           [    LeftW-1:0] block_bytes;
  logic           [    LeftW-1:0] raw_words;

  logic                           out_ready;
  logic                           push;
  logic                           terminal;
  logic                           take;
  logic                           take_header;
  rd_item_e                       kind;
  rd_item_t                       push_item;
  logic           [          1:0] out_count;

  // Check the header word
  assign hdr = block_hdr_raw_t'(word_i);
  // Require the flag on every block of a lossless frame, which also rules out a dimension of 64
  assign ts_wide = (hdr.log2w[2:0] > 3'(TS_MAX_LOG2)) || (hdr.log2h[2:0] > 3'(TS_MAX_LOG2));
  assign ts_bad = lossless_i ? (!hdr.flags[HDR_FLAG_TS] || ts_wide)
      : (hdr.flags[HDR_FLAG_TS] && (!ts_en_i || ts_wide));
  assign stored_w = (hdr.log2w[2:0] > 3'd5) ? 4'd5 : {1'b0, hdr.log2w[2:0]};
  assign stored_h = (hdr.log2h[2:0] > 3'd5) ? 4'd5 : {1'b0, hdr.log2h[2:0]};
  assign shape_stored = 16'(1) << (stored_w + stored_h);
  assign hdr_bad = (hdr.log2w < 8'd2) || (hdr.log2w > 8'd6)
      || (hdr.log2h < 8'd2) || (hdr.log2h > 8'd6)
      || !comp_legal(
      chroma_i, hdr.comp
  ) || (hdr.flags[7:2] != '0) || (hdr.stored != shape_stored) || ts_bad;
  // Bytes 6 and 7 are not part of the header check
  logic unused_hdr_rsvd;
  assign unused_hdr_rsvd = ^hdr.rsvd;

  assign block_bytes = LeftW'(BLOCK_HDR_BYTES) + LeftW'({hdr.stored, 1'b0});

  // Classify the next word, or end the range without one
  always_comb begin
    push = 1'b0;
    terminal = 1'b0;
    take = 1'b0;
    take_header = 1'b0;
    kind = RD_ITEM_DATA;
    if (open_q && out_ready && !abort_i) begin
      if (mode_q != RD_MODE_BLOCK) begin
        if (left_q == '0) begin
          push = 1'b1;
          terminal = 1'b1;
          kind = RD_ITEM_END;
        end else if (word_valid_i) begin
          push = 1'b1;
          terminal = word_err_i;
          take = !word_err_i;
          kind = word_err_i ? RD_ITEM_RERR : RD_ITEM_DATA;
        end
      end else if (data_left_q != '0) begin
        if (word_valid_i) begin
          push = 1'b1;
          terminal = word_err_i;
          take = !word_err_i;
          kind = word_err_i ? RD_ITEM_RERR : RD_ITEM_DATA;
        end
      end else if (blocks_left_q == '0) begin
        push = 1'b1;
        terminal = 1'b1;
        kind = (left_q == '0) ? RD_ITEM_END : RD_ITEM_DIRERR;
      end else if (left_q < LeftW'(BLOCK_HDR_BYTES)) begin
        push = 1'b1;
        terminal = 1'b1;
        kind = RD_ITEM_DIRERR;
      end else if (word_valid_i) begin
        push = 1'b1;
        if (word_err_i) begin
          terminal = 1'b1;
          kind = RD_ITEM_RERR;
        end else if (hdr_bad) begin
          terminal = 1'b1;
          kind = RD_ITEM_BADHDR;
        end else if (block_bytes > left_q) begin
          terminal = 1'b1;
          kind = RD_ITEM_DIRERR;
        end else begin
          take = 1'b1;
          take_header = 1'b1;
          kind = RD_ITEM_HEADER;
        end
      end
    end
  end

  assign word_take_o = take;
  assign stop_o = push && terminal;
  assign push_item.kind = kind;
  assign push_item.data = take ? word_i : '0;

  // Raw ranges count 8-byte words from the aligned start, block ranges count bytes
  assign raw_words = (req_i.bytes == '0) ? '0
      : (LeftW'(req_i.addr[2:0]) + LeftW'(req_i.bytes) + LeftW'(7)) >> 3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      mode_q        <= RD_MODE_RAW;
      left_q        <= '0;
      blocks_left_q <= '0;
      data_left_q   <= '0;
    end else if (abort_i) begin
      open_q <= 1'b0;
    end else if (open_i) begin
      open_q        <= 1'b1;
      mode_q        <= req_i.mode;
      left_q        <= (req_i.mode == RD_MODE_BLOCK) ? LeftW'(req_i.bytes) : raw_words;
      blocks_left_q <= req_i.block_count;
      data_left_q   <= '0;
    end else begin
      if (stop_o) begin
        open_q <= 1'b0;
      end
      if (take) begin
        if (mode_q != RD_MODE_BLOCK) begin
          left_q <= left_q - LeftW'(1);
        end else begin
          left_q <= left_q - LeftW'(BLOCK_HDR_BYTES);
        end
      end
      if (take_header) begin
        data_left_q   <= DataLeftW'(hdr.stored >> 2);
        blocks_left_q <= blocks_left_q - 1'b1;
      end else if (take && (mode_q == RD_MODE_BLOCK)) begin
        data_left_q <= data_left_q - 1'b1;
      end
    end
  end

  // Decouple the client ready from the landing read
  scp_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(rd_item_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (abort_i),
      .in_valid_i (push),
      .in_ready_o (out_ready),
      .in_data_i  (push_item),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .out_data_o (item_o),
      .count_o    (out_count)
  );

  assign busy_o = open_q || (out_count != '0);

  `SCP_ASSERT(open_only_idle, open_i |-> !busy_o)
  `SCP_ASSERT(block_range_aligned,
              open_i && (req_i.mode == RD_MODE_BLOCK) |-> (req_i.addr[2:0] == '0))
  `SCP_ASSERT(one_terminal_per_range, stop_o |=> !open_q)
  `SCP_ASSERT(take_only_open, take |-> open_q && word_valid_i)
  `SCP_ASSERT(left_no_underflow,
              take && (mode_q == RD_MODE_BLOCK) |-> (left_q >= LeftW'(BLOCK_HDR_BYTES)))
  `SCP_ASSERT(item_hold, item_valid_o && !item_ready_i && !abort_i |=> item_valid_o && $stable
                         (item_o))
  `SCP_COVER(badhdr_seen, stop_o && (kind == RD_ITEM_BADHDR))
  `SCP_COVER(direrr_seen, stop_o && (kind == RD_ITEM_DIRERR))
  `SCP_COVER(rerr_seen, stop_o && (kind == RD_ITEM_RERR))
  `SCP_COVER(lossless_unflagged_seen,
             stop_o && (kind == RD_ITEM_BADHDR) && lossless_i && !hdr.flags[HDR_FLAG_TS])

endmodule
