-f rtl/abj_top.f
dv/common/abj_dpi_pkg.sv
dv/common/abj_axil_bfm.sv
dv/top_turbo/abj_turbo_tb_pkg.sv
dv/top_turbo/abj_turbo_axi_mem.sv
dv/top_turbo/abj_top_turbo_tb.sv
