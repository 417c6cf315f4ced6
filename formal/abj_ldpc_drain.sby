[tasks]
prove
prove_window
cover
cover_starved

[options]
prove: mode prove
prove: depth 3
prove_window: mode prove
prove_window: depth 4
cover: mode cover
cover: depth 16
cover_starved: mode cover
cover_starved: depth 20

[engines]
prove: smtbmc bitwuzla
prove_window: smtbmc bitwuzla
cover: smtbmc yices
cover_starved: smtbmc yices

[script]
prove: read_slang --top abj_drain_check -Wno-range-oob -D SYNTHESIS abj_pkg.sv abj_ldpc_fetch.sv abj_ldpc_scoreboard.sv abj_ldpc_wbuf.sv abj_ldpc_recfetch.sv abj_ldpc_iter.sv abj_ldpc_sched.sv abj_drain_check.sv
cover: read_slang --top abj_drain_check -Wno-range-oob -D SYNTHESIS abj_pkg.sv abj_ldpc_fetch.sv abj_ldpc_scoreboard.sv abj_ldpc_wbuf.sv abj_ldpc_recfetch.sv abj_ldpc_iter.sv abj_ldpc_sched.sv abj_drain_check.sv
cover_starved: read_slang --top abj_drain_check -G StarvedCover=1 -Wno-range-oob -D SYNTHESIS abj_pkg.sv abj_ldpc_fetch.sv abj_ldpc_scoreboard.sv abj_ldpc_wbuf.sv abj_ldpc_recfetch.sv abj_ldpc_iter.sv abj_ldpc_sched.sv abj_drain_check.sv
prove_window: read_slang --top abj_drain_check -G WindowCheck=1 -Wno-range-oob -D SYNTHESIS abj_pkg.sv abj_ldpc_fetch.sv abj_ldpc_scoreboard.sv abj_ldpc_wbuf.sv abj_ldpc_recfetch.sv abj_ldpc_iter.sv abj_ldpc_sched.sv abj_drain_check.sv
prep -top abj_drain_check

[files]
rtl/abj_pkg.sv
rtl/abj_ldpc_fetch.sv
rtl/abj_ldpc_scoreboard.sv
rtl/abj_ldpc_wbuf.sv
rtl/abj_ldpc_recfetch.sv
rtl/abj_ldpc_iter.sv
rtl/abj_ldpc_sched.sv
formal/abj_drain_check.sv
