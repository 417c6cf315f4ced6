rtl/abj_pkg.sv
rtl/abj_desc_check.sv
rtl/abj_queue_fetch.sv
dv/formal_sva/abj_fetch_sva.sv
dv/formal_sva/abj_fetch_sva_tb.sv
