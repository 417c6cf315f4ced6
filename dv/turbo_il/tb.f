-f rtl/abj_turbo_il.f
dv/turbo_il/abj_turbo_il_tb.sv
