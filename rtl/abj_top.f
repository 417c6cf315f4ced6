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
rtl/abj_rst_sync.sv
rtl/abj_regs.sv
rtl/abj_desc_check.sv
rtl/abj_queue_fetch.sv
rtl/abj_queue_arb.sv
rtl/abj_code_load.sv
rtl/abj_job_ctrl.sv
rtl/abj_cpl.sv
rtl/abj_queue.sv
rtl/abj_top.sv
