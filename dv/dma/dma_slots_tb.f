rtl/abj_pkg.sv
rtl/abj_dma_pkg.sv
rtl/abj_fifo.sv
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
dv/dma/abj_dma_tb_pkg.sv
dv/dma/abj_dma_mem.sv
dv/dma/abj_dma_tb.sv
dv/dma/abj_dma_slots_sva.sv
dv/dma/abj_dma_slots_tb.sv
