  // SHARED HELPERS
  // Drains completions, acknowledging as they come, until the model holds only `left` descriptors
  task automatic probe_wait_pending(int inst, int left, int limit, string what);
    longint start = cycle;
    while (abj_model_pending(inst) > left && cycle - start < longint'(limit)) begin
      wait_cycles(inst, 20);
      if (abj_model_prod(inst) != sw_cons[inst]) ack(inst);
    end
    check(abj_model_pending(inst) == left,
          $sformatf("%s: %0d descriptors pending after %0d cycles, expected %0d", what, abj_model_pending(inst),
                    limit, left));
  endtask

  function automatic int probe_status_delta(int status, int counts[9]);
    return abj_model_status_count(0, status) - counts[status];
  endfunction

  task automatic probe_status_snapshot(output int counts[9]);
    for (int st = 0; st < 9; st++) counts[st] = abj_model_status_count(0, st);
  endtask

  // RING SETTINGS DURING AN ABORT
  // A disabled completion ring keeps Q_STATUS.ABORTING set while the settings are written.
  task automatic test_probe_abort_regs();
    logic [31:0] data;
    int counts[9];
    int ar_before, aw_before;
    int head_at_abort;
    longint moved_base = 64'h0000_0013_0180_0040;
    mem_traffic(0, 80, 1, 15);
    setup_instance(0, 5, 3);
    probe_status_snapshot(counts);

    // Abort of a ring that never ran
    for (int k = 0; k < 6; k++) post(0, 1, d_quick(new_tag(0), k));
    doorbell(0, 1);
    head_at_abort = sw_head[0][1];
    wr(0, RegCplCtrl, 0);
    wr(0, qreg(1, QCtrl), 32'h100);
    rd_check(0, qreg(1, QStatus));
    rd_value(0, qreg(1, QStatus), data);
    check(data[1:0] == 2'b10, $sformatf("Q_STATUS 0x%08h right after ABORT, expected ABORTING alone", data));

    // Base and size writes while ABORTING
    wr(0, qreg(1, QBaseLo), moved_base[31:0]);
    wr(0, qreg(1, QBaseHi), 32'(moved_base >> 32));
    wr(0, qreg(1, QSize), 2);
    rd_check(0, qreg(1, QBaseLo));
    rd_check(0, qreg(1, QBaseHi));
    rd_check(0, qreg(1, QSize));
    rd_value(0, qreg(1, QBaseLo), data);
    check(data == ring_base[0][1][31:0], $sformatf("Q_BASE_LO 0x%08h after a write during the abort", data));
    rd_value(0, qreg(1, QSize), data);
    check(data == 3, $sformatf("Q_SIZE %0d after a write during the abort, expected 3", data));

    // PRIORITY takes the write, ENABLE does not
    wr(0, qreg(1, QCtrl), 32'h21);
    rd_check(0, qreg(1, QCtrl));
    rd_check(0, qreg(1, QStatus));

    // A doorbell and a second ABORT, which must keep the Q_HEAD of the first
    post(0, 1, d_instant(new_tag(0), 0));
    post(0, 1, d_turbo(new_tag(0), 40, 2, 1));
    doorbell(0, 1);
    rd_check(0, qreg(1, QHead));
    wr(0, qreg(1, QCtrl), 32'h100);
    rd_check(0, qreg(1, QCtrl));
    wait_cycles(0, 500);
    rd_value(0, qreg(1, QStatus), data);
    check(data[1], "Q_STATUS.ABORTING cleared with the completion ring disabled");

    // Entries of the abort
    wr(0, RegCplCtrl, 1);
    probe_wait_pending(0, 2, 20_000, "abort with a doorbell behind it");
    poll(0, qreg(1, QStatus), 32'h2, 32'h0, 2000, "ABORTING clearing");
    rd_check(0, qreg(1, QStatus));
    rd_check(0, qreg(1, QTail));
    rd_value(0, qreg(1, QTail), data);
    check(data[15:0] == 16'(head_at_abort),
          $sformatf("Q_TAIL %0d after the abort, expected the Q_HEAD of the first ABORT (%0d)", data[15:0],
                    head_at_abort));
    check(probe_status_delta(StAborted, counts) == 6,
          $sformatf("%0d ABORTED completions, expected 6", probe_status_delta(StAborted, counts)));
    wait_cycles(0, 1000);
    check(abj_model_pending_queue(0, 1) == 2,
          $sformatf("%0d of the 2 descriptors behind the abort pending on a disabled ring",
                    abj_model_pending_queue(0, 1)));
    rd_check(0, qreg(1, QBaseLo));
    rd_check(0, qreg(1, QSize));

    // The descriptors rung in during the abort run once the ring is enabled
    enable_ring(0, 1, 2);
    wait_done(0, 40_000);
    check(probe_status_delta(StAborted, counts) == 6, "descriptors behind the abort completed ABORTED");
    check(abj_model_turbo_decoded(0) == 1, $sformatf("%0d turbo jobs decoded behind the abort, expected 1",
                                                   abj_model_turbo_decoded(0)));

    // Settings take writes again once the ring is disabled and the abort is over
    wr(0, qreg(1, QCtrl), 32'h20);
    wr(0, qreg(1, QBaseLo), moved_base[31:0]);
    wr(0, qreg(1, QBaseHi), 32'(moved_base >> 32));
    wr(0, qreg(1, QSize), 2);
    rd_check(0, qreg(1, QBaseLo));
    rd_check(0, qreg(1, QBaseHi));
    rd_check(0, qreg(1, QSize));
    ring_base[0][1] = moved_base;
    ring_log2[0][1] = 2;
    for (int k = 0; k < 4; k++) post(0, 1, d_quick(new_tag(0), k));
    doorbell(0, 1);
    enable_ring(0, 1, 2);
    wait_done(0, 40_000);
    rd_check(0, qreg(1, QTail));

    // QUIESCE holds an abort of a running ring
    enable_ring(0, 2, 0);
    for (int k = 0; k < 6; k++) post(0, 2, d_quick(new_tag(0), k));
    doorbell(0, 2);
    wait_cycles(0, draw(20, 200));
    wr(0, RegCtrl, 1);
    wr(0, qreg(2, QCtrl), 32'h100);
    poll(0, RegStatus, 32'h1, 32'h1, 20_000, "STATUS.IDLE under QUIESCE during an abort");
    ar_before = u_mem.ar_new[0];
    aw_before = u_mem.aw_new[0];
    wait_cycles(0, 1000);
    check(u_mem.ar_new[0] == ar_before && u_mem.aw_new[0] == aw_before,
          $sformatf("%0d reads and %0d writes started under QUIESCE during an abort", u_mem.ar_new[0] - ar_before,
                    u_mem.aw_new[0] - aw_before));
    rd_check(0, qreg(2, QStatus));
    rd_value(0, qreg(2, QStatus), data);
    check(data[1] == (abj_model_pending_queue(0, 2) != 0),
          $sformatf("Q_STATUS 0x%08h under QUIESCE with %0d entries of the abort unwritten", data,
                    abj_model_pending_queue(0, 2)));
    wr(0, RegCtrl, 0);
    wait_done(0, 40_000);
    poll(0, qreg(2, QStatus), 32'h2, 32'h0, 2000, "ABORTING clearing after QUIESCE");
    rd_check(0, qreg(2, QTail));
    read_all_registers(0);
    finish_test(2'b01);
  endtask
