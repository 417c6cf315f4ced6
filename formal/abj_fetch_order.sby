[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top abj_fetch_check -D SYNTHESIS abj_pkg.sv abj_desc_check.sv abj_queue_fetch.sv abj_fetch_check.sv
prep -top abj_fetch_check

[files]
rtl/abj_pkg.sv
rtl/abj_desc_check.sv
rtl/abj_queue_fetch.sv
formal/abj_fetch_check.sv
