// Start-order and exactly-once completion proof harness for the job slots.
module abj_jobs_check
  import abj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // JOB CONTROL
    input logic          quiesce_i,
    input logic    [2:0] job_timeout_i,
    input logic    [2:0] drain_timeout_i,
    input logic    [3:0] aborting_i,
    input logic          start_valid_i,
    input logic    [1:0] start_queue_i,
    input logic    [7:0] start_opcode_i,
    input status_e       start_verdict_i,
    input logic          dec_start_ready_i,
    input logic          dec_result_valid_i,
    input job_id_t       dec_result_id_i,
    input logic    [7:0] dec_result_status_i,
    input logic          table_req_ready_i,
    input logic          table_valid_i,
    input logic    [1:0] table_resp_i,
    input logic          table_killed_i,

    // COMPLETION RING
    input logic [ 3:0] cpl_size_i,
    input logic [15:0] cpl_cons_i,
    input logic        cpl_enable_i,
    input logic        cpl_restart_i,
    input logic        cpl_req_ready_i,
    input logic        cpl_data_ready_i,
    input logic        cpl_rsp_valid_i,
    input logic [ 1:0] cpl_rsp_resp_i
);

  localparam int unsigned Slots = AbjDefaultCfg.JobSlots;

  typedef logic [2:0] seq_t;  // start numbers, wide enough for twice the slots

  // DESIGN
  logic                    start_ready;
  desc_raw_t               start_desc;
  logic                    dec_start_valid;
  job_t                    dec_start;
  job_result_t             dec_result;
  logic        [Slots-1:0] job_kill;
  logic                    table_req_valid;
  dma_req_t                table_req;
  logic                    table_ready;
  dma_rd_t                 table_beat;
  logic        [Slots-1:0] done;
  cpl_entry_t  [Slots-1:0] entry;
  logic                    free_valid;
  job_id_t                 free_job;
  logic                    fatal;
  logic                    busy;
  logic        [      3:0] jobs_open;
  logic                    err_drain_timeout;
  logic        [      3:0] err_axi_job;
  logic        [      1:0] table_loaded;
  axi_addr_t   [      1:0] table_addr;
  logic                    cpl_req_valid;
  dma_req_t                cpl_req;
  logic                    cpl_data_valid;
  dma_wr_t                 cpl_data;
  logic                    cpl_rsp_ready;
  dma_wr_rsp_t             cpl_rsp;
  logic        [     15:0] cpl_prod;
  logic                    cpl_stopped;
  logic                    err_cpl_write;
  logic                    irq_cpl;

  always_comb begin
    start_desc        = '0;
    start_desc[7:0]   = start_opcode_i;
    dec_result        = '0;
    dec_result.id     = dec_result_id_i;
    dec_result.status = dec_result_status_i;
    table_beat        = '0;
    table_beat.last   = 1'b1;
    table_beat.resp   = table_resp_i;
    table_beat.killed = table_killed_i;
    table_beat.bytes  = 6'd32;
    cpl_rsp.resp      = cpl_rsp_resp_i;
    cpl_rsp.killed    = 1'b0;
  end

  abj_job_ctrl u_job_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .quiesce_i          (quiesce_i),
      .job_timeout_i      (32'(job_timeout_i)),
      .drain_timeout_i    (32'(drain_timeout_i)),
      .aborting_i         (aborting_i),
      .start_valid_i      (start_valid_i),
      .start_ready_o      (start_ready),
      .start_queue_i      (start_queue_i),
      .start_index_i      (16'd0),
      .start_desc_i       (start_desc),
      .start_verdict_i    (start_verdict_i),
      .dec_start_valid_o  (dec_start_valid),
      .dec_start_ready_i  (dec_start_ready_i),
      .dec_start_o        (dec_start),
      .dec_result_valid_i (dec_result_valid_i),
      .dec_result_i       (dec_result),
      .job_kill_o         (job_kill),
      .table_req_valid_o  (table_req_valid),
      .table_req_ready_i  (table_req_ready_i),
      .table_req_o        (table_req),
      .table_valid_i      (table_valid_i),
      .table_ready_o      (table_ready),
      .table_i            (table_beat),
      .done_o             (done),
      .entry_o            (entry),
      .free_valid_i       (free_valid),
      .free_job_i         (free_job),
      .fatal_o            (fatal),
      .busy_o             (busy),
      .jobs_open_o        (jobs_open),
      .err_drain_timeout_o(err_drain_timeout),
      .err_axi_job_o      (err_axi_job),
      .table_loaded_o     (table_loaded),
      .table_addr_o       (table_addr)
  );

  abj_cpl u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fatal_i        (fatal),
      .base_i         ('0),
      .size_i         (cpl_size_i),
      .cons_i         (cpl_cons_i),
      .cons_write_i   (1'b0),
      .enable_i       (cpl_enable_i),
      .restart_i      (cpl_restart_i),
      .irq_threshold_i(16'd0),
      .irq_timer_i    (32'd0),
      .bus_b_valid_i  (1'b0),
      .bus_b_error_i  (1'b0),
      .done_i         (done),
      .entry_i        (entry),
      .free_valid_o   (free_valid),
      .free_job_o     (free_job),
      .wr_req_valid_o (cpl_req_valid),
      .wr_req_ready_i (cpl_req_ready_i),
      .wr_req_o       (cpl_req),
      .wr_valid_o     (cpl_data_valid),
      .wr_ready_i     (cpl_data_ready_i),
      .wr_o           (cpl_data),
      .wr_rsp_valid_i (cpl_rsp_valid_i),
      .wr_rsp_ready_o (cpl_rsp_ready),
      .wr_rsp_i       (cpl_rsp),
      .prod_o         (cpl_prod),
      .stopped_o      (cpl_stopped),
      .err_write_o    (err_cpl_write),
      .irq_cpl_o      (irq_cpl)
  );

  // RESET FIRST
  // Formal only: the first cycle is a reset, taken from an initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ENVIRONMENT
  logic             start_fire;
  logic             dec_fire;
  logic             table_req_fire;
  logic             cpl_data_fire;
  logic [Slots-1:0] dec_open_q;  // slots the decoder owes a result
  logic             table_open_q;  // table read accepted, beat not returned
  logic [      2:0] cpl_owed_q;  // completion writes with data taken and no response

  assign start_fire     = start_valid_i && start_ready;
  assign dec_fire       = dec_start_valid && dec_start_ready_i;
  assign table_req_fire = table_req_valid && table_req_ready_i;
  assign cpl_data_fire  = cpl_data_valid && cpl_data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_open_q   <= '0;
      table_open_q <= 1'b0;
      cpl_owed_q   <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (dec_fire && 32'(dec_start.id) == s) begin
          dec_open_q[s] <= 1'b1;
        end else if (dec_result_valid_i && 32'(dec_result_id_i) == s) begin
          dec_open_q[s] <= 1'b0;
        end
      end
      if (table_req_fire) begin
        table_open_q <= 1'b1;
      end else if (table_valid_i) begin
        table_open_q <= 1'b0;
      end
      cpl_owed_q <= cpl_owed_q + 3'(cpl_data_fire) - 3'(cpl_rsp_valid_i);
    end
  end

  // The decoder returns one result per dispatched job, the table client one beat per
  // request and the write client one response per written entry. A killed table read
  // is reported only for a slot that is being stopped.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!dec_result_valid_i || dec_open_q[dec_result_id_i]);
      assume (!table_valid_i || (table_open_q && !table_req_fire));
      assume (!table_valid_i || !table_killed_i || job_kill[table_req.job]);
      assume (!cpl_rsp_valid_i || cpl_owed_q != '0);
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
      if (start_fire) begin
        started_count_q <= started_count_q + 1'b1;
      end
      if (free_valid) begin
        freed_count_q <= freed_count_q + 1'b1;
      end
      for (int s = 0; s < Slots; s++) begin
        if (start_fire && 32'(u_job_ctrl.alloc_q) == s) begin
          open_q[s]   <= 1'b1;
          number_q[s] <= started_count_q;
        end else if (free_valid && 32'(free_job) == s) begin
          open_q[s] <= 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      slot_not_reused_c : assert (!start_fire || !open_q[u_job_ctrl.alloc_q]);
      free_only_open_c : assert (!free_valid || open_q[free_job]);
      free_in_start_order_c : assert (!free_valid || number_q[free_job] == freed_count_q);
      free_only_done_c : assert (!free_valid || done[free_job]);
      entry_only_done_c :
      assert (!u_cpl.data_load || (done[u_cpl.data_ptr_q] && open_q[u_cpl.data_ptr_q]));
      open_count_c : assert (32'(seq_t'(started_count_q - freed_count_q)) <= Slots);
    end
  end

  // INDUCTION STRENGTHENING
  // These tie the job records to registers inside both units so that k-induction
  // closes. They are proof aids, not part of either unit's contract.
  typedef logic [1:0] ring_t;

  seq_t  open_count;
  seq_t  issued_q;  // entry writes issued since the oldest open job
  ring_t ack_ptr;

  assign open_count = started_count_q - freed_count_q;
  assign ack_ptr    = u_cpl.ack_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else if (u_cpl.err_mode_q && u_cpl.drained) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q + seq_t'(u_cpl.req_load) - seq_t'(free_valid);
    end
  end

  always_comb begin
    if (rst_ni) begin
      alloc_after_open_c : assert (u_job_ctrl.alloc_q == ring_t'(ack_ptr + ring_t'(open_count)));
      issued_bound_c : assert (issued_q <= open_count);
      issued_req_c : assert (u_cpl.req_ptr_q == ring_t'(ack_ptr + ring_t'(issued_q)));
      issued_inflight_c : assert (32'(u_cpl.inflight_q) <= 32'(issued_q));
      issued_normal_c : assert (u_cpl.err_mode_q || 32'(u_cpl.inflight_q) == 32'(issued_q));
      inflight_parts_c :
      assert (32'(u_cpl.inflight_q) == 32'(cpl_owed_q) + 32'(u_cpl.data_valid_q)
              + 32'(u_cpl.data_credit_q) + 32'(u_cpl.req_valid_q));
      data_ptr_c :
      assert (u_cpl.data_ptr_q == ring_t'(u_cpl.req_ptr_q - ring_t'(u_cpl.data_credit_q)
                                          - ring_t'(u_cpl.req_valid_q)));
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic [1:0] age;  // place of the slot behind the oldest open job
    assign age = ring_t'(s) - ack_ptr;

    always_comb begin
      if (rst_ni) begin
        slot_open_c : assert (open_q[s] == (32'(age) < 32'(open_count)));
        slot_state_c : assert (open_q[s] == (u_job_ctrl.state_q[s] != 2'd0));
        slot_number_c : assert (!open_q[s] || number_q[s] == seq_t'(freed_count_q + seq_t'(age)));
        slot_issued_done_c : assert (32'(age) >= 32'(issued_q) || done[s]);
      end
    end
  end

  // REACHABILITY
  // Proved properties mean little if the assumptions block these, so each must be reached.
  logic recovered_q;  // completion writes restarted after a failed entry

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovered_q <= 1'b0;
    end else if (u_cpl.err_mode_q && u_cpl.drained) begin
      recovered_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      wrap_free_k : cover (free_valid && freed_count_q == 3'd5);
      full_slots_k : cover (open_count == 3'd4 && free_valid);
      retry_free_k : cover (free_valid && recovered_q);
      stopped_free_k : cover (free_valid && u_job_ctrl.status_q[free_job] == 8'd3);
      code_load_free_k :
      cover (free_valid && u_job_ctrl.opcode_q[free_job] == 8'd3
                                && u_job_ctrl.status_q[free_job] == 8'd8);
    end
  end

endmodule
