-f rtl/abj_ldpc_enc.f
rtl/abj_dma_pkg.sv
rtl/abj_dma_arb.sv
rtl/abj_dma_split.sv
rtl/abj_dma_rd_out.sv
rtl/abj_dma_rd.sv
rtl/abj_dma_wr_data.sv
rtl/abj_dma_wr.sv
rtl/abj_dma.sv
dv/dma/abj_dma_tb_pkg.sv
dv/dma/abj_dma_mem.sv
dv/ldpc_enc/abj_ldpc_enc_tb.sv
