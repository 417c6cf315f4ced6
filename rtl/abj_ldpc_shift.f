rtl/abj_pkg.sv
rtl/abj_ldpc_shift.sv
