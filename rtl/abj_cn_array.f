rtl/abj_pkg.sv
rtl/abj_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_128x64.sv
rtl/abj_cn_lane.sv
rtl/abj_cn_array.sv
