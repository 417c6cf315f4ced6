rtl/abj_pkg.sv
rtl/abj_ram_sp.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_256x64.sv
rtl/abj_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_128x64.sv
rtl/abj_mem.sv
rtl/abj_ldpc_intake.sv
rtl/abj_ldpc_wbuf.sv
rtl/abj_ldpc_scoreboard.sv
rtl/abj_ldpc_fetch.sv
rtl/abj_ldpc_iter.sv
rtl/abj_ldpc_recfetch.sv
rtl/abj_ldpc_sched.sv
rtl/abj_ldpc_shift.sv
rtl/abj_cn_lane.sv
rtl/abj_cn_array.sv
rtl/abj_ldpc_core.sv
