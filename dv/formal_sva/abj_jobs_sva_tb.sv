// Random job traffic through the job slots and completion writer under their concurrent properties.
module abj_jobs_sva_tb;

  import abj_pkg::*;

  localparam int unsigned Slots = AbjDefaultCfg.JobSlots;
  localparam int unsigned Cycles = 60_000;
  localparam int unsigned ResetEvery = 6_000;
  localparam int unsigned MaxCycles = 80_000;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  int unsigned             cycles = 0;

  // JOB CONTROL PORTS
  logic                    quiesce;
  logic        [     31:0] job_timeout;
  logic        [     31:0] drain_timeout;
  logic        [      3:0] aborting;
  logic                    start_valid;
  logic                    start_ready;
  logic        [      1:0] start_queue;
  desc_raw_t               start_desc;
  status_e                 start_verdict;
  job_kind_t               start_kind;
  logic        [      1:0] slot_free;
  logic                    enc_room;
  logic                    load_idle;
  logic        [      3:0] ring_held;
  logic                    dec_start_valid;
  logic                    dec_start_ready;
  job_t                    dec_start;
  logic                    dec_result_valid;
  job_result_t             dec_result;
  logic                    enc_start_valid;
  logic                    enc_start_ready;
  job_t                    enc_start;
  logic                    enc_result_valid;
  job_result_t             enc_result;
  logic        [Slots-1:0] job_kill;
  logic   [Slots-1:0][1:0] job_error;
  logic                    table_req_valid;
  logic                    table_req_ready;
  dma_req_t                table_req;
  logic                    table_valid;
  logic                    table_ready;
  dma_rd_t                 table_beat;
  job_id_t     [Slots-1:0] order_job;
  logic        [      2:0] order_end;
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

  // COMPLETION PORTS
  logic        [     15:0] cpl_cons;
  logic                    cpl_restart;
  logic                    cpl_req_valid;
  logic                    cpl_req_ready;
  dma_req_t                cpl_req;
  logic                    cpl_data_valid;
  logic                    cpl_data_ready;
  dma_wr_t                 cpl_data;
  logic                    cpl_rsp_valid;
  logic                    cpl_rsp_ready;
  dma_wr_rsp_t             cpl_rsp;
  logic        [     15:0] cpl_prod;
  logic                    cpl_stopped;
  logic                    err_cpl_write;
  logic                    irq_cpl;

  abj_job_ctrl u_job_ctrl (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .quiesce_i          (quiesce),
      .job_timeout_i      (job_timeout),
      .drain_timeout_i    (drain_timeout),
      .aborting_i         (aborting),
      .start_valid_i      (start_valid),
      .start_ready_o      (start_ready),
      .start_queue_i      (start_queue),
      .start_index_i      (16'd0),
      .start_desc_i       (start_desc),
      .start_verdict_i    (start_verdict),
      .start_kind_i       (start_kind),
      .slot_free_o        (slot_free),
      .enc_room_o         (enc_room),
      .load_idle_o        (load_idle),
      .ring_held_o        (ring_held),
      .dec_start_valid_o  (dec_start_valid),
      .dec_start_ready_i  (dec_start_ready),
      .dec_start_o        (dec_start),
      .dec_result_valid_i (dec_result_valid),
      .dec_result_i       (dec_result),
      .enc_start_valid_o  (enc_start_valid),
      .enc_start_ready_i  (enc_start_ready),
      .enc_start_o        (enc_start),
      .enc_result_valid_i (enc_result_valid),
      .enc_result_i       (enc_result),
      .job_kill_o         (job_kill),
      .job_error_i        (job_error),
      .table_req_valid_o  (table_req_valid),
      .table_req_ready_i  (table_req_ready),
      .table_req_o        (table_req),
      .table_valid_i      (table_valid),
      .table_ready_o      (table_ready),
      .table_i            (table_beat),
      .order_job_o        (order_job),
      .order_end_o        (order_end),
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
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fatal_i        (fatal),
      .base_i         ('0),
      .size_i         (4'd3),
      .cons_i         (cpl_cons),
      .cons_write_i   (1'b0),
      .enable_i       (1'b1),
      .restart_i      (cpl_restart),
      .irq_threshold_i(16'd0),
      .irq_timer_i    (32'd0),
      .bus_b_valid_i  (bus_b_valid),
      .bus_b_error_i  (bus_b_error),
      .order_job_i    (order_job),
      .order_end_i    (order_end),
      .entry_i        (entry),
      .free_valid_o   (free_valid),
      .free_job_o     (free_job),
      .wr_req_valid_o (cpl_req_valid),
      .wr_req_ready_i (cpl_req_ready),
      .wr_req_o       (cpl_req),
      .wr_valid_o     (cpl_data_valid),
      .wr_ready_i     (cpl_data_ready),
      .wr_o           (cpl_data),
      .wr_rsp_valid_i (cpl_rsp_valid),
      .wr_rsp_ready_o (cpl_rsp_ready),
      .wr_rsp_i       (cpl_rsp),
      .prod_o         (cpl_prod),
      .stopped_o      (cpl_stopped),
      .err_write_o    (err_cpl_write),
      .irq_cpl_o      (irq_cpl)
  );

  // START CONDITIONS AND JOB VIEWS
  logic             start_fire;
  logic             start_fetch_error;
  logic             start_runs;
  logic             start_encode;
  logic             start_eligible;
  logic [Slots-1:0] ended;
  logic [Slots-1:0] slot_done;
  logic             table_taken;
  job_id_t          table_job;

  // The opcode class as the descriptor checks give it
  assign start_kind = start_fetch_error ? '0 : job_kind_t'{
      code_load: start_desc[7:0] == 8'(OpCodeLoad),
      encode: start_desc[7:0] == 8'(OpLdpcEnc),
      table_job: start_desc[7:0] inside {8'(OpLdpc), 8'(OpLdpcEnc)}
  };
  assign start_fire        = start_valid && start_ready;
  assign start_fetch_error = start_verdict inside {StSlvErr, StDecErr};
  assign start_runs        = start_verdict == StOk && !aborting[start_queue];
  assign start_encode      = !start_fetch_error && start_desc[7:0] == 8'(OpLdpcEnc);
  assign start_eligible    = !ring_held[start_queue] && slot_free[start_encode]
                             && (!start_runs || (start_desc[7:0] == 8'(OpCodeLoad) ? load_idle
                                                                                   : !start_encode || enc_room));

  logic [Slots-1:0][1:0] state_view;

  for (genvar s = 0; s < Slots; s++) begin : g_view
    assign state_view[s] = 2'(u_job_ctrl.state_q[s]);
    assign slot_done[s] = 2'(u_job_ctrl.state_q[s]) == 2'd3;
    assign ended[s]     = slot_done[s] && !u_job_ctrl.queued_q[s];
  end

  always_comb begin
    table_taken = 1'b0;
    table_job   = '0;
    if (dec_start_valid && dec_start_ready && dec_start.desc[7:0] == 8'(OpLdpc)) begin
      table_taken = 1'b1;
      table_job   = dec_start.id;
    end else if (enc_start_valid && enc_start_ready) begin
      table_taken = 1'b1;
      table_job   = enc_start.id;
    end else if (u_job_ctrl.no_table_q[0]) begin
      table_taken = 1'b1;
      table_job   = u_job_ctrl.no_table_job_q[0];
    end else if (u_job_ctrl.no_table_q[1]) begin
      table_taken = 1'b1;
      table_job   = u_job_ctrl.no_table_job_q[1];
    end
  end

  abj_jobs_sva #(
      .Slots(Slots)
  ) u_sva (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_fire_i      (start_fire),
      .start_slot_i      (u_job_ctrl.alloc),
      .start_queue_i     (start_queue),
      .start_encode_i    (start_encode),
      .start_table_job_i (start_runs && start_desc[7:0] inside {8'(OpLdpc), 8'(OpLdpcEnc)}),
      .start_code_load_i (start_runs && start_desc[7:0] == 8'(OpCodeLoad)),
      .ended_i           (ended),
      .done_i            (slot_done),
      .free_valid_i      (free_valid),
      .free_job_i        (free_job),
      .slot_free_i       (slot_free),
      .ring_held_i       (ring_held),
      .load_done_i       (u_job_ctrl.load_done_valid),
      .table_taken_i     (table_taken),
      .table_job_i       (table_job),
      .entry_load_i      (u_cpl.data_load),
      .entry_slot_i      (order_job[2'(u_cpl.data_ptr_q)]),
      .dec_fire_i        (dec_start_valid && dec_start_ready),
      .dec_job_i         (dec_start.id),
      .dec_result_valid_i(dec_result_valid),
      .dec_result_job_i  (dec_result.id),
      .enc_fire_i        (enc_start_valid && enc_start_ready),
      .enc_job_i         (enc_start.id),
      .enc_result_valid_i(enc_result_valid),
      .enc_result_job_i  (enc_result.id),
      .table_req_fire_i  (table_req_valid && table_req_ready),
      .table_valid_i     (table_valid),
      .table_killed_i    (table_beat.killed),
      .table_req_job_i   (table_req.job),
      .job_kill_i        (job_kill),
      .job_error_i       (job_error),
      .engine_open_i     (u_job_ctrl.engine_open_q),
      .state_i           (state_view),
      .status_i          (u_job_ctrl.status_q),
      .cpl_data_fire_i   (cpl_data_valid && cpl_data_ready),
      .cpl_rsp_valid_i   (cpl_rsp_valid)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  int unsigned frees = 0;
  int unsigned stopped_frees = 0;
  int unsigned loaded_frees = 0;
  int unsigned retries = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: %0d cycles, %0d completions", cycles, frees);
  end

  // DECODER MODEL
  // Each dispatched job returns after a random delay, sooner once it is killed.
  int         dec_wait  [Slots];
  logic       dec_busy  [Slots];
  logic [7:0] dec_status[Slots];
  logic       dec_harq  [Slots];  // HARQ_INCOMPLETE of the decoder's result

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (dec_busy[s]) dec_busy[s] <= 1'b0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (dec_busy[s] && dec_wait[s] > 0) dec_wait[s] <= dec_wait[s] - (job_kill[s] ? 4 : 1);
      end
      if (dec_result_valid) dec_busy[dec_result.id] <= 1'b0;
      if (dec_start_valid && dec_start_ready) begin
        dec_busy[dec_start.id]   <= 1'b1;
        dec_wait[dec_start.id]   <= $urandom_range(2, 80);
        dec_status[dec_start.id] <= $urandom_range(9) == 0 ? 8'(StSlvErr) : 8'(StOk);
        dec_harq[dec_start.id]   <= dec_start.desc[7:0] == 8'(OpLdpc) && dec_start.desc[16:15] != '0
                                    && 1'($urandom);
      end
    end
  end

  always_comb begin
    dec_result_valid = 1'b0;
    dec_result       = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (dec_busy[s] && dec_wait[s] <= 0) begin
        dec_result_valid  = 1'b1;
        dec_result.id     = job_id_t'(s);
        dec_result.status = job_kill[s] ? 8'(StAborted) : dec_status[s];
        dec_result.harq_incomplete = dec_harq[s];
      end
    end
  end

  // ENCODER MODEL
  // At most two jobs, answered in any order like the decoder.
  int         enc_wait  [Slots];
  logic       enc_busy  [Slots];
  logic [7:0] enc_status[Slots];
  int         enc_jobs;

  always_comb begin
    enc_jobs = 0;
    foreach (enc_busy[s]) enc_jobs += int'(enc_busy[s]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (enc_busy[s]) enc_busy[s] <= 1'b0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (enc_busy[s] && enc_wait[s] > 0) enc_wait[s] <= enc_wait[s] - (job_kill[s] ? 4 : 1);
      end
      if (enc_result_valid) enc_busy[enc_result.id] <= 1'b0;
      if (enc_start_valid && enc_start_ready) begin
        enc_busy[enc_start.id]   <= 1'b1;
        enc_wait[enc_start.id]   <= $urandom_range(2, 120);
        enc_status[enc_start.id] <= $urandom_range(9) == 0 ? 8'(StDecErr) : 8'(StOk);
      end
    end
  end

  always_comb begin
    enc_result_valid = 1'b0;
    enc_result       = '0;
    for (int s = 0; s < Slots; s++) begin
      if (enc_busy[s] && enc_wait[s] <= 0) begin
        enc_result_valid  = 1'b1;
        enc_result.id     = job_id_t'(s);
        enc_result.status = job_kill[s] ? 8'(StAborted) : enc_status[s];
      end
    end
  end

  // FAILING RESPONSES
  // About one cycle in 400 of a job with its engine open brings a failing response, as the DMA
  // reports it, one cycle after the bus.
  logic [Slots-1:0][1:0] fail_draw;

  always @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      fail_draw[s] <= $urandom_range(399) != 0 ? 2'(AxiRespOkay)
                      : (1'($urandom) ? 2'(AxiRespDecErr) : 2'(AxiRespSlvErr));
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_fail
    assign job_error[s] = u_job_ctrl.engine_open_q[s] ? fail_draw[s] : 2'(AxiRespOkay);
  end

  // TABLE READ MODEL
  int   table_wait;
  logic table_busy;
  logic table_good;
  logic table_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy <= 1'b0;
    end else begin
      if (table_valid) table_busy <= 1'b0;
      else if (table_busy) table_wait <= table_wait - 1;
      if (table_req_valid && table_req_ready) begin
        table_busy <= 1'b1;
        table_wait <= $urandom_range(1, 30);
        table_good <= $urandom_range(3) != 0;
        table_kill <= 1'($urandom);
      end
    end
  end

  always_comb begin
    logic bg2;
    bg2 = u_job_ctrl.desc_q[table_req.job][8];
    table_valid = table_busy && table_wait <= 0;
    table_beat = '0;
    table_beat.last = 1'b1;
    table_beat.bytes = 6'd32;
    table_beat.killed = job_kill[table_req.job] && table_kill;
    if (table_good) begin
      table_beat.data[31:0]    = CodeTableMagic;
      table_beat.data[39:32]   = bg2 ? 8'd2 : 8'd1;
      table_beat.data[79:64]   = bg2 ? 16'(Bg2Edges) : 16'(Bg1Edges);
      table_beat.data[103:96]  = bg2 ? 8'(Bg2Rows) : 8'(Bg1Rows);
      table_beat.data[119:112] = bg2 ? 8'(Bg2Cols) : 8'(Bg1Cols);
    end
  end

  // COMPLETION WRITE MODEL
  // Responses are accepted on the bus in order after their data, now and then as SLVERR, and
  // reach the completion writer two cycles later, as through the DMA.
  int unsigned rsp_due[$];
  logic        bus_b_valid;
  logic        bus_b_error;
  logic [1:0]  rsp_valid_q;
  logic [1:0]  rsp_error_q;

  always_comb begin
    bus_b_valid = rsp_due.size() != 0 && rsp_due[0] <= cycles;
    bus_b_error = cycles % 97 == 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_due.delete();
      rsp_valid_q <= '0;
      rsp_error_q <= '0;
    end else begin
      if (bus_b_valid) void'(rsp_due.pop_front());
      if (cpl_data_valid && cpl_data_ready) rsp_due.push_back(cycles + $urandom_range(1, 20));
      rsp_valid_q <= {rsp_valid_q[0], bus_b_valid};
      rsp_error_q <= {rsp_error_q[0], bus_b_error};
      if (cpl_restart) retries++;
    end
  end

  always_comb begin
    cpl_rsp_valid  = rsp_valid_q[1];
    cpl_rsp.killed = 1'b0;
    cpl_rsp.resp   = rsp_error_q[1] ? 2'(AxiRespSlvErr) : 2'(AxiRespOkay);
  end

  // HARQ_INCOMPLETE
  // A job with HARQ on reports the decoder's flag, or 1 when it never reached the decoder, and
  // 0 when it completes with DESC_ERROR or NO_CODE_TABLE.
  logic [Slots-1:0] harq_on_q;
  logic [Slots-1:0] harq_seen_q;  // decoder result taken
  logic [Slots-1:0] harq_flag_q;
  int unsigned      harq_unstarted = 0;  // HARQ jobs stopped before their dispatch

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harq_on_q   <= '0;
      harq_seen_q <= '0;
    end else begin
      if (dec_result_valid) begin
        harq_seen_q[dec_result.id] <= 1'b1;
        harq_flag_q[dec_result.id] <= dec_result.harq_incomplete;
      end
      if (start_fire) begin
        harq_on_q[u_job_ctrl.alloc]   <= !start_fetch_error && start_desc[7:0] == 8'(OpLdpc)
                                         && start_desc[16:15] != '0;
        harq_seen_q[u_job_ctrl.alloc] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && free_valid) begin
      logic expected;
      expected = harq_seen_q[free_job] ? harq_flag_q[free_job] : harq_on_q[free_job];
      if (u_job_ctrl.status_q[free_job] inside {8'(StDescError), 8'(StNoCodeTable)}) expected = 1'b0;
      if (entry[free_job].harq_incomplete != expected)
        $error("slot %0d, status %0d: HARQ_INCOMPLETE %0d, expected %0d", free_job,
               u_job_ctrl.status_q[free_job], entry[free_job].harq_incomplete, expected);
      if (harq_on_q[free_job] && !harq_seen_q[free_job]
          && u_job_ctrl.status_q[free_job] inside {8'(StAborted), 8'(StTimeout)})
        harq_unstarted++;
    end
  end

  // COUNTS
  int unsigned encode_frees = 0;
  int unsigned passed_frees = 0;   // frees ahead of an older start of another ring
  int unsigned waited_tables = 0;  // tables taken after waiting for a CODE_LOAD
  int unsigned held_starts = 0;    // starts while another ring was held
  int unsigned side_starts = 0;    // LDPC_ENC starts while the other side held three slots
  int unsigned two_ready = 0;      // cycles in which entries of two rings became ready
  int unsigned starts = 0;
  int unsigned start_number[Slots];
  logic [Slots-1:0] waited_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else if (start_fire) begin
      waited_q[u_job_ctrl.alloc] <= start_runs && start_desc[7:0] inside {8'(OpLdpc), 8'(OpLdpcEnc)} && !load_idle;
      start_number[u_job_ctrl.alloc] <= starts;
      starts <= starts + 1;
    end
  end

  int unsigned      failed_frees = 0;  // jobs stopped by a failing response
  int unsigned      failed_drains = 0;  // drain timeouts after such a stop
  logic [Slots-1:0] fail_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_seen_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (start_fire && u_job_ctrl.alloc == job_id_t'(s)) fail_seen_q[s] <= 1'b0;
        else if (state_view[s] == 2'd1 && job_error[s][1]) fail_seen_q[s] <= 1'b1;
        if (u_job_ctrl.drain_expired[s] && fail_seen_q[s]) failed_drains++;
      end
      if (free_valid && fail_seen_q[free_job]) failed_frees++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && free_valid) begin
      frees++;
      if (u_job_ctrl.status_q[free_job] inside {8'(StAborted), 8'(StTimeout)}) stopped_frees++;
      if (u_job_ctrl.opcode_q[free_job] == 8'(OpCodeLoad) && u_job_ctrl.status_q[free_job] == 8'(StOk))
        loaded_frees++;
      if (u_job_ctrl.enc_q[free_job] && u_job_ctrl.status_q[free_job] == 8'(StOk)) encode_frees++;
      for (int t = 0; t < Slots; t++)
        if (u_sva.open_q[t] && u_sva.ring_q[t] != u_sva.ring_q[free_job] && start_number[t] < start_number[free_job])
          passed_frees++;
    end
    if (rst_n) begin
      if (table_taken && waited_q[table_job] && u_job_ctrl.loaded_q != '0) waited_tables++;
      if (start_fire && ring_held != '0) held_starts++;
      if (start_fire && start_encode && !slot_free[0]) side_starts++;
      if (u_sva.ready_step >= 3'd2) two_ready++;
    end
  end

  // COVER POINTS
  logic start_load;
  logic enc_waiting;  // an LDPC_ENC job holds a slot and has not reached the encoder

  always_comb begin
    start_load  = start_fire && start_runs && start_desc[7:0] == 8'(OpCodeLoad);
    enc_waiting = 1'b0;
    for (int s = 0; s < Slots; s++)
      enc_waiting |= u_sva.open_q[s] && u_sva.encode_q[s] && !ended[s] && !u_sva.enc_open_q[s];
  end

  c_held_start: cover property (@(posedge clk) disable iff (!rst_n) start_fire && ring_held != '0);
  c_encode_side: cover property (@(posedge clk) disable iff (!rst_n) start_fire && start_encode && !slot_free[0]);
  c_two_ready: cover property (@(posedge clk) disable iff (!rst_n) u_sva.ready_step >= 3'd2);
  c_table_wait: cover property (@(posedge clk) disable iff (!rst_n)
                                table_taken && waited_q[table_job] && u_job_ctrl.loaded_q != '0);
  c_load_beside_decode: cover property (@(posedge clk) disable iff (!rst_n) start_load && u_sva.dec_open_q != '0);
  c_load_beside_encode: cover property (@(posedge clk) disable iff (!rst_n) start_load && enc_waiting);

  // STIMULUS
  initial begin
    quiesce = 1'b0;
    job_timeout = '0;
    drain_timeout = '0;
    aborting = '0;
    start_valid = 1'b0;
    start_queue = '0;
    enc_start_ready = 1'b0;
    start_desc = '0;
    start_verdict = StOk;
    dec_start_ready = 1'b0;
    table_req_ready = 1'b0;
    cpl_cons = '0;
    cpl_restart = 1'b0;
    cpl_req_ready = 1'b0;
    cpl_data_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % ResetEvery == ResetEvery - 1) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        job_timeout = 1'($urandom) ? 32'($urandom_range(20, 200)) : '0;
        drain_timeout = $urandom_range(3) == 0 ? 32'($urandom_range(30, 300)) : '0;
      end
      start_queue = 2'($urandom);
      start_desc[63:0] = {$urandom, $urandom};
      case ($urandom_range(7))
        0, 1: start_desc[7:0] = 8'(OpCodeLoad);
        2, 3: start_desc[7:0] = 8'(OpLdpc);
        4: start_desc[7:0] = 8'(OpTurbo);
        default: start_desc[7:0] = 8'(OpLdpcEnc);
      endcase
      start_desc[8] = 1'($urandom);
      case ($urandom_range(
          9
      ))
        0: start_verdict = StDescError;
        1: start_verdict = StSlvErr;
        default: start_verdict = StOk;
      endcase
      if ($urandom_range(199) == 0) aborting[$urandom_range(3)] = 1'b1;
      if ($urandom_range(29) == 0) aborting = '0;
      quiesce = $urandom_range(49) == 0 ? !quiesce : quiesce;
      dec_start_ready = $urandom_range(2) != 0;
      enc_start_ready = enc_jobs < 2 && $urandom_range(3) != 0;
      table_req_ready = 1'($urandom);
      cpl_req_ready = $urandom_range(2) != 0;
      cpl_data_ready = $urandom_range(2) != 0;
      cpl_restart = cpl_stopped && $urandom_range(9) == 0;
      cpl_cons = cpl_prod - 16'($urandom_range(3));
      #1;
      start_valid = $urandom_range(2) == 0 && start_eligible;
    end
    @(negedge clk);
    $display("%0d completions, %0d stopped, %0d code loads, %0d restarts, %0d HARQ jobs stopped before dispatch",
             frees, stopped_frees, loaded_frees, retries, harq_unstarted);
    $display("%0d encode completions, %0d ahead of an older start of another ring, %0d tables taken after a CODE_LOAD wait",
             encode_frees, passed_frees, waited_tables);
    $display("%0d starts beside a held ring, %0d LDPC_ENC starts on the reserved slot, %0d cycles with two entries becoming ready",
             held_starts, side_starts, two_ready);
    if (frees < Cycles / 100) $error("only %0d completions", frees);
    if (encode_frees == 0 || passed_frees == 0 || waited_tables == 0 || held_starts == 0 || side_starts == 0
        || two_ready == 0)
      $error("a case counted above was not reached");
    if (stopped_frees == 0) $error("no aborted or timed-out job completed");
    if (harq_unstarted == 0) $error("no HARQ job was stopped before its dispatch");
    $display("%0d jobs stopped by a failing response, %0d drain timeouts after such a stop",
             failed_frees, failed_drains);
    if (failed_frees == 0) $error("no job stopped by a failing response completed");
    if (loaded_frees == 0) $error("no code load completed");
    if (retries == 0) $error("no completion write was restarted");
    $display("PASS formal_sva_jobs");
    $finish;
  end

endmodule
