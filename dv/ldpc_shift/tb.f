-f rtl/abj_ldpc_shift.f
dv/ldpc_shift/abj_ldpc_shift_tb.sv
