rtl/abj_pkg.sv
rtl/abj_ram_1r1w.sv
rtl/abj_cn_lane.sv
rtl/abj_cn_array.sv
