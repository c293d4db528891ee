// Cover monitors bound into the design

bind scp_top scp_tb_cover_top #(
    .NUM_LANES(NUM_LANES)
) u_cover_top (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rst_n_i         (rst_n),
    .sched_idle_i    (sched_idle),
    .frame_start_i   (frame_start),
    .frame_cfg_i     (frame_cfg),
    .frame_done_i    (frame_done),
    .frame_status_i  (frame_status),
    .check_code_i    (check_code),
    .lane_cfg_i      (lane_cfg),
    .enc_job_valid_i (enc_job_valid),
    .enc_job_ready_i (enc_job_ready),
    .dec_job_valid_i (dec_job_valid),
    .dec_job_ready_i (dec_job_ready),
    .enc_rpt_valid_i (enc_rpt_valid),
    .enc_rpt_ready_i (enc_rpt_ready),
    .enc_rpt_i       (enc_rpt),
    .dec_rpt_valid_i (dec_rpt_valid),
    .dec_rpt_ready_i (dec_rpt_ready),
    .dec_rpt_i       (dec_rpt),
    .tbl_beat_valid_i(tbl_beat_valid),
    .apb_psel_i      (apb_psel_i),
    .apb_penable_i   (apb_penable_i),
    .apb_pwrite_i    (apb_pwrite_i),
    .apb_pready_i    (apb_pready_o),
    .apb_pslverr_i   (apb_pslverr_o),
    .irq_i           (irq_o),
    .axi_arvalid_i   (axi_arvalid_o),
    .axi_arready_i   (axi_arready_i),
    .axi_arid_i      (axi_arid_o),
    .axi_rvalid_i    (axi_rvalid_i),
    .axi_rready_i    (axi_rready_o),
    .axi_rid_i       (axi_rid_i),
    .axi_rresp_i     (axi_rresp_i),
    .axi_rlast_i     (axi_rlast_i),
    .axi_awvalid_i   (axi_awvalid_o),
    .axi_awready_i   (axi_awready_i),
    .axi_wvalid_i    (axi_wvalid_o),
    .axi_wready_i    (axi_wready_i),
    .axi_wlast_i     (axi_wlast_o),
    .axi_bvalid_i    (axi_bvalid_i),
    .axi_bready_i    (axi_bready_o),
    .axi_bresp_i     (axi_bresp_i)
);

bind scp_enc_lane scp_tb_cover_enc u_cover_enc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (cfg_i),
    .tile_start_i(tile_start),
    .meta_valid_i(meta_valid),
    .meta_ready_i(meta_ready),
    .meta_i      (meta)
);

bind scp_bin scp_tb_cover_ts u_cover_ts (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .pool_wr_valid_i(pool_wr_valid_i),
    .pool_wr_i      (pool_wr_i),
    .meta_valid_i   (meta_valid_i),
    .meta_ready_i   (meta_ready_o),
    .meta_i         (meta_i),
    .block_start_i  (block_start),
    .block_escaped_i(block_escaped)
);

bind scp_top scp_tb_cover_lossless #(
    .NUM_LANES(NUM_LANES)
) u_cover_lossless (
    .clk_i          (clk_i),
    .rst_n_i        (rst_n),
    .frame_start_i  (frame_start),
    .frame_cfg_i    (frame_cfg),
    .frame_done_i   (frame_done),
    .frame_status_i (frame_status),
    .check_code_i   (check_code),
    .lane_cfg_i     (lane_cfg),
    .dec_job_valid_i(dec_job_valid),
    .dec_job_ready_i(dec_job_ready),
    .enc_rpt_valid_i(enc_rpt_valid),
    .enc_rpt_ready_i(enc_rpt_ready),
    .enc_rpt_i      (enc_rpt),
    .dec_rpt_valid_i(dec_rpt_valid),
    .dec_rpt_ready_i(dec_rpt_ready),
    .dec_rpt_i      (dec_rpt)
);

bind scp_bin scp_tb_cover_rice u_cover_rice (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .pool_wr_valid_i(pool_wr_valid_i),
    .pool_wr_i      (pool_wr_i),
    .meta_valid_i   (meta_valid_i),
    .meta_ready_i   (meta_ready_o),
    .meta_i         (meta_i),
    .block_start_i  (block_start),
    .block_escaped_i(block_escaped)
);

bind scp_dma_block_parse scp_tb_cover_parse u_cover_parse (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .chroma_i    (chroma_i),
    .ts_en_i     (ts_en_i),
    .bad_header_i(stop_o && kind == RD_ITEM_BADHDR),
    .header_i    (block_hdr_raw_t'(word_i))
);

bind scp_bin_cap scp_tb_cover_cap #(
    .NEED_W (NeedW),
    .COUNT_W(CountW)
) u_cover_cap (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .pop_i     (pop_i),
    .fits_i    (fits_o),
    .escaped_i (escaped_q),
    .popped_i  (popped_q),
    .room_i    (room_q),
    .bound_i   (arrive_valid_i ? arrive_wbound_i : head_wbound_i)
);

bind scp_dec_lane scp_tb_cover_dec u_cover_dec (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg_i),
    .block_valid_i(deq_valid),
    .block_ready_i(deq_ready),
    .block_hdr_en_i(deq_hdr_en),
    .block_i(deq_hdr),
    .block_drop_i(deq_drop),
    .level_en_i(deq_lvl_en),
    .level_i(deq_lvl),
    .block_commit_i(deq_commit),
    .header_error_i(u_bacd.error_a),
    .field_error_i(u_bacd.field_error),
    .residual_error_i(u_bacd.walk_error),
    .end_mismatch_i(u_bacd.end_mismatch),
    .read_stop_i     (u_bacd.stop_q && u_bacd.stop_read_q),
    .write_error_i(bw_err_i && u_bacd.state_q != scp_bacd_pkg::StIdle)
);

bind scp_dma scp_tb_cover_dma #(
    .NUM_LANES(NUM_LANES),
    .SLOT_CAP (SlotCap),
    .CAP_W    (CapW)
) u_cover_dma (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .outstanding_i(outstanding)
);

bind scp_regs scp_tb_cover_regs u_cover_regs (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .access_i(access),
    .write_i(apb_pwrite_i),
    .table_access_i(is_table),
    .table_bank_i(table_bank),
    .bank_busy_i(bank_busy),
    .engine_busy_i(engine_q != EN_IDLE),
    .doorbell_refused_i(access && apb_pwrite_i && !is_table && word_addr == AddrDoorbell && !doorbell_ok),
    .irq_set_i(irq_set),
    .ring_fill_i(fill)
);
