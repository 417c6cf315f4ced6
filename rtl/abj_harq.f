rtl/abj_pkg.sv
rtl/abj_harq_pkg.sv
rtl/abj_fifo.sv
rtl/abj_rr_row.sv
rtl/abj_harq_walk.sv
rtl/abj_harq_gather.sv
rtl/abj_harq_comb.sv
rtl/abj_harq_pack.sv
rtl/abj_harq.sv
