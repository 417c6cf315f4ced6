  // JOB START AND COMPLETION ORDER
  // These run decode jobs only, since this build has no encoder. The front-end model checks that
  // every ring starts and completes in ring order, and counts the entries written ahead of an
  // older start of another ring.

  // Completion times of decoded jobs, taken from the model's counts
  longint ldpc_done_at[$];
  longint turbo_done_at[$];
  bit     order_watch = 1'b0;

  initial begin
    automatic int ldpc_seen = 0;
    automatic int turbo_seen = 0;
    forever begin
      @(posedge clk);
      if (!order_watch) begin
        ldpc_seen = abj_model_ldpc_decoded(0);
        turbo_seen = abj_model_turbo_decoded(0);
        continue;
      end
      while (abj_model_ldpc_decoded(0) > ldpc_seen) begin
        ldpc_seen++;
        ldpc_done_at.push_back(cycle);
      end
      while (abj_model_turbo_decoded(0) > turbo_seen) begin
        turbo_seen++;
        turbo_done_at.push_back(cycle);
      end
    end
  end

  // Cycle of the first read with an AXI ID at an address, -1 before it
  longint read_seen_at = -1;
  longint read_watch_addr = -1;
  int     read_watch_id = -1;

  always @(posedge clk) begin
    if (rst_n[0] && axi_req[0].ar_valid && axi_rsp[0].ar_ready && int'(axi_req[0].ar.id) == read_watch_id &&
        longint'(axi_req[0].ar.addr) == read_watch_addr && read_seen_at < 0)
      read_seen_at = cycle;
  end

  task automatic order_setup(int ready_pct, int lat_max);
    mem_traffic(0, ready_pct, 1, lat_max);
    setup_instance(0, 6, 4);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);
    post(0, 0, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    post(0, 0, d_code_load(1'b1, new_tag(0), table_addr(0, 1)));
    doorbell(0, 0);
    wait_done(0, 20_000);
  endtask

  // TURBO BESIDE LDPC
  // Ring 0 always holds LDPC jobs and ring 1 TURBO jobs, at equal priority. A TURBO job starts
  // behind the LDPC jobs that the decoder holds, and the decoder takes it before later ones, so
  // each TURBO job completes within the time of the three LDPC jobs that can be ahead of it, the
  // longest gap between two LDPC completions taken for one, and TurboSlack for its own landing,
  // decode and the hand-over of the shared memories. TurboSlack is a setting of the test, about
  // twice the decode of the largest block here.
  localparam int TurboJobs = 6, TurboSlack = 8000;

  task automatic test_order_turbo_ldpc();
    int ldpc_posted = 0;
    longint ldpc_gap = 0;
    longint turbo_gap = 0;
    longint previous;
    int space;
    order_setup(90, 8);
    order_watch = 1'b1;
    for (int k = 0; k < 8; k++) post(0, 0, d_ldpc_good(1'b0, new_tag(0), 0, 6, 0));
    ldpc_posted = 8;
    doorbell(0, 0);
    wait_cycles(0, 200);
    for (int k = 0; k < TurboJobs; k++) post(0, 1, d_turbo(new_tag(0), 1024 + 64 * k, 4, 1));
    previous = cycle;
    doorbell(0, 1);

    // Ring 0 is topped up until the last TURBO job has completed.
    while (turbo_done_at.size() < TurboJobs && cycle - previous < 400_000) begin
      ring_space(0, 0, space);
      if (space > 8) begin
        for (int k = 0; k < 4; k++) post(0, 0, d_ldpc_good(1'b0, new_tag(0), 0, 6, 0));
        ldpc_posted += 4;
        doorbell(0, 0);
      end
      check(abj_model_pending_queue(0, 0) != 0, "ring 0 ran out of LDPC jobs while TURBO jobs were pending");
      if (abj_model_prod(0) != sw_cons[0]) ack(0);
      wait_cycles(0, 50);
    end
    check(turbo_done_at.size() == TurboJobs,
          $sformatf("%0d of %0d TURBO jobs completed beside LDPC jobs", turbo_done_at.size(), TurboJobs));
    for (int k = 1; k < ldpc_done_at.size(); k++)
      if (ldpc_done_at[k] - ldpc_done_at[k-1] > ldpc_gap) ldpc_gap = ldpc_done_at[k] - ldpc_done_at[k-1];
    foreach (turbo_done_at[k]) begin
      longint gap = turbo_done_at[k] - (k == 0 ? previous : turbo_done_at[k-1]);
      if (gap > turbo_gap) turbo_gap = gap;
    end
    $display("order_turbo_ldpc: %0d LDPC jobs posted, %0d decoded, longest gap %0d cycles between LDPC completions, %0d between TURBO completions",
             ldpc_posted, ldpc_done_at.size(), ldpc_gap, turbo_gap);
    // Round-robin alternates the two rings, and the decoder runs its jobs in start order, so an LDPC
    // job completes ahead of each TURBO job.
    check(ldpc_done_at.size() >= TurboJobs,
          $sformatf("%0d LDPC jobs completed beside %0d TURBO jobs", ldpc_done_at.size(), TurboJobs));
    check(turbo_gap <= 3 * ldpc_gap + longint'(TurboSlack),
          $sformatf("a TURBO job took %0d cycles, above three LDPC gaps of %0d and %0d", turbo_gap, ldpc_gap,
                    TurboSlack));
    wait_done(0, 400_000);
    order_watch = 1'b0;
    finish_test(2'b01);
  endtask

  // CODE_LOAD BESIDE PENDING DECODE JOBS
  // Ring 1 runs a long LDPC job. Ring 0 holds a TURBO job, which waits for the decoder's memories
  // until that job ends, and then a CODE_LOAD of a third table copy. The CODE_LOAD reads its header
  // while both decode jobs are pending, and its entry still follows the TURBO entry of its ring.
  task automatic test_order_code_load();
    longint load_addr = table_addr(0, 2);
    int ok_before;
    order_setup(90, 20);
    order_watch = 1'b1;
    write_table(load_addr, 1'b0, 0);
    read_watch_id = IdTable;
    read_watch_addr = load_addr & ~longint'(31);
    read_seen_at = -1;
    post(0, 1, d_ldpc_good(1'b0, new_tag(0), 0, 31, 0));
    doorbell(0, 1);
    while (u_mem.ar_count[0][IdLlr] == 0) @(posedge clk);
    ok_before = abj_model_status_count(0, StOk);
    post(0, 0, d_turbo(new_tag(0), 2048, 3, 1));
    post(0, 0, d_code_load(1'b0, new_tag(0), load_addr));
    doorbell(0, 0);
    wait_done(0, 200_000);
    $display("order_code_load: header read at %0d, LDPC job done at %0d, TURBO job done at %0d", read_seen_at,
             ldpc_done_at.size() > 0 ? ldpc_done_at[0] : -1, turbo_done_at.size() > 0 ? turbo_done_at[0] : -1);
    check(ldpc_done_at.size() == 1 && turbo_done_at.size() == 1, "the two decode jobs did not both decode");
    check(read_seen_at >= 0 && ldpc_done_at.size() == 1 && read_seen_at < ldpc_done_at[0] &&
          turbo_done_at.size() == 1 && read_seen_at < turbo_done_at[0],
          "the CODE_LOAD read its header only after a decode job ahead of it had completed");
    check(abj_model_status_count(0, StOk) - ok_before == 3,
          $sformatf("%0d of the three jobs completed OK", abj_model_status_count(0, StOk) - ok_before));
    rd_check(0, RegStatus);
    read_watch_id = -1;
    order_watch = 1'b0;
    finish_test(2'b01);
  endtask

  // FAILING DESCRIPTORS BESIDE A LONG DECODE JOB
  // Ring 0 runs a long LDPC job. Ring 1 then gets field errors, which end at their start and
  // complete while the LDPC job still decodes. After them ring 2 gets a TURBO job and a field
  // error, whose entry waits for the TURBO entry of its ring, and the TURBO job waits for the
  // decoder's memories until the LDPC job ends.
  task automatic test_order_desc_error();
    int errors_before;
    int passed_before;
    order_setup(90, 20);
    order_watch = 1'b1;
    post(0, 0, d_ldpc_good(1'b0, new_tag(0), 0, 31, 0));
    doorbell(0, 0);
    while (u_mem.ar_count[0][IdLlr] == 0) @(posedge clk);
    errors_before = abj_model_status_count(0, StDescError);
    passed_before = abj_model_passed(0);
    for (int k = 0; k < 10; k++) post(0, 1, d_ldpc_bad(k, new_tag(0)));
    doorbell(0, 1);
    while (abj_model_status_count(0, StDescError) - errors_before < 10 && ldpc_done_at.size() == 0) begin
      wait_cycles(0, 20);
      if (abj_model_prod(0) != sw_cons[0]) ack(0);
    end
    check(ldpc_done_at.size() == 0,
          $sformatf("%0d of the 10 field errors of ring 1 completed before the long LDPC job of ring 0",
                    abj_model_status_count(0, StDescError) - errors_before));
    post(0, 2, d_turbo(new_tag(0), 4096, 2, 1));
    post(0, 2, d_ldpc_bad(3, new_tag(0)));
    doorbell(0, 2);
    wait_done(0, 200_000);
    check(abj_model_status_count(0, StDescError) - errors_before == 11, "field error count");
    check(abj_model_passed(0) - passed_before >= 10,
          $sformatf("%0d entries written ahead of an older start of another ring, expected 10 or more",
                    abj_model_passed(0) - passed_before));
    order_watch = 1'b0;
    finish_test(2'b01);
  endtask

  // ABORTS
  // Every ring holds a mix of decode jobs, code loads and failing descriptors, and rings are
  // aborted while they run. The model checks each ring's order of starts and entries.
  task automatic test_order_abort();
    int passed_before = abj_model_passed(0);
    order_setup(80, 30);
    for (int round = 0; round < 6; round++) begin
      int aborted = draw(0, 3);
      for (int q = 0; q < 4; q++) begin
        for (int k = 0; k < draw(3, 6); k++) begin
          case (draw(0, 5))
            0: post(0, q, d_ldpc_good(1'(draw(0, 1)), new_tag(0), 0, draw(2, 12), draw(0, 1)));
            1: post(0, q, d_turbo(new_tag(0), 40 + 8 * draw(0, 100), draw(1, 4), draw(0, 2)));
            2: post(0, q, d_code_load(1'(q % 2), new_tag(0), table_addr(0, q % 2)));
            default: post(0, q, d_instant(new_tag(0), draw(0, 3)));
          endcase
        end
        doorbell(0, q);
      end
      wait_cycles(0, draw(100, 3000));
      wr(0, qreg(aborted, QCtrl), 32'h100);
      wait_done(0, 200_000);
      poll(0, qreg(aborted, QStatus), 32'h2, 32'h0, 2000, "ABORTING clearing");
      enable_ring(0, aborted, 0);
    end
    $display("order_abort: %0d entries written ahead of an older start of another ring",
             abj_model_passed(0) - passed_before);
    check(abj_model_passed(0) - passed_before > 0, "no entry was written ahead of an older start of another ring");
    read_all_registers(0);
    finish_test(2'b01);
  endtask
