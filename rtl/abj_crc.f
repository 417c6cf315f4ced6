rtl/abj_crc.sv
