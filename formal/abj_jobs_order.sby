[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top abj_jobs_check -D SYNTHESIS abj_pkg.sv abj_code_load.sv abj_job_ctrl.sv abj_cpl.sv abj_jobs_check.sv
prep -top abj_jobs_check

[files]
rtl/abj_pkg.sv
rtl/abj_code_load.sv
rtl/abj_job_ctrl.sv
rtl/abj_cpl.sv
formal/abj_jobs_check.sv
