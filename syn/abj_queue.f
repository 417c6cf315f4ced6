rtl/abj_pkg.sv
rtl/abj_fifo.sv
rtl/abj_desc_check.sv
rtl/abj_queue_fetch.sv
rtl/abj_queue_arb.sv
rtl/abj_code_load.sv
rtl/abj_job_ctrl.sv
rtl/abj_cpl.sv
rtl/abj_queue.sv
