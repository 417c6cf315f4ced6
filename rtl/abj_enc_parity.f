rtl/abj_enc_pkg.sv
rtl/abj_enc_parity.sv
