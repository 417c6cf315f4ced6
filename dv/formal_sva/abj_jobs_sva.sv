// Concurrent forms of the job-slot completion order and exactly-once completion properties.
module abj_jobs_sva
  import abj_pkg::*;
#(
    parameter int unsigned Slots = 4
) (
    input logic                clk_i,
    input logic                rst_ni,

    // JOB SLOTS
    input logic                start_fire_i,
    input job_id_t             start_slot_i,
    input logic    [      1:0] start_queue_i,
    input logic                start_encode_i,     // LDPC_ENC side of the slot rule
    input logic                start_table_job_i,  // a running LDPC or LDPC_ENC job
    input logic                start_code_load_i,  // a running CODE_LOAD
    input logic    [Slots-1:0] ended_i,            // done and out of the dispatch queues
    input logic    [Slots-1:0] done_i,
    input logic                free_valid_i,
    input job_id_t             free_job_i,
    input logic                entry_load_i,
    input job_id_t             entry_slot_i,
    input logic    [      1:0] slot_free_i,
    input logic    [      3:0] ring_held_i,
    input logic                load_done_i,
    input logic                table_taken_i,      // dispatch or NO_CODE_TABLE of a job with a table
    input job_id_t             table_job_i,

    // ENVIRONMENT
    input logic                dec_fire_i,
    input job_id_t             dec_job_i,
    input logic                dec_result_valid_i,
    input job_id_t             dec_result_job_i,
    input logic                enc_fire_i,
    input job_id_t             enc_job_i,
    input logic                enc_result_valid_i,
    input job_id_t             enc_result_job_i,
    input logic                table_req_fire_i,
    input logic                table_valid_i,
    input logic                table_killed_i,
    input job_id_t             table_req_job_i,
    input logic    [Slots-1:0] job_kill_i,
    input logic    [Slots-1:0][1:0] job_error_i,  // failing AXI response of each slot
    input logic    [Slots-1:0]      engine_open_i,
    input logic    [Slots-1:0][1:0] state_i,      // free, run, stop, done
    input logic    [Slots-1:0][7:0] status_i,
    input logic                cpl_data_fire_i,
    input logic                cpl_rsp_valid_i
);

  typedef logic [2:0] seq_t;
  typedef logic [1:0] ring_t;

  // ENVIRONMENT RECORDS
  logic [Slots-1:0] dec_open_q;
  logic [Slots-1:0] enc_open_q;
  logic             table_open_q;
  logic [      2:0] cpl_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_open_q   <= '0;
      enc_open_q   <= '0;
      table_open_q <= 1'b0;
      cpl_owed_q   <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (dec_fire_i && 32'(dec_job_i) == s) begin
          dec_open_q[s] <= 1'b1;
        end else if (dec_result_valid_i && 32'(dec_result_job_i) == s) begin
          dec_open_q[s] <= 1'b0;
        end
        if (enc_fire_i && 32'(enc_job_i) == s) begin
          enc_open_q[s] <= 1'b1;
        end else if (enc_result_valid_i && 32'(enc_result_job_i) == s) begin
          enc_open_q[s] <= 1'b0;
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
  // A job is older than another of its ring when it started first, and ready when it has ended
  // and every older job of its ring is ready. Ready jobs are numbered in ready order, the lower
  // ring first within one cycle.
  logic  [Slots-1:0]            open_q;
  ring_t [Slots-1:0]            ring_q;
  logic  [Slots-1:0]            encode_q;
  logic  [Slots-1:0][Slots-1:0] older_q;
  logic  [Slots-1:0]            ready_q;
  seq_t  [Slots-1:0]            ready_number_q;
  seq_t                         started_count_q;
  seq_t                         freed_count_q;
  seq_t                         ready_count_q;
  logic  [Slots-1:0]            ready_now;
  seq_t  [Slots-1:0]            ready_rank;
  seq_t                         ready_step;
  logic  [Slots-1:0]            same_ring;

  for (genvar s = 0; s < Slots; s++) begin : g_ready
    assign ready_now[s] = open_q[s] && ended_i[s] && !ready_q[s] && (older_q[s] & ~ready_q & open_q) == '0;
    assign same_ring[s] = open_q[s] && ring_q[s] == start_queue_i;
  end

  always_comb begin
    ready_step = '0;
    for (int s = 0; s < Slots; s++) begin
      ready_step = ready_step + seq_t'(ready_now[s]);
      ready_rank[s] = '0;
      for (int t = 0; t < Slots; t++) begin
        if (ready_now[t] && ring_q[t] < ring_q[s]) begin
          ready_rank[s] = ready_rank[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= '0;
      ring_q          <= '0;
      encode_q        <= '0;
      older_q         <= '0;
      ready_q         <= '0;
      ready_number_q  <= '0;
      started_count_q <= '0;
      freed_count_q   <= '0;
      ready_count_q   <= '0;
    end else begin
      if (start_fire_i) begin
        started_count_q <= started_count_q + 1'b1;
      end
      if (free_valid_i) begin
        freed_count_q <= freed_count_q + 1'b1;
      end
      ready_count_q <= ready_count_q + ready_step;
      for (int s = 0; s < Slots; s++) begin
        if (ready_now[s]) begin
          ready_q[s]        <= 1'b1;
          ready_number_q[s] <= ready_count_q + ready_rank[s];
        end
        if (start_fire_i && 32'(start_slot_i) == s) begin
          open_q[s]   <= 1'b1;
          ring_q[s]   <= start_queue_i;
          encode_q[s] <= start_encode_i;
          older_q[s]  <= same_ring;
          ready_q[s]  <= 1'b0;
        end else if (free_valid_i && 32'(free_job_i) == s) begin
          open_q[s]  <= 1'b0;
          ready_q[s] <= 1'b0;
        end
        if (free_valid_i) begin
          older_q[s][free_job_i] <= 1'b0;
        end
      end
    end
  end

  // CODE TABLE RECORD
  // A job that takes a code table and starts while a CODE_LOAD is in the loader waits for it,
  // unless the CODE_LOAD commits in that cycle.
  logic             load_open_q;
  logic [Slots-1:0] table_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_open_q  <= 1'b0;
      table_wait_q <= '0;
    end else begin
      if (start_fire_i && start_code_load_i) begin
        load_open_q <= 1'b1;
      end else if (load_done_i) begin
        load_open_q <= 1'b0;
      end
      for (int s = 0; s < Slots; s++) begin
        if (load_done_i) begin
          table_wait_q[s] <= 1'b0;
        end
        if (start_fire_i && 32'(start_slot_i) == s) begin
          table_wait_q[s] <= start_table_job_i && load_open_q && !load_done_i;
        end
      end
    end
  end

  // COUNTS
  seq_t             open_count;
  logic [      2:0] enc_count;
  logic [      2:0] other_count;
  logic [      3:0] waiting;

  assign open_count = started_count_q - freed_count_q;

  always_comb begin
    enc_count   = '0;
    other_count = '0;
    waiting     = '0;
    for (int s = 0; s < Slots; s++) begin
      enc_count   = enc_count + 3'(open_q[s] && encode_q[s]);
      other_count = other_count + 3'(open_q[s] && !encode_q[s]);
      waiting[ring_q[s]] |= open_q[s] && done_i[s] && (older_q[s] & ~ready_q & open_q) != '0;
    end
  end

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  start_eligible_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   start_fire_i |-> !ring_held_i[start_queue_i] && slot_free_i[start_encode_i])
  else $error("abj_jobs_sva: start on ring %0d, which is not eligible", start_queue_i);
  dec_result_open_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) dec_result_valid_i |-> dec_open_q[dec_result_job_i])
  else $error("abj_jobs_sva: decoder result for slot %0d with no job dispatched", dec_result_job_i);
  enc_result_open_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) enc_result_valid_i |-> enc_open_q[enc_result_job_i])
  else $error("abj_jobs_sva: encoder result for slot %0d with no job dispatched", enc_result_job_i);
  table_beat_open_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) table_valid_i |-> table_open_q && !table_req_fire_i)
  else $error("abj_jobs_sva: table beat with no read outstanding");
  table_kill_stopped_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   table_valid_i && table_killed_i |-> job_kill_i[table_req_job_i])
  else $error("abj_jobs_sva: table read killed for a job that is not stopped");
  cpl_rsp_owed_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) cpl_rsp_valid_i |-> cpl_owed_q != '0)
  else $error("abj_jobs_sva: completion write response with no entry written");

  for (genvar s = 0; s < Slots; s++) begin : g_fail
    fail_open_m :
    assume property (@(posedge clk_i) disable iff (!rst_ni) job_error_i[s][1] |-> engine_open_i[s])
    else $error("abj_jobs_sva: failing response for slot %0d, whose engine has no job", s);

    fail_stops_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state_i[s] == 2'd1 && job_error_i[s][1]
                     |=> status_i[s] == ($past(job_error_i[s]) == 2'b11 ? 8'd6 : 8'd5)
                         && (job_kill_i[s] || state_i[s] == 2'd3))
    else $error("abj_jobs_sva: slot %0d not stopped by its failing response, state %0d status %0d",
                s, state_i[s], status_i[s]);
    status_kept_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state_i[s] inside {2'd2, 2'd3} |=> state_i[s] == 2'd0 || $stable(status_i[s]))
    else $error("abj_jobs_sva: status of stopped or ended slot %0d changed to %0d", s, status_i[s]);
  end

  slot_not_reused_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_fire_i |-> !open_q[start_slot_i])
  else $error("abj_jobs_sva: slot %0d started again before its completion", start_slot_i);
  free_only_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> open_q[free_job_i])
  else $error("abj_jobs_sva: completion of slot %0d, which holds no job", free_job_i);
  free_only_ended_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> ended_i[free_job_i])
  else $error("abj_jobs_sva: completion of slot %0d before its job ended", free_job_i);
  free_in_ring_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid_i |-> (older_q[free_job_i] & open_q) == '0)
  else $error("abj_jobs_sva: completion of slot %0d before an older job of its ring", free_job_i);
  free_in_ready_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid_i |-> ready_q[free_job_i] && ready_number_q[free_job_i] == freed_count_q)
  else
    $error(
        "abj_jobs_sva: completion of slot %0d, ready as number %0d (ready %0d), expected number %0d",
        free_job_i, ready_number_q[free_job_i], ready_q[free_job_i], freed_count_q
    );
  entry_only_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   entry_load_i |-> ready_q[entry_slot_i] && open_q[entry_slot_i])
  else $error("abj_jobs_sva: completion entry of slot %0d taken before it is ready", entry_slot_i);
  open_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(open_count) <= Slots)
  else $error("abj_jobs_sva: more jobs open than slots");
  side_slots_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_count <= 3'd3 && other_count <= 3'd3)
  else $error("abj_jobs_sva: %0d LDPC_ENC and %0d other jobs hold slots", enc_count, other_count);
  slot_rule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_free_i == {open_count != 3'd4 && enc_count != 3'd3, open_count != 3'd4 && other_count != 3'd3})
  else $error("abj_jobs_sva: slots offered %b with %0d LDPC_ENC and %0d other jobs", slot_free_i, enc_count,
              other_count);
  held_rule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_held_i == waiting)
  else $error("abj_jobs_sva: rings held %b, expected %b", ring_held_i, waiting);
  table_after_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_taken_i |-> !table_wait_q[table_job_i])
  else $error("abj_jobs_sva: slot %0d took its code table before the CODE_LOAD ahead of it committed", table_job_i);
  dec_no_encode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_fire_i |-> !encode_q[dec_job_i])
  else $error("abj_jobs_sva: LDPC_ENC job of slot %0d reached the decoder", dec_job_i);
  enc_only_encode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_fire_i |-> encode_q[enc_job_i])
  else $error("abj_jobs_sva: job of slot %0d other than LDPC_ENC reached the encoder", enc_job_i);
  // verilator lint_on SYNCASYNCNET

endmodule
