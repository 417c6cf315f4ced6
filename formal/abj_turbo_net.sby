[tasks]
prove_smt
prove_pdr

[options]
mode prove

[engines]
prove_smt: smtbmc yices
prove_pdr: abc pdr

[script]
read_slang --top abj_turbo_net_check -D SYNTHESIS abj_turbo_il_pkg.sv abj_turbo_net.sv abj_turbo_net_check.sv
prep -top abj_turbo_net_check

[files]
rtl/abj_turbo_il_pkg.sv
rtl/abj_turbo_net.sv
formal/abj_turbo_net_check.sv
