// Residual syntax sequencer

module scp_bin
  import scp_pkg::*;
  import scp_bin_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  frame_cfg_t                   cfg_i,
    input  logic                         tile_start_i,
    input  tile_job_t                    tile_job_i,
    input  logic                         ctx_ready_i,
    input  logic                         pool_wr_valid_i,
    input  pool_wr_t                     pool_wr_i,
    output logic                         pool_release_valid_o,
    output logic         [POOL_ADDR_W:0] pool_release_words_o,
    input  logic                         meta_valid_i,
    output logic                         meta_ready_o,
    input  block_meta_t                  meta_i,
    output logic                         pkt_valid_o,
    input  logic                         pkt_ready_i,
    output bin_pkt_t                     pkt_o,
    input  logic                         retire_valid_i,
    input  retire_t                      retire_i,
    output logic                         escape_o,
    output logic                         raw_valid_o,
    input  logic                         raw_ready_i,
    output logic         [          7:0] raw_byte_o,
    output logic                         raw_last_o,
    input  logic                         sub_done_i,
    input  logic         [         31:0] sub_len_i,
    input  logic                         sub_overflow_i,
    output logic                         rpt_valid_o,
    input  logic                         rpt_ready_i,
    output tile_report_t                 rpt_o,
    output logic                         tile_done_o
);

  `include "scp_assert.svh"

  localparam int unsigned BudgetW = 11;
  localparam logic [BudgetW-1:0] PassOneMin = BudgetW'(4);

  // Raw item towards the binarizer
  logic item_free;
  logic emit;
  logic item_ctx_valid_d;
  logic [CTX_IDX_W-1:0] item_ctx_idx_d;
  logic item_ctx_bin_d;
  logic item_term_valid_d;
  logic item_term_bin_d;
  logic item_flush_d;
  logic item_end_block_d;
  logic item_rice_d;
  logic [16:0] item_value_d;
  logic [4:0] item_length_d;
  logic [RICE_M_W-1:0] item_rice_m_d;

  // Sequencer state
  bin_state_e state_q;
  bin_state_e state_d;

  // Head of the block queue, the block being coded and its header items
  block_meta_t meta;
  logic meta_valid;
  logic meta_pop;
  logic cap_pop;
  logic cap_check_valid;
  logic cap_fits;
  logic block_start;
  block_meta_t block;
  logic prep_start_q;

  logic [1:0] groups_w_log2;
  logic [1:0] groups_h_log2;
  logic chroma;
  logic ts_block;
  logic lossless;
  logic [RICE_W-1:0] ts_rice_m;
  logic [BudgetW-1:0] budget;
  bin_head_item_t header_item;
  bin_state_e header_state;

  // Group records
  logic record_valid;
  logic record_pop;
  logic [GROUP_IDX_W-1:0] record_group;
  logic record_final;
  logic record_flag;
  logic record_cgf_inc;
  logic record_last_group;
  logic [3:0] record_start_n;
  logic record_zero_above;
  logic [15:0] record_nonzero;
  logic [15:0][LEVEL_W-1:0] record_abs;
  logic [15:0][1:0] record_rice_pass2;
  logic [15:0][1:0] record_rice_pass3;
  logic [15:0][3:0] record_sig_off;
  logic [15:0][4:0] record_gtx_off;
  logic [15:0] record_sign_code;
  logic [4:0] record_sign_len;
  logic [15:0] record_neg;
  logic [1:0] record_ts_cgf_inc;
  logic [15:0][1:0] record_ts_u;
  logic [15:0][1:0] record_ts_v;

  scp_bin_prep u_prep (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pool_wr_valid_i     (pool_wr_valid_i),
      .pool_wr_i           (pool_wr_i),
      .pool_release_valid_o(pool_release_valid_o),
      .pool_release_words_o(pool_release_words_o),
      .start_i             (prep_start_q),
      .base_i              (block.base),
      .last_group_i        (block.last_group),
      .last_n_i            (block.last_n),
      .last_x_i            (block.last_x),
      .last_y_i            (block.last_y),
      .groups_w_log2_i     (groups_w_log2),
      .groups_h_log2_i     (groups_h_log2),
      .cg_flags_i          (block.cg_flags),
      .chroma_i            (chroma),
      .hide_signs_i        (cfg_i.quant == QUANT_SDH),
      .ts_i                (ts_block),
      .record_valid_o      (record_valid),
      .record_ready_i      (record_pop),
      .record_group_o      (record_group),
      .record_final_o      (record_final),
      .record_flag_o       (record_flag),
      .record_cgf_inc_o    (record_cgf_inc),
      .record_last_group_o (record_last_group),
      .record_start_n_o    (record_start_n),
      .record_zero_above_o (record_zero_above),
      .record_nonzero_o    (record_nonzero),
      .record_abs_o        (record_abs),
      .record_rice_pass2_o (record_rice_pass2),
      .record_rice_pass3_o (record_rice_pass3),
      .record_sig_off_o    (record_sig_off),
      .record_gtx_off_o    (record_gtx_off),
      .record_sign_code_o  (record_sign_code),
      .record_sign_len_o   (record_sign_len),
      .record_neg_o        (record_neg),
      .record_ts_cgf_inc_o (record_ts_cgf_inc),
      .record_ts_u_o       (record_ts_u),
      .record_ts_v_o       (record_ts_v)
  );

  // Residual state
  logic [BudgetW-1:0] rem_q;
  logic [BudgetW-1:0] rem_d;
  logic [1:0] tcq_q;
  logic [1:0] tcq_d;
  logic pass3_q;
  logic pass3_d;
  logic [3:0] pos_q;
  logic [3:0] pos_d;
  logic [1:0] step_q;
  logic [1:0] step_d;
  logic [3:0] pass3_pos_q;
  logic [3:0] pass3_pos_d;
  logic pass3_here_q;
  logic pass3_here_d;
  logic [15:0] pass2_mask_q;
  logic [15:0] pass2_mask_d;

  logic tcq_on;
  logic middle_group;
  logic [LEVEL_W-1:0] level;
  logic [CTX_IDX_W-1:0] pass1_ctx;
  logic [1:0] pass1_tcq;
  logic [15:0] pass2_rest;
  logic [15:0] pass2_value;
  logic [1:0] pass2_rice;
  logic [LEVEL_W-1:0] pass3_value;
  logic [1:0] pass3_rice;
  logic [1:0] pass3_tcq;

  assign tcq_on = (cfg_i.quant == QUANT_TCQ);
  assign lossless = (cfg_i.quant == QUANT_LOSSLESS);
  assign middle_group = (record_group != '0) && !record_last_group;

  scp_bin_pass u_pass (
      .abs_i        (record_abs),
      .rice_pass2_i (record_rice_pass2),
      .rice_pass3_i (record_rice_pass3),
      .sig_off_i    (record_sig_off),
      .gtx_off_i    (record_gtx_off),
      .chroma_i     (chroma),
      .tcq_i        (tcq_q),
      .pos_i        (pos_q),
      .step_i       (step_q),
      .pass2_mask_i (pass2_mask_q),
      .pass3_pos_i  (pass3_pos_q),
      .level_o      (level),
      .pass1_ctx_o  (pass1_ctx),
      .pass1_tcq_o  (pass1_tcq),
      .pass2_rest_o (pass2_rest),
      .pass2_value_o(pass2_value),
      .pass2_rice_o (pass2_rice),
      .pass3_value_o(pass3_value),
      .pass3_rice_o (pass3_rice),
      .pass3_tcq_o  (pass3_tcq)
  );

  // Block queue, cap check, block registers and header items
  scp_bin_block #(
      .BUDGET_W(BudgetW)
  ) u_block (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tile_start_i     (tile_start_i),
      .tile_job_i       (tile_job_i),
      .ts_en_i          (cfg_i.ts_en),
      .lossless_i       (lossless),
      .rice_i           (cfg_i.rice),
      .meta_valid_i     (meta_valid_i),
      .meta_ready_o     (meta_ready_o),
      .meta_i           (meta_i),
      .head_valid_o     (meta_valid),
      .head_o           (meta),
      .head_pop_i       (meta_pop),
      .cap_pop_i        (cap_pop),
      .cap_check_valid_o(cap_check_valid),
      .cap_fits_o       (cap_fits),
      .escaped_o        (escape_o),
      .retire_valid_i   (retire_valid_i),
      .retire_i         (retire_i),
      .state_i          (state_q),
      .item_free_i      (item_free),
      .block_start_i    (block_start),
      .block_o          (block),
      .groups_w_log2_o  (groups_w_log2),
      .groups_h_log2_o  (groups_h_log2),
      .chroma_o         (chroma),
      .ts_o             (ts_block),
      .rice_o           (ts_rice_m),
      .budget_o         (budget),
      .item_o           (header_item),
      .state_o          (header_state),
      .raw_byte_o       (raw_byte_o)
  );

  // Transform-skip residual passes
  bin_ts_item_t ts_item;
  bin_state_e ts_state;
  logic ts_record_pop;

  scp_bin_ts #(
      .BUDGET_W(BudgetW)
  ) u_ts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (prep_start_q),
      .budget_i        (budget),
      .state_i         (state_q),
      .item_free_i     (item_free),
      .chroma_i        (chroma),
      .rice_i          (ts_rice_m),
      .record_valid_i  (record_valid),
      .record_final_i  (record_final),
      .record_flag_i   (record_flag),
      .record_cgf_inc_i(record_ts_cgf_inc),
      .record_abs_i    (record_abs),
      .record_neg_i    (record_neg),
      .record_u_i      (record_ts_u),
      .record_v_i      (record_ts_v),
      .item_o          (ts_item),
      .state_o         (ts_state),
      .record_pop_o    (ts_record_pop)
  );

  // Sequencer
  logic block_escaped;
  logic raw_valid;
  logic raw_last;

  always_comb begin
    state_d = state_q;
    emit = 1'b0;
    item_ctx_valid_d = 1'b0;
    item_ctx_idx_d = '0;
    item_ctx_bin_d = 1'b0;
    item_term_valid_d = 1'b0;
    item_term_bin_d = 1'b0;
    item_flush_d = 1'b0;
    item_end_block_d = 1'b0;
    item_rice_d = 1'b0;
    item_value_d = '0;
    item_length_d = '0;
    item_rice_m_d = '0;
    meta_pop = 1'b0;
    record_pop = 1'b0;
    block_start = 1'b0;
    block_escaped = 1'b0;
    cap_pop = 1'b0;
    raw_valid = 1'b0;
    raw_last = 1'b0;
    rem_d = rem_q;
    tcq_d = tcq_q;
    pass3_d = pass3_q;
    pos_d = pos_q;
    step_d = step_q;
    pass3_pos_d = pass3_pos_q;
    pass3_here_d = pass3_here_q;
    pass2_mask_d = pass2_mask_q;

    unique case (state_q)
      StIdle: begin
        if (tile_start_i) begin
          state_d = StMeta;
        end
      end

      StMeta: begin
        if (meta_valid && ctx_ready_i && item_free) begin
          if (meta.no_block) begin
            meta_pop = 1'b1;
            if (meta.tile_last) begin
              state_d = StTileEnd;
            end
          end else if (cap_check_valid) begin
            meta_pop = 1'b1;
            cap_pop = 1'b1;
            block_start = 1'b1;
            block_escaped = !cap_fits;

            // Send the tail flag of a block that fits with its start
            emit = cap_fits;
            item_term_valid_d = cap_fits;
            state_d = cap_fits ? StShape : StEscape;
          end
        end
      end

      // Block header
      StShape, StQp, StCbf, StTsFlag, StLastX, StLastY: begin
        emit = item_free;
        item_ctx_valid_d = header_item.ctx_valid;
        item_ctx_idx_d = header_item.ctx_idx;
        item_ctx_bin_d = header_item.ctx_bin;
        item_term_valid_d = header_item.term_valid;
        item_value_d = 17'(header_item.value);
        item_length_d = header_item.length;
        state_d = header_state;
      end

      // Transform-skip groups
      StTsGroup, StTsPass1, StTsPass2, StTsPass3, StTsBypass: begin
        emit = ts_item.valid;
        item_ctx_valid_d = ts_item.ctx_valid;
        item_ctx_idx_d = ts_item.ctx_idx;
        item_ctx_bin_d = ts_item.ctx_bin;
        item_rice_d = ts_item.rice;
        item_value_d = ts_item.value;
        item_rice_m_d = ts_item.rice_m;
        record_pop = ts_record_pop;
        state_d = ts_state;
      end

      // Group start: coded-group flag and the choice of pass
      StGroup: begin
        if (record_valid && item_free) begin
          if (middle_group) begin
            emit = 1'b1;
            item_ctx_valid_d = 1'b1;
            item_ctx_idx_d = CTX_IDX_W'(CTX_CGF) + CTX_IDX_W'({chroma, record_cgf_inc});
            item_ctx_bin_d = record_flag;
          end
          pass2_mask_d = '0;
          pass3_here_d = 1'b0;
          if (!record_flag) begin
            record_pop = 1'b1;
          end else if (pass3_q || rem_q < PassOneMin) begin
            pass3_d = 1'b1;
            pass3_here_d = 1'b1;
            pass3_pos_d = record_start_n;
            state_d = StPass3;
          end else begin
            pos_d   = record_start_n;
            step_d  = record_last_group ? 2'd1 : 2'd0;
            state_d = StPass1;
          end
        end
      end

      // Pass 1: sig, gt1, par and gt3 of one position, one bin a cycle
      StPass1: begin
        emit = item_free;
        item_ctx_valid_d = 1'b1;
        item_ctx_idx_d = pass1_ctx;
        unique case (step_q)
          2'd0: begin
            item_ctx_bin_d = (level != '0);
          end
          2'd1: begin
            item_ctx_bin_d = (level > LEVEL_W'(1));
          end
          2'd2: begin
            item_ctx_bin_d = level[0];
          end
          default: begin
            item_ctx_bin_d = (level > LEVEL_W'(3));
          end
        endcase
        if (emit) begin
          rem_d  = rem_q - 1'b1;
          step_d = step_q + 1'b1;
          if (step_q != 2'd3 && (item_ctx_bin_d || step_q == 2'd2)) begin
            rem_d = rem_q - 1'b1;
          end else begin
            if (tcq_on) begin
              tcq_d = pass1_tcq;
            end
            if (level > LEVEL_W'(3)) begin
              pass2_mask_d = pass2_mask_q | (16'd1 << pos_q);
            end
            if (pos_q == '0) begin
              state_d = (pass2_mask_d != '0) ? StPass2 : (record_sign_len != '0) ? StSigns : StGroup;
            end else if (rem_d < PassOneMin) begin
              pass3_d = 1'b1;
              pass3_here_d = 1'b1;
              pass3_pos_d = pos_q - 1'b1;
              state_d = (pass2_mask_d != '0) ? StPass2 : StPass3;
            end else begin
              pos_d  = pos_q - 1'b1;
              step_d = (middle_group && pos_q == 4'd1 && record_zero_above) ? 2'd1 : 2'd0;
            end
            record_pop = (state_d == StGroup);
          end
        end
      end

      // Pass 2: remainders of the pass-1 positions above 3
      StPass2: begin
        emit = item_free;
        item_rice_d = 1'b1;
        item_value_d = 17'(pass2_value);
        item_rice_m_d = RICE_M_W'(pass2_rice);
        if (emit) begin
          pass2_mask_d = pass2_rest;
          if (pass2_rest == '0) begin
            state_d = pass3_here_q ? StPass3 : (record_sign_len != '0) ? StSigns : StGroup;
            record_pop = (state_d == StGroup);
          end
        end
      end

      // Pass 3: whole levels once the budget is spent
      StPass3: begin
        emit = item_free;
        item_rice_d = 1'b1;
        item_value_d = 17'(pass3_value);
        item_rice_m_d = RICE_M_W'(pass3_rice);
        if (emit) begin
          if (tcq_on) begin
            tcq_d = pass3_tcq;
          end
          pass3_pos_d = pass3_pos_q - 1'b1;
          if (pass3_pos_q == '0) begin
            state_d = (record_sign_len != '0) ? StSigns : StGroup;
            record_pop = (state_d == StGroup);
          end
        end
      end

      // Pass 4: signs
      StSigns: begin
        emit = item_free;
        item_value_d = 17'(record_sign_code);
        item_length_d = record_sign_len;
        if (emit) begin
          state_d = StGroup;
          record_pop = 1'b1;
        end
      end

      StBlockEnd: begin
        emit = item_free;
        item_end_block_d = 1'b1;
        if (emit) begin
          state_d = block.tile_last ? StTileEnd : StMeta;
        end
      end

      StTileEnd: begin
        emit = item_free;
        item_term_valid_d = 1'b1;
        item_term_bin_d = 1'b1;
        item_flush_d = 1'b1;
        if (emit) begin
          state_d = StIdle;
        end
      end

      // Tail escape: a tail flag of 1 ends the coded part, then raw headers
      StEscape: begin
        emit = item_free;
        item_term_valid_d = 1'b1;
        item_term_bin_d = 1'b1;
        item_flush_d = 1'b1;
        if (emit) begin
          state_d = block.cbf ? StRawDrain : StRaw;
        end
      end

      // Drop the levels of an escaped block so that its pool words are freed
      StRawDrain: begin
        record_pop = record_valid;
        if (record_valid && record_final) begin
          state_d = StRaw;
        end
      end

      // Send the header once it is known whether a later block follows
      StRaw: begin
        raw_valid = block.tile_last || meta_valid;
        raw_last  = block.tile_last || (meta_valid && meta.no_block);
        if (raw_valid && raw_ready_i) begin
          if (raw_last) begin
            meta_pop = !block.tile_last;
            state_d  = StIdle;
          end else begin
            state_d = StRawMeta;
          end
        end
      end

      StRawMeta: begin
        if (meta_valid) begin
          meta_pop = 1'b1;
          block_start = 1'b1;
          block_escaped = 1'b1;
          state_d = meta.cbf ? StRawDrain : StRaw;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase

    // The last group of a coded block closes it
    if (record_pop && record_final && state_q != StRawDrain) begin
      state_d = StBlockEnd;
    end

    // Mark the block's last item as its end. A block whose last group sends no item
    // takes a cycle of its own for the mark.
    if (state_d == StBlockEnd && emit) begin
      item_end_block_d = 1'b1;
      state_d = block.tile_last ? StTileEnd : StMeta;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      rem_q <= '0;
      tcq_q <= '0;
      pass3_q <= 1'b0;
      pos_q <= '0;
      step_q <= '0;
      pass3_pos_q <= '0;
      pass3_here_q <= 1'b0;
      pass2_mask_q <= '0;
      prep_start_q <= 1'b0;
    end else begin
      state_q <= state_d;
      rem_q <= rem_d;
      tcq_q <= tcq_d;
      pass3_q <= pass3_d;
      pos_q <= pos_d;
      step_q <= step_d;
      pass3_pos_q <= pass3_pos_d;
      pass3_here_q <= pass3_here_d;
      pass2_mask_q <= pass2_mask_d;
      prep_start_q <= block_start && meta.cbf;
      if (prep_start_q) begin
        rem_q   <= budget;
        tcq_q   <= '0;
        pass3_q <= 1'b0;
      end
    end
  end

  // Raw header of an escaped block
  assign raw_valid_o = raw_valid;
  assign raw_last_o  = raw_last;

  // Tile report
  scp_bin_report u_report (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_start_i  (tile_start_i),
      .tile_job_i    (tile_job_i),
      .lossless_i    (lossless),
      .meta_pop_i    (meta_pop),
      .meta_i        (meta),
      .escaped_i     (block_escaped),
      .tile_end_i    ((state_q == StTileEnd && emit) || (raw_valid && raw_ready_i && raw_last)),
      .retire_valid_i(retire_valid_i),
      .sub_done_i    (sub_done_i),
      .sub_len_i     (sub_len_i),
      .sub_overflow_i(sub_overflow_i),
      .rpt_valid_o   (rpt_valid_o),
      .rpt_ready_i   (rpt_ready_i),
      .rpt_o         (rpt_o),
      .tile_done_o   (tile_done_o)
  );

  // Binarize and cut into packets
  scp_bin_emit u_emit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .item_valid_i     (emit),
      .item_ready_o     (item_free),
      .item_ctx_valid_i (item_ctx_valid_d),
      .item_ctx_idx_i   (item_ctx_idx_d),
      .item_ctx_bin_i   (item_ctx_bin_d),
      .item_term_valid_i(item_term_valid_d),
      .item_term_bin_i  (item_term_bin_d),
      .item_flush_i     (item_flush_d),
      .item_end_block_i (item_end_block_d),
      .item_rice_i      (item_rice_d),
      .item_value_i     (item_value_d),
      .item_length_i    (item_length_d),
      .item_rice_m_i    (item_rice_m_d),
      .pkt_valid_o      (pkt_valid_o),
      .pkt_ready_i      (pkt_ready_i),
      .pkt_o            (pkt_o)
  );

  // Only the quantizer mode, the transform-skip enable and the Rice parameter are read here.
  // The block stage codes the header fields, and the cap check reads the bound at the head.
  logic unused_fields;
  assign unused_fields = ^{cfg_i, record_nonzero, block.wbound, block.no_block, block.status,
                           block.hdr, block.qp};

  `SCP_ASSERT(budget_kept, state_q == StPass1 && emit |-> (rem_q != '0))
  `SCP_ASSERT(tile_start_idle, tile_start_i |-> state_q == StIdle)
  `SCP_ASSERT(record_in_group_states, record_pop |-> record_valid)
  `SCP_ASSERT(
      end_with_bins,
      emit && item_end_block_d && state_q != StBlockEnd |-> item_ctx_valid_d || item_term_valid_d || item_rice_d || (item_length_d != '0))
  `SCP_ASSERT_KNOWN(state_known, state_q)
  `SCP_COVER(budget_mid_group, state_q == StPass1 && emit && state_d == StPass2 && pass3_here_d)
  `SCP_COVER(pass3_entered, state_q == StPass3 && emit)
  `SCP_COVER(escape_started, state_q == StEscape && emit)
  `SCP_COVER(escape_with_error_end, state_q == StRaw && raw_valid && raw_ready_i && meta_pop)
  `SCP_ASSERT_HANDSHAKE(raw_hs, raw_valid_o, raw_ready_i, {raw_byte_o, raw_last_o})
  `SCP_ASSERT(raw_after_escape, raw_valid_o |-> escape_o)

endmodule
