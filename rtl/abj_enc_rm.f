rtl/abj_pkg.sv
rtl/abj_enc_pkg.sv
rtl/abj_rr_div.sv
rtl/abj_enc_rm.sv
