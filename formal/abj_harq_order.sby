[tasks]
prove
prove_held
bmc
cover

[options]
prove: mode prove
prove: depth 2
prove_held: mode prove
prove_held: depth 2
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 56

[engines]
prove: smtbmc bitwuzla
prove_held: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top abj_harq_check --unroll-limit=100000 -G HeldRequests=0 -D SYNTHESIS abj_pkg.sv abj_harq_pkg.sv abj_fifo.sv abj_rr_row.sv abj_harq_walk.sv abj_harq_gather.sv abj_harq_comb.sv abj_harq_pack.sv abj_harq.sv abj_harq_check.sv
prove_held: read_slang --top abj_harq_check --unroll-limit=100000 -G PositionAids=1 -D SYNTHESIS abj_pkg.sv abj_harq_pkg.sv abj_fifo.sv abj_rr_row.sv abj_harq_walk.sv abj_harq_gather.sv abj_harq_comb.sv abj_harq_pack.sv abj_harq.sv abj_harq_check.sv
bmc: read_slang --top abj_harq_check --unroll-limit=100000 -D SYNTHESIS abj_pkg.sv abj_harq_pkg.sv abj_fifo.sv abj_rr_row.sv abj_harq_walk.sv abj_harq_gather.sv abj_harq_comb.sv abj_harq_pack.sv abj_harq.sv abj_harq_check.sv
cover: read_slang --top abj_harq_check --unroll-limit=100000 -G SmallBlocks=1 -D SYNTHESIS abj_pkg.sv abj_harq_pkg.sv abj_fifo.sv abj_rr_row.sv abj_harq_walk.sv abj_harq_gather.sv abj_harq_comb.sv abj_harq_pack.sv abj_harq.sv abj_harq_check.sv
prep -top abj_harq_check

[files]
rtl/abj_pkg.sv
rtl/abj_harq_pkg.sv
rtl/abj_fifo.sv
rtl/abj_rr_row.sv
rtl/abj_harq_walk.sv
rtl/abj_harq_gather.sv
rtl/abj_harq_comb.sv
rtl/abj_harq_pack.sv
rtl/abj_harq.sv
formal/abj_harq_check.sv
