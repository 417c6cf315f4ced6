-f rtl/abj_rate_rec.f
dv/rate_rec/abj_rate_rec_tb.sv
