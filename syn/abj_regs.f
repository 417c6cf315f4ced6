rtl/abj_pkg.sv
rtl/abj_regs.sv
