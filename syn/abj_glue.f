rtl/abj_pkg.sv
rtl/abj_fifo.sv
rtl/abj_dma_rd_share.sv
rtl/abj_glue.sv
