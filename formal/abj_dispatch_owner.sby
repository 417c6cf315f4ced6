[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top abj_dispatch_check -D SYNTHESIS abj_pkg.sv abj_dispatch.sv abj_dispatch_check.sv
prep -top abj_dispatch_check

[files]
rtl/abj_pkg.sv
rtl/abj_dispatch.sv
formal/abj_dispatch_check.sv
