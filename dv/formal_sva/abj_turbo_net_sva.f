rtl/abj_turbo_il_pkg.sv
rtl/abj_turbo_net.sv
dv/formal_sva/abj_turbo_net_sva.sv
dv/formal_sva/abj_turbo_net_sva_tb.sv
