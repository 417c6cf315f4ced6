rtl/abj_fifo.sv
dv/formal_sva/abj_fifo_sva.sv
dv/formal_sva/abj_fifo_sva_tb.sv
