-f rtl/abj_cn_array.f
dv/cn_array/abj_cn_array_tb.sv
