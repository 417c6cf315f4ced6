[tasks]
bmc
prove_induction
cover

[options]
bmc: mode bmc
bmc: depth 12
prove_induction: mode prove
prove_induction: depth 1
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
prove_induction: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top abj_dma_slots_check -D SYNTHESIS abj_pkg.sv abj_dma_pkg.sv abj_fifo.sv abj_ram_1r1w.sv fakeregfile_32x46.sv abj_dma_arb.sv abj_dma_split.sv abj_dma_rd_out.sv abj_dma_rd.sv abj_dma_slots_check.sv
prep -top abj_dma_slots_check
prove_induction: memory_map
prove_induction: flatten

[files]
rtl/abj_pkg.sv
rtl/abj_dma_pkg.sv
rtl/abj_fifo.sv
rtl/abj_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/abj_dma_arb.sv
rtl/abj_dma_split.sv
rtl/abj_dma_rd_out.sv
rtl/abj_dma_rd.sv
formal/abj_dma_slots_check.sv
