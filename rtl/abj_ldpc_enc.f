rtl/abj_pkg.sv
rtl/abj_enc_pkg.sv
rtl/abj_fifo.sv
rtl/abj_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_128x64.sv
rtl/abj_crc.sv
rtl/abj_rr_div.sv
rtl/abj_dma_rd_share.sv
rtl/abj_enc_setup.sv
rtl/abj_enc_table.sv
rtl/abj_enc_intake.sv
rtl/abj_enc_out.sv
rtl/abj_enc_parity.sv
rtl/abj_enc_rm.sv
rtl/abj_ldpc_enc.sv
