rtl/abj_pkg.sv
rtl/abj_harq_pkg.sv
rtl/abj_fifo.sv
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
rtl/abj_dma_rd_share.sv
rtl/abj_cb_load.sv
rtl/abj_cb_land.sv
rtl/abj_cb_outpass.sv
rtl/abj_out_pack.sv
rtl/abj_cb_table.sv
rtl/abj_cb_seq.sv
rtl/abj_cb_ctrl.sv
