// Context-init table banks and lane copy

module scp_regs_table
  import scp_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 8,
    localparam int unsigned Requesters = 2 * NUM_LANES,
    localparam int unsigned EntryAddrW = $clog2(TABLE_BANKS * TABLE_ENTRIES)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         apb_wait_i,
    output logic                         port_free_o,
    input  logic                         rd_en_i,
    input  logic        [EntryAddrW-1:0] rd_addr_i,
    output logic        [          31:0] rd_data_o,
    input  logic                         wr_en_i,
    input  logic        [EntryAddrW-1:0] wr_addr_i,
    input  logic        [          31:0] wr_data_i,
    input  logic        [           3:0] wr_strb_i,
    input  logic                         copy_bank_i,
    input  logic        [Requesters-1:0] tbl_req_i,
    output logic        [Requesters-1:0] tbl_gnt_o,
    output logic                         tbl_beat_valid_o,
    output table_beat_t                  tbl_beat_o
);

  `include "scp_assert.svh"

  localparam int unsigned Halves = TABLE_COPY_ENTRIES / 2;
  localparam int unsigned RowAddrW = CTX_BANK_IDX_W;
  localparam int unsigned ReqIdxW = (Requesters > 1) ? $clog2(Requesters) : 1;

  typedef enum logic [1:0] {
    CP_IDLE,
    CP_READ,
    CP_LAST
  } copy_state_e;

  copy_state_e state_q, state_d;
  logic [Requesters-1:0] gnt_q, gnt_d;
  logic [ReqIdxW-1:0] last_q, last_d;
  logic [CTX_BANK_IDX_W-1:0] row_q, row_d;
  logic beat_valid_q;
  logic beat_bank_q;
  logic [CTX_BANK_IDX_W-1:0] beat_row_q;

  logic copy_read;
  logic [Requesters-1:0] served_q;
  logic [Requesters-1:0] request;
  logic [Requesters-1:0] pick;
  logic [ReqIdxW-1:0] pick_index;

  // Bus read and the write waiting for its merge
  logic [EntryAddrW-1:0] rd_addr_q;
  logic merge_q;
  logic [EntryAddrW-1:0] merge_addr_q;
  logic [31:0] merge_data_q;
  logic [3:0] merge_strb_q;
  logic [63:0] merge_old;
  logic [63:0] merge_word;

  // One RAM for each half row of each bank
  logic [TABLE_BANKS-1:0][Halves-1:0] re;
  logic [TABLE_BANKS-1:0][Halves-1:0] we;
  logic [TABLE_BANKS-1:0][Halves-1:0][RowAddrW-1:0] raddr;
  logic [TABLE_BANKS-1:0][Halves-1:0][63:0] rdata;

  // Entry fields of an address, each function taking the whole address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_bank(input logic [EntryAddrW-1:0] addr);
    return addr[EntryAddrW-1];
  endfunction

  function automatic logic entry_half(input logic [EntryAddrW-1:0] addr);
    return addr[1];
  endfunction

  function automatic logic [RowAddrW-1:0] entry_row(input logic [EntryAddrW-1:0] addr);
    return addr[2+:RowAddrW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Serve the copy, the bus read and the read half of an entry write
  assign copy_read = (state_q == CP_READ);

  always_comb begin
    for (int b = 0; b < TABLE_BANKS; b++) begin
      for (int h = 0; h < Halves; h++) begin
        re[b][h] = 1'b0;
        raddr[b][h] = row_q;
        we[b][h] = merge_q && (entry_bank(merge_addr_q) == 1'(b)) &&
            (entry_half(merge_addr_q) == 1'(h));
        if (copy_read && (copy_bank_i == 1'(b))) begin
          re[b][h] = 1'b1;
        end else if (rd_en_i && (entry_bank(rd_addr_i) == 1'(b))) begin
          re[b][h] = 1'b1;
          raddr[b][h] = entry_row(rd_addr_i);
        end else if (wr_en_i && (entry_bank(wr_addr_i) == 1'(b))) begin
          re[b][h] = (entry_half(wr_addr_i) == 1'(h));
          raddr[b][h] = entry_row(wr_addr_i);
        end
      end
    end
  end

  // Merge the strobed bytes into the word read the cycle before
  assign merge_old = rdata[entry_bank(merge_addr_q)][entry_half(merge_addr_q)];

  always_comb begin
    merge_word = merge_old;
    for (int b = 0; b < 4; b++) begin
      if (merge_strb_q[b]) begin
        merge_word[32*merge_addr_q[0]+8*b+:8] = merge_data_q[8*b+:8];
      end
    end
  end

  for (genvar b = 0; b < TABLE_BANKS; b++) begin : gen_bank
    for (genvar h = 0; h < Halves; h++) begin : gen_half
      scp_ram_1r1w #(
          .DEPTH(CTX_PER_BANK),
          .WIDTH(64)
      ) u_ram (
          .clk_i,
          .rst_ni,
          .we_i   (we[b][h]),
          .waddr_i(entry_row(merge_addr_q)),
          .wdata_i(merge_word),
          .re_i   (re[b][h]),
          .raddr_i(raddr[b][h]),
          .rdata_o(rdata[b][h])
      );
    end
  end

  // Ignore a request that is still high from the copy just finished
  assign request = tbl_req_i & ~served_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= '0;
    end else begin
      served_q <= (served_q & tbl_req_i) | ((state_q == CP_LAST) ? gnt_q : '0);
    end
  end

  // Pick the next requester after the last one granted
  always_comb begin
    logic found;
    pick = '0;
    pick_index = '0;
    found = 1'b0;
    for (int i = 0; i < Requesters; i++) begin
      if (!found && request[i] && (ReqIdxW'(i) > last_q)) begin
        pick[i] = 1'b1;
        pick_index = ReqIdxW'(i);
        found = 1'b1;
      end
    end
    for (int i = 0; i < Requesters; i++) begin
      if (!found && request[i]) begin
        pick[i] = 1'b1;
        pick_index = ReqIdxW'(i);
        found = 1'b1;
      end
    end
  end

  // Copy one bank row a cycle while a lane holds the grant
  always_comb begin
    state_d = state_q;
    gnt_d   = gnt_q;
    last_d  = last_q;
    row_d   = row_q;
    unique case (state_q)
      CP_IDLE: begin
        if ((request != '0) && !apb_wait_i) begin
          gnt_d   = pick;
          last_d  = pick_index;
          row_d   = '0;
          state_d = CP_READ;
        end
      end
      CP_READ: begin
        row_d = row_q + 1'b1;
        if (row_q == '1) begin
          state_d = CP_LAST;
        end
      end
      CP_LAST: begin
        gnt_d   = '0;
        state_d = CP_IDLE;
      end
      default: state_d = CP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CP_IDLE;
      gnt_q <= '0;
      last_q <= ReqIdxW'(Requesters - 1);
      row_q <= '0;
      beat_valid_q <= 1'b0;
      beat_bank_q <= 1'b0;
      beat_row_q <= '0;
      rd_addr_q <= '0;
    end else begin
      state_q <= state_d;
      gnt_q <= gnt_d;
      last_q <= last_d;
      row_q <= row_d;
      beat_valid_q <= copy_read;
      beat_bank_q <= copy_bank_i;
      beat_row_q <= row_q;
      if (rd_en_i) begin
        rd_addr_q <= rd_addr_i;
      end
    end
  end

  // Hold the entry write for its merge
  // The merge registers have no reset, because a reset must never undo an entry write that
  // has been sampled. merge_q loads wr_en_i on every edge, so it is known after the first
  // edge in reset.
  always_ff @(posedge clk_i) begin
    merge_q <= wr_en_i;
    if (wr_en_i) begin
      merge_addr_q <= wr_addr_i;
      merge_data_q <= wr_data_i;
      merge_strb_q <= wr_strb_i;
    end
  end

  assign port_free_o = (state_q == CP_IDLE);
  assign rd_data_o = rdata[entry_bank(rd_addr_q)][entry_half(rd_addr_q)][32*rd_addr_q[0]+:32];
  assign tbl_gnt_o = gnt_q;
  assign tbl_beat_valid_o = beat_valid_q;
  assign tbl_beat_o.row = beat_row_q;
  assign tbl_beat_o.entries = rdata[beat_bank_q];

  `SCP_ASSERT(grant_onehot, $onehot0(gnt_q))
  `SCP_ASSERT(grant_requested, (state_q == CP_READ) |-> ((gnt_q & tbl_req_i) != '0))
  `SCP_ASSERT(beat_granted, tbl_beat_valid_o |-> (gnt_q != '0))
  `SCP_ASSERT(apb_read_free, rd_en_i |-> port_free_o && !copy_read)
  `SCP_ASSERT(bus_one_access, !(rd_en_i && wr_en_i))
  `SCP_ASSERT(merge_reaches_bank, wr_en_i |=> $onehot(we) && (merge_addr_q == $past(wr_addr_i)),
              clk_i, 1'b1)
  `SCP_ASSERT(write_other_bank, wr_en_i && (state_q != CP_IDLE) |-> (entry_bank(wr_addr_i
                                ) != copy_bank_i))
  `SCP_COVER(copy_while_waiting, (state_q == CP_READ) && apb_wait_i)
  `SCP_ASSERT(served_not_granted, (state_q == CP_IDLE) |-> ((pick & served_q) == '0))
  `SCP_COVER(two_requests, $countones(tbl_req_i) >= 2)

endmodule
