[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 12
prove: mode prove
prove: depth 8

[engines]
smtbmc yices

[script]
read_slang --top abj_fetch_check -D SYNTHESIS abj_pkg.sv abj_desc_check.sv abj_queue_fetch.sv abj_fetch_check.sv
prep -top abj_fetch_check

[files]
rtl/abj_pkg.sv
rtl/abj_desc_check.sv
rtl/abj_queue_fetch.sv
formal/abj_fetch_check.sv
