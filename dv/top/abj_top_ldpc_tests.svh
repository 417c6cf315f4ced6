  // LDPC AND HARQ TESTS
  // Every job of the case file on ring 0, announced in groups of up to four.
  task automatic test_ldpc_directed();
    start(90, 1, 24, 50);
    for (int n = 0; n < ldpc_cases.size(); n++) begin
      submit_ldpc(0, ldpc_cases[n]);
      if (n % 4 == 3 || n == ldpc_cases.size() - 1) job_doorbell(0);
    end
    wait_idle(watchdog_limit);
  endtask

  // Three jobs on each ring, one doorbell per ring, written back to back
  task automatic test_ldpc_queues();
    ring_prio = '{0, 1, 1, 3};
    start(80, 4, 40, 70);
    for (int n = 0; n < ldpc_cases.size(); n++) submit_ldpc(n % 4, ldpc_cases[n]);
    for (int q = 0; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  task automatic test_ldpc_random();
    int count = 8;
    void'($value$plusargs("jobs=%d", count));
    for (int q = 0; q < 4; q++) ring_prio[q] = draw(0, 3);
    ack_interval = draw(8, 400);
    start(draw(40, 100), 1, draw(1, 120), draw(0, 100));
    $display("ring priorities %0d %0d %0d %0d, acknowledge every %0d cycles", ring_prio[0], ring_prio[1],
             ring_prio[2], ring_prio[3], ack_interval);
    for (int n = 0; n < count; n++) begin
      int pick = draw(0, ldpc_cases.size() - 1);
      int ring = draw(0, 3);
      submit_ldpc(ring, ldpc_cases[pick], $sformatf("%s#%0d", ldpc_cases[pick].label, n));
      if (draw(0, 1) == 1) job_doorbell(ring);
      if (draw(0, 3) == 0) wait_cycles(0, draw(1, 3000));
    end
    for (int q = 0; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // The first job runs two blocks of 20 fixed iterations, at least 19,000 cycles of edge updates
  // each, so a reset 12,000 cycles after its first LLR read lands inside the decode. The second job
  // then runs once without code tables and once with them.
  task automatic test_ldpc_reset_mid();
    logic [31:0] status;
    int llr_reads;
    longint start_cycle;
    start(90, 1, 24, 50);
    llr_reads = u_mem.ar_count[0][2];
    submit_ldpc(0, ldpc_cases[0]);
    job_doorbell(0);
    start_cycle = cycle;
    while (u_mem.ar_count[0][2] == llr_reads) begin
      if (pending[0].size() == 0) $fatal(1, "FAIL %s: the long job completed without reading LLRs", test_name);
      if (cycle - start_cycle > 100_000) $fatal(1, "FAIL watchdog: no LLR read within 100000 cycles");
      wait_cycles(0, 1);
    end
    wait_cycles(0, 12_000);
    check(pending[0].size() == 1, "the long job completed before the reset");
    $display("[%0d] reset with %0d reads and %0d writes open, %0d output and %0d result bursts written", cycle,
             u_mem.reads_open[0], u_mem.writes_open[0], u_mem.aw_count[0][IdLdpcOut], u_mem.aw_count[0][IdResult]);
    while (u_mem.llr_log[0].size() != 0) check_input_read(u_mem.llr_log[0].pop_front());
    while (u_mem.data_log[0].size() != 0) check_data_write(u_mem.data_log[0].pop_front());
    reset_engine(4);
    reg_read(RegStatus, status);
    check(status[4:3] == 2'b00, $sformatf("STATUS 0x%08h after reset, code tables still registered", status));
    setup_rings();
    submit_ldpc(1, ldpc_cases[1], {ldpc_cases[1].label, "_no_table"});
    job_doorbell(1);
    wait_idle(20_000);
    code_load();
    submit_ldpc(1, ldpc_cases[1]);
    job_doorbell(1);
    wait_idle(watchdog_limit);
    check(status_seen[StNoCodeTable] == 1, "no NO_CODE_TABLE completion after the reset");
  endtask

  // One job at a time with a fast memory, judged against the specification's 85 % figure.
  task automatic test_ldpc_utilization();
    start(100, 1, 4, 0);
    for (int n = 0; n < ldpc_cases.size(); n++) begin
      submit_ldpc(0, ldpc_cases[n]);
      job_doorbell(0);
      wait_idle(watchdog_limit);
    end
    $display("utilization: lowest %.1f %% of decode cycles with edge updates over %0d jobs, specification 85 %%",
             util_worst, util_jobs);
    check(util_jobs == ldpc_cases.size(), $sformatf("utilization measured on %0d of %0d jobs", util_jobs, ldpc_cases.size()));
    check(util_worst >= 85.0, $sformatf("utilization %.1f %% below the specification's 85 %%", util_worst));
  endtask

  // Each group of the case file is a warm-up job and the jobs behind it, at a fixed 100 cycles of
  // memory latency. LOADER_WAIT is cleared once the warm-up block has landed and decodes, so it
  // counts from the second code block on.
  function automatic string group_of(string label);
    for (int i = 0; i < label.len(); i++)
      if (label[i] == "_") return label.substr(0, i - 1);
    return label;
  endfunction

  // Groups named floor* and harq* must read 0 after the warm-up block
  function automatic bit floor_group(string group);
    return group.len() >= 5 && group.substr(0, 4) == "floor";
  endfunction

  function automatic bit harq_group(string group);
    return group.len() >= 4 && group.substr(0, 3) == "harq";
  endfunction

  task automatic test_ldpc_loader();
    localparam int Latency = 100;
    int n = 0;
    logic [31:0] wait_cycles_seen;
    start(100, Latency, Latency, 0);
    while (n < ldpc_cases.size()) begin
      string group = group_of(ldpc_cases[n].label);
      longint warm_lo, warm_hi;
      int blocks = 0;
      int seen;
      int warm_z = ldpc_cases[n].z;
      longint t0;
      submit_ldpc(0, ldpc_cases[n++]);
      warm_lo = jobs[jobs.size()-1].in_addr & ~longint'(31);
      warm_hi = jobs[jobs.size()-1].in_addr + jobs[jobs.size()-1].in_bytes;
      while (n < ldpc_cases.size() && group_of(ldpc_cases[n].label) == group) begin
        blocks += ldpc_cases[n].num_cb;
        submit_ldpc(0, ldpc_cases[n++]);
      end
      reg_write(RegLoaderWaitClr, 0);
      seen = llr_ar_count;
      job_doorbell(0);

      // The first LLR read past the warm-up block
      t0 = cycle;
      while (llr_ar_count == seen || (llr_ar_addr >= warm_lo && llr_ar_addr < warm_hi)) begin
        if (cycle - t0 > 200_000) $fatal(1, "FAIL watchdog: %s: no LLR read past the warm-up block", group);
        if (llr_ar_count != seen) seen = llr_ar_count;
        wait_cycles(0, 1);
      end
      wait_cycles(0, Latency + 16 + 50);

      // The warm-up block of a floor group at Z of 128 or more lands for longer than the decoder
      // takes to load its edge list, so the count must have moved. A small block can land before
      // the edge list is in, and then the decoder never waits for it.
      reg_read(RegLoaderWait, wait_cycles_seen);
      $display("loader %s: LOADER_WAIT %0d cycles for the warm-up block", group, wait_cycles_seen);
      if (floor_group(group) && warm_z >= 128)
        check(wait_cycles_seen != 0, $sformatf("loader %s: LOADER_WAIT did not count the warm-up block",
                                               group));
      reg_write(RegLoaderWaitClr, 0);
      wait_idle(watchdog_limit);
      reg_read(RegLoaderWait, wait_cycles_seen);
      $display("loader %s: LOADER_WAIT %0d cycles over the %0d code blocks after the warm-up, %.1f per block, memory latency %0d",
               group, wait_cycles_seen, blocks, real'(wait_cycles_seen) / real'(blocks), Latency);
      // BG1 with E = Ncb at two iterations, without and with HARQ combining
      if (floor_group(group) || harq_group(group))
        check(wait_cycles_seen == 0, $sformatf("loader %s: LOADER_WAIT %0d, the specification allows 0",
                                               group, wait_cycles_seen));
    end
  endtask

  // HARQ processes on ring 0, one job at a time unless a job is announced together with the next.
  // An abort_wb job is aborted at its first HARQ write burst, a slverr_wb job meets SLVERR in the
  // middle of its write buffer, and both must leave the buffer they read intact.
  task automatic test_ldpc_harq();
    logic [31:0] data;
    start(85, 1, 40, 50);
    for (int n = 0; n < ldpc_cases.size(); n++) begin
      ldpc_case_t s = ldpc_cases[n];
      int number = jobs.size();
      int region = -1;
      int seen;
      longint t0;
      submit_ldpc(0, s);
      if (s.action == "slverr_wb") begin
        longint a = jobs[number].harq_wr_addr + jobs[number].harq_bytes / 2;
        region = abj_mem_add_region(0, a, a + 32, RegionWriteResp, 2);
        expect_stopped(number, StSlvErr);
      end
      if (s.action == "abort_wb") expect_stopped(number, StAborted);
      if (s.action == "together") continue;
      seen = harq_aw_count;
      job_doorbell(0);
      if (s.action == "abort_wb") begin
        t0 = cycle;
        while (harq_aw_count == seen || harq_writer(harq_aw_addr) != number) begin
          if (cycle - t0 > 400_000) $fatal(1, "FAIL watchdog: %s made no HARQ write", s.label);
          if (pending[0].size() == 0) break;
          wait_cycles(0, 1);
        end
        reg_write(qreg(0, QCtrl), 32'h100);
        $display("[%0d] ring 0 aborted at the first HARQ write of %s", cycle, s.label);
      end
      wait_idle(watchdog_limit);
      if (region >= 0) abj_mem_remove_region(region);
      if (s.action == "abort_wb") begin
        t0 = cycle;
        do begin
          reg_read(qreg(0, 'h18), data);
          if (cycle - t0 > 20_000) $fatal(1, "FAIL watchdog: Q_STATUS.ABORTING did not clear");
        end while (data[1]);
        reg_write(qreg(0, QCtrl), ring_prio[0] << 4 | 1);
      end
    end
  endtask

  // Every other ldpc_ name runs the jobs of its case folder as a directed test.
  task automatic run_ldpc_test();
    case (test_name)
      "ldpc_queues": test_ldpc_queues();
      "ldpc_random": test_ldpc_random();
      "ldpc_reset_mid": test_ldpc_reset_mid();
      "ldpc_utilization": test_ldpc_utilization();
      "ldpc_loader": test_ldpc_loader();
      "harq": test_ldpc_harq();
      "harq_faults": test_harq_faults();
      "ldpc_faults": test_ldpc_faults();
      "ldpc_stopped": test_ldpc_stopped();
      default: test_ldpc_directed();
    endcase
  endtask
