[tasks]
prove
prove_cycles
cover

[options]
prove: mode prove
prove: depth 2
prove_cycles: mode prove
prove_cycles: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
prove_cycles: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top abj_hazard_check -D SYNTHESIS abj_ldpc_scoreboard.sv abj_ldpc_wbuf.sv abj_hazard_check.sv
cover: read_slang --top abj_hazard_check -D SYNTHESIS abj_ldpc_scoreboard.sv abj_ldpc_wbuf.sv abj_hazard_check.sv
prove_cycles: read_slang --top abj_hazard_check -G Fairness=1 -D SYNTHESIS abj_ldpc_scoreboard.sv abj_ldpc_wbuf.sv abj_hazard_check.sv
prep -top abj_hazard_check

[files]
rtl/abj_ldpc_scoreboard.sv
rtl/abj_ldpc_wbuf.sv
formal/abj_hazard_check.sv
