rtl/abj_pkg.sv
rtl/abj_dispatch.sv
