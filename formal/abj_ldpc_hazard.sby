[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top abj_hazard_check -D SYNTHESIS abj_ldpc_scoreboard.sv abj_ldpc_wbuf.sv abj_hazard_check.sv
prep -top abj_hazard_check

[files]
rtl/abj_ldpc_scoreboard.sv
rtl/abj_ldpc_wbuf.sv
formal/abj_hazard_check.sv
