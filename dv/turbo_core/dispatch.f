rtl/abj_pkg.sv
rtl/abj_dispatch.sv
dv/turbo_core/abj_dispatch_tb.sv
