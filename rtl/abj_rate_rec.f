rtl/abj_pkg.sv
rtl/abj_rr_pkg.sv
rtl/abj_rr_div.sv
rtl/abj_rr_setup.sv
rtl/abj_rr_slot.sv
rtl/abj_rr_input.sv
rtl/abj_rr_pass.sv
rtl/abj_rr_write.sv
rtl/abj_rr_row.sv
rtl/abj_rr_rows.sv
rtl/abj_rate_rec.sv
