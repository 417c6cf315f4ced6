rtl/abj_pkg.sv
rtl/abj_enc_pkg.sv
rtl/abj_harq_pkg.sv
rtl/abj_dma_pkg.sv
rtl/abj_fifo.sv
rtl/abj_ram_sp.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_256x64.sv
rtl/abj_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_128x64.sv
rtl/abj_dma_arb.sv
rtl/abj_dma_split.sv
rtl/abj_dma_rd_out.sv
rtl/abj_dma_rd.sv
rtl/abj_dma_wr_data.sv
rtl/abj_dma_wr.sv
rtl/abj_dma.sv
rtl/abj_dma_rd_share.sv
rtl/abj_rst_sync.sv
rtl/abj_regs.sv
rtl/abj_desc_check.sv
rtl/abj_queue_fetch.sv
rtl/abj_queue_arb.sv
rtl/abj_code_load.sv
rtl/abj_job_ctrl.sv
rtl/abj_cpl.sv
rtl/abj_queue.sv
rtl/abj_mem.sv
rtl/abj_ldpc_intake.sv
rtl/abj_ldpc_wbuf.sv
rtl/abj_ldpc_scoreboard.sv
rtl/abj_ldpc_fetch.sv
rtl/abj_ldpc_iter.sv
rtl/abj_ldpc_recfetch.sv
rtl/abj_ldpc_sched.sv
rtl/abj_ldpc_shift.sv
rtl/abj_cn_lane.sv
rtl/abj_cn_array.sv
rtl/abj_ldpc_core.sv
rtl/abj_rr_pkg.sv
rtl/abj_rr_div.sv
rtl/abj_rr_setup.sv
rtl/abj_rr_slot.sv
rtl/abj_rr_input.sv
rtl/abj_rr_pass.sv
rtl/abj_rr_write.sv
rtl/abj_rr_row.sv
rtl/abj_rr_rows.sv
rtl/abj_rate_rec.sv
rtl/abj_harq_walk.sv
rtl/abj_harq_gather.sv
rtl/abj_harq_comb.sv
rtl/abj_harq_pack.sv
rtl/abj_harq.sv
rtl/abj_crc.sv
rtl/abj_cb_load.sv
rtl/abj_cb_land.sv
rtl/abj_cb_outpass.sv
rtl/abj_out_pack.sv
rtl/abj_cb_table.sv
rtl/abj_cb_seq.sv
rtl/abj_cb_ctrl.sv
rtl/abj_ldpc.sv
rtl/abj_turbo_il_pkg.sv
rtl/abj_turbo_qpp.sv
rtl/abj_turbo_net.sv
rtl/abj_turbo_acs.sv
rtl/abj_turbo_siso_ext.sv
rtl/abj_turbo_siso_lane.sv
rtl/abj_turbo_siso.sv
rtl/abj_turbo_mem.sv
rtl/abj_turbo_ctrl_land.sv
rtl/abj_turbo_ctrl_copy.sv
rtl/abj_turbo_ctrl_out.sv
rtl/abj_turbo_ctrl.sv
rtl/abj_turbo_core.sv
rtl/abj_dispatch.sv
rtl/abj_enc_setup.sv
rtl/abj_enc_table.sv
rtl/abj_enc_intake.sv
rtl/abj_enc_out.sv
rtl/abj_enc_parity.sv
rtl/abj_enc_rm.sv
rtl/abj_ldpc_enc.sv
rtl/abj_glue.sv
rtl/abj_top.sv
