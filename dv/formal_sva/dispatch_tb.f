rtl/abj_pkg.sv
rtl/abj_dispatch.sv
dv/formal_sva/abj_dispatch_sva.sv
dv/formal_sva/abj_dispatch_sva_tb.sv
