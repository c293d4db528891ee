// Dequantizer group assembly and block write-out

module scp_deq_out
  import scp_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         open_i,
    input  logic                         open_half_i,
    input  block_hdr_t                   open_hdr_i,
    input  logic                         lossless_i,
    output logic       [1:0]             half_busy_o,
    input  logic                         valid_i,
    input  deq_tag_t                     tag_i,
    input  logic       [1:0][COEF_W-1:0] coef_i,
    output logic                         tile_done_o,
    output logic                         bw_item_valid_o,
    input  logic                         bw_item_ready_i,
    output bw_item_t                     bw_item_o
);

  `include "scp_assert.svh"

  localparam int unsigned Lanes = 2;
  localparam int unsigned GroupsPerHalf = 64;
  localparam int unsigned BufWords = 2 * GroupsPerHalf;
  localparam int unsigned BufAddrW = $clog2(BufWords);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  // Ping-pong halves, each with the header of its block
  logic [1:0] half_busy_q;
  block_hdr_t [1:0] half_hdr_q;
  logic [1:0][GroupsPerHalf-1:0] group_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_hdr_q <= '0;
    end else if (open_i) begin
      half_hdr_q[open_half_i] <= open_hdr_i;
    end
  end

  assign half_busy_o = half_busy_q;

  // Note each half's nonzero coefficients. The transform-skip flag is written
  // only for a block that has one, and a transform-skip level never
  // reconstructs to zero, because its step is at least 1. A lossless frame
  // writes the flag on every block, so that its output can be coded again.
  logic [1:0] half_nonzero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_nonzero_q <= '0;
    end else begin
      if (open_i) begin
        half_nonzero_q[open_half_i] <= 1'b0;
      end
      if (valid_i && ((tag_i.en[0] && coef_i[0] != '0) || (tag_i.en[1] && coef_i[1] != '0))) begin
        half_nonzero_q[tag_i.half] <= 1'b1;
      end
    end
  end

  // Group assembly into the raster buffer
  logic asm_valid_q;
  logic [2:0] asm_gx_q, asm_gy_q;
  logic asm_half_q;
  logic [GROUP_WORD_W-1:0] asm_word_q;

  logic new_group;
  logic flush_group;
  logic buf_we;
  logic [BufAddrW-1:0] buf_waddr;
  logic [GROUP_WORD_W-1:0] buf_wdata;
  logic [GROUP_WORD_W-1:0] asm_base;

  // Queue of committed halves waiting for write-out, in block order
  logic [1:0] queue_valid_q;
  logic [1:0] queue_half_q;
  logic tile_end_q;
  logic out_done;
  logic out_half;

  always_comb begin
    new_group = valid_i && (|tag_i.en) &&
        (!asm_valid_q || asm_gx_q != tag_i.slot[0].gx || asm_gy_q != tag_i.slot[0].gy ||
         asm_half_q != tag_i.half);
    flush_group = asm_valid_q && (new_group || (valid_i && tag_i.commit));
    buf_we = flush_group;
    buf_waddr = {asm_half_q, asm_gy_q, asm_gx_q};
    buf_wdata = asm_word_q;
    asm_base = new_group ? '0 : asm_word_q;
    for (int i = 0; i < Lanes; i++) begin
      if (valid_i && tag_i.en[i]) begin
        asm_base[COEF_W*tag_i.slot[i].pos+:COEF_W] = coef_i[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_valid_q <= 1'b0;
      asm_gx_q <= '0;
      asm_gy_q <= '0;
      asm_half_q <= 1'b0;
      asm_word_q <= '0;
    end else if (valid_i) begin
      if (tag_i.commit || tag_i.drop) begin
        asm_valid_q <= 1'b0;
      end else if (|tag_i.en) begin
        asm_valid_q <= 1'b1;
        asm_gx_q <= tag_i.slot[0].gx;
        asm_gy_q <= tag_i.slot[0].gy;
        asm_half_q <= tag_i.half;
        asm_word_q <= asm_base;
      end
    end
  end

  // Clear group valid bits at block start, so untouched groups read as zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
    end else begin
      if (open_i) begin
        group_valid_q[open_half_i] <= '0;
      end
      if (buf_we) begin
        group_valid_q[asm_half_q][{asm_gy_q, asm_gx_q}] <= 1'b1;
      end
    end
  end

  // Half ownership and the write-out queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_busy_q <= '0;
      queue_valid_q <= '0;
      queue_half_q <= '0;
      tile_end_q <= 1'b0;
    end else begin
      if (open_i) begin
        half_busy_q[open_half_i] <= 1'b1;
      end
      if (valid_i && tag_i.drop) begin
        half_busy_q[tag_i.half] <= 1'b0;
      end
      if (out_done) begin
        half_busy_q[out_half] <= 1'b0;
      end

      // Pop the head when its write-out ends, push a commit at the tail
      if (out_done) begin
        queue_valid_q <= {1'b0, queue_valid_q[1]};
        queue_half_q  <= {1'b0, queue_half_q[1]};
      end
      if (valid_i && tag_i.commit) begin
        if (out_done) begin
          queue_valid_q[queue_valid_q[1]] <= 1'b1;
          queue_half_q[queue_valid_q[1]]  <= tag_i.half;
        end else begin
          queue_valid_q[queue_valid_q[0]] <= 1'b1;
          queue_half_q[queue_valid_q[0]]  <= tag_i.half;
        end
      end

      if (valid_i && tag_i.tile_end) begin
        tile_end_q <= 1'b1;
      end else if (tile_done_o) begin
        tile_end_q <= 1'b0;
      end
    end
  end

  // Raster buffer
  logic buf_re;
  logic [BufAddrW-1:0] buf_raddr;
  logic [GROUP_WORD_W-1:0] buf_rdata;

  scp_ram_1r1w #(
      .DEPTH(BufWords),
      .WIDTH(GROUP_WORD_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (buf_we),
      .waddr_i(buf_waddr),
      .wdata_i(buf_wdata),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // Write out the header, then stored rows in raster order
  typedef enum logic [1:0] {
    OutIdle,
    OutRows,
    OutEnd,
    OutWait
  } out_state_e;

  out_state_e out_state_q;
  logic [POS_W-1:0] out_y_q;
  logic [2:0] out_gx_q;
  logic issue;
  logic issue_hdr;
  logic issue_end;
  logic issue_last;
  logic [2:0] width_groups_last;
  logic [POS_W-1:0] height_last;
  block_hdr_t out_hdr;

  // Items in flight through the buffer read
  logic rd_valid_q;
  logic rd_hdr_q;
  logic rd_end_q;
  logic rd_group_valid_q;
  logic [1:0] rd_row_q;
  logic [63:0] rd_raw_q;

  logic fifo_in_valid;
  logic fifo_in_ready;
  bw_item_t fifo_in;
  logic [OutCountW-1:0] fifo_count;

  assign out_half = queue_half_q[0];
  assign out_hdr = half_hdr_q[out_half];
  assign width_groups_last = 3'(((5'd1 << ((out_hdr.log2w > 3'd5) ? 3'd5 : out_hdr.log2w)) >> 2) - 5'd1);
  assign height_last = POS_W'((6'd1 << ((out_hdr.log2h > 3'd5) ? 3'd5 : out_hdr.log2h)) - 6'd1);

  // Keep room for every item already issued
  logic room;
  assign room = (32'(fifo_count) + 32'(rd_valid_q)) < OutDepth - 1;

  always_comb begin
    issue = 1'b0;
    issue_hdr = 1'b0;
    issue_end = 1'b0;
    issue_last = 1'b0;
    out_done = 1'b0;
    buf_re = 1'b0;
    buf_raddr = {out_half, out_y_q[POS_W-1:2], out_gx_q};
    case (out_state_q)
      OutIdle: begin
        if (room && queue_valid_q[0]) begin
          issue = 1'b1;
          issue_hdr = 1'b1;
        end else if (room && tile_end_q && !queue_valid_q[0] && !valid_i && !asm_valid_q) begin
          issue = 1'b1;
          issue_end = 1'b1;
        end
      end
      OutRows: begin
        if (room) begin
          issue = 1'b1;
          buf_re = group_valid_q[out_half][{out_y_q[POS_W-1:2], out_gx_q}];
          issue_last = (out_y_q == height_last) && (out_gx_q == width_groups_last);
          out_done = issue_last;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q <= OutIdle;
      out_y_q <= '0;
      out_gx_q <= '0;
    end else begin
      case (out_state_q)
        OutIdle: begin
          out_y_q  <= '0;
          out_gx_q <= '0;
          if (issue_hdr) begin
            out_state_q <= OutRows;
          end else if (issue_end) begin
            out_state_q <= OutWait;
          end
        end
        OutRows: begin
          if (issue) begin
            if (issue_last) begin
              out_state_q <= OutIdle;
            end else if (out_gx_q == width_groups_last) begin
              out_gx_q <= '0;
              out_y_q  <= out_y_q + 1'b1;
            end else begin
              out_gx_q <= out_gx_q + 1'b1;
            end
          end
        end
        OutWait: begin
          if (tile_done_o) begin
            out_state_q <= OutIdle;
          end
        end
        default: out_state_q <= OutIdle;
      endcase
    end
  end

  // Read the group word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_hdr_q <= 1'b0;
      rd_end_q <= 1'b0;
      rd_group_valid_q <= 1'b0;
      rd_row_q <= '0;
      rd_raw_q <= '0;
    end else begin
      rd_valid_q <= issue;
      rd_hdr_q <= issue_hdr;
      rd_end_q <= issue_end;
      rd_group_valid_q <= buf_re;
      rd_row_q <= out_y_q[1:0];
      rd_raw_q <= {
        16'd0,
        5'd0,
        out_hdr.stored,
        6'd0,
        lossless_i || (out_hdr.ts && half_nonzero_q[out_half]),
        out_hdr.row_start,
        6'd0,
        out_hdr.comp,
        5'd0,
        out_hdr.log2h,
        5'd0,
        out_hdr.log2w
      };
    end
  end

  always_comb begin
    fifo_in_valid = rd_valid_q;
    fifo_in.kind  = rd_hdr_q ? BW_ITEM_HEADER : rd_end_q ? BW_ITEM_END : BW_ITEM_DATA;
    if (rd_hdr_q) begin
      fifo_in.data = rd_raw_q;
    end else if (rd_group_valid_q) begin
      fifo_in.data = buf_rdata[64*rd_row_q+:64];
    end else begin
      fifo_in.data = '0;
    end
  end

  scp_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(bw_item_t))
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(bw_item_valid_o),
      .out_ready_i(bw_item_ready_i),
      .out_data_o (bw_item_o),
      .count_o    (fifo_count)
  );

  assign tile_done_o = bw_item_valid_o && bw_item_ready_i && (bw_item_o.kind == BW_ITEM_END);

  `SCP_ASSERT(fifo_never_full, fifo_in_valid |-> fifo_in_ready)
  `SCP_ASSERT(queue_bound, !(valid_i && tag_i.commit && queue_valid_q == 2'b11 && !out_done))
  `SCP_ASSERT(open_free_half, open_i |-> !half_busy_q[open_half_i])
  `SCP_ASSERT_HANDSHAKE(bw_item_hs, bw_item_valid_o, bw_item_ready_i, bw_item_o)
  `SCP_ASSERT_KNOWN(bw_item_known, bw_item_valid_o ? bw_item_o : '0)
  `SCP_COVER(both_halves_busy, half_busy_q == 2'b11)
  `SCP_ASSERT(nonzero_after_open, open_i && valid_i && |tag_i.en |-> tag_i.half != open_half_i)
  `SCP_COVER(ts_zero_cleared, issue_hdr && out_hdr.ts && !half_nonzero_q[out_half])

endmodule
