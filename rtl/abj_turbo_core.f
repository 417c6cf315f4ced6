rtl/abj_pkg.sv
rtl/abj_turbo_il_pkg.sv
rtl/abj_fifo.sv
rtl/abj_crc.sv
rtl/abj_turbo_qpp.sv
rtl/abj_turbo_net.sv
rtl/abj_turbo_acs.sv
rtl/abj_turbo_siso_ext.sv
rtl/abj_turbo_siso_lane.sv
rtl/abj_turbo_siso.sv
rtl/abj_turbo_mem.sv
rtl/abj_turbo_ctrl_land.sv
rtl/abj_turbo_ctrl_copy.sv
rtl/abj_turbo_ctrl_out.sv
rtl/abj_turbo_ctrl.sv
rtl/abj_turbo_core.sv
