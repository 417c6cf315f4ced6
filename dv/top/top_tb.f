-f rtl/abj_top.f
+incdir+dv/top
dv/common/abj_dpi_pkg.sv
dv/common/abj_tb_pkg.sv
dv/common/abj_axil_bfm.sv
dv/common/abj_top_cover.sv
dv/common/abj_xcheck.sv
dv/common/abj_axi_mem.sv
dv/top/abj_top_tb.sv
