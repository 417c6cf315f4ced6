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
  logic                    dec_start_valid;
  logic                    dec_start_ready;
  job_t                    dec_start;
  logic                    dec_result_valid;
  job_result_t             dec_result;
  logic        [Slots-1:0] job_kill;
  logic                    table_req_valid;
  logic                    table_req_ready;
  dma_req_t                table_req;
  logic                    table_valid;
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
      .dec_start_valid_o  (dec_start_valid),
      .dec_start_ready_i  (dec_start_ready),
      .dec_start_o        (dec_start),
      .dec_result_valid_i (dec_result_valid),
      .dec_result_i       (dec_result),
      .job_kill_o         (job_kill),
      .table_req_valid_o  (table_req_valid),
      .table_req_ready_i  (table_req_ready),
      .table_req_o        (table_req),
      .table_valid_i      (table_valid),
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
      .done_i         (done),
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

  abj_jobs_sva #(
      .Slots(Slots)
  ) u_sva (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_fire_i      (start_valid && start_ready),
      .start_slot_i      (u_job_ctrl.alloc_q),
      .free_valid_i      (free_valid),
      .free_job_i        (free_job),
      .done_i            (done),
      .entry_load_i      (u_cpl.data_load),
      .entry_slot_i      (u_cpl.data_ptr_q),
      .dec_fire_i        (dec_start_valid && dec_start_ready),
      .dec_job_i         (dec_start.id),
      .dec_result_valid_i(dec_result_valid),
      .dec_result_job_i  (dec_result.id),
      .table_req_fire_i  (table_req_valid && table_req_ready),
      .table_valid_i     (table_valid),
      .table_killed_i    (table_beat.killed),
      .table_job_i       (table_req.job),
      .job_kill_i        (job_kill),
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
      end
    end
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

  // COUNTS
  always @(posedge clk) begin
    if (rst_n && free_valid) begin
      frees++;
      if (u_job_ctrl.status_q[free_job] inside {8'(StAborted), 8'(StTimeout)}) stopped_frees++;
      if (u_job_ctrl.opcode_q[free_job] == 8'(OpCodeLoad) && u_job_ctrl.status_q[free_job] == 8'(StOk))
        loaded_frees++;
    end
  end

  // STIMULUS
  initial begin
    quiesce = 1'b0;
    job_timeout = '0;
    drain_timeout = '0;
    aborting = '0;
    start_valid = 1'b0;
    start_queue = '0;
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
      start_valid = $urandom_range(3) == 0;
      start_queue = 2'($urandom);
      start_desc[63:0] = {$urandom, $urandom};
      start_desc[7:0] = $urandom_range(3) == 0 ? 8'(OpCodeLoad) : 8'(OpLdpc);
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
      table_req_ready = 1'($urandom);
      cpl_req_ready = $urandom_range(2) != 0;
      cpl_data_ready = $urandom_range(2) != 0;
      cpl_restart = cpl_stopped && $urandom_range(9) == 0;
      cpl_cons = cpl_prod - 16'($urandom_range(3));
    end
    @(negedge clk);
    $display("%0d completions, %0d stopped, %0d code loads, %0d restarts", frees, stopped_frees,
             loaded_frees, retries);
    if (frees < Cycles / 100) $error("only %0d completions", frees);
    if (stopped_frees == 0) $error("no aborted or timed-out job completed");
    if (loaded_frees == 0) $error("no code load completed");
    if (retries == 0) $error("no completion write was restarted");
    $display("PASS formal_sva_jobs");
    $finish;
  end

endmodule
