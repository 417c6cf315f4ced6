-f rtl/abj_enc_rm.f
rtl/abj_enc_parity.sv
rtl/abj_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_128x64.sv
dv/ldpc_enc_core/abj_enc_core_tb.sv
