  // SOAK TEST
  // LDPC, HARQ, turbo, CODE_LOAD and failing descriptors over the four rings, with aborts, job
  // timeouts, memory timing phases and acknowledges driven by the coalesced interrupt. A job that
  // an abort or a timeout may have caught passes either with the model's result or with the
  // stopped entry, and every other job must match the model byte for byte.
  localparam longint SoakStall = 200_000;  // cycles without a completion while jobs are pending
  localparam int     IrqSlack  = 8;        // cycles irq_o may trail the timer rule

  typedef struct {
    int first;  // pool number of the first transmission
    int step;
    int ring;
    int buffer; // buffer written by the last transmission
  } harq_run_t;

  bit        soak_on = 1'b0;
  int        soak_plain[$];
  int        soak_first[$];
  int        soak_steps[int];
  harq_run_t harq_runs[$];
  int        next_buf = 0;
  longint    table_copy[2][3];
  longint    table_bad[2][2];
  int        soak_aborts = 0;
  int        soak_timeouts = 0;
  int        soak_holds = 0;
  longint    ack_hold_until = 0;
  int        soak_acks = 0;
  int        progress_count = 0;
  longint    progress_cycle = 0;

  // INTERRUPT MODEL
  // The model counts the bus handshakes (the B response of an entry, the AXI-Lite write of
  // CPL_CONS). The interrupt count takes both 2 cycles after their handshakes, and irq_o follows
  // it 2 cycles later, so irq_o in cycle t follows the responses and the writes up to t-4. The
  // timer trigger is allowed IrqSlack cycles either way.
  localparam int IrqDepth = 8;           // cycles of handshake counts kept

  int        irq_threshold = 1;
  int        irq_timer_limit = 0;
  int        irq_prod = 0;
  int        irq_cons = 0;
  int        prod_seen[$];               // irq_prod and irq_cons of the last cycles, newest last
  int        cons_seen[$];
  longint    irq_timer = 0;
  int        irq_expired_run = 0;
  int        irq_running_run = 0;
  int        irq_rises = 0;
  int        irq_errors = 0;
  int        irq_most_unacked = 0;
  bit        irq_last = 1'b0;

  function automatic void irq_model_start();
    irq_prod = cpl_count & 'hFFFF;
    irq_cons = cpl_acked & 'hFFFF;
    irq_timer = 0;
    prod_seen.delete();
    cons_seen.delete();
    repeat (IrqDepth) begin
      prod_seen.push_back(irq_prod);
      cons_seen.push_back(irq_cons);
    end
  endfunction

  always @(posedge clk) begin
    int  unacked;
    int  count;
    bit  expired;
    bit  must;
    bit  may;
    if (soak_on && rst_n[0]) begin
      unacked = (irq_prod - irq_cons) & 'hFFFF;
      if (axi_rsp[0].b_valid && axi_req[0].b_ready && axi_rsp[0].b.id == 4'(IdCpl) && axi_rsp[0].b.resp == 2'b00) begin
        if (unacked >= (1 << CplLog2))
          fail($sformatf("completion entry %0d written with %0d entries unacknowledged", irq_prod, unacked));
        irq_prod = (irq_prod + 1) & 'hFFFF;
      end
      if (axil_req[0].aw_valid && axil_req[0].w_valid && axil_rsp[0].aw_ready && axil_rsp[0].w_ready &&
          (int'(axil_req[0].aw.addr) & 'hFFC) == RegCplCons) begin
        irq_cons = int'(axil_req[0].w.data[15:0]);
        irq_timer = 0;
      end
      unacked = (irq_prod - irq_cons) & 'hFFFF;
      if (unacked > irq_most_unacked) irq_most_unacked = unacked;
      if (unacked != 0) irq_timer++;

      // Count trigger as seen by irq_o now
      prod_seen.push_back(irq_prod);
      cons_seen.push_back(irq_cons);
      void'(prod_seen.pop_front());
      void'(cons_seen.pop_front());
      count = (prod_seen[$-4] - cons_seen[$-4]) & 'hFFFF;

      // Timer trigger
      expired = irq_timer_limit != 0 && irq_timer >= longint'(irq_timer_limit);
      irq_expired_run = expired ? irq_expired_run + 1 : 0;
      irq_running_run = expired ? 0 : irq_running_run + 1;

      must = (irq_threshold != 0 && count >= irq_threshold) || irq_expired_run > IrqSlack;
      may = (irq_threshold != 0 && count >= irq_threshold) || irq_running_run <= IrqSlack;
      if (irq[0] && !irq_last) irq_rises++;
      irq_last = irq[0];
      if (must && !irq[0] || !may && irq[0]) begin
        irq_errors++;
        if (irq_errors <= 10)
          fail($sformatf("irq_o %0b with %0d entries unacknowledged four cycles before (threshold %0d) and the timer at %0d (limit %0d)",
                         irq[0], count, irq_threshold, irq_timer, irq_timer_limit));
      end
    end
  end

  // ACKNOWLEDGE
  // Entries are acknowledged up to CPL_PROD as read, which moves a few cycles after the B
  // response. A CPL_CONS ahead of CPL_PROD would be ignored.
  task automatic soak_ack(bit part);
    logic [31:0] prod;
    int upto;
    reg_read(RegCplProd, prod);
    upto = cpl_acked + ((int'(prod[15:0]) - cpl_acked) & 'hFFFF);
    if (upto > cpl_count) begin
      fail($sformatf("CPL_PROD 0x%04h with %0d entries answered", prod[15:0], cpl_count));
      upto = cpl_count;
    end
    if (upto == cpl_acked) return;
    if (part && draw(0, 3) == 0) upto = cpl_acked + draw(1, upto - cpl_acked);
    for (int i = cpl_acked; i < upto; i++) abj_mem_fill(cpl_entry(i), 32, 'hA5);
    cpl_acked = upto;
    reg_write(RegCplCons, 32'(cpl_acked & 'hFFFF));
    soak_acks++;
  endtask

  // Sometimes only part of the entries is acknowledged, so the count stays near the threshold.
  initial begin
    forever begin
      @(posedge clk);
      if (!soak_on || !irq[0] || cycle < ack_hold_until || cpl_count == cpl_acked) continue;
      wait_cycles(0, draw(0, 60));
      soak_ack(1'b1);
    end
  end

  // PROGRESS WATCHDOG
  function automatic void soak_dump();
    for (int q = 0; q < 4; q++)
      foreach (pending[q][k])
        $display("  ring %0d: %s index %0d, posted at cycle %0d", q, jobs[pending[q][k]].label,
                 jobs[pending[q][k]].index, jobs[pending[q][k]].posted);
    $display("  %0d reads and %0d writes open, %0d entries unacknowledged, acknowledges held until cycle %0d",
             u_mem.reads_open[0], u_mem.writes_open[0], cpl_count - cpl_acked, ack_hold_until);
  endfunction

  initial begin
    forever begin
      wait_cycles(0, 500);
      if (!soak_on) continue;
      if (cpl_count != progress_count || outstanding() == 0) begin
        progress_count = cpl_count;
        progress_cycle = cycle;
      end else if (cycle - progress_cycle > SoakStall) begin
        soak_dump();
        $fatal(1, "FAIL watchdog: no completion for %0d cycles with %0d jobs pending", SoakStall, outstanding());
      end
    end
  end

  // POOL AND TABLES
  task automatic soak_pool();
    foreach (ldpc_cases[n]) begin
      if (ldpc_cases[n].harq == 0) begin
        soak_plain.push_back(n);
      end else if (ldpc_cases[n].harq == 1) begin
        soak_first.push_back(n);
        soak_steps[n] = 1;
      end else begin
        if (soak_first.size() == 0) $fatal(1, "FAIL %s: %s combines before any first transmission", test_name,
                                           ldpc_cases[n].label);
        soak_steps[soak_first[soak_first.size()-1]]++;
      end
    end
    if (soak_plain.size() == 0 || soak_first.size() == 0)
      $fatal(1, "FAIL %s: the pool in %s lacks plain or HARQ jobs", test_name, case_dir);
  endtask

  // Copies of both tables for code loads in mid-traffic, and headers that fail the check (a wrong
  // edge count, a word 5 that is not 0)
  task automatic soak_tables();
    for (int bg = 1; bg <= 2; bg++) begin
      for (int c = 0; c < 3; c++) begin
        table_copy[bg-1][c] = alloc(16384, 4);
        if (abj_mem_load($sformatf("%s/code_table_bg%0d.bin", case_dir, bg), table_copy[bg-1][c]) <= 0)
          $fatal(1, "FAIL %s: no code table for BG%0d in %s", test_name, bg, case_dir);
        enc_tables.push_back(table_copy[bg-1][c]);
        enc_tables.push_back(table_copy[bg-1][c] + 'h2800);
      end
      for (int v = 0; v < 2; v++) begin
        table_bad[bg-1][v] = alloc(32, 4);
        abj_mem_write32(table_bad[bg-1][v], 32'h4350_444C);
        abj_mem_write32(table_bad[bg-1][v] + 4, bg);
        abj_mem_write32(table_bad[bg-1][v] + 8, v == 0 ? (bg == 1 ? 197 : 316) : (bg == 1 ? 316 : 197));
        abj_mem_write32(table_bad[bg-1][v] + 12, bg == 1 ? (68 << 16 | 46) : (52 << 16 | 42));
        for (int w = 4; w < 8; w++) abj_mem_write32(table_bad[bg-1][v] + 4 * w, v == 1 && w == 5 ? 1 : 0);
      end
    end
  endtask

  // SUBMISSIONS
  // Each placed descriptor is printed, so that a failing job can be rebuilt from the log.
  task automatic soak_show(int ring);
    int slot = ((job_head[ring] - 1) & 'hFFFF) % (1 << RingLog2);
    string words = "";
    for (int w = 0; w < 16; w++)
      words = {words, $sformatf(" %08h", abj_mem_read32(RingBase + longint'('h1000 * ring + 64 * slot + 4 * w)))};
    $display("[%0d] posted %s on ring %0d index %0d:%s", cycle, jobs[jobs.size()-1].label, ring,
             jobs[jobs.size()-1].index, words);
  endtask

  // A HARQ process stays on one ring, so that its transmissions start in order. Each run of a
  // process writes buffers of its own.
  task automatic soak_harq(int n);
    harq_run_t run;
    ldpc_case_t s;
    int k = -1;
    if (harq_runs.size() != 0 && (harq_runs.size() >= 4 || draw(0, 2) != 0)) begin
      k = draw(0, harq_runs.size() - 1);
      run = harq_runs[k];
      harq_runs.delete(k);
    end else begin
      run.first = soak_first[draw(0, soak_first.size() - 1)];
      run.step = 0;
      run.ring = draw(0, 3);
      run.buffer = -1;
    end
    s = ldpc_cases[run.first+run.step];
    s.rd_buf = run.buffer;
    s.wr_buf = next_buf++;
    submit_ldpc(run.ring, s, $sformatf("%s#%0d", s.label, n));
    soak_show(run.ring);
    run.buffer = s.wr_buf;
    run.step++;
    if (run.step < soak_steps[run.first]) harq_runs.push_back(run);
    if (draw(0, 1) == 1) job_doorbell(run.ring);
  endtask

  task automatic soak_bad(int ring, string label);
    int tag = 32'h5A00_0000 | jobs.size();
    logic [511:0] d;
    case (draw(0, 2))
      0: d = d_ldpc_bad(draw(0, LdpcErrorKinds - 1), tag);
      1: d = d_turbo_bad(draw(0, TurboErrorKinds - 1), tag);
      default: d = d_opcode(draw(0, 1) != 0 ? 0 : draw(4, 255), tag);
    endcase
    submit_plain(ring, d, label);
    soak_show(ring);
  endtask

  task automatic soak_code_load(int ring, int n);
    int bg2 = draw(0, 1);
    bit bad = draw(0, 4) == 0;
    longint addr = bad ? table_bad[bg2][draw(0, 1)] : table_copy[bg2][draw(0, 2)];
    submit_plain(ring, d_code_load(bit'(bg2), 32'h5C00_0000 | jobs.size(), addr),
                 $sformatf("code_load_bg%0d%s#%0d", bg2 + 1, bad ? "_bad" : "", n));
    soak_show(ring);
  endtask

  function automatic bit harq_pending();
    for (int q = 0; q < 4; q++)
      foreach (pending[q][k])
        if (jobs[pending[q][k]].harq != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void allow_stop(int ring, int status);
    foreach (pending[ring][k]) jobs[pending[ring][k]].may_stop[status] = 1'b1;
  endfunction

  // EVENTS
  // Every job of the ring that is pending at the abort may end ABORTED. A HARQ process of the ring
  // starts again with a first transmission, because its last buffer may be incomplete.
  task automatic soak_abort();
    int q = draw(0, 3);
    logic [31:0] data;
    longint t0;
    job_doorbell(q);
    wait_cycles(0, draw(0, 1500));
    allow_stop(q, StAborted);
    $display("[%0d] abort of ring %0d with %0d jobs pending", cycle, q, pending[q].size());
    reg_write(qreg(q, QCtrl), 32'h100);
    t0 = cycle;
    do begin
      wait_cycles(0, 50);
      reg_read(qreg(q, QStatus), data);
      if (cycle - t0 > SoakStall) begin
        soak_dump();
        $fatal(1, "FAIL watchdog: Q_STATUS.ABORTING of ring %0d still set after %0d cycles", q, SoakStall);
      end
    end while (data[1]);
    check(data[0] == 1'b0, $sformatf("ring %0d: Q_STATUS 0x%08h after the abort", q, data));
    t0 = cycle;
    while (pending[q].size() != 0 && cycle - t0 < 2000) wait_cycles(0, 10);
    check(pending[q].size() == 0, $sformatf("ring %0d: %0d entries not written 2000 cycles after ABORTING cleared", q,
                                            pending[q].size()));
    reg_write(qreg(q, QCtrl), ring_prio[q] << 4 | 1);
    for (int k = harq_runs.size() - 1; k >= 0; k--)
      if (harq_runs[k].ring == q) harq_runs.delete(k);
    soak_aborts++;
  endtask

  // A turbo job whose inputs are held back past JOB_TIMEOUT must end TIMEOUT. JOB_TIMEOUT is
  // sampled at each start, so every job pending while the limit is set may end TIMEOUT too. HARQ
  // jobs are kept out of the window, because a combine behind a stopped write-back reads an
  // incomplete buffer.
  task automatic soak_timeout();
    int limit = draw(3000, 8000);
    int hold = limit + draw(1000, 4000);
    int ring = draw(0, 3);
    int number;
    int region;
    longint t0 = cycle;
    for (int q = 0; q < 4; q++) job_doorbell(q);
    while (harq_pending()) begin
      if (cycle - t0 > SoakStall) $fatal(1, "FAIL watchdog: HARQ jobs still pending after %0d cycles", SoakStall);
      wait_cycles(0, 100);
    end
    for (int q = 0; q < 4; q++) allow_stop(q, StTimeout);
    reg_write(RegJobTimeout, limit);
    number = jobs.size();
    submit_turbo(ring, turbo_spec(lte_size(draw(0, TurboSizes - 1)), draw(1, 4), 200), "timeout_victim");
    soak_show(ring);
    region = abj_mem_add_region(0, jobs[number].in_addr, jobs[number].in_addr + jobs[number].in_bytes,
                                RegionReadDelay, hold);
    expect_stopped(number, StTimeout);
    $display("[%0d] JOB_TIMEOUT %0d, inputs of the turbo job on ring %0d held back %0d cycles", cycle, limit, ring,
             hold);
    job_doorbell(ring);
    t0 = cycle;
    while (jobs[number].live) begin
      if (cycle - t0 > SoakStall) begin
        soak_dump();
        $fatal(1, "FAIL watchdog: the timeout job has no completion after %0d cycles", SoakStall);
      end
      wait_cycles(0, 16);
    end
    for (int q = 0; q < 4; q++) allow_stop(q, StTimeout);
    reg_write(RegJobTimeout, 0);
    abj_mem_remove_region(region);
    soak_timeouts++;
  endtask

  task automatic soak_priorities();
    for (int q = 0; q < 4; q++) begin
      ring_prio[q] = draw(0, 3);
      reg_write(qreg(q, QCtrl), ring_prio[q] << 4 | 1);
    end
    $display("[%0d] ring priorities %0d %0d %0d %0d", cycle, ring_prio[0], ring_prio[1], ring_prio[2], ring_prio[3]);
  endtask

  // Acknowledges stop for a while and more failing descriptors than the completion ring holds
  // are posted. Entries are written in start order, so the jobs in flight finish first, or the
  // burst would wait behind them for the whole hold.
  task automatic soak_burst(int n);
    int count = draw(70, 100);
    longint t0 = cycle;
    for (int q = 0; q < 4; q++) job_doorbell(q);
    while (outstanding() != 0) begin
      if (cycle - t0 > SoakStall) begin
        soak_dump();
        $fatal(1, "FAIL watchdog: %0d jobs still pending after %0d cycles", outstanding(), SoakStall);
      end
      wait_cycles(0, 16);
    end
    ack_hold_until = cycle + longint'(draw(3000, 10000));
    $display("[%0d] %0d failing descriptors, acknowledges held until cycle %0d", cycle, count, ack_hold_until);
    for (int k = 0; k < count; k++) begin
      int ring = draw(0, 3);
      soak_bad(ring, $sformatf("burst#%0d.%0d", n, k));
      if (draw(0, 3) == 0) job_doorbell(ring);
    end
    for (int q = 0; q < 4; q++) job_doorbell(q);
    soak_holds++;
  endtask

  // MAIN
  task automatic test_soak();
    int count = 160;
    int timeout_at[2];
    int abort_at[3];
    logic [31:0] data;
    void'($value$plusargs("jobs=%d", count));
    for (int q = 0; q < 4; q++) ring_prio[q] = draw(0, 3);
    start(draw(40, 100), 1, draw(1, 120), draw(0, 100));
    soak_pool();
    soak_tables();
    read_enc_cases();
    irq_threshold = draw(0, 12);
    irq_timer_limit = irq_threshold == 0 || draw(0, 1) == 1 ? draw(100, 3000) : 0;
    reg_write(RegIrqThreshold, irq_threshold);
    reg_write(RegIrqTimer, irq_timer_limit);
    reg_write(RegIrqEnable, 1);

    // The interrupt model starts from an empty completion ring
    timed_ack = 1'b0;
    while (bus_busy) @(negedge clk);
    wait_cycles(0, 20);
    soak_ack(1'b0);
    irq_model_start();
    soak_on = 1'b1;
    timeout_at[0] = draw(count / 5, count / 2);
    timeout_at[1] = draw(count / 2 + 1, 4 * count / 5);
    foreach (abort_at[k]) abort_at[k] = draw(10 + k * count / 3, (k + 1) * count / 3 - 1);
    $display("soak: %0d jobs, pool of %0d plain jobs, %0d HARQ processes and %0d encode jobs, ring priorities %0d %0d %0d %0d",
             count, soak_plain.size(), soak_first.size(), enc_cases.size(), ring_prio[0], ring_prio[1], ring_prio[2],
             ring_prio[3]);
    $display("soak: IRQ_THRESHOLD %0d, IRQ_TIMER %0d, timeouts before jobs %0d and %0d, aborts before %0d, %0d and %0d",
             irq_threshold, irq_timer_limit, timeout_at[0], timeout_at[1], abort_at[0], abort_at[1], abort_at[2]);

    for (int n = 0; n < count; n++) begin
      int ring = draw(0, 3);
      int kind = draw(0, 99);
      if (n % 25 == 24) mem_timing(draw(30, 100), 1, draw(1, 200), draw(0, 100));
      if (n == timeout_at[0] || n == timeout_at[1]) soak_timeout();
      if (n == abort_at[0] || n == abort_at[1] || n == abort_at[2] || n > 8 && draw(0, 99) < 2) soak_abort();
      if (draw(0, 99) < 3) soak_priorities();
      if (draw(0, 99) < 2) soak_burst(n);
      if (draw(0, 99) < 15) begin
        int pick = draw(0, enc_cases.size() - 1);
        submit_enc(ring, enc_cases[pick], $sformatf("%s#%0d", enc_cases[pick].label, n));
        soak_show(ring);
      end else if (kind < 38) begin
        int pick = soak_plain[draw(0, soak_plain.size() - 1)];
        submit_ldpc(ring, ldpc_cases[pick], $sformatf("%s#%0d", ldpc_cases[pick].label, n));
        soak_show(ring);
      end else if (kind < 55) begin
        soak_harq(n);
      end else if (kind < 80) begin
        submit_turbo(ring, turbo_spec(lte_size(draw(0, TurboSizes - 1)), draw(1, 6), draw(-200, 400), draw(0, 2),
                                      draw(0, 1), draw(0, 15)));
        soak_show(ring);
      end else if (kind < 93) begin
        soak_bad(ring, $sformatf("bad#%0d", n));
      end else begin
        soak_code_load(ring, n);
      end
      if (draw(0, 1) == 1) job_doorbell(ring);
      if (draw(0, 3) == 0) wait_cycles(0, draw(1, 2500));
    end
    for (int q = 0; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);

    // Final state
    ack_hold_until = 0;
    wait_cycles(0, 20);
    soak_ack(1'b0);
    wait_cycles(0, 3 * IrqSlack);
    check(!irq[0], "irq_o high with every completion acknowledged");
    soak_on = 1'b0;
    reg_read(RegStatus, data);
    check(data[5:1] == 5'b01100, $sformatf("STATUS 0x%08h at the end, expected both tables, no FATAL, CPL_STOPPED or BUSY",
                                            data));
    reg_read(RegErrStatus, data);
    check(data == 0, $sformatf("ERR_STATUS 0x%08h at the end", data));
    reg_read(RegCplProd, data);
    check(data[15:0] == 16'(cpl_count), $sformatf("CPL_PROD 0x%04h after %0d entries", data[15:0], cpl_count));
    for (int q = 0; q < 4; q++) begin
      reg_read(qreg(q, QStatus), data);
      check(data[2:0] == 3'b001, $sformatf("ring %0d: Q_STATUS 0x%08h at the end", q, data));
      reg_read(qreg(q, QTail), data);
      check(data[15:0] == 16'(job_head[q]), $sformatf("ring %0d: Q_TAIL %0d, %0d descriptors posted", q, data[15:0],
                                                      job_head[q]));
    end
    check(irq_rises > 0, "the interrupt never rose");
    check(status_seen[StTimeout] >= soak_timeouts, $sformatf("%0d TIMEOUT completions for %0d timeout windows",
                                                             status_seen[StTimeout], soak_timeouts));
    $display("soak: %0d aborts, %0d timeout windows, %0d acknowledge holds, %0d acknowledges, %0d interrupt rises",
             soak_aborts, soak_timeouts, soak_holds, soak_acks, irq_rises);
    $display("soak: at most %0d completions unacknowledged, ring lengths %0d %0d %0d %0d", irq_most_unacked,
             job_head[0], job_head[1], job_head[2], job_head[3]);
    $display("soak: %0d encode jobs OK and compared, %0d model codewords equal to the reference encoder", enc_ok,
             enc_reference);
    check(enc_ok > 0, "no encode job of the soak completed OK");
  endtask
