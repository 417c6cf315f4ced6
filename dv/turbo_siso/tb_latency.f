-f rtl/abj_turbo_siso.f
dv/turbo_siso/abj_turbo_siso_tb.sv
dv/turbo_siso/abj_turbo_siso_lat1_tb.sv
dv/turbo_siso/abj_turbo_siso_lat6_tb.sv
