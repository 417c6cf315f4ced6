  // TURBO TESTS
  // Every LTE size once, in groups: size i belongs to group i mod groups. One or two
  // iterations keep the run short; rings rotate.
  task automatic test_turbo_sizes();
    int group = 0;
    int groups = 4;
    int count = 0;
    void'($value$plusargs("group=%d", group));
    void'($value$plusargs("groups=%d", groups));
    start(90, 1, 24, 50);
    for (int i = group; i < TurboSizes; i += groups) begin
      submit_turbo(count % 4, turbo_spec(lte_size(i), draw(1, 2), draw(-100, 250), draw(0, 2), draw(0, 1), draw(0, 15)
                   ));
      count++;
      if (count % 4 == 0) for (int q = 0; q < 4; q++) job_doorbell(q);
    end
    for (int q = 0; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);
    check(count == (TurboSizes - group + groups - 1) / groups, $sformatf("%0d sizes submitted", count));
  endtask

  // The smallest and largest block with each CRC select and extrinsic scales at both ends.
  task automatic test_turbo_k40_k6144();
    start(90, 1, 24, 50);
    submit_turbo(0, turbo_spec(40, 4, 200, 1, 1, 12), "k40_crc24a");
    submit_turbo(1, turbo_spec(40, 3, 0, 2, 0, 0), "k40_crc24b_scale16");
    submit_turbo(2, turbo_spec(40, 2, 500, 0, 0, 1), "k40_nocrc_scale1");
    submit_turbo(3, turbo_spec(40, 31, -300, 1, 1, 15), "k40_maxit31");
    for (int q = 0; q < 4; q++) job_doorbell(q);
    submit_turbo(0, turbo_spec(6144, 6, -110, 1, 1, 12), "k6144_crc24a");
    submit_turbo(1, turbo_spec(6144, 4, -120, 2, 0, 11), "k6144_crc24b");
    submit_turbo(2, turbo_spec(6144, 2, 300, 0, 1, 0), "k6144_nocrc");
    for (int q = 0; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // CRC stop after one iteration, STOP_CRC without a CRC select, a block that never passes, and
  // MAXIT at 1 and 31.
  task automatic test_turbo_stop();
    start(90, 1, 16, 30);
    submit_turbo(0, turbo_spec(1024, 8, 800, 1, 1, 12), "crc24a_stop_clean");
    submit_turbo(0, turbo_spec(1024, 8, 800, 2, 1, 12), "crc24b_stop_clean");
    submit_turbo(0, turbo_spec(1024, 5, 800, 0, 1, 12), "stop_without_crc_sel");
    submit_turbo(0, turbo_spec(512, 31, -600, 1, 1, 12), "no_convergence_maxit31");
    submit_turbo(0, turbo_spec(512, 1, 100, 2, 0, 12), "maxit1");
    submit_turbo(0, turbo_spec(2048, 12, -80, 1, 1, 12), "crc_stop_noisy");
    job_doorbell(0);
    wait_idle(watchdog_limit);
  endtask

  // LDPC and TURBO jobs interleaved over the four rings, so the engines hand the shared
  // memories back and forth.
  task automatic test_turbo_mixed();
    int count = 10;
    void'($value$plusargs("jobs=%d", count));
    ring_prio = '{0, 1, 1, 2};
    start(85, 2, 40, 60);
    for (int n = 0; n < count; n++) begin
      int ring = n % 4;
      if (n % 2 == 0) submit_ldpc(ring, ldpc_cases[(n/2)%ldpc_cases.size()]);
      else submit_turbo(ring, turbo_spec(lte_size(draw(0, TurboSizes - 1)), draw(1, 3), draw(0, 200), 1, 1, 12));
      if (n % 3 == 2) job_doorbell(ring);
    end
    for (int q = 0; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // An abort of ring 1 while its turbo job decodes. A job on ring 0 is not affected, and ring 1
  // decodes again once enabled.
  task automatic test_turbo_abort();
    logic [31:0] value;
    int reads;
    start(90, 1, 24, 50);
    submit_turbo(0, turbo_spec(1024, 2, 200), "ring0_neighbour");
    reads = u_mem.ar_count[0][IdTurboIn];
    submit_turbo(1, turbo_spec(6144, 8, -600, 1, 1, 12), "ring1_aborted");
    submit_turbo(1, turbo_spec(512, 2, 200), "ring1_behind");
    job_doorbell(1);
    wait_input_read(IdTurboIn, reads, 1, 100_000);
    wait_cycles(0, 3000);
    expect_stopped(1, StAborted);
    expect_stopped(2, StAborted);
    reg_write(qreg(1, QCtrl), 32'h100);
    job_doorbell(0);
    wait_idle(watchdog_limit);
    reg_read(qreg(1, QStatus), value);
    check(value[1:0] == 2'b00, $sformatf("Q_STATUS 0x%08h after the abort completed", value));
    reg_write(qreg(1, QCtrl), 1);
    submit_turbo(1, turbo_spec(1024, 3, 200), "ring1_after_abort");
    job_doorbell(1);
    wait_idle(watchdog_limit);
  endtask

  // SLVERR on a turbo input read and DECERR on a turbo output write, each followed by a clean job.
  task automatic test_turbo_slverr();
    logic [31:0] value;
    int region;
    start(90, 1, 24, 50);
    submit_turbo(2, turbo_spec(2048, 2, 200), "input_slverr");
    region = abj_mem_add_region(0, jobs[0].in_addr + 2048, jobs[0].in_addr + 2080, RegionReadResp, 2);
    expect_stopped(0, StSlvErr);
    job_doorbell(2);
    wait_idle(watchdog_limit);
    abj_mem_remove_region(region);
    reg_read(RegErrStatus, value);
    check(value[10], $sformatf("ERR_STATUS 0x%08h after SLVERR on ring 2", value));
    reg_write(RegErrStatus, value);
    submit_turbo(3, turbo_spec(1024, 2, 200), "output_decerr");
    region = abj_mem_add_region(0, jobs[1].out_addr, jobs[1].out_addr + 1, RegionWriteResp, 3);
    expect_stopped(1, StDecErr);
    job_doorbell(3);
    wait_idle(watchdog_limit);
    abj_mem_remove_region(region);
    reg_read(RegErrStatus, value);
    check(value[11], $sformatf("ERR_STATUS 0x%08h after DECERR on ring 3", value));
    reg_write(RegErrStatus, value);
    submit_turbo(2, turbo_spec(1024, 2, 200), "after_errors_ring2");
    submit_turbo(3, turbo_spec(40, 2, 200), "after_errors_ring3");
    job_doorbell(2);
    job_doorbell(3);
    wait_idle(watchdog_limit);
  endtask

  // A reset while a long turbo job decodes, then the same kind of job from a fresh set-up.
  task automatic test_turbo_reset_mid();
    int reads;
    start(90, 1, 24, 50);
    reads = u_mem.ar_count[0][IdTurboIn];
    submit_turbo(0, turbo_spec(6144, 8, -600, 1, 1, 12), "reset_victim");
    job_doorbell(0);
    wait_input_read(IdTurboIn, reads, 0, 100_000);
    wait_cycles(0, 4000);
    check(pending[0].size() == 1, "the long job completed before the reset");
    $display("[%0d] reset with %0d reads and %0d writes open", cycle, u_mem.reads_open[0], u_mem.writes_open[0]);
    while (u_mem.llr_log[0].size() != 0) check_input_read(u_mem.llr_log[0].pop_front());
    while (u_mem.data_log[0].size() != 0) check_data_write(u_mem.data_log[0].pop_front());
    reset_engine(4);
    setup_rings();
    submit_turbo(0, turbo_spec(6144, 3, -100, 1, 1, 12), "after_reset_k6144");
    submit_turbo(1, turbo_spec(40, 2, 300), "after_reset_k40");
    job_doorbell(0);
    job_doorbell(1);
    wait_idle(watchdog_limit);
  endtask

  // Random sizes, parameters, rings and memory timing.
  task automatic test_turbo_random();
    int count = 12;
    void'($value$plusargs("jobs=%d", count));
    for (int q = 0; q < 4; q++) ring_prio[q] = draw(0, 3);
    ack_interval = draw(8, 400);
    start(draw(30, 100), 1, draw(1, 150), draw(0, 100));
    for (int n = 0; n < count; n++) begin
      int ring = draw(0, 3);
      submit_turbo(ring, turbo_spec(
                   lte_size(draw(0, TurboSizes - 1)), draw(1, 6), draw(-200, 400), draw(0, 2), draw(0, 1), draw(0, 15)));
      if (draw(0, 1) == 1) job_doorbell(ring);
      if (draw(0, 3) == 0) wait_cycles(0, draw(1, 5000));
    end
    for (int q = 0; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // Uniform random bytes over the whole signed range, no code block at all. Every stream value
  // saturates to sat6 and the metrics grow faster than for a coded block.
  task automatic test_turbo_random_llr();
    int count = 8;
    void'($value$plusargs("jobs=%d", count));
    start(90, 1, 24, 50);
    submit_turbo(0, turbo_spec(40, 1, NoiseOnly, 0, 0, 8), "noise_k40");
    submit_turbo(1, turbo_spec(6144, 1, NoiseOnly, 1, 0, 8), "noise_k6144");
    submit_turbo(2, turbo_spec(1024, 3, NoiseOnly, 2, 1, 0), "noise_k1024_scale16");
    for (int n = 3; n < count; n++)
      submit_turbo(n % 4, turbo_spec(
                   lte_size(draw(0, TurboSizes - 1)), draw(1, 4), NoiseOnly, draw(0, 2), draw(0, 1), draw(0, 15)));
    for (int q = 0; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // One job at a time on a fast memory, each half-iteration against K/8 + 80.
  task automatic test_turbo_cycles();
    int sizes[6] = '{40, 512, 1024, 2048, 4096, 6144};
    start(100, 1, 4, 0);
    foreach (sizes[i]) begin
      submit_turbo(0, turbo_spec(sizes[i], 4, -600, 1, 0, 12), $sformatf("cycles_k%0d", sizes[i]));
      job_doorbell(0);
      wait_idle(watchdog_limit);
    end
    check(turbo_ok == 6, $sformatf("%0d of 6 turbo jobs decoded", turbo_ok));
    $display("decode cycles: %0d of %0d turbo jobs with a half-iteration above K/8 + 80", over_limit, turbo_ok);
  endtask

  task automatic run_turbo_test();
    case (test_name)
      "turbo_sizes": test_turbo_sizes();
      "turbo_k40_k6144": test_turbo_k40_k6144();
      "turbo_stop": test_turbo_stop();
      "turbo_mixed": test_turbo_mixed();
      "turbo_abort": test_turbo_abort();
      "turbo_slverr": test_turbo_slverr();
      "turbo_faults": test_turbo_faults();
      "turbo_reset_mid": test_turbo_reset_mid();
      "turbo_random": test_turbo_random();
      "turbo_cycles": test_turbo_cycles();
      "turbo_random_llr": test_turbo_random_llr();
      default: $fatal(1, "FAIL: unknown test %s", test_name);
    endcase
  endtask
