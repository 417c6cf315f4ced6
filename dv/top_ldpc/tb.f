-f rtl/abj_top.f
dv/common/abj_dpi_pkg.sv
dv/common/abj_axil_bfm.sv
dv/top_ldpc/abj_ldpc_tb_pkg.sv
dv/top_ldpc/abj_ldpc_axi_mem.sv
dv/top_ldpc/abj_top_ldpc_tb.sv
