-f dv/top_ldpc/tb.f
