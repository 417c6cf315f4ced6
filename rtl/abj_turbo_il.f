rtl/abj_pkg.sv
rtl/abj_turbo_il_pkg.sv
rtl/abj_turbo_qpp.sv
rtl/abj_turbo_net.sv
rtl/abj_turbo_il.sv
