rtl/abj_pkg.sv
rtl/abj_turbo_acs.sv
rtl/abj_turbo_siso_ext.sv
rtl/abj_turbo_siso_lane.sv
rtl/abj_turbo_siso.sv
