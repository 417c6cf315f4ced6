rtl/abj_ldpc_scoreboard.sv
rtl/abj_ldpc_wbuf.sv
dv/formal_sva/abj_hazard_sva.sv
dv/formal_sva/abj_hazard_sva_tb.sv
