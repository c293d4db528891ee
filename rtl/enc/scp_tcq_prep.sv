// Coded-group search at block start

module scp_tcq_prep
  import scp_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         tile_start_i,
    input  logic       [            4:0] bit_depth_i,
    input  logic       [       QP_W-1:0] qp_i,
    input  logic                         block_ready_i,
    input  block_hdr_t                   block_hdr_i,
    input  logic       [ MAP_ADDR_W-1:0] block_base_i,
    input  logic                         block_last_i,
    output logic                         block_take_o,
    input  logic                         map_we_i,
    input  logic       [ MAP_ADDR_W-1:0] map_waddr_i,
    input  logic       [POOL_ADDR_W-1:0] map_wdata_i,
    output logic                         free_valid_o,
    output logic       [POOL_ADDR_W-1:0] free_word_o,
    output logic                         max_re_o,
    output logic       [POOL_ADDR_W-1:0] max_raddr_o,
    input  logic       [           31:0] max_rdata_i,
    output logic                         busy_o,
    output logic                         rec_valid_o,
    output logic                         rec_done_o,
    output logic                         flags_live_o,
    output logic                         flags_final_o,
    input  logic                         rec_take_i,
    output block_hdr_t                   rec_hdr_o,
    output logic       [ MAP_ADDR_W-1:0] rec_base_o,
    output logic       [POOL_ADDR_W-1:0] rec_word_o,
    output logic                         rec_last_o,
    output logic       [ MAX_GROUPS-1:0] rec_flags_o,
    output logic                         rec_cbf_o,
    output logic       [GROUP_IDX_W-1:0] rec_group_o,
    output logic       [GROUP_IDX_W-1:0] rec_top_o,
    output logic       [            2:0] rec_group_x_o,
    output logic       [            2:0] rec_group_y_o,
    output logic       [           14:0] rec_qs_o,
    output logic       [            5:0] rec_shift9_o
);

  `include "scp_assert.svh"

  typedef struct packed {
    logic [GROUP_IDX_W-1:0] group;
    logic [2:0]             x;
    logic [2:0]             y;
    logic                   last;
    logic [POOL_ADDR_W-1:0] word;
  } walk_tag_t;

  localparam int unsigned TagW = $bits(walk_tag_t);

  // Step sizes of the quantizer, round(2^20 / a)
  function automatic logic [14:0] step_size(input logic gamma, input logic [2:0] phase);
    logic [14:0] size;
    unique case ({
      gamma, phase
    })
      4'b0_000: size = 15'd26214;
      4'b0_001: size = 15'd23302;
      4'b0_010: size = 15'd20560;
      4'b0_011: size = 15'd18396;
      4'b0_100: size = 15'd16384;
      4'b0_101: size = 15'd14564;
      4'b1_000: size = 15'd18396;
      4'b1_001: size = 15'd16384;
      4'b1_010: size = 15'd14564;
      4'b1_011: size = 15'd13107;
      4'b1_100: size = 15'd11651;
      4'b1_101: size = 15'd10280;
      default:  size = 15'd16384;
    endcase
    return size;
  endfunction

  function automatic logic [3:0] qp_period(input logic [QP_W-1:0] qp);
    logic [3:0] period;
    period = '0;
    for (int i = 1; i <= 10; i++) begin
      if (qp >= QP_W'(6 * i)) begin
        period = 4'(i);
      end
    end
    return period;
  endfunction

  // Per-block scaler parameters
  logic [ 3:0] period;
  logic [ 2:0] phase;
  logic [ 3:0] size_sum;
  logic [ 2:0] beta;
  logic        gamma;
  logic [14:0] qs;
  logic [ 5:0] shift9;
  logic        floor_qp;
  logic [ 3:0] ts_period;
  logic [ 2:0] ts_phase;
  logic [14:0] ts_qs;
  logic [ 5:0] ts_shift9;

  assign period = qp_period(qp_i);
  assign phase = 3'(qp_i - QP_W'(6 * period));
  assign size_sum = {1'b0, block_hdr_i.log2w} + {1'b0, block_hdr_i.log2h};
  assign beta = 3'((size_sum + 4'd1) >> 1);
  assign gamma = size_sum[0];
  assign qs = step_size(gamma, phase);
  assign shift9 = 6'(7'd32 + 7'(period) - 7'(bit_depth_i) - 7'(beta));

  // Scale transform-skip blocks with the flat weight, gamma 0 and shift 26 + p, from the QP
  // raised to the floor
  assign floor_qp = (qp_i < QP_W'(TS_QP_FLOOR));
  assign ts_period = floor_qp ? 4'(TS_QP_FLOOR / 6) : period;
  assign ts_phase = floor_qp ? 3'(TS_QP_FLOOR % 6) : phase;
  assign ts_qs = step_size(1'b0, ts_phase);
  assign ts_shift9 = 6'(6'd17 + 6'(ts_period));

  // Walk state
  logic                        walk_q;
  logic      [GROUP_IDX_W-1:0] walk_group_q;
  logic      [            2:0] walk_x_q;
  logic      [            2:0] walk_y_q;
  logic      [            1:0] width_log_q;
  logic      [            1:0] height_log_q;
  logic      [            2:0] step_x;
  logic      [            2:0] step_y;
  logic                        map_valid_q;
  walk_tag_t                   map_tag_q;
  logic                        read_valid_q;
  walk_tag_t                   read_tag_q;
  logic                        pending_q;
  logic                        found_q;
  logic                        rec_valid_q;
  logic                        taken_q;
  logic                        tail_q;
  logic                        seen_q;
  logic      [GROUP_IDX_W-1:0] top_q;
  logic      [            1:0] width_log_in;
  logic      [            1:0] height_log_in;
  logic                        start;

  assign width_log_in = (block_hdr_i.log2w > 3'd5) ? 2'd3 : 2'(block_hdr_i.log2w - 3'd2);
  assign height_log_in = (block_hdr_i.log2h > 3'd5) ? 2'd3 : 2'(block_hdr_i.log2h - 3'd2);
  assign start = block_ready_i && !walk_q && !pending_q && !rec_valid_q;
  assign block_take_o = start;

  scp_tcq_scan_step u_step (
      .width_log_i (width_log_q),
      .height_log_i(height_log_q),
      .x_i         (walk_x_q),
      .y_i         (walk_y_q),
      .x_o         (step_x),
      .y_o         (step_y)
  );

  // Walk the groups from the end of the scan
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q       <= 1'b0;
      walk_group_q <= '0;
      walk_x_q     <= '0;
      walk_y_q     <= '0;
      width_log_q  <= '0;
      height_log_q <= '0;
    end else if (tile_start_i) begin
      walk_q <= 1'b0;
    end else if (start) begin
      walk_q <= 1'b1;
      walk_group_q <= GROUP_IDX_W'((7'd1 << ({1'b0, width_log_in} + {1'b0, height_log_in})) - 7'd1);
      walk_x_q <= 3'((4'd1 << width_log_in) - 4'd1);
      walk_y_q <= 3'((4'd1 << height_log_in) - 4'd1);
      width_log_q <= width_log_in;
      height_log_q <= height_log_in;
    end else if (walk_q) begin
      walk_group_q <= walk_group_q - 1'b1;
      walk_x_q     <= step_x;
      walk_y_q     <= step_y;
      if (walk_group_q == '0) begin
        walk_q <= 1'b0;
      end
    end
  end

  // Find each group's pool word in the map, then read its maximum
  logic [ MAP_ADDR_W-1:0] map_addr;
  logic [POOL_ADDR_W-1:0] map_word;

  assign map_addr = rec_base_o + MAP_ADDR_W'({walk_y_q, 3'b000} >> (2'd3 - width_log_q))
      + MAP_ADDR_W'(walk_x_q);

  scp_tcq_map u_map (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (map_we_i),
      .waddr_i(map_waddr_i),
      .wdata_i(map_wdata_i),
      .raddr_i(map_addr),
      .rdata_o(map_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q  <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      map_valid_q  <= walk_q && !tile_start_i;
      read_valid_q <= map_valid_q && !tile_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    map_tag_q.group <= walk_group_q;
    map_tag_q.x     <= walk_x_q;
    map_tag_q.y     <= walk_y_q;
    map_tag_q.last  <= (walk_group_q == '0);
    map_tag_q.word  <= map_word;
    read_tag_q      <= map_tag_q;
  end

  assign max_re_o = map_valid_q;
  assign max_raddr_o = map_tag_q.word;

  // Compare each maximum with the block's threshold
  logic             flag_valid;
  logic             flag_nonzero;
  walk_tag_t        flag_tag;
  logic      [15:0] unused_level_abs;
  logic      [ 9:0] unused_residual;

  scp_tcq_scaler #(
      .SIDE_W(TagW)
  ) u_scaler (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (read_valid_q),
      .scaled_i   (max_rdata_i),
      .qs_i       (rec_qs_o),
      .shift9_i   (rec_shift9_o),
      .neg_i      (1'b0),
      .side_i     (read_tag_q),
      .valid_o    (flag_valid),
      .level_abs_o(unused_level_abs),
      .residual_o (unused_residual),
      .nonzero_o  (flag_nonzero),
      .side_o     (flag_tag)
  );

  // Collect flags and the first coded group in coding order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= 1'b0;
      found_q       <= 1'b0;
      rec_valid_q   <= 1'b0;
      taken_q       <= 1'b0;
      tail_q        <= 1'b0;
      seen_q        <= 1'b0;
      top_q         <= '0;
      rec_flags_o   <= '0;
      rec_group_o   <= '0;
      rec_group_x_o <= '0;
      rec_group_y_o <= '0;
      rec_hdr_o     <= '0;
      rec_base_o    <= '0;
      rec_word_o    <= '0;
      rec_last_o    <= 1'b0;
      rec_qs_o      <= '0;
      rec_shift9_o  <= '0;
    end else if (tile_start_i) begin
      pending_q   <= 1'b0;
      rec_valid_q <= 1'b0;
      taken_q     <= 1'b0;
      tail_q      <= 1'b0;
    end else begin
      tail_q <= 1'b0;
      if (start) begin
        pending_q     <= 1'b1;
        found_q       <= 1'b0;
        taken_q       <= 1'b0;
        seen_q        <= 1'b0;
        top_q         <= '0;
        rec_flags_o   <= '0;
        rec_group_o   <= '0;
        rec_group_x_o <= '0;
        rec_group_y_o <= '0;
        rec_hdr_o     <= block_hdr_i;
        rec_base_o    <= block_base_i;
        rec_last_o    <= block_last_i;
        rec_qs_o      <= block_hdr_i.ts ? ts_qs : qs;
        rec_shift9_o  <= block_hdr_i.ts ? ts_shift9 : shift9;
      end
      if (flag_valid && pending_q) begin
        seen_q <= 1'b1;
        rec_flags_o[flag_tag.group] <= flag_nonzero;
        if (flag_nonzero && !found_q) begin
          found_q    <= 1'b1;
          top_q      <= flag_tag.group;
          rec_word_o <= flag_tag.word;
        end
        // A transform-skip block starts at its last group, coded or not
        if (rec_hdr_o.ts ? !seen_q : (flag_nonzero && !found_q)) begin
          rec_group_o   <= flag_tag.group;
          rec_group_x_o <= flag_tag.x;
          rec_group_y_o <= flag_tag.y;
        end
        if (flag_tag.last) begin
          pending_q   <= 1'b0;
          rec_valid_q <= !(taken_q || rec_take_i);
          tail_q      <= taken_q || rec_take_i;
        end
      end
      if (rec_take_i && pending_q) begin
        taken_q <= 1'b1;
      end
      if (rec_take_i && !pending_q) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  // Free the words of the groups ahead of the first coded one, which the
  // quantizer never reads
  assign free_valid_o = flag_valid && pending_q && !flag_nonzero && !found_q;
  assign free_word_o = flag_tag.word;

  // Offer a coded block as soon as its last coded group is known. The walk
  // runs ahead of the quantizer from there, and the remaining flags follow.
  assign rec_valid_o = rec_valid_q || (pending_q && found_q && !taken_q);
  assign rec_done_o = rec_valid_q;
  assign flags_live_o = (pending_q && taken_q) || tail_q;
  assign flags_final_o = tail_q;
  assign rec_cbf_o = found_q;
  assign rec_top_o = top_q;
  assign busy_o = walk_q || pending_q;

  `SCP_ASSERT(take_valid, rec_take_i |-> rec_valid_o)
  `SCP_ASSERT(early_take_coded, rec_take_i && pending_q |-> found_q)
  `SCP_ASSERT(ts_take_seen, rec_take_i && rec_hdr_o.ts |-> seen_q)
  `SCP_ASSERT(ts_start_last, rec_valid_o && rec_hdr_o.ts |-> rec_group_o >= rec_top_o)
  `SCP_ASSERT(ts_shape, start && block_hdr_i.ts |-> ts_shape_ok(
                        block_hdr_i.log2w, block_hdr_i.log2h))
  `SCP_ASSERT(flag_in_block, flag_valid |-> pending_q)
  `SCP_ASSERT(shift_in_range, start |-> (shift9 >= 6'd10 && shift9 <= 6'd32))
  `SCP_ASSERT(map_entry_written, walk_q && map_we_i |-> map_addr != map_waddr_i)
  `SCP_COVER(empty_block, rec_valid_q && !found_q)
  `SCP_COVER(early_take, rec_take_i && pending_q)
  `SCP_COVER(skipped_group_freed, free_valid_o)
  `SCP_COVER(ts_floor, start && block_hdr_i.ts && floor_qp)
  `SCP_COVER(ts_empty, rec_valid_q && rec_hdr_o.ts && !found_q)
  `SCP_COVER(ts_early_take, rec_take_i && pending_q && rec_hdr_o.ts)

endmodule
