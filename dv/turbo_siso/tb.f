-f rtl/abj_turbo_siso.f
dv/turbo_siso/abj_turbo_siso_tb.sv
