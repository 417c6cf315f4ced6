-f rtl/abj_top.f
dv/gate/abj_gate_reset_tb.sv
