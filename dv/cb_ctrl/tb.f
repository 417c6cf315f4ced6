-f rtl/abj_ldpc.f
rtl/abj_dma_pkg.sv
rtl/abj_dma_arb.sv
rtl/abj_dma_split.sv
rtl/abj_dma_rd_out.sv
rtl/abj_dma_rd.sv
rtl/abj_dma_wr_data.sv
rtl/abj_dma_wr.sv
rtl/abj_dma.sv
dv/cb_ctrl/abj_cb_ctrl_tb.sv
