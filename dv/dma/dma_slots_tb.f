-f dv/dma/dma_tb.f
dv/dma/abj_dma_slots_sva.sv
dv/dma/abj_dma_slots_tb.sv
