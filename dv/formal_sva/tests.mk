TESTS += formal_sva_fifo
formal_sva_fifo_FILES := dv/formal_sva/fifo_tb.f
formal_sva_fifo_TOP := abj_fifo_sva_tb
formal_sva_fifo_SEEDS := 1 2 3
formal_sva_fifo_ARGS :=
formal_sva_fifo_C :=

TESTS += formal_sva_jobs
formal_sva_jobs_FILES := dv/formal_sva/jobs_tb.f
formal_sva_jobs_TOP := abj_jobs_sva_tb
formal_sva_jobs_SEEDS := 1 2 3
formal_sva_jobs_ARGS :=
formal_sva_jobs_C :=

TESTS += formal_sva_fetch
formal_sva_fetch_FILES := dv/formal_sva/fetch_tb.f
formal_sva_fetch_TOP := abj_fetch_sva_tb
formal_sva_fetch_SEEDS := 1 2 3
formal_sva_fetch_ARGS :=
formal_sva_fetch_C :=

TESTS += formal_sva_dispatch
formal_sva_dispatch_FILES := dv/formal_sva/dispatch_tb.f
formal_sva_dispatch_TOP := abj_dispatch_sva_tb
formal_sva_dispatch_SEEDS := 1 2 3
formal_sva_dispatch_ARGS :=
formal_sva_dispatch_C :=

TESTS += formal_sva_hazard
formal_sva_hazard_FILES := dv/formal_sva/hazard_tb.f
formal_sva_hazard_TOP := abj_hazard_sva_tb
formal_sva_hazard_SEEDS := 1 2 3
formal_sva_hazard_ARGS :=
formal_sva_hazard_C :=

TESTS += formal_sva_harq
formal_sva_harq_FILES := dv/formal_sva/harq_tb.f
formal_sva_harq_TOP := abj_harq_tb
formal_sva_harq_SEEDS := 1 2 3
formal_sva_harq_ARGS := +test=random
formal_sva_harq_C :=
