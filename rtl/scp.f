+incdir+rtl/common
rtl/pkg/scp_pkg.sv
rtl/enc/scp_bin_pkg.sv
rtl/dec/scp_bacd_pkg.sv
rtl/common/scp_fifo.sv
rtl/common/scp_ram_1p.sv
rtl/common/scp_ram_1r1w.sv
rtl/common/scp_reg_slice.sv
rtl/common/scp_reset_sync.sv
rtl/regs/scp_regs.sv
rtl/regs/scp_regs_table.sv
rtl/sched/scp_divider.sv
rtl/sched/scp_sched.sv
rtl/sched/scp_sched_dispatch.sv
rtl/sched/scp_sched_setup.sv
rtl/dma/scp_dma.sv
rtl/dma/scp_dma_block_parse.sv
rtl/dma/scp_dma_block_writer.sv
rtl/dma/scp_dma_landing.sv
rtl/dma/scp_dma_ram_fifo.sv
rtl/dma/scp_dma_rd_issue.sv
rtl/dma/scp_dma_rd_slots.sv
rtl/dma/scp_dma_wr.sv
rtl/dma/scp_rr_arb.sv
rtl/enc/scp_bace.sv
rtl/enc/scp_bin.sv
rtl/enc/scp_bin_block.sv
rtl/enc/scp_bin_cap.sv
rtl/enc/scp_bin_emit.sv
rtl/enc/scp_bin_header.sv
rtl/enc/scp_bin_pass.sv
rtl/enc/scp_bin_prep.sv
rtl/enc/scp_bin_report.sv
rtl/enc/scp_bin_ts.sv
rtl/enc/scp_bin_ts_tmpl.sv
rtl/enc/scp_ctx.sv
rtl/enc/scp_lag.sv
rtl/enc/scp_rc.sv
rtl/enc/scp_sdh.sv
rtl/enc/scp_tcq_cost_pkg.sv
rtl/enc/scp_tcq_trellis_pkg.sv
rtl/enc/scp_tcq_trellis_costs.sv
rtl/enc/scp_tcq_trellis_front.sv
rtl/enc/scp_tcq_trellis_acs.sv
rtl/enc/scp_tcq_trellis_trace.sv
rtl/enc/scp_tcq_trellis_out.sv
rtl/enc/scp_tcq_trellis_store.sv
rtl/enc/scp_tcq_trellis.sv
rtl/enc/scp_tcq_weights.sv
rtl/enc/scp_tcq.sv
rtl/enc/scp_tcq_map.sv
rtl/enc/scp_tcq_ingest.sv
rtl/enc/scp_tcq_pool.sv
rtl/enc/scp_tcq_prep.sv
rtl/enc/scp_tcq_quant.sv
rtl/enc/scp_tcq_lanes.sv
rtl/enc/scp_tcq_assemble.sv
rtl/enc/scp_tcq_recip_rom.sv
rtl/enc/scp_tcq_scaler.sv
rtl/enc/scp_tcq_scan_step.sv
rtl/dec/scp_bacd.sv
rtl/dec/scp_bacd_hdr.sv
rtl/dec/scp_bacd_bits.sv
rtl/dec/scp_bacd_emit.sv
rtl/dec/scp_bacd_walk.sv
rtl/dec/scp_bacd_engine.sv
rtl/dec/scp_bacd_field.sv
rtl/dec/scp_bacd_plan.sv
rtl/dec/scp_bacd_tmpl.sv
rtl/dec/scp_bacd_ts.sv
rtl/dec/scp_deq.sv
rtl/dec/scp_deq_scale.sv
rtl/dec/scp_deq_out.sv
rtl/dec/scp_dec_lane.sv
rtl/enc/scp_enc_lane.sv
rtl/pack/scp_pack_burst.sv
rtl/pack/scp_pack_lane_writer.sv
rtl/pack/scp_pack_ctl.sv
rtl/pack/scp_pack.sv
rtl/top/scp_top.sv
