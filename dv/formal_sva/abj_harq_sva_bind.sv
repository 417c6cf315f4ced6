// Places the read-after-write checker in every HARQ combiner.
bind abj_harq abj_harq_sva #(
    .Slots(Slots)
) u_harq_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rd_req_valid_i(rd_req_valid_o),
    .rd_req_ready_i(rd_req_ready_i),
    .rd_req_job_i  (rd_req_o.job),
    .rd_valid_i    (rd_valid_i),
    .rd_ready_i    (rd_ready_o),
    .rd_last_i     (rd_i.last),
    .wr_req_valid_i(wr_req_valid_o),
    .wr_req_ready_i(wr_req_ready_i),
    .wr_req_job_i  (wr_req_o.job),
    .wr_rsp_valid_i(wr_rsp_valid_i),
    .wr_rsp_ready_i(wr_rsp_ready_o),
    .wr_open_i     (wr_open_o)
);
