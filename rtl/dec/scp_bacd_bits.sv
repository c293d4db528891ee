// Substream bit window

module scp_bacd_bits
  import scp_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    input  addr_t           addr_i,
    input  logic     [31:0] bytes_i,
    input  logic            stop_i,
    input  logic     [ 3:0] consume_i,
    output logic     [15:0] peek_o,
    output logic     [ 7:0] count_o,
    output logic            done_o,
    output logic            open_o,
    output logic            req_done_o,
    output logic            rerr_o,
    output logic            rd_req_valid_o,
    input  logic            rd_req_ready_i,
    output rd_req_t         rd_req_o,
    input  logic            rd_item_valid_i,
    output logic            rd_item_ready_o,
    input  rd_item_t        rd_item_i,
    output logic            rd_abort_o
);

  `include "scp_assert.svh"

  localparam int unsigned WinW = 128;
  localparam int unsigned WordW = 64;
  localparam int unsigned CountW = 8;

  logic [WinW-1:0] win_q;
  logic [CountW-1:0] count_q;
  logic [31:0] remaining_q;
  logic [2:0] skip_q;
  logic first_q;
  logic req_pending_q;
  logic req_done_q;
  logic open_q;
  logic done_q;
  logic rerr_q;
  addr_t addr_q;

  logic take;
  logic take_data;
  logic [3:0] word_bytes;
  logic [WordW-1:0] word;
  logic [WordW-1:0] word_mask;
  logic [WinW-1:0] win_next;
  logic [CountW-1:0] count_next;
  logic [CountW-1:0] count_kept;

  assign rd_req_valid_o = req_pending_q;
  assign rd_req_o = '{addr: addr_q, bytes: remaining_q, mode: RD_MODE_RAW, block_count: '0};
  assign rd_item_ready_o = open_q && !stop_i && ((count_q <= CountW'(WordW)) || (remaining_q == '0));
  assign rd_abort_o = stop_i && open_q;
  assign take = rd_item_valid_i && rd_item_ready_o;
  assign take_data = take && (rd_item_i.kind == RD_ITEM_DATA) && (remaining_q != '0);

  // Reorder the word most significant byte first and drop bytes outside the tile
  always_comb begin
    logic [3:0] avail;
    for (int i = 0; i < 8; i++) begin
      word[WordW-1-8*i-:8] = rd_item_i.data[8*i+:8];
    end
    word = word << {skip_q & {3{first_q}}, 3'b000};
    avail = 4'd8 - 4'(skip_q & {3{first_q}});
    word_bytes = (remaining_q < 32'(avail)) ? remaining_q[3:0] : avail;
    word_mask = ~({WordW{1'b1}} >> {word_bytes, 3'b000});
    if (word_bytes == 4'd8) begin
      word_mask = '1;
    end
    word = word & word_mask;
  end

  // Append the new word behind the valid bits, then shift out the consumed bits. The word
  // is placed from the registered count, so only the last shift waits for the bin.
  logic [WinW-1:0] win_filled;

  always_comb begin
    win_filled = win_q;
    count_kept = count_q - CountW'(consume_i);
    count_next = count_kept;
    if (take_data) begin
      win_filled = win_q | ({word, {(WinW - WordW) {1'b0}}} >> count_q);
      count_next = count_kept + CountW'({word_bytes, 3'b000});
    end
    win_next = win_filled << consume_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
      count_q <= '0;
      remaining_q <= '0;
      skip_q <= '0;
      first_q <= 1'b0;
      req_pending_q <= 1'b0;
      req_done_q <= 1'b0;
      open_q <= 1'b0;
      done_q <= 1'b0;
      rerr_q <= 1'b0;
      addr_q <= '0;
    end else if (start_i) begin
      win_q <= '0;
      count_q <= '0;
      remaining_q <= bytes_i;
      skip_q <= addr_i[2:0];
      first_q <= 1'b1;
      req_pending_q <= 1'b1;
      req_done_q <= 1'b0;
      open_q <= 1'b0;
      done_q <= 1'b0;
      rerr_q <= 1'b0;
      addr_q <= addr_i;
    end else begin
      win_q   <= win_next;
      count_q <= count_next;

      // Request
      if (req_pending_q && rd_req_ready_i) begin
        req_pending_q <= 1'b0;
        req_done_q <= 1'b1;
        open_q <= 1'b1;
        if (remaining_q == '0) begin
          done_q <= 1'b1;
        end
      end

      // Items
      if (take_data) begin
        first_q <= 1'b0;
        remaining_q <= remaining_q - 32'(word_bytes);
        if (remaining_q == 32'(word_bytes)) begin
          done_q <= 1'b1;
        end
      end
      if (take && (rd_item_i.kind != RD_ITEM_DATA)) begin
        open_q <= 1'b0;
        done_q <= 1'b1;
        if (rd_item_i.kind != RD_ITEM_END) begin
          rerr_q <= 1'b1;
        end
      end

      // Early stop
      if (stop_i) begin
        open_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign peek_o = win_q[WinW-1-:16];
  assign count_o = count_q;
  assign done_o = done_q;
  assign open_o = open_q;
  assign req_done_o = req_done_q;
  assign rerr_o = rerr_q;

  `SCP_ASSERT_HANDSHAKE(rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `SCP_ASSERT(consume_in_window, CountW'(consume_i) <= count_q)
  `SCP_ASSERT(window_bound, count_q <= CountW'(WinW))
  `SCP_ASSERT(stop_after_request, stop_i |-> !req_pending_q)
  `SCP_ASSERT_KNOWN(item_known, take ? rd_item_i.kind : RD_ITEM_END)
  `SCP_ASSERT(read_error_closes, rerr_q |-> done_q && !open_q && !take)
  `SCP_ASSERT(read_error_keeps_bits,
              take && rd_item_i.kind == RD_ITEM_RERR |-> count_next == count_kept)

endmodule
