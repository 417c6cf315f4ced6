  // REGISTERS AND RESET
  task automatic read_all_registers(int inst);
    for (int a = 'h000; a <= 'h028; a += 4) rd_check(inst, a);
    for (int a = 'h040; a <= 'h054; a += 4) rd_check(inst, a);
    rd_check(inst, RegLoaderWait);
    rd_check(inst, RegLoaderWaitClr);
    for (int q = 0; q < 4; q++)
      for (int a = 0; a <= 'h18; a += 4) rd_check(inst, qreg(q, a));
  endtask

  task automatic test_reg_reset();
    int unmapped[] = '{'h02C, 'h030, 'h038, 'h03C, 'h058, 'h080, 'h0FC, 'h11C, 'h13C, 'h15C, 'h17C, 'h180,
                       'h1A0, 'h400, 'hFFC};
    int plain[] = '{RegCtrl, RegIrqEnable, RegJobTimeout, RegDrainTimeout, RegIrqThreshold, RegIrqTimer,
                    RegCplBaseLo, RegCplBaseHi, RegCplCons, 'h100, 'h104, 'h120, 'h124, 'h140, 'h144, 'h160,
                    'h164};
    int read_only[] = '{RegId, RegCaps, RegStatus, RegIrqStatus, RegCplProd, RegLoaderWait, 'h110, 'h118, 'h130,
                        'h138, 'h150, 'h158, 'h170, 'h178};
    logic [31:0] data;
    mem_traffic(0, 100, 1, 4);

    // Reset values and aliases
    read_all_registers(0);
    for (int a = 1; a < 4; a++) rd_check(0, RegId + a);
    for (int a = 1; a < 4; a++) rd_check(0, RegCaps + a);

    // Unmapped addresses
    foreach (unmapped[i]) begin
      rd_check(0, unmapped[i]);
      wr(0, unmapped[i], 32'hFFFF_FFFF);
    end
    read_all_registers(0);

    // Read-write fields and strobes
    foreach (plain[i]) begin
      wr(0, plain[i], 32'hFFFF_FFFF);
      rd_check(0, plain[i]);
      wr(0, plain[i], 32'h0);
      rd_check(0, plain[i]);
      for (int k = 0; k < 4; k++) begin
        wr(0, plain[i], abj_rand(61), 4'(abj_rand(62)));
        rd_check(0, plain[i]);
      end
    end
    for (int k = 0; k < 6; k++) begin
      wr(0, RegCplSize, draw(1, 12));
      rd_check(0, RegCplSize);
      for (int q = 0; q < 4; q++) begin
        wr(0, qreg(q, QSize), draw(1, 12));
        rd_check(0, qreg(q, QSize));
        wr(0, qreg(q, QCtrl), draw(0, 3) << 4);
        rd_check(0, qreg(q, QCtrl));
      end
    end

    // Read-only registers and W1C
    foreach (read_only[i]) begin
      wr(0, read_only[i], 32'hFFFF_FFFF);
      rd_check(0, read_only[i]);
    end
    wr(0, RegErrStatus, 32'hFFFF_FFFF);
    rd_check(0, RegErrStatus);
    wr(0, RegLoaderWaitClr, 32'hFFFF_FFFF);
    rd_check(0, RegLoaderWait);

    // Ring settings are frozen while enabled
    wr(0, RegCplCtrl, 32'h3);
    rd_check(0, RegCplCtrl);
    wr(0, RegCplBaseLo, 32'h1234_5660);
    wr(0, RegCplBaseHi, 32'h0000_0042);
    wr(0, RegCplSize, 7);
    rd_check(0, RegCplBaseLo);
    rd_check(0, RegCplBaseHi);
    rd_check(0, RegCplSize);
    wr(0, RegCplCtrl, 32'h0);
    wr(0, RegCplBaseLo, 32'h1234_5660);
    rd_check(0, RegCplBaseLo);
    for (int q = 0; q < 4; q++) begin
      wr(0, qreg(q, QCtrl), 32'h31);
      rd_check(0, qreg(q, QCtrl));
      rd_check(0, qreg(q, QStatus));
      wr(0, qreg(q, QBaseLo), 32'hABCD_EF40);
      wr(0, qreg(q, QBaseHi), 32'h0000_0077);
      wr(0, qreg(q, QSize), 5);
      rd_check(0, qreg(q, QBaseLo));
      rd_check(0, qreg(q, QBaseHi));
      rd_check(0, qreg(q, QSize));
      wr(0, qreg(q, QCtrl), 32'h20);
      rd_check(0, qreg(q, QStatus));
      wr(0, qreg(q, QBaseLo), 32'hABCD_EF40);
      rd_check(0, qreg(q, QBaseLo));
    end

    // Read and write of one register in the same cycle
    g_inst[0].u_bfm.gap_pct = 0;
    g_inst[0].u_bfm.split_pct = 0;
    for (int k = 0; k < 4; k++) begin
      fork
        wr(0, RegIrqTimer, abj_rand(63));
        rd_check(0, RegIrqTimer);
      join
    end
    g_inst[0].u_bfm.split_pct = 30;

    // Doorbell on a disabled ring is only recorded
    wr(0, qreg(3, QHead), 32'h5);
    rd_check(0, qreg(3, QHead));
    rd_check(0, qreg(3, QTail));

    // Reset with an access waiting
    reset_instance(0, 1'b1, 1'b1);
    read_all_registers(0);
    reset_instance_write_probe(0);
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // DESCRIPTOR KINDS
  task automatic test_ring_basic();
    int count;
    mem_traffic(0, 70, 1, 30);
    setup_instance(0, 5, 3);

    // Field errors make no data transfer
    snapshot_ids(0);
    count = 0;
    for (int kind = 0; kind < LdpcErrorKinds; kind++) begin
      post(0, count % 4, d_ldpc_bad(kind, new_tag(0)));
      count++;
    end
    for (int kind = 0; kind < TurboErrorKinds; kind++) begin
      post(0, count % 4, d_turbo_bad(kind, new_tag(0)));
      count++;
    end
    post(0, count++ % 4, d_opcode(0, new_tag(0)));
    post(0, count++ % 4, d_opcode(4, new_tag(0)));
    post(0, count++ % 4, d_opcode(255, new_tag(0)));
    begin
      desc_t d = d_code_load(1'b0, new_tag(0), table_addr(0, 0));
      d[128+48] = 1'b1;
      post(0, count++ % 4, d);
    end

    // Valid LDPC jobs before any code table, and HARQ modes where the build lacks them. They go
    // where the rings of eight entries still have room.
    for (int k = 0; k < 6; k++) post(0, k < 4 ? k : k - 2, d_ldpc_good(k[0], new_tag(0), k / 2));
    for (int q = 0; q < 4; q++) begin
      doorbell(0, q);
      enable_ring(0, q, 0);
    end
    wait_done(0, 40_000);
    for (int id = 1; id < 4; id++)
      check(reads_since(0, id) == 0, $sformatf("%0d reads with ID %0d for failed descriptors",
                                               reads_since(0, id), id));
    for (int id = 4; id < 7; id++)
      check(writes_since(0, id) == 0, $sformatf("%0d writes with ID %0d for failed descriptors",
                                                writes_since(0, id), id));
    check(abj_model_status_count(0, StDescError) == count,
          $sformatf("%0d DESC_ERROR completions of %0d", abj_model_status_count(0, StDescError), count));
    check(abj_model_status_count(0, StNoCodeTable) + abj_model_status_count(0, StUnsupported) == 6,
          "NO_CODE_TABLE and UNSUPPORTED count before any code table");

    // Code tables, good and bad
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);
    for (int v = 1; v <= 5; v++) begin
      write_table(table_addr(0, 2 * v), 1'b0, v);
      write_table(table_addr(0, 2 * v + 1), 1'b1, v);
    end
    post(0, 0, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    post(0, 1, d_code_load(1'b1, new_tag(0), table_addr(0, 1)));
    for (int v = 1; v <= 5; v++) begin
      post(0, 2, d_code_load(1'b0, new_tag(0), table_addr(0, 2 * v)));
      post(0, 3, d_code_load(1'b1, new_tag(0), table_addr(0, 2 * v + 1)));
    end
    for (int q = 0; q < 4; q++) doorbell(0, q);
    wait_done(0, 40_000);
    rd_check(0, RegStatus);
    check(abj_model_status_count(0, StTableError) == 10, "TABLE_ERROR count");

    // Bad headers keep the earlier registration
    post(0, 2, d_code_load(1'b0, new_tag(0), table_addr(0, 2)));
    doorbell(0, 2);
    wait_done(0, 20_000);
    rd_check(0, RegStatus);

    // Valid LDPC and TURBO jobs, HARQ modes
    for (int q = 0; q < 4; q++) begin
      post(0, q, d_ldpc_good(1'b0, new_tag(0), 0));
      post(0, q, d_ldpc_good(1'b1, new_tag(0), 0));
      post(0, q, d_ldpc_good(q[0], new_tag(0), 1));
      post(0, q, d_ldpc_good(q[1], new_tag(0), 2));
      post(0, q, d_turbo(new_tag(0), 40, 6, 1));
      post(0, q, d_turbo(new_tag(0), 6144, 1, 0));
      post(0, q, d_turbo(new_tag(0), 1056 + 64 * q, 31, 2));
      doorbell(0, q);
    end
    wait_done(0, 200_000);
    check(abj_model_completed(0) == count + 6 + 13 + 28, "completions of the valid jobs");
    check(abj_model_ldpc_decoded(0) == 16, $sformatf("%0d LDPC jobs decoded, expected 16",
                                                     abj_model_ldpc_decoded(0)));
    check(abj_model_turbo_decoded(0) == 12, $sformatf("%0d turbo jobs decoded, expected 12",
                                                      abj_model_turbo_decoded(0)));
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // WRAP AND FULL RINGS
  // A hold checks that the completion ring fills, so it posts only jobs that commit at start.
  task automatic run_wrap(int per_ring, int hold_cycles);
    int posted[4] = '{0, 0, 0, 0};
    int space;
    int total = 0;
    longint start = cycle;
    while (total < 4 * per_ring) begin
      for (int q = 0; q < 4; q++) begin
        bit rang = 0;
        if (posted[q] == per_ring) continue;
        ring_space(0, q, space);
        while (space > 0 && posted[q] < per_ring) begin
          post(0, q, hold_cycles > 0 ? d_instant(new_tag(0), draw(0, 3)) : d_quick(new_tag(0), draw(0, 5)));
          posted[q]++;
          total++;
          space--;
          rang = 1;
        end
        if (rang) doorbell(0, q);
      end
      if (draw(0, 3) == 0) ack(0, draw(1, 2));
      if (cycle - start > 200_000) begin
        fail("ring wrap: descriptors could not be posted");
        return;
      end
    end

    // Full completion ring holds the remaining jobs
    if (hold_cycles > 0) begin
      logic [31:0] prod;
      wait_cycles(0, hold_cycles);
      rd_value(0, RegCplProd, prod);
      check(((int'(prod[15:0]) - sw_cons[0]) & 'hFFFF) == ring_entries(cpl_log2[0]),
            $sformatf("completion ring not full after %0d cycles: CPL_PROD %0d CPL_CONS %0d", hold_cycles,
                      prod[15:0], sw_cons[0]));
      rd_check(0, RegCplProd);
    end
    wait_done(0, 200_000);
  endtask

  task automatic test_ring_wrap_full();
    logic [31:0] prod;
    mem_traffic(0, 60, 1, 25);
    setup_cpl(0, 1);
    setup_ring(0, 0, 1, 0);
    setup_ring(0, 1, 1, 1);
    setup_ring(0, 2, 2, 2);
    setup_ring(0, 3, 3, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, q == 0 ? 0 : q);
    run_wrap(20, 0);

    // Fill the completion ring and leave it full
    for (int q = 0; q < 4; q++) begin
      post(0, q, d_instant(new_tag(0), q));
      doorbell(0, q);
    end
    wait_cycles(0, 2000);
    rd_value(0, RegCplProd, prod);
    check(((int'(prod[15:0]) - sw_cons[0]) & 'hFFFF) == 2, "completion ring of two entries not full");
    check(abj_model_pending(0) == 2, $sformatf("%0d completions pending behind a full ring, expected 2",
                                              abj_model_pending(0)));

    // CPL_CONS writes that would overrun are ignored
    wr(0, RegCplCons, (int'(prod[15:0]) + 1) & 'hFFFF);
    rd_check(0, RegCplCons);
    wr(0, RegCplCons, (int'(prod[15:0]) - 3) & 'hFFFF);
    rd_check(0, RegCplCons);
    wr(0, RegCplCons, (sw_cons[0] + 1) & 'hFFFF, 4'b0001);
    sw_cons[0] = (sw_cons[0] + 1) & 'hFFFF;
    abj_mem_fill(cpl_base[0] + (sw_cons[0] % 2 == 1 ? 64'd0 : 64'd32), 32, 'hA5);
    rd_check(0, RegCplCons);
    wait_done(0, 20_000);

    // Larger rings, and CPL_SIZE 0 acting as two entries
    setup_cpl(0, 4);
    run_wrap(24, 0);
    wr(0, RegCplCtrl, 0);
    wr(0, RegCplSize, 0);
    cpl_log2[0] = 0;
    wr(0, RegCplCtrl, 1);
    run_wrap(8, 3000);
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // ARBITRATION
  // Either QUIESCE holds the fetches until every ring is set up, or the completion ring is
  // disabled so that the job slots fill while every ring prefetches.
  task automatic run_arbitration(int priorities[4], int per_ring, bit hold_slots);
    int start_checked = abj_model_order_checked(0);
    int start_ambiguous = abj_model_ambiguous(0);
    int checked, ambiguous;
    abj_model_set_order_check(0, 1);
    wr(0, hold_slots ? RegCplCtrl : RegCtrl, hold_slots ? 0 : 1);
    for (int q = 0; q < 4; q++) begin
      for (int k = 0; k < per_ring; k++) post(0, q, d_quick(new_tag(0), draw(0, 5)));
      doorbell(0, q);
      enable_ring(0, q, priorities[q]);
    end
    if (hold_slots) wait_cycles(0, 400);
    wr(0, hold_slots ? RegCplCtrl : RegCtrl, hold_slots ? 1 : 0);
    wait_done(0, 200_000);
    abj_model_set_order_check(0, 0);
    checked = abj_model_order_checked(0) - start_checked;
    ambiguous = abj_model_ambiguous(0) - start_ambiguous;
    $display("arbitration: priorities %p, %0d starts checked, %0d left open", priorities,
             checked, ambiguous);
    check(checked == 4 * per_ring, $sformatf("%0d of %0d starts checked", checked, 4 * per_ring));
    check(4 * ambiguous <= checked, "fetch timing left too many starts unchecked");
  endtask

  task automatic test_arbitration();
    // Fast descriptor fetches and slow completion writes keep every ring ready at each start.
    mem_traffic(0, 100, 1, 3);
    u_mem.write_lat_min[0] = 150;
    u_mem.write_lat_max[0] = 200;
    setup_instance(0, 7, 4);
    run_arbitration('{1, 3, 1, 0}, 12, 1'b0);
    run_arbitration('{2, 2, 2, 2}, 12, 1'b0);
    run_arbitration('{0, 0, 1, 1}, 12, 1'b1);
    run_arbitration('{3, 0, 0, 3}, 10, 1'b1);
    run_arbitration('{1, 2, 2, 1}, 12, 1'b1);
    finish_test(2'b01);
  endtask

  // INTERRUPTS
  task automatic check_irq_line(int inst);
    logic [31:0] status, enable;
    wait_cycles(inst, 4);
    rd(inst, RegIrqStatus, status);
    rd(inst, RegIrqEnable, enable);
    wait_cycles(inst, 3);
    check(irq[inst] == |(status[1:0] & enable[1:0]),
          $sformatf("irq_o %0b with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h", irq[inst], status, enable));
  endtask

  task automatic expect_timer_irq(int timer);
    longint start, rise;
    longint earliest = longint'(timer) - 2;
    longint latest = longint'(timer) + 12;
    longint limit = longint'(timer) + 200;
    int done_before = abj_model_completed(0);
    post(0, 0, d_quick(new_tag(0), 0));
    doorbell(0, 0);
    while (abj_model_completed(0) == done_before) @(posedge clk);
    start = cycle;
    while (!irq[0] && cycle - start < limit) @(posedge clk);
    rise = cycle - start;
    check(irq[0] && rise >= earliest && rise <= latest,
          $sformatf("timer interrupt rose %0d cycles after the completion, IRQ_TIMER %0d", rise, timer));
  endtask

  task automatic test_irq();
    longint start;
    int done_before;
    mem_traffic(0, 80, 1, 10);
    setup_instance(0, 5, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);

    // Count threshold
    wr(0, RegIrqThreshold, 3);
    wr(0, RegIrqEnable, 1);
    for (int k = 0; k < 2; k++) post(0, 1, d_quick(new_tag(0), k));
    doorbell(0, 1);
    wait_done(0, 20_000, 1'b0);
    check_irq_line(0);
    check(!irq[0], "interrupt below the count threshold");
    post(0, 2, d_quick(new_tag(0), 2));
    doorbell(0, 2);
    wait_done(0, 20_000, 1'b0);
    check_irq_line(0);
    check(irq[0], "no interrupt at the count threshold");

    // Masking
    wr(0, RegIrqEnable, 0);
    check_irq_line(0);
    wr(0, RegIrqEnable, 3);
    check_irq_line(0);

    // Partial and full acknowledge
    ack(0, 1);
    check_irq_line(0);
    ack(0);
    check_irq_line(0);
    wr(0, RegIrqThreshold, 0);
    for (int k = 0; k < 5; k++) post(0, 3, d_quick(new_tag(0), k));
    doorbell(0, 3);
    wait_done(0, 20_000, 1'b0);
    check_irq_line(0);
    ack(0);

    // Timer
    wr(0, RegIrqTimer, 300);
    expect_timer_irq(300);
    check_irq_line(0);

    // An acknowledge that leaves entries pending restarts the timer.
    post(0, 0, d_quick(new_tag(0), 1));
    doorbell(0, 0);
    wait_done(0, 20_000, 1'b0);
    ack(0, 1);
    start = cycle;
    wait_cycles(0, 5);
    check(!irq[0], "timer interrupt stayed after a valid CPL_CONS write");
    while (!irq[0] && cycle - start < 600) @(posedge clk);
    check(irq[0] && cycle - start >= 285 && cycle - start <= 315,
          $sformatf("restarted timer expired after %0d cycles, IRQ_TIMER 300", cycle - start));
    ack(0);
    check_irq_line(0);
    wr(0, RegIrqTimer, 40);
    expect_timer_irq(40);
    ack(0);
    wr(0, RegIrqTimer, 0);

    // Both triggers
    wr(0, RegIrqThreshold, 2);
    wr(0, RegIrqTimer, 500);
    done_before = abj_model_completed(0);
    post(0, 1, d_quick(new_tag(0), 3));
    post(0, 1, d_quick(new_tag(0), 4));
    doorbell(0, 1);
    wait_done(0, 20_000, 1'b0);
    check_irq_line(0);
    ack(0);
    wr(0, RegIrqTimer, 0);

    // ERR interrupt from a fetch error
    wr(0, RegIrqEnable, 2);
    begin
      int slot = sw_head[0][2] % ring_entries(ring_log2[0][2]);
      int region = abj_mem_add_region(0, ring_base[0][2] + 64 * slot, ring_base[0][2] + 64 * slot + 64,
                                      RegionReadResp, RespDecErr);
      post(0, 2, d_quick(new_tag(0), 0));
      doorbell(0, 2);
      wait_done(0, 20_000);
      abj_mem_remove_region(region);
    end
    check_irq_line(0);
    check(irq[0], "no ERR interrupt after a fetch error");
    rd_check(0, RegErrStatus);
    rd_check(0, qreg(2, QStatus));
    wr(0, RegErrStatus, 32'h10 << 2, 4'b0001);
    check_irq_line(0);
    wr(0, RegErrStatus, 32'hFFF);
    check_irq_line(0);
    check(!irq[0], "ERR interrupt after clearing ERR_STATUS");
    enable_ring(0, 2, 0);
    rd_check(0, qreg(2, QStatus));
    finish_test(2'b01);
  endtask

  // COMPLETION ENTRY AND ACKNOWLEDGE IN ONE CYCLE
  // The B responses of one or two entries are held back and then released in consecutive cycles,
  // and a CPL_CONS write that acknowledges as many entries is accepted in the cycle of the last
  // one. IRQ_THRESHOLD entries stay unacknowledged all along, so irq_o must not fall. A third
  // response would wait a cycle in the DMA, so `held` stays at two or below.
  longint handshake_edge = 0;
  longint cons_edge = -1;
  longint cpl_b_edge = -1;

  always @(posedge clk) begin
    handshake_edge++;
    if (rst_n[0] && axil_req[0].aw_valid && axil_req[0].w_valid && axil_rsp[0].aw_ready && axil_rsp[0].w_ready &&
        (int'(axil_req[0].aw.addr) & 'hFFC) == RegCplCons)
      cons_edge = handshake_edge;
    if (rst_n[0] && axi_rsp[0].b_valid && axi_req[0].b_ready && axi_rsp[0].b.id == 4'(IdCpl))
      cpl_b_edge = handshake_edge;
  end

  task automatic cons_race(int threshold, int held);
    int entries = ring_entries(cpl_log2[0]);
    int low_cycles = 0;
    longint start;
    wr(0, RegIrqThreshold, threshold);
    for (int k = 0; k < threshold; k++) post(0, 0, d_instant(new_tag(0), k));
    doorbell(0, 0);
    wait_done(0, 20_000, 1'b0);
    check_irq_line(0);
    check(irq[0], $sformatf("no interrupt with %0d entries unacknowledged", threshold));

    // Entries written with their B responses held
    u_mem.b_valid_pct[0] = 0;
    for (int k = 0; k < held; k++) post(0, 0, d_instant(new_tag(0), k));
    doorbell(0, 0);
    start = cycle;
    while (u_mem.g_port[0].b_q.size() != held && cycle - start < 5000) @(posedge clk);
    check(u_mem.g_port[0].b_q.size() == held,
          $sformatf("%0d of %0d entry writes waiting for their B response", u_mem.g_port[0].b_q.size(), held));
    wait_cycles(0, 10);

    // Release, and the acknowledge in the cycle of the last response
    g_inst[0].u_bfm.split_pct = 0;
    g_inst[0].u_bfm.gap_pct = 0;
    @(negedge clk);
    u_mem.b_valid_pct[0] = 100;
    repeat (held - 1) @(negedge clk);
    for (int i = 0; i < held; i++) begin
      int offset = 32 * ((sw_cons[0] + i) % entries);
      abj_mem_fill(cpl_base[0] + longint'(offset), 32, 'hA5);
    end
    sw_cons[0] = (sw_cons[0] + held) & 'hFFFF;
    fork
      wr(0, RegCplCons, sw_cons[0]);
      repeat (40) begin
        @(posedge clk);
        if (!irq[0]) low_cycles++;
      end
    join
    g_inst[0].u_bfm.split_pct = 30;
    check(cons_edge == cpl_b_edge,
          $sformatf("CPL_CONS write accepted at edge %0d and the last entry response at %0d, not in one cycle",
                    cons_edge, cpl_b_edge));
    check(low_cycles == 0,
          $sformatf("irq_o low for %0d cycles with IRQ_THRESHOLD %0d entries unacknowledged (%0d acknowledged with %0d responses)",
                    low_cycles, threshold, held, held));
    wait_done(0, 20_000, 1'b0);
    check_irq_line(0);
    ack(0);
    check_irq_line(0);
  endtask

  task automatic test_irq_ack_race();
    mem_traffic(0, 100, 1, 4);
    u_mem.reorder_pct[0] = 0;
    setup_instance(0, 5, 4);
    enable_ring(0, 0, 0);
    wr(0, RegIrqEnable, 1);
    cons_race(3, 1);
    cons_race(4, 2);
    cons_race(1, 1);
    cons_race(2, 2);
    finish_test(2'b01);
  endtask

  // AXI ERRORS
  task automatic fetch_error_case(int q, int resp);
    int slot;
    int region;
    logic [31:0] data;
    for (int k = 0; k < 5; k++) post(0, q, d_quick(new_tag(0), k));
    slot = (sw_head[0][q] - 4) % ring_entries(ring_log2[0][q]);
    region = abj_mem_add_region(0, ring_base[0][q] + 64 * slot, ring_base[0][q] + 64 * slot + 64,
                                RegionReadResp, resp);
    doorbell(0, q);
    poll(0, qreg(q, QStatus), 32'h4, 32'h4, 20_000, "FETCH_STOPPED");
    wait_cycles(0, 1500);
    ack(0);
    check(abj_model_pending_queue(0, q) == 3,
          $sformatf("ring %0d: %0d descriptors pending after the fetch error, expected 3", q,
                    abj_model_pending_queue(0, q)));
    rd_check(0, qreg(q, QTail));
    rd_check(0, qreg(q, QStatus));
    rd_check(0, RegErrStatus);
    abj_mem_remove_region(region);
    wait_cycles(0, 500);
    check(abj_model_pending_queue(0, q) == 3, "ring fetched again done_before ENABLE was set");
    enable_ring(0, q, 0);
    rd_check(0, qreg(q, QStatus));
    wait_done(0, 20_000);
    rd_check(0, qreg(q, QTail));
    wr(0, RegErrStatus, 32'h10 << q);
    rd_check(0, RegErrStatus);
  endtask

  task automatic test_errors();
    int region;
    longint failed_entry;
    int entry_offset;
    logic [31:0] prod;
    mem_traffic(0, 75, 1, 20);
    setup_instance(0, 4, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);

    // Descriptor fetch
    fetch_error_case(0, RespSlvErr);
    fetch_error_case(1, RespDecErr);
    check(abj_model_status_count(0, StSlvErr) == 1 && abj_model_status_count(0, StDecErr) == 1,
          "fetch error completions");

    // Code table read
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);
    region = abj_mem_add_region(0, table_addr(0, 0), table_addr(0, 0) + 32, RegionReadResp, RespSlvErr);
    void'(abj_mem_add_region(0, table_addr(0, 1) + 16, table_addr(0, 1) + 20, RegionReadResp, RespDecErr));
    post(0, 2, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    post(0, 2, d_quick(new_tag(0), 0));
    post(0, 3, d_code_load(1'b1, new_tag(0), table_addr(0, 1)));
    post(0, 3, d_quick(new_tag(0), 1));
    doorbell(0, 2);
    doorbell(0, 3);
    wait_done(0, 20_000);
    rd_check(0, RegErrStatus);
    rd_check(0, RegStatus);
    abj_mem_clear_regions();
    wr(0, RegErrStatus, 32'hFFF);
    rd_check(0, RegErrStatus);

    // Completion write
    prod = abj_model_prod(0);
    entry_offset = 32 * ((int'(prod) + 2) % 16);
    failed_entry = cpl_base[0] + longint'(entry_offset);
    region = abj_mem_add_region(0, failed_entry, failed_entry + 32,
                                RegionWriteResp, RespSlvErr);
    for (int k = 0; k < 6; k++) post(0, k % 4, d_quick(new_tag(0), k));
    for (int q = 0; q < 4; q++) doorbell(0, q);
    poll(0, RegStatus, 32'h4, 32'h4, 20_000, "STATUS.CPL_STOPPED");
    wait_cycles(0, 1000);
    rd_check(0, RegCplProd);
    check(abj_model_prod(0) == ((prod + 2) & 'hFFFF), "CPL_PROD moved past the failed entry");
    rd_check(0, RegErrStatus);
    rd_check(0, RegStatus);
    abj_mem_remove_region(region);
    wait_cycles(0, 300);
    check(abj_model_prod(0) == ((prod + 2) & 'hFFFF), "completion writes went on without RESTART");
    ack(0);
    wr(0, RegCplCtrl, 32'h3);
    rd_check(0, RegCplCtrl);
    wait_done(0, 20_000);
    rd_check(0, RegStatus);
    wr(0, RegErrStatus, 32'h1);
    rd_check(0, RegErrStatus);
    finish_test(2'b01);
  endtask

  // ABORT AND TIMEOUT
  task automatic test_abort_timeout();
    int region;
    int index;
    logic [31:0] data;
    mem_traffic(0, 80, 1, 15);
    setup_instance(0, 4, 3);
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);

    // Abort of a ring that never ran
    for (int k = 0; k < 6; k++) post(0, 1, d_quick(new_tag(0), k));
    doorbell(0, 1);
    wr(0, RegCplCtrl, 0);
    wr(0, qreg(1, QCtrl), 32'h100);
    rd_check(0, qreg(1, QStatus));
    wr(0, qreg(1, QCtrl), 32'h1);
    rd_check(0, qreg(1, QCtrl));
    wait_cycles(0, 500);
    rd_value(0, qreg(1, QStatus), data);
    check(data[1], "Q_STATUS.ABORTING cleared done_before its entries were written");
    wr(0, RegCplCtrl, 1);
    wait_done(0, 20_000);
    poll(0, qreg(1, QStatus), 32'h2, 32'h0, 2000, "ABORTING clearing");
    rd_check(0, qreg(1, QTail));
    check(abj_model_status_count(0, StAborted) == 6, "six ABORTED completions");

    // Abort while a code load waits on slow memory
    region = abj_mem_add_region(0, table_addr(0, 0), table_addr(0, 0) + 32, RegionReadDelay, 3000);
    enable_ring(0, 0, 0);
    snapshot_ids(0);
    index = sw_head[0][0];
    post(0, 0, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    for (int k = 0; k < 4; k++) post(0, 0, d_quick(new_tag(0), k));
    doorbell(0, 0);
    while (reads_since(0, 1) == 0) @(posedge clk);
    wait_cycles(0, 50);
    abj_model_expect_status(0, 0, index, StAborted);
    wr(0, qreg(0, QCtrl), 32'h100);
    wait_done(0, 20_000);
    rd_check(0, qreg(0, QStatus));
    rd_check(0, RegStatus);
    abj_mem_remove_region(region);

    // Job timeout on the same slow read
    // The jobs behind it make no reads, because a read with the same ID would queue behind the slow one.
    region = abj_mem_add_region(0, table_addr(0, 1), table_addr(0, 1) + 32, RegionReadDelay, 3000);
    wr(0, RegJobTimeout, 400);
    enable_ring(0, 2, 0);
    index = sw_head[0][2];
    post(0, 2, d_code_load(1'b1, new_tag(0), table_addr(0, 1)));
    post(0, 2, d_instant(new_tag(0), 0));
    post(0, 2, d_instant(new_tag(0), 2));
    doorbell(0, 2);
    abj_model_expect_status(0, 2, index, StTimeout);
    wait_done(0, 20_000);
    rd_check(0, RegStatus);
    abj_mem_remove_region(region);

    // A full completion ring does not count toward the time limit
    setup_cpl(0, 1);
    wr(0, RegJobTimeout, 30);
    enable_ring(0, 3, 0);
    for (int k = 0; k < 8; k++) post(0, 3, d_instant(new_tag(0), k));
    doorbell(0, 3);
    wait_cycles(0, 3000);
    wait_done(0, 20_000);
    wr(0, RegJobTimeout, 0);
    setup_cpl(0, 4);

    // Abort racing completions
    for (int round = 0; round < 6; round++) begin
      int q = round % 4;
      enable_ring(0, q, 0);
      for (int k = 0; k < 6; k++) post(0, q, d_quick(new_tag(0), k));
      if (round % 2 == 1) post(0, q, d_code_load(round % 4 == 1, new_tag(0), table_addr(0, round % 2)));
      doorbell(0, q);
      wait_cycles(0, draw(0, 120));
      wr(0, qreg(q, QCtrl), 32'h100);
      wait_done(0, 20_000);
      poll(0, qreg(q, QStatus), 32'h2, 32'h0, 2000, "ABORTING clearing");
      rd_check(0, qreg(q, QTail));
    end
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // QUIESCE AND RESET
  task automatic start_traffic(int inst, int per_ring);
    for (int q = 0; q < 4; q++) begin
      for (int k = 0; k < per_ring; k++) begin
        if (k % 3 == 1) post(inst, q, d_code_load(k % 2 == 1, new_tag(inst), table_addr(inst, k % 2)));
        else post(inst, q, d_quick(new_tag(inst), draw(0, 5)));
      end
      doorbell(inst, q);
    end
  endtask

  task automatic quiesce_check(int inst);
    int ar_before, aw_before;
    logic [31:0] data;
    wr(inst, RegCtrl, 1);
    wait_cycles(inst, 3);
    ar_before = u_mem.ar_new[inst];
    aw_before = u_mem.aw_new[inst];
    poll(inst, RegStatus, 32'h1, 32'h1, 20_000, "STATUS.IDLE under QUIESCE");
    wait_cycles(inst, 800);
    rd_check(inst, RegStatus);
    rd_value(inst, RegStatus, data);
    check(data[0], "STATUS.IDLE dropped while quiesced");
    check(u_mem.ar_new[inst] == ar_before && u_mem.aw_new[inst] == aw_before,
          $sformatf("instance %0d: %0d reads and %0d writes started under QUIESCE", inst,
                    u_mem.ar_new[inst] - ar_before, u_mem.aw_new[inst] - aw_before));
  endtask

  task automatic test_quiesce_reset();
    logic [31:0] data;
    mem_traffic(0, 60, 1, 40);
    setup_instance(0, 4, 3);
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);
    for (int q = 0; q < 4; q++) enable_ring(0, q, q);

    // Quiesce in mid-traffic, then resume
    start_traffic(0, 6);
    wait_cycles(0, 150);
    quiesce_check(0);
    wr(0, RegCtrl, 0);
    rd_value(0, RegStatus, data);
    check(!data[0], "STATUS.IDLE with QUIESCE clear");
    wait_done(0, 60_000);

    // Reset together with the memory port in mid-traffic
    start_traffic(0, 6);
    wait_cycles(0, 120);
    reset_instance(0, 1'b1, 1'b1);
    read_all_registers(0);
    setup_instance(0, 4, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 3 - q);
    start_traffic(0, 4);
    wait_done(0, 60_000);
    rd_check(0, RegStatus);

    // Reset alone after quiesce
    start_traffic(0, 6);
    wait_cycles(0, 100);
    quiesce_check(0);
    reset_instance(0, 1'b0, 1'b1);
    read_all_registers(0);
    setup_instance(0, 3, 2);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 1);
    start_traffic(0, 4);
    wait_done(0, 60_000);
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // TWO INSTANCES ON ONE MEMORY
  task automatic test_two_instances();
    mem_traffic(0, 70, 1, 30);
    mem_traffic(1, 60, 1, 40);
    for (int i = 0; i < 2; i++) begin
      setup_instance(i, 4, 3);
      write_table(table_addr(i, 0), 1'b0, 0);
      write_table(table_addr(i, 1), 1'b1, 0);
      for (int q = 0; q < 4; q++) enable_ring(i, q, (q + i) % 4);
    end
    fork
      begin
        start_traffic(0, 6);
        wait_done(0, 80_000);
      end
      begin
        start_traffic(1, 6);
        wait_done(1, 80_000);
      end
    join

    // One instance is quiesced and reset while the other runs
    for (int alone = 0; alone < 2; alone++) begin
      int other = 1 - alone;
      fork
        begin
          start_traffic(other, 8);
          wait_done(other, 120_000);
        end
        begin
          start_traffic(alone, 4);
          wait_cycles(alone, 100);
          quiesce_check(alone);
          reset_instance(alone, 1'b0, 1'b1);
          read_all_registers(alone);
          setup_instance(alone, 4, 3);
          for (int q = 0; q < 4; q++) enable_ring(alone, q, 2);
          start_traffic(alone, 3);
          wait_done(alone, 80_000);
        end
      join
    end
    read_all_registers(0);
    read_all_registers(1);
    finish_test(2'b11);
  endtask

  // RANDOM TRAFFIC
  // The drawn mix sets how long the stream takes (a K = 6144 turbo job or an LDPC decode takes
  // 4,000 to 7,000 cycles behind slow memory, a field error a few cycles), so a hang is judged by
  // progress. A pending descriptor must see some completion within RandomStall cycles.
  localparam int RandomStall = 50_000;

  int random_done = 0;
  longint random_progress = 0;

  function automatic bit random_stalled();
    if (abj_model_completed(0) != random_done || abj_model_pending(0) == 0) begin
      random_done = abj_model_completed(0);
      random_progress = cycle;
    end
    return cycle - random_progress > longint'(RandomStall);
  endfunction

  task automatic test_random();
    int total = 0;
    int target = 240;
    int priorities[4];
    int ready = draw(40, 90);
    int latency = draw(5, 60);
    watchdog_limit = 4_000_000;
    mem_traffic(0, ready, 1, latency);
    setup_cpl(0, draw(1, 6));
    for (int q = 0; q < 4; q++) begin
      priorities[q] = draw(0, 3);
      setup_ring(0, q, draw(1, 5), priorities[q]);
    end
    $display("random: memory ready %0d %%, latency 1 to %0d, completion ring %0d, rings %0d %0d %0d %0d, priorities %p",
             ready, latency, ring_entries(cpl_log2[0]), ring_entries(ring_log2[0][0]), ring_entries(ring_log2[0][1]),
             ring_entries(ring_log2[0][2]), ring_entries(ring_log2[0][3]), priorities);
    // Only slots 0 and 1 hold good headers, so every registration points at a whole table.
    for (int s = 0; s < 12; s++) write_table(table_addr(0, s), s % 2 == 1, s < 2 ? 0 : draw(1, 5));
    post(0, 0, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    post(0, 0, d_code_load(1'b1, new_tag(0), table_addr(0, 1)));
    doorbell(0, 0);
    enable_ring(0, 0, priorities[0]);
    wait_done(0, 20_000);
    abj_model_set_order_check(0, 1);
    for (int q = 0; q < 4; q++) enable_ring(0, q, priorities[q]);
    void'(random_stalled());
    while (total < target) begin
      int q = draw(0, 3);
      int space;
      int n;
      ring_space(0, q, space);
      n = draw(0, space);
      for (int k = 0; k < n && total < target; k++) begin
        int kind = draw(0, 9);
        if (kind < 6) post(0, q, d_quick(new_tag(0), kind));
        else if (kind < 8) post(0, q, d_code_load(kind[0], new_tag(0), table_addr(0, draw(0, 11))));
        else post(0, q, d_ldpc_good(kind[0], new_tag(0), draw(0, 2)));
        total++;
      end
      if (n > 0) doorbell(0, q);
      if (draw(0, 2) == 0) ack(0, draw(1, 8));
      wait_cycles(0, draw(0, 60));
      if (random_stalled()) begin
        fail($sformatf("random: no completion for %0d cycles with %0d descriptors pending, %0d of %0d posted",
                       RandomStall, abj_model_pending(0), total, target));
        break;
      end
    end
    while (abj_model_pending(0) != 0 && !random_stalled()) begin
      wait_cycles(0, 20);
      if (abj_model_prod(0) != sw_cons[0]) ack(0);
    end
    wait_done(0, RandomStall);
    $display("random: %0d completions in %0d cycles, %0d starts order-checked, %0d left open",
             abj_model_completed(0), cycle, abj_model_order_checked(0), abj_model_ambiguous(0));
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // COMPLETION COUNTS
  // The model checks words 5 to 7 of every entry: 0 without a decoded block, otherwise no fewer
  // decode cycles than the lane updates need, no more than the job lived, and stalls within them.
  // For turbo jobs it checks the half-iteration limit and the bank-conflict count.
  task automatic test_cpl_counts();
    int shapes[8][4] = '{'{0, 1, 0, 0}, '{0, 4, 0, 0}, '{1, 3, 0, 0}, '{0, 2, 0, 20}, '{1, 8, 1, 0},
                         '{0, 6, 0, 4}, '{1, 2, 0, 42}, '{0, 8, 1, 0}};
    int turbo_shapes[5][4] = '{'{40, 3, 1, 0}, '{6144, 2, 0, 0}, '{1056, 5, 2, 1}, '{512, 1, 0, 0},
                               '{2048, 3, 1, 1}};  // K, MAXIT, CRC_SEL, STOP_CRC
    mem_traffic(0, 85, 1, 20);
    setup_instance(0, 4, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);

    // Jobs that decode nothing
    post(0, 0, d_ldpc_good(1'b0, new_tag(0), 0));
    post(0, 1, d_ldpc_good(1'b1, new_tag(0), 1));
    for (int k = 0; k < 6; k++) post(0, k % 4, d_instant(new_tag(0), k));
    for (int q = 0; q < 4; q++) doorbell(0, q);
    wait_done(0, 40_000);
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);
    post(0, 2, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    post(0, 2, d_code_load(1'b1, new_tag(0), table_addr(0, 1)));
    doorbell(0, 2);
    wait_done(0, 20_000);

    // One decoded job at a time: graph, MAXIT, STOP_SYN, LAYERS
    foreach (shapes[k]) begin
      int q = k % 4;
      post(0, q, d_ldpc_good(shapes[k][0] != 0, new_tag(0), 0, shapes[k][1], shapes[k][2], shapes[k][3]));
      doorbell(0, q);
      wait_done(0, 200_000);
    end
    check(abj_model_ldpc_decoded(0) == 8, $sformatf("%0d jobs decoded, expected 8", abj_model_ldpc_decoded(0)));

    // One turbo job at a time: smallest and largest K, CRC stop and MAXIT
    foreach (turbo_shapes[k]) begin
      int q = k % 4;
      post(0, q, d_turbo(new_tag(0), turbo_shapes[k][0], turbo_shapes[k][1], turbo_shapes[k][2],
                         bit'(turbo_shapes[k][3])));
      doorbell(0, q);
      wait_done(0, 200_000);
    end
    check(abj_model_turbo_decoded(0) == 5, $sformatf("%0d turbo jobs decoded, expected 5",
                                                     abj_model_turbo_decoded(0)));
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // 16-BIT INDEX WRAP
  // 65,536 descriptors and more go through ring 0 and the completion ring, both of 4,096 entries.
  // Decoded jobs and code loads sit around the wrap of the indices. From 16 entries before the
  // wrap, software leaves eight entries unacknowledged across it, and then stops acknowledging
  // with IRQ_THRESHOLD above the entries pending.
  function automatic desc_t index_wrap_descriptor(int posted, int tag);
    int distance = posted - 65536;
    if (distance >= -6 && distance <= 6 && posted % 3 == 0)
      return d_code_load(distance[0], tag, table_addr(0, distance[0] ? 1 : 0));
    if (distance >= -12 && distance <= 12 && posted % 4 == 1) return d_ldpc_good(distance[1], tag, 0);
    return d_opcode(0, tag);
  endfunction

  // Entries from the wrap up to written are checked in memory against their tags and ring 0 indices
  task automatic check_wrap_entries(int first, int written, int tags[64]);
    for (int k = first; k < written; k++) begin
      int offset = 32 * (k % ring_entries(cpl_log2[0]));
      longint addr = cpl_base[0] + longint'(offset);
      int tag = abj_mem_read32(addr);
      int index = abj_mem_read32(addr + 8);
      check(tag == tags[k] && index[15:0] == 16'(k),
            $sformatf("entry 0x%04h past the wrap holds tag 0x%08h index 0x%04h, expected 0x%08h 0x%04h", k,
                      tag, index[15:0], tags[k], k));
    end
  endtask

  // PER-JOB BOUND
  // Cycles from the later of the doorbell and the previous entry's B response to this entry's B
  // response. Every job needs 16: the doorbell write and the Q_HEAD update (3), the descriptor
  // fetch as AR, at most 2 cycles of memory latency and 2 R beats (5), readiness 2 cycles after the
  // data and the start (3), and the entry write as AW, W, 2 cycles and B (5). A CODE_LOAD adds its
  // header read of up to 2 beats (5). A decoded LDPC job (BG1, Z = 64, one block of E = 3000) adds
  // its landing, its decode and its output and result writes of 5 and 1 beats (14). The loader
  // lands a block of E = Ncb within two iterations of decode at 100 cycles of latency, so landing
  // is taken as two of the job's own iterations of DECODE_CYCLES, which also hold its edge-list and
  // LLR reads (40 and 94 beats). Stages inside the engine are not given, so a job is allowed
  // WrapSlack cycles for the queue and the DMA, and a decoded job as much again for each of its
  // loader, decoder and output pass. These slacks are settings, not derived: the decoded jobs had
  // one WrapSlack in all at first and measured up to 3,655 cycles against 3,625, so their share
  // was raised to four. A stall of 125 cycles fails at any entry that decodes nothing, and one of
  // about 270 at a decoded entry.
  localparam int WrapJob = 16, WrapCodeLoad = 5, WrapLdpcWrites = 14, WrapSlack = 100;

  // Steps of the test, and kinds of job by their bound
  localparam int WrapSteps = 4, WrapKinds = 3;
  string wrap_step_names[WrapSteps] = '{"before the hold", "held across the wrap", "without an acknowledge",
                                        "after the hold"};
  string wrap_kind_names[WrapKinds] = '{"no transfer", "CODE_LOAD", "decoded LDPC"};

  longint wrap_doorbell_cycle[$];   // oldest first
  int     wrap_doorbell_posted[$];  // descriptors posted at that doorbell
  int     wrap_entries_seen = 0;
  int     wrap_late_entries = 0;
  int     wrap_jobs         [WrapSteps][WrapKinds] = '{default: 0};
  int     wrap_largest      [WrapSteps][WrapKinds] = '{default: 0};
  int     wrap_largest_entry[WrapSteps][WrapKinds] = '{default: 0};
  int     wrap_largest_bound[WrapSteps][WrapKinds] = '{default: 0};

  task automatic wrap_doorbell(int posted);
    wrap_doorbell_cycle.push_back(cycle);
    wrap_doorbell_posted.push_back(posted);
    doorbell(0, 0);
  endtask

  function automatic int wrap_bound(int entry, output int kind, output string text);
    int offset = 32 * (entry % ring_entries(cpl_log2[0]));
    longint addr = cpl_base[0] + longint'(offset);
    int info = abj_mem_read32(addr + 4);
    int iterations = abj_mem_read32(addr + 12) & 'hFFFF;
    int decode = abj_mem_read32(addr + 20);
    if (info[23:16] == 8'(OpLdpc) && info[7:0] == 8'(StOk) && iterations > 0) begin
      kind = 2;
      text = $sformatf("LDPC, %0d iterations in %0d cycles", iterations, decode);
      return WrapJob + 2 * decode / iterations + decode + WrapLdpcWrites + 4 * WrapSlack;
    end
    if (info[23:16] == 8'(OpCodeLoad)) begin
      kind = 1;
      text = $sformatf("CODE_LOAD, status %0d", info[7:0]);
      return WrapJob + WrapCodeLoad + WrapSlack;
    end
    kind = 0;
    text = $sformatf("opcode %0d, status %0d", info[23:16], info[7:0]);
    return WrapJob + WrapSlack;
  endfunction

  // Follows the model's count of entries, which moves at the B response, and times each entry
  task automatic watch_wrap_entries(int total, int step_ends[WrapSteps]);
    longint last = cycle;
    while (wrap_entries_seen < total) begin
      @(posedge clk);
      while (wrap_entries_seen < total && ((abj_model_prod(0) - wrap_entries_seen) & 'hFFFF) != 0) begin
        int entry = wrap_entries_seen;
        int step = 0;
        int kind;
        int gap;
        int bound;
        string text;
        longint reference = last;
        while (step < WrapSteps - 1 && entry >= step_ends[step]) step++;
        while (wrap_doorbell_posted.size() != 0 && wrap_doorbell_posted[0] <= entry) begin
          void'(wrap_doorbell_posted.pop_front());
          void'(wrap_doorbell_cycle.pop_front());
        end
        if (wrap_doorbell_posted.size() == 0)
          fail($sformatf("index wrap: entry 0x%04h written before its doorbell", 16'(entry)));
        else if (wrap_doorbell_cycle[0] > reference) reference = wrap_doorbell_cycle[0];
        gap = int'(cycle - reference);
        bound = wrap_bound(entry, kind, text);
        if (gap > bound) begin
          wrap_late_entries++;
          if (wrap_late_entries <= 20)
            fail($sformatf("index wrap: entry 0x%04h (%s) %0d cycles after its doorbell or the one before, bound %0d",
                           16'(entry), text, gap, bound));
        end
        wrap_jobs[step][kind]++;
        if (gap > wrap_largest[step][kind]) begin
          wrap_largest[step][kind] = gap;
          wrap_largest_entry[step][kind] = entry;
          wrap_largest_bound[step][kind] = bound;
        end
        last = cycle;
        wrap_entries_seen++;
      end
    end
  endtask

  task automatic test_index_wrap();
    int total = 65536 + 700;
    int hold_from = 65536 - 16;
    int held = 8;
    int quiet = 24;
    longint wrap_limit = 200_000;  // ends a step's loop on a hang
    int step_ends[WrapSteps];
    int posted = 0;
    int written;
    int tags[64];
    int irq_cycles = 0;
    longint start = cycle;
    longint phase;
    logic [31:0] prod;
    logic [31:0] cons;
    watchdog_limit = 6_000_000;
    mem_traffic(0, 100, 1, 2);
    setup_cpl(0, 12);
    setup_ring(0, 0, 12, 0);
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);
    enable_ring(0, 0, 0);
    step_ends = '{hold_from, hold_from + 16 + held, hold_from + 16 + held + quiet, total};
    fork
      watch_wrap_entries(total, step_ends);
    join_none

    while (posted < total) begin
      int space;
      int n;

      // Hold around the wrap
      if (posted == hold_from) begin
        wait_done(0, 400_000);

        // Eight entries left unacknowledged across the wrap
        for (int k = 0; k < 16 + held; k++) begin
          int tag = new_tag(0);
          if (posted >= 65536) tags[posted - 65536] = tag;
          post(0, 0, index_wrap_descriptor(posted, tag));
          posted++;
        end
        wrap_doorbell(posted);
        phase = cycle;
        written = hold_from;
        while (written < 65536 + held && cycle - phase < wrap_limit) begin
          int acked;
          int target;
          wait_cycles(0, 20);
          rd_value(0, RegCplProd, prod);
          written = hold_from + ((int'(prod[15:0]) - hold_from) & 'hFFFF);
          acked = hold_from + ((sw_cons[0] - hold_from) & 'hFFFF);
          target = written - held < 65536 - held ? written - held : 65536 - held;
          if (target > acked) ack(0, target - acked);
        end
        rd_value(0, RegCplCons, cons);
        check(written >= 65536 + held,
              $sformatf("no entry past the wrap %0d cycles after the doorbell, CPL_PROD 0x%04h, CPL_CONS 0x%04h",
                        cycle - phase, prod[15:0], cons[15:0]));
        check(cons[15:0] == 16'(65536 - held), $sformatf("CPL_CONS 0x%04h during the hold", cons[15:0]));
        check_wrap_entries(0, held, tags);
        $display("index wrap: %0d entries past the wrap written %0d cycles after the doorbell, CPL_CONS 0x%04h",
                 held, cycle - phase, cons[15:0]);

        // No acknowledge, count trigger above the entries pending, timer off
        wr(0, RegIrqThreshold, 2 * held + quiet + 1);
        wr(0, RegIrqTimer, 0);
        wr(0, RegIrqEnable, 1);
        check_irq_line(0);
        for (int k = 0; k < quiet; k++) begin
          int tag = new_tag(0);
          tags[posted - 65536] = tag;
          post(0, 0, index_wrap_descriptor(posted, tag));
          posted++;
        end
        wrap_doorbell(posted);
        phase = cycle;
        while (written < posted && cycle - phase < wrap_limit) begin
          @(posedge clk);
          if (irq[0]) irq_cycles++;
          written = 65536 + abj_model_prod(0);
        end
        check(written == posted, $sformatf("0x%04h entries written %0d cycles after the doorbell, 0x%04h expected",
                                           16'(written), cycle - phase, 16'(posted)));
        check(irq_cycles == 0, $sformatf("irq_o high for %0d cycles below IRQ_THRESHOLD", irq_cycles));
        poll(0, RegCplProd, 32'hFFFF, 32'(abj_model_prod(0)), 200, "CPL_PROD reaching the entries written");
        rd_check(0, RegCplCons);
        rd_check(0, RegIrqStatus);
        check_irq_line(0);
        check_wrap_entries(held, posted - 65536, tags);
        $display("index wrap: %0d entries written without an acknowledge in %0d cycles", quiet, cycle - phase);
        wr(0, RegIrqEnable, 0);
        wr(0, RegIrqThreshold, 1);
      end
      ring_space(0, 0, space);
      n = space < 700 ? space : 700;
      if (n > total - posted) n = total - posted;
      if (posted < hold_from && n > hold_from - posted) n = hold_from - posted;
      for (int k = 0; k < n; k++) begin
        post(0, 0, index_wrap_descriptor(posted, new_tag(0)));
        posted++;
      end
      if (n > 0) wrap_doorbell(posted);
      ack(0);
      // CPL_PROD moves while it is read, so around the wrap it is compared with a window
      if (posted > 65536 - 1400 && posted < 65536 + 1400) begin
        rd_check(0, qreg(0, QHead));
        rd_check(0, RegCplCons);
        rd_value(0, RegCplProd, prod);
        check(((abj_model_prod(0) - int'(prod[15:0])) & 'hFFFF) <= 4,
              $sformatf("CPL_PROD 0x%04h against 0x%04h entries written", prod[15:0], abj_model_prod(0)));
      end
      if (cycle - start > 5_000_000) begin
        fail("index wrap: descriptors could not be posted");
        break;
      end
    end
    wait_done(0, 400_000);
    rd_check(0, qreg(0, QTail));
    rd_check(0, qreg(0, QHead));
    rd_check(0, RegCplProd);
    rd_check(0, RegCplCons);
    check(abj_model_completed(0) == total, $sformatf("%0d completions, expected %0d", abj_model_completed(0), total));
    $display("index wrap: %0d descriptors in %0d cycles", total, cycle - start);

    // Per-job figures
    check(wrap_entries_seen == total, $sformatf("index wrap: %0d of %0d entries timed", wrap_entries_seen, total));
    check(wrap_late_entries == 0, $sformatf("index wrap: %0d entries past their bound", wrap_late_entries));
    for (int s = 0; s < WrapSteps; s++)
      for (int k = 0; k < WrapKinds; k++)
        if (wrap_jobs[s][k] != 0)
          $display("index wrap: %s, %0d jobs of %s, largest gap %0d cycles at entry 0x%04h, bound %0d",
                   wrap_step_names[s], wrap_jobs[s][k], wrap_kind_names[k], wrap_largest[s][k],
                   16'(wrap_largest_entry[s][k]), wrap_largest_bound[s][k]);
    finish_test(2'b01);
  endtask

  // DRAIN TIMEOUT
  task automatic test_drain_timeout();
    int region;
    int index;
    int prod_before;
    int ar_before, aw_before;
    mem_traffic(0, 90, 1, 10);
    setup_instance(0, 4, 3);
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);

    // A drain within the limit: JOB_TIMEOUT stops a slow CODE_LOAD whose read returns in time
    region = abj_mem_add_region(0, table_addr(0, 0), table_addr(0, 0) + 32, RegionReadDelay, 800);
    wr(0, RegJobTimeout, 200);
    wr(0, RegDrainTimeout, 2000);
    index = sw_head[0][0];
    post(0, 0, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    post(0, 0, d_quick(new_tag(0), 1));
    doorbell(0, 0);
    abj_model_expect_status(0, 0, index, StTimeout);
    wait_done(0, 20_000);
    rd_check(0, RegStatus);
    rd_check(0, RegErrStatus);
    abj_mem_remove_region(region);
    wr(0, RegJobTimeout, 0);

    // An abort with a read held past the limit stops the engine
    region = abj_mem_add_region(0, table_addr(0, 1), table_addr(0, 1) + 32, RegionReadDelay, 4000);
    wr(0, RegDrainTimeout, 150);
    snapshot_ids(0);
    post(0, 1, d_code_load(1'b1, new_tag(0), table_addr(0, 1)));
    doorbell(0, 1);
    while (reads_since(0, 1) == 0) @(posedge clk);
    wait_cycles(0, 20);
    prod_before = abj_model_prod(0);
    wr(0, qreg(1, QCtrl), 32'h100);
    poll(0, RegStatus, 32'h2, 32'h2, 3000, "STATUS.FATAL after the drain limit");
    abj_model_drain_timeout(0);
    rd_check(0, RegStatus);
    rd_check(0, RegErrStatus);
    ar_before = u_mem.ar_new[0];
    aw_before = u_mem.aw_new[0];
    for (int k = 0; k < 3; k++) post(0, 2, d_quick(new_tag(0), k));
    doorbell(0, 2);
    wait_cycles(0, 5000);
    check(u_mem.ar_new[0] == ar_before && u_mem.aw_new[0] == aw_before,
          $sformatf("%0d reads and %0d writes started after STATUS.FATAL", u_mem.ar_new[0] - ar_before,
                    u_mem.aw_new[0] - aw_before));
    check(abj_model_prod(0) == prod_before, $sformatf("%0d completions written after the drain timeout",
                                                     (abj_model_prod(0) - prod_before) & 'hFFFF));
    rd_check(0, RegCplProd);
    rd_check(0, qreg(2, QTail));

    // Clearing the error bit leaves the engine stopped
    wr(0, RegErrStatus, 32'h2);
    rd_check(0, RegErrStatus);
    rd_check(0, RegStatus);
    abj_mem_remove_region(region);

    // Only a reset recovers
    reset_instance(0, 1'b1, 1'b1);
    read_all_registers(0);
    setup_instance(0, 4, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 1);
    start_traffic(0, 4);
    wait_done(0, 60_000);
    read_all_registers(0);
    finish_test(2'b01);
  endtask
