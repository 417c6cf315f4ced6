-f rtl/abj_ldpc_core.f
dv/ldpc_core/abj_ldpc_core_tb.sv
