// Quantizer block intake and group maxima

module scp_tcq_ingest
  import scp_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            tile_start_i,
    input  logic                                                            lossless_i,
    input  logic         [            2:0][            7:0][8*WEIGHT_W-1:0] weights_i,
    input  logic                                                            rd_item_valid_i,
    output logic                                                            rd_item_ready_o,
    input  rd_item_t                                                        rd_item_i,
    input  logic         [            1:0]                                  free_valid_i,
    input  logic         [            1:0][POOL_ADDR_W-1:0]                 free_word_i,
    output logic                                                            map_we_o,
    output logic         [ MAP_ADDR_W-1:0]                                  map_waddr_o,
    output logic         [POOL_ADDR_W-1:0]                                  map_wdata_o,
    output logic                                                            row_we_o,
    output logic         [            1:0]                                  row_bank_o,
    output logic         [POOL_ADDR_W-1:0]                                  row_addr_o,
    output logic         [ ROW_WORD_W-1:0]                                  row_data_o,
    output logic                                                            max_we_o,
    output logic         [POOL_ADDR_W-1:0]                                  max_waddr_o,
    output logic         [           31:0]                                  max_wdata_o,
    output logic                                                            block_valid_o,
    output block_hdr_t                                                      block_hdr_o,
    output logic         [ MAP_ADDR_W-1:0]                                  block_base_o,
    input  logic                                                            block_pop_i,
    output logic         [ MAP_ADDR_W-1:0]                                  map_head_o,
    output logic                                                            alloc_o,
    output logic         [           31:0]                                  landed_o,
    output logic                                                            done_o,
    output logic                                                            end_ok_o,
    output tile_status_t                                                    status_o
);

  `include "scp_assert.svh"

  localparam int unsigned QueuePtrW = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    logic [1:0]             bank;
    logic [POOL_ADDR_W-1:0] addr;
    logic [2:0]             column;
    logic [4:0]             row;
    logic                   group_end;
    logic                   block_end;
    block_hdr_t             hdr;
  } row_tag_t;

  typedef struct packed {
    logic [2:0]             column;
    logic                   group_start;
    logic                   group_end;
    logic                   block_end;
    logic [POOL_ADDR_W-1:0] addr;
  } max_tag_t;

  // Block queue
  block_hdr_t                             queue_hdr_q  [QUEUE_DEPTH];
  logic           [ MAP_ADDR_W-1:0]       queue_base_q [QUEUE_DEPTH];
  logic           [    QueuePtrW:0]       queue_wr_q;
  logic           [    QueuePtrW:0]       queue_rd_q;
  logic                                   queue_full;

  // Free pool words and the group map
  logic           [ POOL_WORDS-1:0]       free_q;
  logic                                   free_any;
  logic           [ MAP_ADDR_W-1:0]       map_head_q;
  logic                                   map_we_q;
  logic           [ MAP_ADDR_W-1:0]       map_waddr_q;
  logic           [POOL_ADDR_W-1:0]       map_wdata_q;
  logic           [POOL_ADDR_W-1:0]       column_word_q[          8];
  logic                                   alloc;
  logic           [POOL_ADDR_W-1:0]       alloc_word;
  logic           [POOL_ADDR_W-1:0]       row_word;

  // Intake state
  logic                                   open_q;
  logic                                   in_block_q;
  block_hdr_t                             hdr_q;
  logic           [            1:0]       width_log_q;
  logic           [            2:0]       column_q;
  logic           [            4:0]       row_q;
  logic           [            8:0]       items_left_q;
  logic           [           31:0]       landed_q;
  logic                                   term_q;
  logic                                   end_ok_q;
  tile_status_t                           status_q;

  // The reserved half-word of a header is checked by the DMA, not here
  /* verilator lint_off UNUSEDSIGNAL */
  block_hdr_raw_t                         raw;
  /* verilator lint_on UNUSEDSIGNAL */
  block_hdr_t                             hdr_in;
  logic           [            1:0]       width_log_in;
  logic                                   take;
  logic                                   take_header;
  logic                                   take_data;
  logic                                   take_end;
  logic                                   take_error;

  // Pipeline registers
  logic                                   r1_valid_q;
  row_tag_t                               r1_tag_q;
  logic           [ ROW_WORD_W-1:0]       r1_data_q;
  logic                                   r2_valid_q;
  max_tag_t                               r2_tag_q;
  logic           [            3:0][16:0] r2_recip_q;
  logic           [            3:0][15:0] r2_abs_q;
  logic                                   r3_valid_q;
  max_tag_t                               r3_tag_q;
  logic           [            3:0][31:0] r3_scaled_q;
  logic                                   r4_valid_q;
  max_tag_t                               r4_tag_q;
  logic           [            1:0][31:0] r4_pair_q;
  logic           [            7:0][31:0] running_q;

  // Decode the header word
  assign raw = block_hdr_raw_t'(rd_item_i.data);
  assign hdr_in.log2w = raw.log2w[2:0];
  assign hdr_in.log2h = raw.log2h[2:0];
  assign hdr_in.comp = comp_e'(raw.comp[1:0]);
  // Take every block of a lossless frame as transform skip, as the header check already demands
  assign hdr_in.ts = raw.flags[HDR_FLAG_TS] || lossless_i;
  assign hdr_in.row_start = raw.flags[HDR_FLAG_ROW_START];
  assign hdr_in.stored = raw.stored[10:0];
  assign width_log_in = (raw.log2w[2:0] > 3'd5) ? 2'd3 : 2'(raw.log2w[2:0] - 3'd2);

  assign queue_full = (queue_wr_q[QueuePtrW] != queue_rd_q[QueuePtrW])
      && (queue_wr_q[QueuePtrW-1:0] == queue_rd_q[QueuePtrW-1:0]);
  assign free_any = |free_q;

  // Accept items from state alone. Inside a block the next item is data, and
  // the first row of a group needs a free pool word; between blocks it is a
  // header, which needs a queue entry. Pool space is taken group by group.
  assign rd_item_ready_o = open_q && (in_block_q ? ((row_q[1:0] != 2'd0) || free_any)
      : !queue_full);

  assign take = rd_item_valid_i && rd_item_ready_o;
  assign take_header = take && (rd_item_i.kind == RD_ITEM_HEADER);
  assign take_data = take && (rd_item_i.kind == RD_ITEM_DATA) && in_block_q;
  assign take_end = take && (rd_item_i.kind == RD_ITEM_END);
  assign take_error = take && (rd_item_i.kind inside {RD_ITEM_RERR, RD_ITEM_BADHDR, RD_ITEM_DIRERR});

  // Track the open block and the tile end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      in_block_q   <= 1'b0;
      hdr_q        <= '0;
      width_log_q  <= '0;
      column_q     <= '0;
      row_q        <= '0;
      items_left_q <= '0;
      term_q       <= 1'b0;
      end_ok_q     <= 1'b0;
      status_q     <= '0;
    end else if (tile_start_i) begin
      open_q     <= 1'b1;
      in_block_q <= 1'b0;
      term_q     <= 1'b0;
      end_ok_q   <= 1'b0;
      status_q   <= '0;
    end else begin
      if (take_header) begin
        in_block_q   <= 1'b1;
        hdr_q        <= hdr_in;
        width_log_q  <= width_log_in;
        column_q     <= '0;
        row_q        <= '0;
        items_left_q <= 9'(hdr_in.stored >> 2);
      end
      if (take_data) begin
        items_left_q <= items_left_q - 9'd1;
        if (items_left_q == 9'd1) begin
          in_block_q <= 1'b0;
        end
        if (column_q == 3'((4'd1 << width_log_q) - 4'd1)) begin
          column_q <= '0;
          row_q    <= row_q + 5'd1;
        end else begin
          column_q <= column_q + 3'd1;
        end
      end
      if (take_end || take_error) begin
        open_q   <= 1'b0;
        term_q   <= 1'b1;
        end_ok_q <= take_end && !in_block_q;
      end
      if (take_error) begin
        status_q[TS_READ_ERR]   <= (rd_item_i.kind == RD_ITEM_RERR);
        status_q[TS_BAD_HEADER] <= (rd_item_i.kind == RD_ITEM_BADHDR);
        status_q[TS_DIR_ERR]    <= (rd_item_i.kind == RD_ITEM_DIRERR);
      end
      // An end item inside a block is a directory fault, reported as one
      if (take_end && in_block_q) begin
        status_q[TS_DIR_ERR] <= 1'b1;
      end
    end
  end

  // Take a pool word for the first row of every group. Groups of a block are
  // met in raster order, so group g of a block is map entry base + g.
  assign alloc = take_data && (row_q[1:0] == 2'd0);

  // Take the lowest free word
  always_comb begin
    alloc_word = '0;
    for (int w = POOL_WORDS - 1; w >= 0; w--) begin
      if (free_q[w]) begin
        alloc_word = POOL_ADDR_W'(w);
      end
    end
  end
  assign row_word = (row_q[1:0] == 2'd0) ? alloc_word : column_word_q[column_q];

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      column_word_q[column_q] <= alloc_word;
    end
  end

  // Send each map entry to the copies in the group walk and the quantizer. They
  // hold the map beside their own lookups, so that no lookup crosses this part,
  // and they write it a cycle late. A block's groups are looked up only after
  // the block has landed, several cycles after its last entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_we_q    <= 1'b0;
      map_waddr_q <= '0;
      map_wdata_q <= '0;
    end else begin
      map_we_q <= alloc;
      if (alloc) begin
        map_waddr_q <= map_head_q;
        map_wdata_q <= alloc_word;
      end
    end
  end

  assign map_we_o    = map_we_q;
  assign map_waddr_o = map_waddr_q;
  assign map_wdata_o = map_wdata_q;

  // Mark taken words, and return freed ones, up to two a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q     <= '0;
      map_head_q <= '0;
    end else if (tile_start_i) begin
      free_q     <= '1;
      map_head_q <= '0;
    end else begin
      if (alloc) begin
        free_q[alloc_word] <= 1'b0;
        map_head_q         <= map_head_q + 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (free_valid_i[k]) begin
          free_q[free_word_i[k]] <= 1'b1;
        end
      end
    end
  end

  assign map_head_o = map_head_q;
  assign alloc_o = alloc;

  // Block queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
    end else if (tile_start_i) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
    end else begin
      if (take_header) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (block_pop_i) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_header) begin
      queue_hdr_q[queue_wr_q[QueuePtrW-1:0]]  <= hdr_in;
      queue_base_q[queue_wr_q[QueuePtrW-1:0]] <= map_head_q;
    end
  end

  assign block_valid_o = (queue_wr_q != queue_rd_q);
  assign block_hdr_o   = queue_hdr_q[queue_rd_q[QueuePtrW-1:0]];
  assign block_base_o  = queue_base_q[queue_rd_q[QueuePtrW-1:0]];

  // Register the row and its place in the pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= take_data && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_data) begin
      r1_data_q <= rd_item_i.data;
      r1_tag_q.bank <= row_q[1:0];
      r1_tag_q.addr <= row_word;
      r1_tag_q.column <= column_q;
      r1_tag_q.row <= row_q;
      r1_tag_q.group_end <= (row_q[1:0] == 2'd3);
      r1_tag_q.block_end <= (items_left_q == 9'd1);
      r1_tag_q.hdr <= hdr_q;
    end
  end

  // Write the row into its bank
  assign row_we_o   = r1_valid_q;
  assign row_bank_o = r1_tag_q.bank;
  assign row_addr_o = r1_tag_q.addr;
  assign row_data_o = r1_data_q;

  // Look up the weight reciprocal of each coefficient
  logic [2:0] weight_row;
  logic [7:0][8*WEIGHT_W-1:0] matrix;

  // Select the component's matrix, component 3 never passes the header check
  always_comb begin
    unique case (r1_tag_q.hdr.comp)
      COMP_CB: matrix = weights_i[1];
      COMP_CR: matrix = weights_i[2];
      default: matrix = weights_i[0];
    endcase
  end
  logic [3:0][16:0] recip;
  logic [3:0][15:0] magnitude;

  assign weight_row = 3'({r1_tag_q.row, 3'b000} >> r1_tag_q.hdr.log2h);

  for (genvar j = 0; j < 4; j++) begin : gen_recip
    logic [ 2:0] column;
    logic [ 7:0] weight;
    logic [15:0] coef;

    assign column = 3'({r1_tag_q.column, 2'(j), 3'b000} >> r1_tag_q.hdr.log2w);
    assign weight = matrix[weight_row][column*8+:8];
    assign coef = r1_data_q[j*COEF_W+:COEF_W];
    assign magnitude[j] = coef[15] ? 16'(-coef) : coef;

    scp_tcq_recip_rom u_recip_rom (
        .weight_i(weight),
        .recip_o (recip[j])
    );
  end

  // Take the flat weight's reciprocal for a transform-skip block
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < 4; j++) begin
      r2_recip_q[j] <= r1_tag_q.hdr.ts ? 17'd4096 : recip[j];
    end
    r2_abs_q             <= magnitude;
    r2_tag_q.column      <= r1_tag_q.column;
    r2_tag_q.group_start <= (r1_tag_q.row[1:0] == 2'd0);
    r2_tag_q.group_end   <= r1_tag_q.group_end;
    r2_tag_q.block_end   <= r1_tag_q.block_end;
    r2_tag_q.addr        <= r1_tag_q.addr;
  end

  // Scale by the reciprocal
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < 4; j++) begin
      r3_scaled_q[j] <= 32'(r2_abs_q[j] * r2_recip_q[j]);
    end
    r3_tag_q <= r2_tag_q;
  end

  // Reduce the row to two candidates
  always_ff @(posedge clk_i) begin
    r4_pair_q[0] <= (r3_scaled_q[0] > r3_scaled_q[1]) ? r3_scaled_q[0] : r3_scaled_q[1];
    r4_pair_q[1] <= (r3_scaled_q[2] > r3_scaled_q[3]) ? r3_scaled_q[2] : r3_scaled_q[3];
    r4_tag_q     <= r3_tag_q;
  end

  // Merge with the rows before it in the group
  logic [31:0] row_max;
  logic [31:0] group_max;

  assign row_max = (r4_pair_q[0] > r4_pair_q[1]) ? r4_pair_q[0] : r4_pair_q[1];
  assign group_max = (!r4_tag_q.group_start && running_q[r4_tag_q.column] > row_max)
      ? running_q[r4_tag_q.column] : row_max;

  always_ff @(posedge clk_i) begin
    if (r4_valid_q) begin
      running_q[r4_tag_q.column] <= group_max;
    end
  end

  assign max_we_o = r4_valid_q && r4_tag_q.group_end;
  assign max_waddr_o = r4_tag_q.addr;
  assign max_wdata_o = group_max;

  // Valid chain and landed blocks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
      r4_valid_q <= 1'b0;
      landed_q   <= '0;
    end else begin
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
      r4_valid_q <= r3_valid_q;
      if (tile_start_i) begin
        landed_q <= '0;
      end else if (r4_valid_q && r4_tag_q.block_end) begin
        landed_q <= landed_q + 32'd1;
      end
    end
  end

  assign landed_o = landed_q;
  assign done_o   = term_q && !r1_valid_q && !r2_valid_q && !r3_valid_q && !r4_valid_q;
  assign end_ok_o = end_ok_q;
  assign status_o = status_q;

  `SCP_ASSERT_HANDSHAKE(rd_item_hs, rd_item_valid_i, rd_item_ready_o, rd_item_i)
  `SCP_ASSERT(header_in_block, take |-> !(in_block_q && rd_item_i.kind == RD_ITEM_HEADER))
  `SCP_ASSERT(data_in_block, take && rd_item_i.kind == RD_ITEM_DATA |-> in_block_q)
  `SCP_ASSERT(free_taken_0, free_valid_i[0] |-> !free_q[free_word_i[0]])
  `SCP_ASSERT(free_taken_1, free_valid_i[1] |-> !free_q[free_word_i[1]])
  `SCP_ASSERT(alloc_from_free, alloc |-> free_any)
  `SCP_ASSERT(pop_nonempty, block_pop_i |-> block_valid_o)
  `SCP_ASSERT(item_in_tile, rd_item_valid_i |-> open_q)
  `SCP_ASSERT_KNOWN(ready_known, rd_item_ready_o)
  `SCP_COVER(pool_words_out, in_block_q && row_q[1:0] == 2'd0 && !free_any)
  `SCP_COVER(two_frees, free_valid_i == 2'b11)

`ifndef SYNTHESIS
  // Check that every word is taken once and returned once
  logic [POOL_WORDS-1:0] owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else if (tile_start_i) begin
      owned_q <= '0;
    end else begin
      if (alloc) begin
        owned_q[alloc_word] <= 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (free_valid_i[k]) begin
          owned_q[free_word_i[k]] <= 1'b0;
        end
      end
    end
  end

  `SCP_ASSERT(alloc_unowned, alloc |-> !owned_q[alloc_word])
  `SCP_ASSERT(free_owned_0, free_valid_i[0] |-> owned_q[free_word_i[0]])
  `SCP_ASSERT(free_owned_1, free_valid_i[1] |-> owned_q[free_word_i[1]])
  `SCP_ASSERT(free_distinct, free_valid_i == 2'b11 |-> free_word_i[0] != free_word_i[1])
`endif

endmodule
