-f rtl/abj_crc.f
dv/crc/abj_crc_tb.sv
