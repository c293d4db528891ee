// Arithmetic decoder and residual parser

module scp_bacd
  import scp_pkg::*;
  import scp_bacd_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  frame_cfg_t                                  cfg_i,
    input  logic                                        job_valid_i,
    output logic                                        job_ready_o,
    input  tile_job_t                                   job_i,
    output logic                                        rpt_valid_o,
    input  logic                                        rpt_ready_i,
    output tile_report_t                                rpt_o,
    output logic                                        rd_req_valid_o,
    input  logic                                        rd_req_ready_i,
    output rd_req_t                                     rd_req_o,
    input  logic                                        rd_item_valid_i,
    output logic                                        rd_item_ready_o,
    input  rd_item_t                                    rd_item_i,
    output logic                                        rd_abort_o,
    output logic                                        init_start_o,
    input  logic                                        init_done_i,
    output logic         [          1:0]                ctx_rd_en_o,
    output logic         [          1:0][CTX_IDX_W-1:0] ctx_rd_idx_o,
    input  ctx_entry_t   [          1:0]                ctx_rd_entry_i,
    output logic                                        ctx_wr_en_o,
    output logic         [CTX_IDX_W-1:0]                ctx_wr_idx_o,
    output ctx_entry_t                                  ctx_wr_entry_o,
    output logic                                        deq_tile_valid_o,
    output addr_t                                       deq_tile_addr_o,
    output logic                                        deq_valid_o,
    input  logic                                        deq_ready_i,
    output logic                                        deq_hdr_en_o,
    output dec_block_t                                  deq_hdr_o,
    output logic         [          1:0]                deq_lvl_en_o,
    output dec_level_t   [          1:0]                deq_lvl_o,
    output logic                                        deq_commit_o,
    output logic                                        deq_drop_o,
    output logic                                        deq_tile_end_o,
    input  logic                                        deq_tile_done_i,
    input  logic                                        bw_idle_i,
    input  logic                                        bw_err_i,
    output logic         [          2:0]                perf_bins_o,
    output logic                                        perf_eligible_o,
    output logic                                        perf_counted_o
);

  `include "scp_assert.svh"

  // State
  bacd_state_e state_q, state_d;
  tile_job_t job_q;
  logic [RANGE_W-1:0] range_q, range_d;
  logic [RANGE_W-1:0] offset_q, offset_d;
  logic [2:0] bitpos_q, bitpos_d;
  logic [31:0] block_q, block_d;
  logic [31:0] blocks_written_q, blocks_written_d;
  logic [31:0] bytes_written_q, bytes_written_d;
  logic [31:0] coefs_written_q, coefs_written_d;
  logic [31:0] escaped_q, escaped_d;
  tile_status_t status_q, status_d;
  logic [QP_W-1:0] qp_d;
  logic [QP_W-1:0] final_qp_q, final_qp_d;
  logic hdr_sent_q, hdr_sent_d;
  logic deq_done_q, deq_done_d;

  // Block header and last position
  logic [2:0] lw_q;
  logic [2:0] lh_q;
  comp_e comp_q;
  logic [3:0] prefix_q;
  logic [3:0] prefix_x_q;
  logic [POS_W-1:0] last_x_d;
  logic [POS_W-1:0] last_y_d;

  // Walk registers
  logic [2:0] gx_q, gy_q;
  logic [3:0] n_q;
  logic first_group_q;
  logic is_last_q;
  logic [MAX_GROUPS-1:0] cg_q;
  logic [10:0] budget_q;
  logic pass1_done_q;
  logic [1:0] tcq_q;
  logic [2:0] partial_q;
  logic sig_seen_q;
  logic [GroupPos-1:0][15:0] grp_abs_q;
  logic [GroupPos-1:0] gt3_mask_q;
  logic [GroupPos-1:0] nz_mask_q;
  logic [GroupPos-1:0] sign_mask_q;
  field_t field_q, field_d;


  // Output beat
  logic beat;
  logic beat_hdr_en;
  dec_block_t beat_hdr;
  logic [1:0] beat_lvl_en;
  dec_level_t [1:0] beat_lvl;
  logic beat_commit;
  logic beat_drop;
  logic beat_tile_end;
  logic out_free;

  // Bit window and engine
  logic bits_start;
  logic bits_stop;
  logic [3:0] consume;
  logic [15:0] peek;
  logic [7:0] bit_count;
  logic bits_done;
  logic bits_open;
  logic req_done;
  logic read_err;

  scp_bacd_bits u_bits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (bits_start),
      .addr_i         (job_q.src_addr),
      .bytes_i        (job_q.src_bytes),
      .stop_i         (bits_stop),
      .consume_i      (consume),
      .peek_o         (peek),
      .count_o        (bit_count),
      .done_o         (bits_done),
      .open_o         (bits_open),
      .req_done_o     (req_done),
      .rerr_o         (read_err),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_item_valid_i(rd_item_valid_i),
      .rd_item_ready_o(rd_item_ready_o),
      .rd_item_i      (rd_item_i),
      .rd_abort_o     (rd_abort_o)
  );

  ctx_entry_t entry;
  logic ctx_bin;
  logic [RANGE_W-1:0] ctx_range;
  logic [RANGE_W-1:0] ctx_offset;
  logic [3:0] ctx_bits;
  logic [BYPASS_MAX-1:0] byp_bins;
  logic [BYPASS_MAX-1:0][RANGE_W-1:0] byp_offset;
  logic term_bin;
  logic [RANGE_W-1:0] term_range;
  logic [RANGE_W-1:0] term_offset;
  logic [3:0] term_bits;

  scp_bacd_engine u_engine (
      .range_i      (range_q),
      .offset_i     (offset_q),
      .peek_i       (peek),
      .entry_i      (entry),
      .ctx_bin_o    (ctx_bin),
      .ctx_range_o  (ctx_range),
      .ctx_offset_o (ctx_offset),
      .ctx_bits_o   (ctx_bits),
      .byp_bins_o   (byp_bins),
      .byp_offset_o (byp_offset),
      .term_bin_o   (term_bin),
      .term_range_o (term_range),
      .term_offset_o(term_offset),
      .term_bits_o  (term_bits)
  );

  // Block geometry and positions
  logic chroma;
  logic tcq_on_q;
  logic sdh_on_q;
  logic ts_on_q;
  logic lossless_q;
  logic [RICE_W-1:0] rice_k_q;
  logic [2:0] width_log;
  logic [2:0] height_log;
  logic [2:0] wg_last;
  logic [2:0] hg_last;
  logic [10:0] stored;
  logic [3:0] cur_yx;
  logic [3:0] next_n;
  logic [3:0] next_yx;
  logic [POS_W-1:0] cur_x, cur_y, next_x, next_y;
  logic [5:0] cur_diag, next_diag;
  logic group_origin;

  assign chroma = (comp_q != COMP_Y);

  logic copy_open_q;
  logic stop_q;
  logic stop_read_q;

  // Register the quantizer mode, which holds for the whole frame, to keep the frame
  // configuration off the context read path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tcq_on_q   <= 1'b0;
      sdh_on_q   <= 1'b0;
      ts_on_q    <= 1'b0;
      lossless_q <= 1'b0;
      rice_k_q   <= '0;
    end else begin
      tcq_on_q   <= (cfg_i.quant == QUANT_TCQ);
      sdh_on_q   <= (cfg_i.quant == QUANT_SDH);
      ts_on_q    <= cfg_i.ts_en;
      lossless_q <= (cfg_i.quant == QUANT_LOSSLESS);
      rice_k_q   <= cfg_i.rice;
    end
  end
  assign width_log = (lw_q > 3'd5) ? 3'd5 : lw_q;
  assign height_log = (lh_q > 3'd5) ? 3'd5 : lh_q;
  assign wg_last = 3'((4'd1 << (width_log - 3'd2)) - 4'd1);
  assign hg_last = 3'((4'd1 << (height_log - 3'd2)) - 4'd1);
  assign stored = stored_levels(lw_q, lh_q);
  assign cur_yx = scan_pos(n_q);
  assign next_n = (state_q == StGroupFlag) ? 4'd15 : n_q - 4'd1;
  assign next_yx = scan_pos(next_n);
  assign cur_x = {gx_q, cur_yx[1:0]};
  assign cur_y = {gy_q, cur_yx[3:2]};
  assign next_x = {gx_q, next_yx[1:0]};
  assign next_y = {gy_q, next_yx[3:2]};
  assign cur_diag = 6'(cur_x) + 6'(cur_y);
  assign next_diag = 6'(next_x) + 6'(next_y);
  assign group_origin = (gx_q == '0) && (gy_q == '0);

  // Template sums
  logic tmpl_clear;
  logic tmpl_enter;
  logic tmpl_wr;
  logic [2:0] tmpl_wr_partial;
  logic [6:0] tmpl_wr_abs;
  logic tmpl_close;
  logic tmpl_keep;
  logic sums_valid;
  logic [4:0] cur_psum, cur_excess;
  logic [4:0] here_psum, here_excess, ahead_psum, ahead_excess;
  logic [1:0] cur_rice_rem;
  logic [1:0] cur_rice_abs;
  logic rice_rem;
  logic [3:0] rice_n;
  logic rice_follow;
  logic rice_hold;
  logic [FieldW:0] rice_level;
  logic [1:0] rice;

  scp_bacd_tmpl u_tmpl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (tmpl_clear),
      .width_log_i        (width_log),
      .height_log_i       (height_log),
      .enter_i            (tmpl_enter),
      .wr_i               (tmpl_wr),
      .wr_partial_i       (tmpl_wr_partial),
      .wr_abs_i           (tmpl_wr_abs),
      .cur_x_i            (cur_x),
      .cur_y_i            (cur_y),
      .cur_n_i            (n_q),
      .cur_partial_sum_o  (cur_psum),
      .cur_excess_sum_o   (cur_excess),
      .cur_rice_rem_o     (cur_rice_rem),
      .cur_rice_abs_o     (cur_rice_abs),
      .rice_rem_i         (rice_rem),
      .rice_n_i           (rice_n),
      .rice_follow_i      (rice_follow),
      .rice_hold_i        (rice_hold),
      .rice_level_i       (rice_level),
      .rice_o             (rice),
      .close_i            (tmpl_close),
      .keep_i             (tmpl_keep),
      .ahead_valid_o      (sums_valid),
      .here_partial_sum_o (here_psum),
      .here_excess_sum_o  (here_excess),
      .ahead_partial_sum_o(ahead_psum),
      .ahead_excess_sum_o (ahead_excess)
  );

  // Transform-skip walk outputs
  bacd_state_e ts_state;
  logic ts_error;
  logic ts_restart;
  logic ts_beat;
  dec_level_t ts_lvl;
  logic [15:0] ts_base;
  logic ts_cur_is_ctx;
  ctx_idx_t ts_cur_idx;
  logic [1:0] ts_cand_en;
  ctx_idx_t [1:0] ts_cand_idx;
  logic ts_guess_en;
  ctx_idx_t ts_guess_idx;
  logic [15:0] field_base;

  assign field_base = (state_q == StTsRem) ? ts_base : grp_abs_q[n_q];

  // Parser strobes
  logic bits_ok;
  logic fire;
  logic error;
  logic bits_missing;
  logic [2:0] bin_count;
  logic end_mismatch;

  // Context planner
  logic entry_ok;
  logic [3:0] cmax_x, cmax_y;

  assign cmax_x = 4'({width_log, 1'b0} - 4'd1);
  assign cmax_y = 4'({height_log, 1'b0} - 4'd1);

  scp_bacd_plan u_plan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .state_i        (state_q),
      .chroma_i       (chroma),
      .tcq_on_i       (tcq_on_q),
      .ts_on_i        (ts_on_q),
      .lossless_i     (lossless_q),
      .lw_i           (lw_q),
      .lh_i           (lh_q),
      .cmax_x_i       (cmax_x),
      .cmax_y_i       (cmax_y),
      .wg_last_i      (wg_last),
      .hg_last_i      (hg_last),
      .prefix_i       (prefix_q),
      .prefix_x_i     (prefix_x_q),
      .gx_i           (gx_q),
      .gy_i           (gy_q),
      .cg_i           (cg_q),
      .n_i            (n_q),
      .budget_i       (budget_q),
      .first_group_i  (first_group_q),
      .group_origin_i (group_origin),
      .sig_seen_i     (sig_seen_q),
      .is_last_i      (is_last_q),
      .pass1_done_i   (pass1_done_q),
      .tcq_i          (tcq_q),
      .partial_i      (partial_q),
      .cur_psum_i     (cur_psum),
      .cur_excess_i   (cur_excess),
      .cur_diag_i     (cur_diag),
      .sums_valid_i   (sums_valid),
      .here_psum_i    (here_psum),
      .here_excess_i  (here_excess),
      .ahead_psum_i   (ahead_psum),
      .ahead_excess_i (ahead_excess),
      .next_diag_i    (next_diag),
      .fire_i         (fire),
      .error_i        (error),
      .ctx_bin_i      (ctx_bin),
      .ts_cur_is_ctx_i(ts_cur_is_ctx),
      .ts_cur_idx_i   (ts_cur_idx),
      .ts_cand_en_i   (ts_cand_en),
      .ts_cand_idx_i  (ts_cand_idx),
      .ts_guess_en_i  (ts_guess_en),
      .ts_guess_idx_i (ts_guess_idx),
      .entry_ok_o     (entry_ok),
      .entry_o        (entry),
      .ctx_rd_en_o    (ctx_rd_en_o),
      .ctx_rd_idx_o   (ctx_rd_idx_o),
      .ctx_rd_entry_i (ctx_rd_entry_i),
      .ctx_wr_en_o    (ctx_wr_en_o),
      .ctx_wr_idx_o   (ctx_wr_idx_o),
      .ctx_wr_entry_o (ctx_wr_entry_o)
  );

  // Rice parameter of the transform-skip passes, from the block QP. The QP is final at
  // least one cycle, the cbf bin, ahead of the first transform-skip field.
  logic [  QP_W-1:0] block_qp;
  logic [RICE_W-1:0] ts_rice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_rice_q <= RICE_W'(1);
    end else begin
      ts_rice_q <= ts_rice(lossless_q, rice_k_q, block_qp);
    end
  end

  // A lossless tile is lossy once it writes a block above the QP floor
  logic lossy_qp;
  assign lossy_qp = lossless_q && (block_qp > QP_W'(LOSSLESS_QP));

  // Field decoder
  field_t field_next;
  logic field_done;
  logic field_error;
  logic [2:0] field_bins;
  logic [FieldW-1:0] field_result;
  logic [FieldW:0] rem_level;
  logic [FieldW-1:0] abs_level;

  scp_bacd_field u_field (
      .state_i      (state_q),
      .field_i      (field_q),
      .byp_bins_i   (byp_bins),
      .rice_i       (rice),
      .ts_rice_i    (ts_rice_q),
      .tcq_i        (tcq_q),
      .partial_abs_i(field_base),
      .field_next_o (field_next),
      .done_o       (field_done),
      .error_o      (field_error),
      .bins_o       (field_bins),
      .result_o     (field_result),
      .rem_level_o  (rem_level),
      .abs_level_o  (abs_level)
  );

  // Sign and level emit
  logic [3:0] sign_first;
  logic [3:0] sign_next;
  logic sign_two;
  logic group_parity;
  logic [3:0] nz_low, nz_high;
  logic [3:0] gt3_high;
  logic [GroupPos-1:0] gt3_rest;

  scp_bacd_emit u_emit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .grp_abs_i      (grp_abs_q),
      .sign_mask_i    (sign_mask_q),
      .nz_mask_i      (nz_mask_q),
      .gt3_mask_i     (gt3_mask_q),
      .sign_first_o   (sign_first),
      .sign_next_o    (sign_next),
      .sign_two_o     (sign_two),
      .group_parity_o (group_parity),
      .nz_low_o       (nz_low),
      .nz_high_o      (nz_high),
      .gt3_high_o     (gt3_high),
      .gt3_rest_o     (gt3_rest),
      .beat_i         (beat),
      .beat_hdr_en_i  (beat_hdr_en),
      .beat_hdr_i     (beat_hdr),
      .beat_lvl_en_i  (beat_lvl_en),
      .beat_lvl_i     (beat_lvl),
      .beat_commit_i  (beat_commit),
      .beat_drop_i    (beat_drop),
      .beat_tile_end_i(beat_tile_end),
      .out_free_o     (out_free),
      .deq_valid_o    (deq_valid_o),
      .deq_ready_i    (deq_ready_i),
      .deq_hdr_en_o   (deq_hdr_en_o),
      .deq_hdr_o      (deq_hdr_o),
      .deq_lvl_en_o   (deq_lvl_en_o),
      .deq_lvl_o      (deq_lvl_o),
      .deq_commit_o   (deq_commit_o),
      .deq_drop_o     (deq_drop_o),
      .deq_tile_end_o (deq_tile_end_o)
  );

  // Header parser decisions, before the walk and the error checks
  bacd_state_e state_a;
  logic [RANGE_W-1:0] range_a;
  logic [RANGE_W-1:0] offset_a;
  logic [2:0] bitpos_a;
  field_t field_a;
  logic [31:0] block_a;
  logic [31:0] blocks_written_a;
  logic [31:0] bytes_written_a;
  logic [31:0] coefs_written_a;
  logic [31:0] escaped_a;
  logic [QP_W-1:0] final_qp_a;
  tile_status_t status_a;
  logic hdr_sent_a;
  logic fire_a;
  logic error_a;
  logic bits_missing_a;
  logic [2:0] bin_count_a;
  logic [3:0] consume_a;
  logic beat_a;
  logic beat_hdr_en_a;
  logic beat_commit_a;
  logic beat_drop_a;
  logic beat_tile_end_a;
  logic [31:0] block_bytes;
  logic walk_start;

  // Residual walk
  bacd_state_e walk_state;
  logic walk_fire;
  logic walk_error;
  logic walk_bits_missing;
  logic [2:0] walk_sign_count;
  logic walk_restart;
  logic walk_beat;
  logic [1:0] walk_lvl_en;
  dec_level_t [1:0] walk_lvl;
  logic walk_tmpl_wr;
  logic walk_tmpl_enter;
  logic walk_tmpl_close;

  scp_bacd_walk u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .state_i          (state_q),
      .tcq_on_i         (tcq_on_q),
      .sdh_on_i         (sdh_on_q),
      .wg_last_i        (wg_last),
      .hg_last_i        (hg_last),
      .stored_i         (stored),
      .clear_i          (tmpl_clear),
      .start_i          (walk_start),
      .last_x_i         (last_x_d),
      .last_y_i         (last_y_d),
      .ctx_step_i       (fire_a && !error_a),
      .ctx_bin_i        (ctx_bin),
      .field_step_i     (fire_a && !error_a && field_done),
      .rem_level_i      (rem_level),
      .abs_level_i      (abs_level),
      .bits_ok_i        (bits_ok),
      .bit_count_i      (bit_count),
      .out_free_i       (out_free),
      .sign_bins_i      (byp_bins[1:0]),
      .sign_first_i     (sign_first),
      .sign_next_i      (sign_next),
      .sign_two_i       (sign_two),
      .group_parity_i   (group_parity),
      .nz_low_i         (nz_low),
      .nz_high_i        (nz_high),
      .gt3_high_i       (gt3_high),
      .gt3_rest_i       (gt3_rest),
      .state_o          (walk_state),
      .fire_o           (walk_fire),
      .error_o          (walk_error),
      .bits_missing_o   (walk_bits_missing),
      .sign_count_o     (walk_sign_count),
      .field_restart_o  (walk_restart),
      .beat_o           (walk_beat),
      .beat_lvl_en_o    (walk_lvl_en),
      .beat_lvl_o       (walk_lvl),
      .tmpl_wr_o        (walk_tmpl_wr),
      .tmpl_wr_partial_o(tmpl_wr_partial),
      .tmpl_wr_abs_o    (tmpl_wr_abs),
      .tmpl_enter_o     (walk_tmpl_enter),
      .tmpl_close_o     (walk_tmpl_close),
      .tmpl_keep_o      (tmpl_keep),
      .gx_o             (gx_q),
      .gy_o             (gy_q),
      .n_o              (n_q),
      .cg_o             (cg_q),
      .budget_o         (budget_q),
      .first_group_o    (first_group_q),
      .is_last_o        (is_last_q),
      .pass1_done_o     (pass1_done_q),
      .sig_seen_o       (sig_seen_q),
      .tcq_o            (tcq_q),
      .partial_o        (partial_q),
      .grp_abs_o        (grp_abs_q),
      .sign_mask_o      (sign_mask_q),
      .nz_mask_o        (nz_mask_q),
      .gt3_mask_o       (gt3_mask_q),
      .rice_rem_o       (rice_rem),
      .rice_n_o         (rice_n)
  );

  // Keep the Rice parameter while a field runs, and take the next one when it ends
  assign rice_follow = (state_q == StRemainder) || (state_q == StAbs);
  assign rice_hold   = rice_follow && !(fire_a && !error_a && field_done);
  assign rice_level  = (state_q == StRemainder) ? rem_level : {1'b0, abs_level};

  scp_bacd_ts u_ts (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .state_i        (state_q),
      .chroma_i       (chroma),
      .lossless_i     (lossless_q),
      .wg_last_i      (wg_last),
      .hg_last_i      (hg_last),
      .stored_i       (stored),
      .ctx_step_i     (fire_a && !error_a),
      .ctx_bin_i      (ctx_bin),
      .field_step_i   (fire_a && !error_a && field_done),
      .field_result_i (field_result),
      .rem_level_i    (rem_level),
      .sign_step_i    (fire_a && !error_a),
      .sign_bin_i     (byp_bins[0]),
      .state_o        (ts_state),
      .error_o        (ts_error),
      .field_restart_o(ts_restart),
      .beat_o         (ts_beat),
      .beat_lvl_o     (ts_lvl),
      .base_o         (ts_base),
      .cur_is_ctx_o   (ts_cur_is_ctx),
      .cur_idx_o      (ts_cur_idx),
      .cand_en_o      (ts_cand_en),
      .cand_idx_o     (ts_cand_idx),
      .guess_en_o     (ts_guess_en),
      .guess_idx_o    (ts_guess_idx)
  );

  scp_bacd_hdr u_hdr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .ts_on_i         (ts_on_q),
      .lossless_i      (lossless_q),
      .job_valid_i     (job_valid_i),
      .job_i           (job_i),
      .init_done_i     (init_done_i),
      .deq_tile_done_i (deq_tile_done_i),
      .bw_idle_i       (bw_idle_i),
      .rpt_ready_i     (rpt_ready_i && !copy_open_q),
      .state_i         (state_q),
      .range_i         (range_q),
      .offset_i        (offset_q),
      .bitpos_i        (bitpos_q),
      .field_i         (field_q),
      .block_i         (block_q),
      .blocks_written_i(blocks_written_q),
      .bytes_written_i (bytes_written_q),
      .coefs_written_i (coefs_written_q),
      .escaped_i       (escaped_q),
      .final_qp_i      (final_qp_q),
      .status_i        (status_q),
      .hdr_sent_i      (hdr_sent_q),
      .deq_done_i      (deq_done_q),
      .peek_i          (peek),
      .bit_count_i     (bit_count),
      .bits_done_i     (bits_done),
      .bits_open_i     (bits_open),
      .req_done_i      (req_done),
      .entry_ok_i      (entry_ok),
      .out_free_i      (out_free),
      .stored_i        (stored),
      .cmax_x_i        (cmax_x),
      .cmax_y_i        (cmax_y),
      .ctx_bin_i       (ctx_bin),
      .ctx_range_i     (ctx_range),
      .ctx_offset_i    (ctx_offset),
      .ctx_bits_i      (ctx_bits),
      .byp_bins_i      (byp_bins),
      .byp_offset_i    (byp_offset),
      .term_bin_i      (term_bin),
      .term_range_i    (term_range),
      .term_offset_i   (term_offset),
      .term_bits_i     (term_bits),
      .field_next_i    (field_next),
      .field_done_i    (field_done),
      .field_error_i   (field_error),
      .field_bins_i    (field_bins),
      .field_result_i  (field_result),
      .state_o         (state_a),
      .range_o         (range_a),
      .offset_o        (offset_a),
      .bitpos_o        (bitpos_a),
      .field_o         (field_a),
      .block_o         (block_a),
      .blocks_written_o(blocks_written_a),
      .bytes_written_o (bytes_written_a),
      .coefs_written_o (coefs_written_a),
      .escaped_o       (escaped_a),
      .final_qp_o      (final_qp_a),
      .status_o        (status_a),
      .hdr_sent_o      (hdr_sent_a),
      .deq_done_o      (deq_done_d),
      .fire_o          (fire_a),
      .error_o         (error_a),
      .bits_missing_o  (bits_missing_a),
      .bin_count_o     (bin_count_a),
      .consume_o       (consume_a),
      .bits_ok_o       (bits_ok),
      .bits_start_o    (bits_start),
      .bits_stop_o     (bits_stop),
      .init_start_o    (init_start_o),
      .deq_tile_valid_o(deq_tile_valid_o),
      .tmpl_clear_o    (tmpl_clear),
      .walk_start_o    (walk_start),
      .beat_o          (beat_a),
      .beat_hdr_en_o   (beat_hdr_en_a),
      .beat_hdr_o      (beat_hdr),
      .beat_commit_o   (beat_commit_a),
      .beat_drop_o     (beat_drop_a),
      .beat_tile_end_o (beat_tile_end_a),
      .block_bytes_o   (block_bytes),
      .job_o           (job_q),
      .qp_next_o       (qp_d),
      .qp_o            (block_qp),
      .lw_o            (lw_q),
      .lh_o            (lh_q),
      .comp_o          (comp_q),
      .prefix_o        (prefix_q),
      .prefix_x_o      (prefix_x_q),
      .last_x_next_o   (last_x_d),
      .last_y_next_o   (last_y_d)
  );

  // Merge the walk, count blocks and stop on errors
  always_comb begin
    state_d = state_a;
    fire = fire_a;
    error = error_a;
    bits_missing = bits_missing_a;
    bin_count = bin_count_a;
    consume = consume_a;
    range_d = range_a;
    offset_d = offset_a;
    bitpos_d = bitpos_a;
    field_d = field_a;
    block_d = block_a;
    blocks_written_d = blocks_written_a;
    bytes_written_d = bytes_written_a;
    coefs_written_d = coefs_written_a;
    escaped_d = escaped_a;
    final_qp_d = final_qp_a;
    status_d = status_a;
    hdr_sent_d = hdr_sent_a;
    beat = beat_a;
    beat_hdr_en = beat_hdr_en_a;
    beat_lvl_en = '0;
    beat_lvl = '0;
    beat_commit = beat_commit_a;
    beat_drop = beat_drop_a;
    beat_tile_end = beat_tile_end_a;
    tmpl_wr = walk_tmpl_wr;
    tmpl_enter = walk_tmpl_enter;
    tmpl_close = walk_tmpl_close;
    end_mismatch = 1'b0;

    // Take the walk's decision in its own states
    if (state_q inside {[StGroupFlag : StHidden]}) begin
      state_d = walk_state;
      fire = fire_a || walk_fire;
      error = error_a || walk_error;
      bits_missing = bits_missing_a || walk_bits_missing;
      if (walk_restart) begin
        field_d = field_start(FieldPrefix, '0);
      end
      if (state_q == StSign) begin
        bin_count = walk_sign_count;
      end
      if (walk_beat) begin
        beat = 1'b1;
        beat_lvl_en = walk_lvl_en;
        beat_lvl = walk_lvl;
      end
      if (walk_beat && state_q == StSign) begin
        offset_d = byp_offset[2'(walk_sign_count-3'd1)];
        consume  = 4'(walk_sign_count);
        bitpos_d = bitpos_q + walk_sign_count;
      end
    end

    // Take the transform-skip walk's decision in its own states
    if (state_q inside {[StTsFlag : StTsAbsSign]}) begin
      state_d = ts_state;
      error   = error_a || ts_error;

      // Start a field in every context state, so that the restart waits for no bin
      if (ts_restart || (state_q inside {[StTsFlag : StTsGtx]})) begin
        field_d = field_start(FieldPrefix, '0);
      end
      if (ts_beat) begin
        beat = 1'b1;
        beat_lvl_en = 2'b01;
        beat_lvl[0] = ts_lvl;
      end
    end

    // Count a written block
    if (beat_commit && !error) begin
      blocks_written_d = blocks_written_q + 32'd1;
      bytes_written_d = bytes_written_q + block_bytes;
      coefs_written_d = coefs_written_q + 32'(beat_hdr.hdr.stored);
      final_qp_d = qp_d;
      status_d[TS_LOSSY] = status_a[TS_LOSSY] || lossy_qp;
      hdr_sent_d = 1'b0;
      block_d = block_q + 32'd1;
      if (block_d == job_q.block_count) begin
        if (state_q == StRaw) begin
          end_mismatch = (bytes_written_d != job_q.dst_bytes);
          state_d = StFinish;
        end else begin
          state_d = StEnd;
        end
      end else if (state_q != StRaw) begin
        state_d = StTail;
      end
    end

    // Record the stop registered in the cycle before
    if (stop_q) begin
      if (stop_read_q) begin
        status_d[TS_READ_ERR] = 1'b1;
      end else begin
        status_d[TS_DECODE_ERR] = 1'b1;
      end
    end

    // Stop the tile on any error, writing nothing more
    if (error) begin
      beat = 1'b0;
      consume = '0;
      tmpl_wr = 1'b0;
      tmpl_enter = 1'b0;
      tmpl_close = 1'b0;
      range_d = range_q;
      offset_d = offset_q;
      blocks_written_d = blocks_written_q;
      bytes_written_d = bytes_written_q;
      coefs_written_d = coefs_written_q;
      escaped_d = escaped_q;
      final_qp_d = final_qp_q;
      state_d = hdr_sent_q ? StDrop : StFinish;
    end
    if (bw_err_i && state_q != StIdle) begin
      status_d[TS_WRITE_ERR] = 1'b1;
    end
    if (!beat) begin
      beat_hdr_en = 1'b0;
      beat_lvl_en = '0;
      beat_commit = 1'b0;
      beat_drop = 1'b0;
      beat_tile_end = 1'b0;
    end else if (beat_hdr_en && !beat_commit) begin
      hdr_sent_d = 1'b1;
    end
  end

  // Register the stop, and whether its step ran out of a window that a read error closed.
  // Such a window ends like the tile's bytes, so only a missing bit is a read error.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
      stop_read_q <= 1'b0;
    end else begin
      stop_q <= error || end_mismatch;
      stop_read_q <= error && bits_missing && read_err;
    end
  end

  // Track the table copy of the tile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_open_q <= 1'b0;
    end else if (init_start_o) begin
      copy_open_q <= 1'b1;
    end else if (init_done_i) begin
      copy_open_q <= 1'b0;
    end
  end

  // Job and report handshakes. A tile leaves StInit only after its table copy, so the
  // report never meets a running copy. The hold keeps the lane from taking a new tile
  // over the copy should that change.
  assign job_ready_o = (state_q == StIdle);
  assign rpt_valid_o = (state_q == StReport) && !copy_open_q;

  // Parser registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      range_q <= RangeInit;
      offset_q <= '0;
      bitpos_q <= '0;
      block_q <= '0;
      blocks_written_q <= '0;
      bytes_written_q <= '0;
      coefs_written_q <= '0;
      escaped_q <= '0;
      status_q <= '0;
      final_qp_q <= '0;
      hdr_sent_q <= 1'b0;
      deq_done_q <= 1'b0;
      field_q <= '0;
    end else begin
      state_q <= state_d;
      range_q <= range_d;
      offset_q <= offset_d;
      bitpos_q <= bitpos_d;
      block_q <= block_d;
      blocks_written_q <= blocks_written_d;
      bytes_written_q <= bytes_written_d;
      coefs_written_q <= coefs_written_d;
      escaped_q <= escaped_d;
      status_q <= status_d;
      final_qp_q <= final_qp_d;
      hdr_sent_q <= hdr_sent_d;
      deq_done_q <= deq_done_d;
      field_q <= field_d;
    end
  end

  assign deq_tile_addr_o = job_q.dst_addr;

  // Tile report
  always_comb begin
    rpt_o = '0;
    rpt_o.tile = job_q.tile;
    rpt_o.status = status_q;
    rpt_o.bytes = job_q.src_bytes;
    rpt_o.blocks = blocks_written_q;
    rpt_o.decoded_bytes = bytes_written_q;
    rpt_o.coef_count = coefs_written_q;
    rpt_o.escaped = escaped_q;
    rpt_o.first_qp = job_q.qp;
    rpt_o.final_qp = final_qp_q;
  end

  // The coefficient count is not checked here
  logic unused_job;
  assign unused_job = ^job_q.coef_count;

  // Register the performance counts to keep them off the bin path
  logic [2:0] perf_bins_q;
  logic perf_eligible_q;
  logic perf_counted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_bins_q <= '0;
      perf_eligible_q <= 1'b0;
      perf_counted_q <= 1'b0;
    end else begin
      perf_bins_q <= (fire && !error) ? bin_count : '0;
      perf_eligible_q <= (state_q inside {[StInit : StRaw]}) && (bit_count != '0) && out_free;
      perf_counted_q <= (state_q inside {[StInit : StRaw]}) && out_free;
    end
  end

  assign perf_bins_o = perf_bins_q;
  assign perf_eligible_o = perf_eligible_q;
  assign perf_counted_o = perf_counted_q;

  `SCP_ASSERT(eligible_counted, perf_eligible_q |-> perf_counted_q)
  `SCP_ASSERT_HANDSHAKE(rpt_hs, rpt_valid_o, rpt_ready_i, rpt_o)
  `SCP_ASSERT(job_after_copy, job_valid_i && job_ready_o |-> !copy_open_q)
  `SCP_ASSERT(copy_done_at_report, state_q == StReport |-> !copy_open_q)

  // Stops and read errors
  logic stopped;
  assign stopped = stop_q || status_q[TS_DECODE_ERR] || status_q[TS_READ_ERR];

  `SCP_ASSERT(no_block_after_stop, stopped |-> !(beat && (beat_commit || beat_hdr_en)))
  `SCP_ASSERT(missing_only_at_end, bits_missing |-> error && bits_done)
  `SCP_ASSERT(read_stop_missing,
              status_d[TS_READ_ERR] && !status_q[TS_READ_ERR] |-> stop_q && stop_read_q)
  `SCP_ASSERT(read_stop_closed, stop_read_q |-> read_err && !bits_open)
  `SCP_ASSERT(one_stop, stop_q |-> !error)
  `SCP_COVER(read_stop, stop_read_q)
  `SCP_COVER(read_error_not_needed, state_q == StFinish && read_err && !stopped)
  `SCP_ASSERT(range_normalized, (state_q inside {[StTail : StRaw]}) |-> range_q[RANGE_W-1])
  `SCP_ASSERT(
      offset_below_range,
      (state_q inside {[StTail : StRaw]}) && state_q != StAlign && state_q != StRaw |-> offset_q < range_q)
  `SCP_ASSERT(writes_in_tile,
              (state_q inside {[StInit : StReport]}) |-> bytes_written_q <= job_q.dst_bytes)
  `SCP_ASSERT_KNOWN(state_known, state_q)
  `SCP_ASSERT(rice_ahead_rem, state_q == StRemainder |-> rice == cur_rice_rem)
  `SCP_ASSERT(rice_ahead_abs, state_q == StAbs |-> rice == cur_rice_abs)
  // A header with the transform-skip flag comes only from a decoded flag, or from cbf in a
  // lossless frame
  logic ts_header_ok;
  logic ts_header_state;
  assign ts_header_state = lossless_q ? (state_q == StCbf) : (ts_on_q && state_q == StTsFlag);
  assign ts_header_ok = !beat_hdr.zero && ts_header_state && ts_shape_ok(lw_q, lh_q);

  `SCP_ASSERT(ts_header_coded, beat && beat_hdr_en && beat_hdr.hdr.ts |-> ts_header_ok)
  `SCP_ASSERT(
      ts_level_state,
      beat && (state_q inside {[StTsFlag : StTsAbsSign]}) |-> beat_lvl[0].state == '0 && !beat_lvl_en[1])
  `SCP_COVER(ts_block, beat && beat_hdr_en && beat_hdr.hdr.ts)
  `SCP_COVER(escape_taken, state_q == StAlign)
  logic [RICE_W-1:0] ts_rice_now;
  assign ts_rice_now = ts_rice(lossless_q, rice_k_q, block_qp);

  `SCP_ASSERT(ts_rice_ready, (state_q inside {StTsRem, StTsAbs}) |-> ts_rice_q == ts_rice_now)
  `SCP_ASSERT(lossless_no_flag, lossless_q |-> state_q != StTsFlag && state_q != StLastX)
  `SCP_ASSERT(lossless_walk_entry,
              lossless_q && state_q == StCbf && fire && !error && ctx_bin |-> state_d == ts_state)
  `SCP_COVER(lossless_rice_high, state_q == StTsAbs && ts_rice_q > RICE_W'(4))
  `SCP_COVER(hidden_sign, state_q == StHidden && out_free)

endmodule
