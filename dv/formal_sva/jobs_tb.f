rtl/abj_pkg.sv
rtl/abj_code_load.sv
rtl/abj_job_ctrl.sv
rtl/abj_cpl.sv
dv/formal_sva/abj_jobs_sva.sv
dv/formal_sva/abj_jobs_sva_tb.sv
