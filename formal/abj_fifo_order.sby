[tasks]
depth4_pdr
depth4_induction
depth3_pdr

[options]
mode prove
depth4_induction: depth 8

[engines]
depth4_pdr: abc pdr
depth4_induction: smtbmc yices
depth3_pdr: abc pdr

[script]
depth4_pdr: read_slang --top abj_fifo_check -G Depth=4 -D SYNTHESIS abj_pkg.sv abj_fifo.sv abj_fifo_check.sv
depth4_induction: read_slang --top abj_fifo_check -G Depth=4 -D SYNTHESIS abj_pkg.sv abj_fifo.sv abj_fifo_check.sv
depth3_pdr: read_slang --top abj_fifo_check -G Depth=3 -D SYNTHESIS abj_pkg.sv abj_fifo.sv abj_fifo_check.sv
prep -top abj_fifo_check

[files]
rtl/abj_pkg.sv
rtl/abj_fifo.sv
formal/abj_fifo_check.sv
