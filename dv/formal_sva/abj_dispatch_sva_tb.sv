// Random LDPC and turbo jobs through the dispatcher, with engines of random latency, under the
// macro ownership properties.
module abj_dispatch_sva_tb;

  import abj_pkg::*;

  localparam int unsigned Slots = AbjDefaultCfg.JobSlots;
  localparam int unsigned Cycles = 30_000;
  localparam int unsigned MaxCycles = 40_000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycles = 0;

  logic        start_valid;
  logic        start_ready;
  job_t        start_job;
  logic        result_valid;
  job_result_t result;
  logic        ldpc_start_valid;
  logic        ldpc_start_ready;
  job_t        ldpc_start;
  logic        ldpc_result_valid;
  job_result_t ldpc_result;
  logic        turbo_start_valid;
  logic        turbo_start_ready;
  job_t        turbo_start;
  logic        turbo_result_valid;
  job_result_t turbo_result;
  logic        turbo_sel;

  abj_dispatch u_dispatch (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .dec_start_valid_i   (start_valid),
      .dec_start_ready_o   (start_ready),
      .dec_start_i         (start_job),
      .dec_result_valid_o  (result_valid),
      .dec_result_o        (result),
      .ldpc_start_valid_o  (ldpc_start_valid),
      .ldpc_start_ready_i  (ldpc_start_ready),
      .ldpc_start_o        (ldpc_start),
      .ldpc_result_valid_i (ldpc_result_valid),
      .ldpc_result_i       (ldpc_result),
      .turbo_start_valid_o (turbo_start_valid),
      .turbo_start_ready_i (turbo_start_ready),
      .turbo_start_o       (turbo_start),
      .turbo_result_valid_i(turbo_result_valid),
      .turbo_result_i      (turbo_result),
      .turbo_sel_o         (turbo_sel)
  );

  abj_dispatch_sva #(
      .Slots(Slots)
  ) u_sva (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .start_valid_i       (start_valid),
      .start_ready_i       (start_ready),
      .start_i             (start_job),
      .result_valid_i      (result_valid),
      .result_i            (result),
      .ldpc_start_valid_i  (ldpc_start_valid),
      .ldpc_start_ready_i  (ldpc_start_ready),
      .ldpc_start_i        (ldpc_start),
      .ldpc_result_valid_i (ldpc_result_valid),
      .ldpc_result_i       (ldpc_result),
      .turbo_start_valid_i (turbo_start_valid),
      .turbo_start_ready_i (turbo_start_ready),
      .turbo_start_i       (turbo_start),
      .turbo_result_valid_i(turbo_result_valid),
      .turbo_result_i      (turbo_result),
      .turbo_sel_i         (turbo_sel)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  int unsigned starts = 0;
  int unsigned results = 0;
  int unsigned handovers = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: %0d cycles, %0d starts", cycles, starts);
  end

  // ENGINES
  // Each engine finishes its jobs in order after a random time and answers one per cycle.
  typedef struct {
    job_t        job;
    int unsigned due;
  } open_job_t;

  open_job_t ldpc_jobs [$];
  open_job_t turbo_jobs[$];

  function automatic job_result_t make_result(job_t job);
    job_result_t r;
    r                  = '0;
    r.id               = job.id;
    r.status           = 8'($urandom_range(3));
    r.total_iterations = 16'(job.index);
    r.decode_cycles    = $urandom;
    return r;
  endfunction

  always_comb begin
    ldpc_result_valid = rst_n && ldpc_jobs.size() != 0 && ldpc_jobs[0].due <= cycles;
    turbo_result_valid = rst_n && turbo_jobs.size() != 0 && turbo_jobs[0].due <= cycles;
    ldpc_result = ldpc_result_valid ? make_result(ldpc_jobs[0].job) : job_result_t'($urandom);
    turbo_result = turbo_result_valid ? make_result(turbo_jobs[0].job) : job_result_t'($urandom);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldpc_jobs.delete();
      turbo_jobs.delete();
    end else begin
      if (ldpc_result_valid) void'(ldpc_jobs.pop_front());
      if (turbo_result_valid) void'(turbo_jobs.pop_front());
      if (ldpc_start_valid && ldpc_start_ready) begin
        ldpc_jobs.push_back('{job: ldpc_start, due: cycles + $urandom_range(2, 40)});
      end
      if (turbo_start_valid && turbo_start_ready) begin
        turbo_jobs.push_back('{job: turbo_start, due: cycles + $urandom_range(2, 40)});
      end
    end
  end

  // SCOREBOARD
  // Only the owning engine has open jobs, so results leave in start order.
  job_t started[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (start_valid && start_ready) begin
        started.push_back(start_job);
        starts++;
      end
      if (result_valid) begin
        if (started.size() == 0) begin
          $error("result of job %0d with no job started", result.id);
        end else begin
          job_t expected;
          expected = started.pop_front();
          if (result.id != expected.id || result.total_iterations != 16'(expected.index))
            $error(
                "result of job %0d index %0d, expected job %0d index %0d",
                result.id,
                result.total_iterations,
                expected.id,
                expected.index
            );
        end
        results++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && $changed(turbo_sel)) handovers++;
  end

  // STIMULUS
  // The front end presents its next job, then raises valid. Jobs come in runs of one type, so
  // that both back-to-back starts and hand-overs happen.
  int unsigned        open_jobs;
  logic               want_turbo;
  logic        [15:0] next_index;
  job_id_t            next_id;

  assign open_jobs = started.size();

  task automatic present_next();
    if ($urandom_range(3) == 0) want_turbo = !want_turbo;
    start_job = '0;
    for (int k = 0; k < $bits(desc_raw_t) / 32; k++) start_job.desc[32*k+:32] = $urandom;
    start_job.desc[7:0] = want_turbo ? 8'(OpTurbo) : 8'(OpLdpc);
    start_job.index     = next_index;
    start_job.id        = next_id;
    start_job.queue_id  = 2'($urandom);
    next_index++;
    next_id++;
  endtask

  initial begin
    start_valid       = 1'b0;
    ldpc_start_ready  = 1'b0;
    turbo_start_ready = 1'b0;
    want_turbo        = 1'b0;
    next_index        = '0;
    next_id           = '0;
    present_next();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (start_valid && start_ready) begin
        start_valid = 1'b0;
        present_next();
      end
      ldpc_start_ready  = $urandom_range(3) != 0;
      turbo_start_ready = $urandom_range(3) != 0;
      if (open_jobs < Slots && $urandom_range(2) != 0) start_valid = 1'b1;
      else if (open_jobs >= Slots) start_valid = 1'b0;
    end
    @(negedge clk);
    start_valid = 1'b0;
    while (started.size() != 0) @(negedge clk);
    $display("%0d starts, %0d results, %0d hand-overs", starts, results, handovers);
    if (starts < Cycles / 20) $error("only %0d jobs started", starts);
    if (handovers < starts / 10) $error("only %0d hand-overs", handovers);
    $display("PASS formal_sva_dispatch");
    $finish;
  end

endmodule
