module abj_dispatch_tb;
  import abj_pkg::*;

  localparam int Slots = AbjDefaultCfg.JobSlots;
  localparam longint Watchdog = 200_000;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "FAIL watchdog at cycle %0d", Watchdog);
  end

  // DESIGN
  logic              dec_start_valid;
  logic              dec_start_ready;
  job_t              dec_start;
  logic              dec_result_valid;
  job_result_t       dec_result;
  logic        [1:0] start_valid;
  logic        [1:0] start_ready;
  job_t        [1:0] start_job;
  logic        [1:0] result_valid;
  job_result_t [1:0] result;
  logic              turbo_sel;

  abj_dispatch u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .dec_start_valid_i   (dec_start_valid),
      .dec_start_ready_o   (dec_start_ready),
      .dec_start_i         (dec_start),
      .dec_result_valid_o  (dec_result_valid),
      .dec_result_o        (dec_result),
      .ldpc_start_valid_o  (start_valid[0]),
      .ldpc_start_ready_i  (start_ready[0]),
      .ldpc_start_o        (start_job[0]),
      .ldpc_result_valid_i (result_valid[0]),
      .ldpc_result_i       (result[0]),
      .turbo_start_valid_o (start_valid[1]),
      .turbo_start_ready_i (start_ready[1]),
      .turbo_start_o       (start_job[1]),
      .turbo_result_valid_i(result_valid[1]),
      .turbo_result_i      (result[1]),
      .turbo_sel_o         (turbo_sel)
  );

  int errors = 0;

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("FAIL %s", what);
    end
  endfunction

  // FRONT END
  // As the job controller does, the next job is presented before valid, and valid is raised
  // only together with ready. Slots are reused once their result has returned.
  localparam int Jobs = 400;

  bit job_turbo[Jobs];
  int next_job = 0;
  int started_order[$];  // job numbers in start order
  int results_seen = 0;
  bit slot_open[Slots];
  int run_pct;  // chance that the next job is of the same kind as the last

  function automatic job_t job_word(int n);
    job_t j;
    j             = '0;
    j.id          = job_id_t'(n % Slots);
    j.index       = 16'(n);
    j.desc[7:0]   = job_turbo[n] ? 8'(OpTurbo) : 8'(OpLdpc);
    j.desc[63:32] = 32'(n);
    return j;
  endfunction

  logic front_pending;

  assign front_pending   = next_job < Jobs && !slot_open[next_job%Slots];
  assign dec_start       = job_word(next_job < Jobs ? next_job : Jobs - 1);
  assign dec_start_valid = front_pending && dec_start_ready;

  always @(posedge clk) begin
    if (rst_n && dec_start_valid) begin
      slot_open[next_job%Slots] = 1'b1;
      started_order.push_back(next_job);
      next_job++;
    end
  end

  // ENGINES
  // Each engine takes a job with a random ready and returns results in its own start order
  // after a random run time.
  typedef struct {
    int     n;
    longint due;
  } run_t;

  run_t   running          [2] [$];
  int     engine_starts    [2];
  int     handovers = 0;
  longint last_result = -1;
  int     longest_gap = 0;
  logic   last_sel = 1'b0;

  for (genvar e = 0; e < 2; e++) begin : gen_engine
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_ready[e]  <= 1'b0;
        result_valid[e] <= 1'b0;
        result[e]       <= '0;
      end else begin
        start_ready[e] <= $urandom_range(99) < 60 && running[e].size() < 3;
        if (start_valid[e]) begin
          run_t r;
          check(start_ready[e], $sformatf("engine %0d started without ready", e));
          r.n   = int'(start_job[e].index);
          r.due = cycle + longint'($urandom_range(e ? 60 : 20, 1));
          check(job_turbo[r.n] == 1'(e), $sformatf("job %0d sent to engine %0d", r.n, e));
          check(turbo_sel == 1'(e), $sformatf("engine %0d started while not owner", e));
          running[e].push_back(r);
          engine_starts[e]++;
        end
        result_valid[e] <= 1'b0;
        if (running[e].size() > 0 && running[e][0].due <= cycle && $urandom_range(99) < 70) begin
          run_t r;
          r = running[e].pop_front();
          result_valid[e]           <= 1'b1;
          result[e]                 <= '0;
          result[e].id              <= job_id_t'(r.n % Slots);
          result[e].syndrome_weight <= 32'(r.n);
        end
      end
    end
  end

  // CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      check(!(running[0].size() > 0 && running[1].size() > 0), "both engines hold jobs");
      if (dec_result_valid) begin
        int n;
        n = started_order.pop_front();
        check(dec_result.id == job_id_t'(n % Slots) && dec_result.syndrome_weight == 32'(n),
              $sformatf("result of job %0d out of start order (id %0d)", n, dec_result.id));
        slot_open[n%Slots] = 1'b0;
        results_seen++;
        last_result = cycle;
      end
      // The owner changes at most two cycles after the last result of the other engine.
      if (turbo_sel != last_sel) begin
        int gap;
        gap = int'(cycle - last_result);
        handovers++;
        if (results_seen > 0 && gap > longest_gap) longest_gap = gap;
        check(running[0].size() == 0 && running[1].size() == 0,
              "macros changed owner with a job open");
      end
      last_sel = turbo_sel;
    end
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    run_pct = 85;
    job_turbo[0] = 1'b0;
    for (int n = 1; n < Jobs; n++) begin
      job_turbo[n] = ($urandom_range(99) < run_pct) ? job_turbo[n-1] : !job_turbo[n-1];
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (results_seen < Jobs) @(posedge clk);
    repeat (20) @(posedge clk);
    check(!dec_result_valid, "result after the last job");
    $display(
        "%0d LDPC and %0d turbo jobs, %0d hand-overs, longest gap from the last result to the new owner %0d cycles",
        engine_starts[0], engine_starts[1], handovers, longest_gap);
    check(handovers > 10, "too few hand-overs to exercise the rule");
    check(longest_gap <= 2, $sformatf("hand-over gap of %0d cycles", longest_gap));
    if (errors > 0) $fatal(1, "FAIL %0d errors in dispatch", errors);
    $display("PASS dispatch");
    $finish;
  end

endmodule
