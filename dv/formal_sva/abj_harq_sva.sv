// Concurrent form of the HARQ read-after-write rule.
module abj_harq_sva
  import abj_pkg::*;
#(
    parameter int unsigned Slots = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                rd_req_valid_i,
    input logic                rd_req_ready_i,
    input job_id_t             rd_req_job_i,
    input logic                rd_valid_i,
    input logic                rd_ready_i,
    input logic                rd_last_i,
    input logic                wr_req_valid_i,
    input logic                wr_req_ready_i,
    input job_id_t             wr_req_job_i,
    input logic                wr_rsp_valid_i,
    input logic                wr_rsp_ready_i,
    input logic    [Slots-1:0] wr_open_i
);

  // READS AND WRITES IN FLIGHT
  // Write responses return in request order.
  int unsigned             reads_open_q;
  job_id_t                 pending_q    [    $];
  int unsigned             per_job_q    [Slots];
  logic                    offered_q;
  logic        [Slots-1:0] job_open;
  logic        [Slots-1:0] other_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open_q <= 0;
      pending_q.delete();
      for (int s = 0; s < Slots; s++) per_job_q[s] <= 0;
      offered_q <= 1'b0;
    end else begin
      int unsigned per_job_next[Slots];
      reads_open_q <= reads_open_q + 32'(rd_req_valid_i && rd_req_ready_i)
                      - 32'(rd_valid_i && rd_ready_i && rd_last_i);
      offered_q <= rd_req_valid_i && !rd_req_ready_i;
      per_job_next = per_job_q;
      if (wr_rsp_valid_i && wr_rsp_ready_i && pending_q.size() != 0) begin
        per_job_next[pending_q[0]]--;
        void'(pending_q.pop_front());
      end
      if (wr_req_valid_i && wr_req_ready_i) begin
        per_job_next[wr_req_job_i]++;
        pending_q.push_back(wr_req_job_i);
      end
      per_job_q <= per_job_next;
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      job_open[s]   = per_job_q[s] != 0;
      other_open[s] = job_open[s] && job_id_t'(s) != rd_req_job_i;
    end
  end

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  read_open_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> reads_open_q != 0)
  else $error("abj_harq_sva: read beat with no read open");
  response_open_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> pending_q.size() != 0)
  else $error("abj_harq_sva: write response with no write open");

  new_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_i && !offered_q |-> other_open == '0)
  else
    $error(
        "abj_harq_sva: read of job %0d offered while other jobs have writes open (%b)",
        rd_req_job_i,
        other_open
    );
  read_after_writes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_i && rd_req_ready_i |-> other_open == '0)
  else
    $error(
        "abj_harq_sva: read of job %0d issued while other jobs have writes open (%b)",
        rd_req_job_i,
        other_open
    );
  open_flags_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_open_i == job_open)
  else $error("abj_harq_sva: open-write flags %b, expected %b", wr_open_i, job_open);
  // verilator lint_on SYNCASYNCNET

  // REACHABILITY
  // A read that fires after writes of other jobs held it back shows that the rule was exercised.
  logic        waited_q;
  int unsigned waited_reads;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q     <= 1'b0;
      waited_reads <= 0;
    end else if (rd_req_valid_i && rd_req_ready_i) begin
      waited_q     <= 1'b0;
      waited_reads <= waited_reads + 32'(waited_q);
    end else if (other_open != '0) begin
      waited_q <= 1'b1;
    end
  end

  final begin
    $display("abj_harq_sva: %0d reads waited for writes of other jobs", waited_reads);
    if (waited_reads == 0) $error("abj_harq_sva: no read waited for writes of another job");
  end

endmodule
