// Concurrent forms of the job-slot start-order and exactly-once completion properties.
module abj_jobs_sva
  import abj_pkg::*;
#(
    parameter int unsigned Slots = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                start_fire_i,
    input job_id_t             start_slot_i,
    input logic                free_valid_i,
    input job_id_t             free_job_i,
    input logic    [Slots-1:0] done_i,
    input logic                entry_load_i,
    input job_id_t             entry_slot_i,

    // ENVIRONMENT
    input logic                dec_fire_i,
    input job_id_t             dec_job_i,
    input logic                dec_result_valid_i,
    input job_id_t             dec_result_job_i,
    input logic                table_req_fire_i,
    input logic                table_valid_i,
    input logic                table_killed_i,
    input job_id_t             table_job_i,
    input logic    [Slots-1:0] job_kill_i,
    input logic                cpl_data_fire_i,
    input logic                cpl_rsp_valid_i
);

  typedef logic [2:0] seq_t;

  // ENVIRONMENT RECORDS
  logic [Slots-1:0] dec_open_q;
  logic             table_open_q;
  logic [      2:0] cpl_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_open_q   <= '0;
      table_open_q <= 1'b0;
      cpl_owed_q   <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (dec_fire_i && 32'(dec_job_i) == s) begin
          dec_open_q[s] <= 1'b1;
        end else if (dec_result_valid_i && 32'(dec_result_job_i) == s) begin
          dec_open_q[s] <= 1'b0;
        end
      end
      if (table_req_fire_i) begin
        table_open_q <= 1'b1;
      end else if (table_valid_i) begin
        table_open_q <= 1'b0;
      end
      cpl_owed_q <= cpl_owed_q + 3'(cpl_data_fire_i) - 3'(cpl_rsp_valid_i);
    end
  end

  // JOB RECORDS
  logic [Slots-1:0] open_q;
  seq_t [Slots-1:0] number_q;
  seq_t             started_count_q;
  seq_t             freed_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= '0;
      number_q        <= '0;
      started_count_q <= '0;
      freed_count_q   <= '0;
    end else begin
      if (start_fire_i) begin
        started_count_q <= started_count_q + 1'b1;
      end
      if (free_valid_i) begin
        freed_count_q <= freed_count_q + 1'b1;
      end
      for (int s = 0; s < Slots; s++) begin
        if (start_fire_i && 32'(start_slot_i) == s) begin
          open_q[s]   <= 1'b1;
          number_q[s] <= started_count_q;
        end else if (free_valid_i && 32'(free_job_i) == s) begin
          open_q[s] <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  dec_result_open_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) dec_result_valid_i |-> dec_open_q[dec_result_job_i])
  else $error("abj_jobs_sva: decoder result for slot %0d with no job dispatched", dec_result_job_i);
  table_beat_open_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) table_valid_i |-> table_open_q && !table_req_fire_i)
  else $error("abj_jobs_sva: table beat with no read outstanding");
  table_kill_stopped_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) table_valid_i && table_killed_i |-> job_kill_i[table_job_i])
  else $error("abj_jobs_sva: table read killed for a job that is not stopped");
  cpl_rsp_owed_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) cpl_rsp_valid_i |-> cpl_owed_q != '0)
  else $error("abj_jobs_sva: completion write response with no entry written");

  slot_not_reused_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_fire_i |-> !open_q[start_slot_i])
  else $error("abj_jobs_sva: slot %0d started again before its completion", start_slot_i);
  free_only_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> open_q[free_job_i])
  else $error("abj_jobs_sva: completion of slot %0d, which holds no job", free_job_i);
  free_in_start_order_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> number_q[free_job_i] == freed_count_q
  )
  else
    $error(
        "abj_jobs_sva: completion of job %0d, expected job %0d", number_q[free_job_i], freed_count_q
    );
  free_only_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> done_i[free_job_i])
  else $error("abj_jobs_sva: completion of slot %0d before it is done", free_job_i);
  entry_only_done_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni) entry_load_i |-> done_i[entry_slot_i] && open_q[entry_slot_i]
  )
  else $error("abj_jobs_sva: completion entry of slot %0d taken before it is done", entry_slot_i);
  open_count_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni) 32'(seq_t'(started_count_q - freed_count_q)) <= Slots
  )
  else $error("abj_jobs_sva: more jobs open than slots");
  // verilator lint_on SYNCASYNCNET

endmodule
