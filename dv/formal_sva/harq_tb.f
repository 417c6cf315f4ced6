-f dv/harq/tb.f
dv/formal_sva/abj_harq_sva.sv
dv/formal_sva/abj_harq_sva_bind.sv
