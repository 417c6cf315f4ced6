rtl/abj_rst_sync.sv
