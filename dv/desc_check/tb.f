rtl/abj_pkg.sv
rtl/abj_desc_check.sv
dv/common/abj_dpi_pkg.sv
dv/desc_check/abj_desc_check_tb.sv
