  // COMMON TASKS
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

  task automatic probe_stage_llrs(longint addr, int count, int lo, int hi);
    for (int i = 0; i < count; i++) abj_mem_write8(addr + longint'(i), draw(lo, hi));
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

  // JOBS HELD BY THE COMPLETION RING
  // With the completion ring disabled the first three jobs start, commit and keep their slots.
  // Jobs other than LDPC_ENC hold at most three slots, so the fourth waits unstarted and the abort
  // completes it ABORTED. The front-end model allows ABORTED for every job of an aborted ring that
  // was enabled, so the statuses of the committed field error and of the fourth job are given to it
  // here. An override would also drop the model's decode of a turbo job, so those two are judged
  // by the count of turbo jobs decoded, and the five jobs behind them make no decode.
  task automatic probe_status_bits(bit busy, bit idle, string what);
    logic [31:0] data;
    rd_value(0, RegStatus, data);
    check(data[5] == busy && data[0] == idle,
          $sformatf("%s: STATUS 0x%08h, expected BUSY %0b and IDLE %0b", what, data, busy, idle));
  endtask

  task automatic test_probe_flow_control();
    longint old_cpl = cpl_base[0];
    longint new_cpl = 64'h0000_0014_0280_0060;
    int first = 0;
    int turbo_before;
    int counts[9];
    mem_traffic(0, 85, 1, 12);
    setup_instance(0, 4, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    probe_status_bits(1'b0, 1'b0, "idle engine");

    // Three committed jobs and five behind them, with the completion ring disabled
    wr(0, RegJobTimeout, 3000);
    wr(0, RegCplCtrl, 0);
    probe_status_snapshot(counts);
    first = sw_head[0][0];
    post(0, 0, d_turbo(new_tag(0), 40, 2, 1));
    post(0, 0, d_instant(new_tag(0), 0));
    post(0, 0, d_turbo(new_tag(0), 48, 2, 0));
    post(0, 0, d_instant(new_tag(0), 1));
    for (int k = 0; k < 4; k++) post(0, 0, d_instant(new_tag(0), k));
    doorbell(0, 0);
    turbo_before = abj_model_turbo_decoded(0);
    poll(0, RegStatus, 32'h20, 32'h20, 2000, "STATUS.BUSY with jobs started");
    wait_cycles(0, 8000);
    check(u_mem.reads_open[0] == 0 && u_mem.writes_open[0] == 0,
          $sformatf("%0d reads and %0d writes open with every started job committed", u_mem.reads_open[0],
                    u_mem.writes_open[0]));
    for (int k = 0; k < 4; k++) begin
      probe_status_bits(1'b1, 1'b0, "jobs waiting for a disabled completion ring");
      wait_cycles(0, 100);
    end

    // IDLE under QUIESCE while the jobs wait
    wr(0, RegCtrl, 1);
    poll(0, RegStatus, 32'h1, 32'h1, 500, "STATUS.IDLE under QUIESCE with jobs waiting");
    probe_status_bits(1'b1, 1'b1, "quiesced with jobs waiting");
    wr(0, RegCtrl, 0);

    // Abort after the commit
    abj_model_expect_status(0, 0, first + 1, StDescError);
    abj_model_expect_status(0, 0, first + 3, StAborted);
    wr(0, qreg(0, QCtrl), 32'h100);
    wait_cycles(0, 500);
    probe_status_bits(1'b1, 1'b0, "aborted ring with committed jobs waiting");

    // The completion ring moves while the jobs wait
    wr(0, RegCplBaseLo, new_cpl[31:0]);
    wr(0, RegCplBaseHi, 32'(new_cpl >> 32));
    wr(0, RegCplSize, 3);
    rd_check(0, RegCplBaseLo);
    rd_check(0, RegCplBaseHi);
    rd_check(0, RegCplSize);
    abj_mem_fill(new_cpl, 32 * 8, 'hA5);
    cpl_base[0] = new_cpl;
    cpl_log2[0] = 3;
    wr(0, RegCplCtrl, 1);
    probe_wait_pending(0, 0, 40_000, "jobs released by the completion ring");
    poll(0, qreg(0, QStatus), 32'h2, 32'h0, 2000, "ABORTING clearing");
    poll(0, RegStatus, 32'h20, 32'h0, 300, "STATUS.BUSY clearing after the last entry");
    check(probe_status_delta(StTimeout, counts) == 0, "TIMEOUT for jobs that waited on the completion ring");
    check(abj_model_turbo_decoded(0) - turbo_before == 2,
          $sformatf("%0d of the 2 committed turbo jobs completed OK after the abort",
                    abj_model_turbo_decoded(0) - turbo_before));
    for (int i = 0; i < 32 * 16; i++)
      if (abj_mem_read8(old_cpl + longint'(i)) != 'hA5) begin
        fail($sformatf("old completion ring byte %0d written after the ring moved", i));
        break;
      end
    rd_check(0, RegCplProd);

    // A full completion ring holds committed turbo jobs past JOB_TIMEOUT. Every entry so far is
    // acknowledged first, so that the ring takes eight of the twelve.
    ack(0);
    probe_status_snapshot(counts);
    for (int k = 0; k < 12; k++) post(0, 1 + k % 3, k % 2 == 0 ? d_turbo(new_tag(0), 40 + 8 * k, 2, 1) :
                                              d_instant(new_tag(0), k));
    for (int q = 1; q < 4; q++) doorbell(0, q);
    wait_cycles(0, 10_000);
    check(abj_model_pending(0) == 4, $sformatf("%0d jobs behind a full completion ring of 8, expected 4",
                                              abj_model_pending(0)));
    probe_status_bits(1'b1, 1'b0, "jobs waiting for a full completion ring");
    wait_done(0, 20_000);
    check(probe_status_delta(StTimeout, counts) == 0, "TIMEOUT for jobs that waited on a full completion ring");
    check(probe_status_delta(StOk, counts) == 6, $sformatf("%0d of the 6 turbo jobs completed OK",
                                                           probe_status_delta(StOk, counts)));
    poll(0, RegStatus, 32'h20, 32'h0, 300, "STATUS.BUSY clearing");
    wr(0, RegJobTimeout, 0);
    enable_ring(0, 0, 0);
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // HARQ JOBS THAT END BEFORE ANY DATA TRANSFER
  // The front-end model leaves HARQ_INCOMPLETE out of its compare for jobs with HARQ on, so the
  // entry is read back here. The write buffer holds a pattern that must survive.
  localparam longint ProbeHarqBuffer = 64'h0000_0071_0000_0000;
  localparam int     ProbeHarqBytes = 3168;  // BG1, Z = 64, full Ncb

  task automatic probe_failed_harq_job(desc_t d, int q, int status, string what);
    int index = sw_head[0][q];
    int offset;
    longint entry;
    int word1;
    d[320+:64] = ProbeHarqBuffer;
    abj_mem_fill(ProbeHarqBuffer, ProbeHarqBytes + 64, 'hC3);
    snapshot_ids(0);
    post(0, q, d);
    doorbell(0, q);
    wait_done(0, 40_000, 1'b0);
    offset = 32 * ((abj_model_prod(0) + 'hFFFF) % ring_entries(cpl_log2[0]));
    entry = cpl_base[0] + longint'(offset);
    word1 = abj_mem_read32(entry + 4);
    check(abj_mem_read32(entry + 8) == index && int'(word1[7:0]) == status,
          $sformatf("%s: entry for index %0d with status %0d, expected index %0d status %s", what,
                    abj_mem_read32(entry + 8) & 'hFFFF, word1[7:0], index, status_name(status)));
    check(!word1[26], $sformatf("%s: %s entry with HARQ_INCOMPLETE (word 1 0x%08h)", what, status_name(status), word1));
    check(reads_since(0, IdHarqRd) == 0 && writes_since(0, IdHarqWr) == 0,
          $sformatf("%s: %0d HARQ reads and %0d HARQ writes", what, reads_since(0, IdHarqRd),
                    writes_since(0, IdHarqWr)));
    for (int i = 0; i < ProbeHarqBytes + 64; i++)
      if (abj_mem_read8(ProbeHarqBuffer + longint'(i)) != 'hC3) begin
        fail($sformatf("%s: HARQ write buffer byte %0d changed to 0x%02h", what, i,
                       abj_mem_read8(ProbeHarqBuffer + longint'(i))));
        break;
      end
    ack(0);
  endtask

  task automatic test_probe_failed_harq();
    order_kind_e kinds[3] = '{OrderRepeated, OrderPastEnd, OrderSplitRow};
    string fields[7] = '{"QM", "MAXIT", "LAYERS", "NCB", "KPRIME", "IN_ADDR", "HARQ_RD_ADDR"};
    mem_traffic(0, 80, 1, 20);
    setup_instance(0, 4, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);

    // No code table registered
    for (int harq = 1; harq <= 2; harq++)
      probe_failed_harq_job(d_ldpc_good(1'b0, new_tag(0), harq), harq, StNoCodeTable,
                            $sformatf("HARQ %0d before CODE_LOAD", harq));

    // Field errors, with and without a table
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        post(0, 0, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
        doorbell(0, 0);
        wait_done(0, 20_000);
        rd_check(0, RegStatus);
      end
      foreach (fields[f])
        for (int harq = 1; harq <= 2; harq++) begin
          int qm = 2, maxit = 8, layers = 0, ncb = 0, kprime = 1000;
          desc_t d;
          case (fields[f])
            "QM": qm = 5;
            "MAXIT": maxit = 0;
            "LAYERS": layers = 3;
            "NCB": ncb = 1279;
            "KPRIME": kprime = 1409;
            default: ;
          endcase
          d = d_ldpc(1'b0, new_tag(0), 64, kprime, 1, qm, maxit, harq, ncb, layers);
          if (fields[f] == "IN_ADDR") d[128+52] = 1'b1;
          if (fields[f] == "HARQ_RD_ADDR") d[256+63] = 1'b1;
          probe_failed_harq_job(d, f % 4, StDescError,
                                $sformatf("HARQ %0d, %s error, %s", harq, fields[f],
                                          pass == 0 ? "no table" : "BG1 table registered"));
        end
    end

    // Order tables that fail after the start
    foreach (kinds[k])
      for (int harq = 1; harq <= 2; harq++) begin
        longint order_addr = table_base[0] + 64'h0010_0000 + 64'h1000 * k + 2;
        int layers;
        desc_t d;
        write_order(order_addr, kinds[k], layers);
        d = d_ldpc_good(1'b0, new_tag(0), harq, 8, 1, layers);
        d[448+:64] = order_addr;
        probe_failed_harq_job(d, (k + harq) % 4, StDescError,
                              $sformatf("HARQ %0d, order table %s", harq, kinds[k].name()));
      end
    rd_check(0, RegErrStatus);
    finish_test(2'b01);
  endtask

  // AREAS ACROSS THE 4 GB LINES
  // Every ring, table and job area straddles a carry out of address bit 31, one ring crosses
  // bit 47 and one ends at the top of the 48-bit space.
  task automatic probe_write_reversed_order(longint code_table, longint addr, int z);
    int edge_row[316];
    int list[$];
    longint base = code_table + 32 + 4 * 316 * longint'(abj_model_ldpc_set_index(z));
    for (int e = 0; e < 316; e++) edge_row[e] = abj_mem_read32(base + 4 * e) >>> 24 & 'h3F;
    for (int row = 45; row >= 0; row--)
      for (int e = 315; e >= 0; e--)
        if (edge_row[e] == row) list.push_back(e);
    foreach (list[i]) begin
      abj_mem_write8(addr + 2 * i, list[i] & 'hFF);
      abj_mem_write8(addr + 2 * i + 1, list[i] >> 8);
    end
  endtask

  task automatic test_probe_high_addr();
    longint bg1_table = 64'h0000_005B_FFFF_FDA8;
    longint bg2_table = 64'h0000_005C_FFFF_FE00;
    longint in_bg1 = 64'h0000_0056_FFFF_F801;
    longint in_bg2 = 64'h0000_0065_FFFF_FE03;
    longint harq_first = 64'h0000_0058_FFFF_FC00;
    longint harq_second = 64'h0000_005E_FFFF_FE00;
    longint order = 64'h0000_005A_FFFF_FE02;
    longint cb_first = 64'h0000_0059_FFFF_FFF8;
    longint cb_second = 64'h0000_0060_FFFF_FFFC;
    longint cb_bg2 = 64'h0000_0061_FFFF_FFF0;
    desc_t d;
    int ok_before;
    mem_traffic(0, 80, 1, 20);
    ring_base[0][0] = 64'h0000_0012_FFFF_FF00;
    ring_base[0][1] = 64'h0000_FFFF_FFFF_FE00;
    ring_base[0][2] = 64'h0000_7FFF_FFFF_FF80;
    ring_base[0][3] = 64'h0000_0000_FFFF_FF40;
    cpl_base[0] = 64'h0000_0034_FFFF_FF80;
    setup_instance(0, 4, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    read_all_registers(0);

    // Code tables across the line
    write_table(bg1_table, 1'b0, 0);
    write_table(bg2_table, 1'b1, 0);
    post(0, 3, d_code_load(1'b0, new_tag(0), bg1_table));
    post(0, 3, d_code_load(1'b1, new_tag(0), bg2_table));
    doorbell(0, 3);
    wait_done(0, 40_000);
    rd_check(0, RegStatus);

    // Inputs, code-block tables and the order table
    probe_stage_llrs(in_bg1, 3000, -6, 30);
    probe_stage_llrs(in_bg2, 1204, -6, 30);
    abj_mem_write32(cb_first, 3000);
    abj_mem_write32(cb_second, 3000);
    abj_mem_write32(cb_bg2, 600);
    abj_mem_write32(cb_bg2 + 16, 604);
    probe_write_reversed_order(bg1_table, order, 64);
    ok_before = abj_model_status_count(0, StOk);

    // First transmission and a combine on the ring across bit 47
    d = d_ldpc(1'b0, new_tag(0), 64, 1000, 1, 2, 8, 1, 0, 0);
    d[128+:64] = in_bg1;
    d[192+:64] = 64'h0000_0057_FFFF_FFC5;
    d[320+:64] = harq_first;
    d[384+:64] = cb_first;
    d[448+:64] = order;
    post(0, 2, d);
    d = d_ldpc(1'b0, new_tag(0), 64, 1000, 1, 2, 8, 2, 0, 0);
    d[128+:64] = in_bg1;
    d[192+:64] = 64'h0000_005F_FFFF_FFF0;
    d[256+:64] = harq_first;
    d[320+:64] = harq_second;
    d[384+:64] = cb_second;
    post(0, 2, d);

    // Two code blocks whose table entries sit on either side of the line
    d = d_ldpc(1'b1, new_tag(0), 32, 200, 2, 4, 8, 0, 0, 0);
    d[128+:64] = in_bg2;
    d[192+:64] = 64'h0000_0062_FFFF_FFE7;
    d[384+:64] = cb_bg2;
    post(0, 0, d);

    // Turbo blocks across the line and just below the ring at the top of the space
    d = d_turbo(new_tag(0), 6144, 2, 1);
    d[128+:64] = 64'h0000_0063_FFFF_C005;
    d[192+:64] = 64'h0000_0064_FFFF_FF81;
    post(0, 1, d);
    d = d_turbo(new_tag(0), 1024, 2, 2);
    d[128+:64] = 64'h0000_FFFF_FFFF_0003;
    d[192+:64] = 64'h0000_FFFF_FFFF_FD01;
    post(0, 1, d);
    for (int q = 0; q < 3; q++) doorbell(0, q);
    wait_done(0, 200_000);
    check(abj_model_status_count(0, StOk) - ok_before == 5,
          $sformatf("%0d of the 5 jobs across the line completed OK", abj_model_status_count(0, StOk) - ok_before));
    check(abj_model_ldpc_decoded(0) == 3 && abj_model_turbo_decoded(0) == 2,
          $sformatf("%0d LDPC and %0d turbo jobs decoded, expected 3 and 2", abj_model_ldpc_decoded(0),
                    abj_model_turbo_decoded(0)));

    // Every ring through its wrap, so that each slot and entry is used
    for (int round = 0; round < 3; round++) begin
      for (int q = 0; q < 4; q++) begin
        for (int k = 0; k < 8; k++) post(0, q, d_instant(new_tag(0), k));
        doorbell(0, q);
      end
      wait_done(0, 40_000);
    end
    rd_check(0, RegErrStatus);
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // 255 CODE BLOCKS
  // BG1 or BG2 at Z = 4 with K' = 32, so that each block carries one output byte. Blocks with E = 0
  // and HARQ off must leave their byte as it was.
  task automatic probe_cb_table(longint addr, int e, int skip[$]);
    for (int r = 0; r < 255; r++) begin
      int value = e;
      foreach (skip[i])
        if (skip[i] == r) value = 0;
      abj_mem_write32(addr + 16 * r, value);
    end
  endtask

  task automatic test_probe_num_cb_max();
    longint area = 64'h0000_0070_0000_0000;
    longint in_addr = area + 64'h0000_0003;
    longint out_plain = area + 64'h0010_0000;
    longint cb_plain = area + 64'h0020_0004;
    int skip_plain[$] = '{0, 100, 101, 254};
    desc_t d;
    int ok_before;
    watchdog_limit = 2_000_000;
    mem_traffic(0, 85, 1, 12);
    setup_instance(0, 4, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    write_table(table_addr(0, 0), 1'b0, 0);
    post(0, 0, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    doorbell(0, 0);
    wait_done(0, 40_000);

    probe_stage_llrs(in_addr, 255 * 120, -12, 30);
    probe_cb_table(cb_plain, 120, skip_plain);
    abj_mem_fill(out_plain, 256, 'h5A);
    ok_before = abj_model_status_count(0, StOk);

    // One job only, at MAXIT 2, because Verilator runs about 1,200 cycles a second on the top and
    // each block costs some 2,000 cycles. Four such jobs at MAXIT 6 ran past 30 minutes there.
    // HARQ off with E = 0 on the first, a middle pair and the last block
    d = d_ldpc(1'b0, new_tag(0), 4, 32, 255, 2, 2, 0, 0, 0);
    d[128+:64] = in_addr;
    d[192+:64] = out_plain;
    d[384+:64] = cb_plain;
    post(0, 0, d);
    doorbell(0, 0);
    wait_done(0, 1_500_000);
    foreach (skip_plain[i])
      check(abj_mem_read8(out_plain + longint'(skip_plain[i])) == 'h5A,
            $sformatf("output byte %0d of a block with E = 0 and HARQ off written as 0x%02h", skip_plain[i],
                      abj_mem_read8(out_plain + longint'(skip_plain[i]))));
    check(abj_mem_read8(out_plain + 255) == 'h5A, "byte past the output written");
    check(abj_model_status_count(0, StOk) - ok_before == 1, "the job of 255 code blocks did not complete OK");
    check(abj_model_ldpc_decoded(0) == 1, $sformatf("%0d jobs of 255 code blocks decoded, expected 1",
                                                  abj_model_ldpc_decoded(0)));
    rd_check(0, RegErrStatus);
    finish_test(2'b01);
  endtask

  // TIME LIMITS AT THEIR ENDS
  task automatic test_probe_timeout_limits();
    logic [31:0] limits[2] = '{32'hFFFF_FFFF, 32'h8000_0000};
    int counts[9];
    int index;
    int region;
    int turbo_before;
    watchdog_limit = 2_000_000;
    mem_traffic(0, 85, 1, 12);
    setup_instance(0, 6, 5);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    write_table(table_addr(0, 0), 1'b0, 0);
    write_table(table_addr(0, 1), 1'b1, 0);

    // One cycle, jobs that commit at start
    wr(0, RegJobTimeout, 1);
    probe_status_snapshot(counts);
    post(0, 0, d_ldpc_good(1'b0, new_tag(0), 0));
    post(0, 1, d_ldpc_good(1'b1, new_tag(0), 1));
    post(0, 2, d_ldpc_good(1'b0, new_tag(0), 2));
    for (int kind = 0; kind < LdpcErrorKinds; kind++) post(0, kind % 4, d_ldpc_bad(kind, new_tag(0)));
    for (int kind = 0; kind < TurboErrorKinds; kind++) post(0, kind % 4, d_turbo_bad(kind, new_tag(0)));
    post(0, 3, d_opcode(0, new_tag(0)));
    post(0, 3, d_opcode(200, new_tag(0)));
    begin
      desc_t d = d_code_load(1'b1, new_tag(0), table_addr(0, 1));
      d[128+50] = 1'b1;
      post(0, 0, d);
    end
    for (int q = 0; q < 4; q++) doorbell(0, q);
    wait_done(0, 40_000);
    check(probe_status_delta(StTimeout, counts) == 0,
          $sformatf("JOB_TIMEOUT 1: %0d jobs that commit at start completed TIMEOUT",
                    probe_status_delta(StTimeout, counts)));
    check(probe_status_delta(StNoCodeTable, counts) == 3 &&
          probe_status_delta(StDescError, counts) == LdpcErrorKinds + TurboErrorKinds + 3,
          $sformatf("JOB_TIMEOUT 1: %0d NO_CODE_TABLE and %0d DESC_ERROR", probe_status_delta(StNoCodeTable, counts),
                    probe_status_delta(StDescError, counts)));

    // One cycle, jobs with a read
    index = sw_head[0][0];
    post(0, 0, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    post(0, 1, d_turbo(new_tag(0), 40, 2, 1));
    doorbell(0, 0);
    doorbell(0, 1);
    abj_model_expect_status(0, 0, index, StTimeout);
    abj_model_expect_status(0, 1, sw_head[0][1] - 1, StTimeout);
    wait_done(0, 40_000);
    rd_check(0, RegStatus);
    rd_check(0, RegErrStatus);

    // Tables registered without a limit
    wr(0, RegJobTimeout, 0);
    post(0, 2, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    post(0, 2, d_code_load(1'b1, new_tag(0), table_addr(0, 1)));
    doorbell(0, 2);
    wait_done(0, 40_000);
    rd_check(0, RegStatus);

    // One cycle, an LDPC job that reads its table
    wr(0, RegJobTimeout, 1);
    post(0, 3, d_ldpc_good(1'b1, new_tag(0), 0));
    doorbell(0, 3);
    abj_model_expect_status(0, 3, sw_head[0][3] - 1, StTimeout);
    wait_done(0, 40_000);

    // The largest limits and the sign bit act as limits far off
    foreach (limits[i]) begin
      int decoded_ldpc = abj_model_ldpc_decoded(0);
      int decoded_turbo = abj_model_turbo_decoded(0);
      wr(0, RegJobTimeout, limits[i]);
      wr(0, RegDrainTimeout, limits[i]);
      post(0, 0, d_ldpc_good(1'b0, new_tag(0), 0));
      post(0, 1, d_ldpc_good(1'b1, new_tag(0), 1));
      post(0, 2, d_turbo(new_tag(0), 6144, 1, 2));
      post(0, 3, d_turbo(new_tag(0), 512, 3, 1, 1'b1));
      for (int q = 0; q < 4; q++) doorbell(0, q);
      wait_done(0, 200_000);
      check(abj_model_ldpc_decoded(0) - decoded_ldpc == 2 && abj_model_turbo_decoded(0) - decoded_turbo == 2,
            $sformatf("JOB_TIMEOUT 0x%08h: %0d LDPC and %0d turbo jobs decoded, expected 2 and 2", limits[i],
                      abj_model_ldpc_decoded(0) - decoded_ldpc, abj_model_turbo_decoded(0) - decoded_turbo));
      rd_check(0, RegStatus);
    end

    // A timeout drained under the largest DRAIN_TIMEOUT
    wr(0, RegJobTimeout, 200);
    wr(0, RegDrainTimeout, 32'hFFFF_FFFF);
    region = abj_mem_add_region(0, table_addr(0, 1), table_addr(0, 1) + 32, RegionReadDelay, 2500);
    post(0, 1, d_code_load(1'b1, new_tag(0), table_addr(0, 1)));
    doorbell(0, 1);
    abj_model_expect_status(0, 1, sw_head[0][1] - 1, StTimeout);
    wait_done(0, 40_000);
    rd_check(0, RegStatus);
    rd_check(0, RegErrStatus);
    abj_mem_remove_region(region);

    // A JOB_TIMEOUT write after the start leaves the running timer alone
    wr(0, RegJobTimeout, 0);
    wr(0, RegDrainTimeout, 0);
    snapshot_ids(0);
    turbo_before = abj_model_turbo_decoded(0);
    post(0, 2, d_turbo(new_tag(0), 6144, 3, 0));
    doorbell(0, 2);
    while (reads_since(0, IdTurboIn) == 0) @(posedge clk);
    wr(0, RegJobTimeout, 1);
    wait_done(0, 200_000);
    check(abj_model_turbo_decoded(0) - turbo_before == 1, "turbo job started without a limit was stopped by a later write");

    wr(0, RegJobTimeout, 300);
    region = abj_mem_add_region(0, table_addr(0, 0), table_addr(0, 0) + 32, RegionReadDelay, 2500);
    snapshot_ids(0);
    post(0, 3, d_code_load(1'b0, new_tag(0), table_addr(0, 0)));
    doorbell(0, 3);
    abj_model_expect_status(0, 3, sw_head[0][3] - 1, StTimeout);
    while (reads_since(0, IdTable) == 0) @(posedge clk);
    wr(0, RegJobTimeout, 0);
    wait_done(0, 40_000);
    abj_mem_remove_region(region);
    rd_check(0, RegStatus);
    rd_check(0, RegErrStatus);

    // QUIESCE does not hold the job timer
    wr(0, RegJobTimeout, 3000);
    snapshot_ids(0);
    post(0, 0, d_turbo(new_tag(0), 1024, 2, 1));
    doorbell(0, 0);
    while (reads_since(0, IdTurboIn) == 0) @(posedge clk);
    wr(0, RegCtrl, 1);
    abj_model_expect_status(0, 0, sw_head[0][0] - 1, StTimeout);
    wait_cycles(0, 5000);
    wr(0, RegCtrl, 0);
    wait_done(0, 40_000);
    wr(0, RegJobTimeout, 0);
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // FETCH ERRORS DURING AN ABORT
  // The failing descriptor completes with the error, TAG 0 and OPCODE 0, and the abort goes on.
  // FETCH_STOPPED is not judged while the ring is disabled, because the abort does not name it.
  task automatic probe_abort_fetch_case(int q, bit enabled, int resp, int failing);
    int counts[9];
    int slot;
    int region;
    int head_at_abort;
    logic [31:0] data;
    probe_status_snapshot(counts);
    if (enabled) enable_ring(0, q, 1);
    for (int k = 0; k < 6; k++) post(0, q, d_quick(new_tag(0), k));
    slot = (sw_head[0][q] - 6 + failing) % ring_entries(ring_log2[0][q]);
    region = abj_mem_add_region(0, ring_base[0][q] + 64 * slot + 32, ring_base[0][q] + 64 * slot + 64,
                                RegionReadResp, resp);
    doorbell(0, q);
    head_at_abort = sw_head[0][q];
    if (enabled) wait_cycles(0, draw(0, 40));
    wr(0, qreg(q, QCtrl), 32'h100);
    probe_wait_pending(0, 0, 40_000, $sformatf("ring %0d abort over a fetch error", q));
    abj_mem_remove_region(region);
    poll(0, qreg(q, QStatus), 32'h2, 32'h0, 2000, "ABORTING clearing after a fetch error");
    rd_value(0, qreg(q, QStatus), data);
    check(data[1:0] == 2'b00, $sformatf("ring %0d: Q_STATUS 0x%08h after the abort", q, data));
    rd_check(0, qreg(q, QTail));
    rd_value(0, qreg(q, QTail), data);
    check(data[15:0] == 16'(head_at_abort), $sformatf("ring %0d: Q_TAIL %0d after the abort, expected %0d", q,
                                                     data[15:0], head_at_abort));
    check(probe_status_delta(resp == RespSlvErr ? StSlvErr : StDecErr, counts) == 1,
          $sformatf("ring %0d: %0d fetch error completions, expected 1", q,
                    probe_status_delta(resp == RespSlvErr ? StSlvErr : StDecErr, counts)));
    if (!enabled)
      check(probe_status_delta(StAborted, counts) == 5,
            $sformatf("ring %0d: %0d ABORTED completions, expected 5", q, probe_status_delta(StAborted, counts)));
    rd_check(0, RegErrStatus);
    wr(0, RegErrStatus, 32'h10 << q);
    rd_check(0, RegErrStatus);

    // The ring runs again once enabled
    enable_ring(0, q, 1);
    rd_check(0, qreg(q, QStatus));
    for (int k = 0; k < 3; k++) post(0, q, d_quick(new_tag(0), k + 3));
    doorbell(0, q);
    wait_done(0, 40_000);
    rd_check(0, qreg(q, QTail));
    rd_check(0, qreg(q, QStatus));
    wr(0, qreg(q, QCtrl), 32'h10);
  endtask

  task automatic test_probe_abort_fetch_error();
    mem_traffic(0, 80, 1, 15);
    setup_instance(0, 5, 3);
    probe_abort_fetch_case(0, 1'b0, RespSlvErr, 2);
    probe_abort_fetch_case(1, 1'b0, RespDecErr, 0);
    probe_abort_fetch_case(2, 1'b0, RespSlvErr, 5);
    for (int k = 0; k < 6; k++) probe_abort_fetch_case(k % 4, 1'b1, k[0] ? RespDecErr : RespSlvErr, draw(0, 5));
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // INTERRUPT SETTINGS AT THEIR ENDS
  // Each case starts with every entry acknowledged. A completion is seen when the model takes its B
  // response, and irq_o follows the timer a few cycles later.
  task automatic probe_one_completion(int q, output longint seen);
    int done_before = abj_model_completed(0);
    post(0, q, d_instant(new_tag(0), q));
    doorbell(0, q);
    while (abj_model_completed(0) == done_before) @(posedge clk);
    seen = cycle;
  endtask

  task automatic probe_irq_quiet(int cycles, string what);
    longint start = cycle;
    int high = 0;
    while (cycle - start < longint'(cycles)) begin
      @(posedge clk);
      if (irq[0]) high++;
    end
    check(high == 0, $sformatf("%s: irq_o high for %0d of %0d cycles", what, high, cycles));
  endtask

  task automatic probe_irq_rise(longint from, longint earliest, longint latest, string what);
    while (!irq[0] && cycle - from <= latest + 200) @(posedge clk);
    check(irq[0] && cycle - from >= earliest && cycle - from <= latest,
          $sformatf("%s: irq_o rose %0d cycles after the reference, expected %0d to %0d", what, cycle - from,
                    earliest, latest));
  endtask

  task automatic test_probe_irq_limits();
    longint seen, written;
    logic [31:0] prod;
    mem_traffic(0, 90, 1, 8);
    setup_instance(0, 4, 4);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    wr(0, RegIrqEnable, 1);

    // Field widths
    wr(0, RegIrqThreshold, 32'h0001_0003);
    rd_check(0, RegIrqThreshold);
    wr(0, RegIrqThreshold, 32'h0001_0000);
    rd_check(0, RegIrqThreshold);
    for (int k = 0; k < 16; k++) post(0, k % 4, d_instant(new_tag(0), k));
    for (int q = 0; q < 4; q++) doorbell(0, q);
    wait_done(0, 20_000, 1'b0);
    check_irq_line(0);
    probe_irq_quiet(500, "IRQ_THRESHOLD written as 0x10000 with a full completion ring");
    ack(0);

    // Largest threshold
    wr(0, RegIrqThreshold, 32'hFFFF);
    for (int k = 0; k < 16; k++) post(0, k % 4, d_instant(new_tag(0), k));
    for (int q = 0; q < 4; q++) doorbell(0, q);
    wait_done(0, 20_000, 1'b0);
    check_irq_line(0);
    probe_irq_quiet(500, "IRQ_THRESHOLD 0xFFFF with a full completion ring");
    ack(0);

    // Threshold equal to the ring size
    wr(0, RegIrqThreshold, 16);
    for (int k = 0; k < 15; k++) post(0, k % 4, d_instant(new_tag(0), k));
    for (int q = 0; q < 4; q++) doorbell(0, q);
    wait_done(0, 20_000, 1'b0);
    check_irq_line(0);
    check(!irq[0], "irq_o with 15 entries pending and IRQ_THRESHOLD 16");
    probe_one_completion(0, seen);
    probe_irq_rise(seen, 0, 8, "sixteenth entry with IRQ_THRESHOLD 16");
    check_irq_line(0);
    ack(0);
    wr(0, RegIrqThreshold, 0);

    // Largest and sign-bit timers
    wr(0, RegIrqTimer, 32'hFFFF_FFFF);
    probe_one_completion(1, seen);
    probe_irq_quiet(20_000, "IRQ_TIMER 0xFFFFFFFF");
    check_irq_line(0);
    ack(0);
    wr(0, RegIrqTimer, 32'h8000_0000);
    probe_one_completion(2, seen);
    probe_irq_quiet(20_000, "IRQ_TIMER 0x80000000");
    ack(0);

    // Smallest timer
    wr(0, RegIrqTimer, 1);
    probe_one_completion(3, seen);
    probe_irq_rise(seen, 0, 12, "IRQ_TIMER 1");
    check_irq_line(0);
    ack(0);
    wait_cycles(0, 10);
    check(!irq[0], "irq_o after the acknowledge with IRQ_TIMER 1");

    // An ignored CPL_CONS write leaves the timer running
    wr(0, RegIrqTimer, 400);
    probe_one_completion(0, seen);
    wait_cycles(0, 200);
    rd_value(0, RegCplProd, prod);
    wr(0, RegCplCons, (int'(prod[15:0]) + 1) & 'hFFFF);
    rd_check(0, RegCplCons);
    probe_irq_rise(seen, 398, 412, "IRQ_TIMER 400 with an ignored CPL_CONS write at 200");
    check_irq_line(0);
    ack(0);

    // A CPL_CONS write of the same value is not ignored, so it restarts the timer
    probe_one_completion(1, seen);
    wait_cycles(0, 200);
    wr(0, RegCplCons, sw_cons[0]);
    written = cycle;
    rd_check(0, RegCplCons);
    probe_irq_rise(written, 385, 412, "IRQ_TIMER 400 restarted by a CPL_CONS write of its own value");
    ack(0);
    wr(0, RegIrqTimer, 0);
    check_irq_line(0);
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // RING SIZES OUTSIDE 1 TO 12
  // Q_SIZE and CPL_SIZE read back what was written. Their use clamps 0 to 1 and anything above 12
  // to 12, which only shows once an index passes 4,095 or a ring of two entries wraps.
  task automatic probe_fill_ring(int q, int count);
    int posted = 0;
    while (posted < count) begin
      int n = count - posted < 512 ? count - posted : 512;
      for (int k = 0; k < n; k++) post(0, q, d_instant(new_tag(0), posted + k));
      posted += n;
      doorbell(0, q);
    end
  endtask

  task automatic test_probe_ring_size_clamp();
    logic [31:0] prod;
    watchdog_limit = 3_000_000;
    mem_traffic(0, 100, 1, 3);
    setup_cpl(0, 14);
    setup_ring(0, 0, 0, 0);
    setup_ring(0, 1, 13, 0);
    setup_ring(0, 2, 15, 0);
    setup_ring(0, 3, 12, 0);
    for (int q = 0; q < 4; q++) rd_check(0, qreg(q, QSize));
    rd_check(0, RegCplSize);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);

    // Q_SIZE 0, two entries wrapped
    for (int round = 0; round < 6; round++) begin
      post(0, 0, d_instant(new_tag(0), round));
      post(0, 0, round % 2 == 0 ? d_turbo(new_tag(0), 40, 1, 1) : d_instant(new_tag(0), round + 1));
      doorbell(0, 0);
      wait_done(0, 20_000);
    end
    rd_check(0, qreg(0, QTail));

    // Q_SIZE 13 through 4,096 entries, leaving the completion ring of CPL_SIZE 14 full
    probe_fill_ring(1, 4096);
    wait_done(0, 1_000_000, 1'b0);
    rd_check(0, qreg(1, QTail));
    post(0, 3, d_instant(new_tag(0), 0));
    doorbell(0, 3);
    wait_cycles(0, 3000);
    rd_value(0, RegCplProd, prod);
    check(((int'(prod[15:0]) - sw_cons[0]) & 'hFFFF) == 4096,
          $sformatf("CPL_SIZE 14: %0d entries unacknowledged, expected a full ring of 4096",
                    (int'(prod[15:0]) - sw_cons[0]) & 'hFFFF));
    check(abj_model_pending(0) == 1, $sformatf("CPL_SIZE 14: %0d descriptors pending behind a full ring, expected 1",
                                              abj_model_pending(0)));
    ack(0);
    wait_done(0, 20_000);

    // Indices past 4,095 on Q_SIZE 13 and 15
    for (int k = 0; k < 8; k++) post(0, 1, d_instant(new_tag(0), k));
    doorbell(0, 1);
    wait_done(0, 20_000);
    rd_check(0, qreg(1, QTail));
    probe_fill_ring(2, 4096);
    wait_done(0, 1_000_000);
    for (int k = 0; k < 8; k++) post(0, 2, k % 3 == 0 ? d_turbo(new_tag(0), 40, 1, 2) : d_instant(new_tag(0), k));
    doorbell(0, 2);
    wait_done(0, 40_000);
    rd_check(0, qreg(2, QTail));
    rd_check(0, RegCplProd);
    read_all_registers(0);
    finish_test(2'b01);
  endtask

  // COMPLETION RING RECOVERY
  // After a failed entry write, software disables the ring, may move it, and restarts. The failed
  // entry and those behind it must land in the ring as it is when ENABLE is set again.
  task automatic probe_cpl_failure(longint move_to, int move_log2, bit restart_disabled);
    int region;
    int prod;
    int failed;
    int offset;
    int old_entries;
    longint old_base = cpl_base[0];
    prod = abj_model_prod(0);
    failed = (prod + 2) & 'hFFFF;
    offset = 32 * (failed % ring_entries(cpl_log2[0]));
    region = abj_mem_add_region(0, old_base + longint'(offset), old_base + longint'(offset) + 32, RegionWriteResp,
                                RespSlvErr);
    for (int k = 0; k < 6; k++) post(0, k % 4, d_quick(new_tag(0), k));
    for (int q = 0; q < 4; q++) doorbell(0, q);
    poll(0, RegStatus, 32'h4, 32'h4, 20_000, "STATUS.CPL_STOPPED");
    wait_cycles(0, 1000);
    rd_check(0, RegCplProd);
    ack(0);
    abj_mem_remove_region(region);

    // Disable, and move the ring where asked
    wr(0, RegCplCtrl, 0);
    rd_check(0, RegStatus);
    old_entries = ring_entries(cpl_log2[0]);
    if (move_to != 0) begin
      abj_mem_fill(old_base, 32 * old_entries, 'hA5);
      wr(0, RegCplBaseLo, move_to[31:0]);
      wr(0, RegCplBaseHi, 32'(move_to >> 32));
      wr(0, RegCplSize, move_log2);
      abj_mem_fill(move_to, 32 << move_log2, 'hA5);
      cpl_base[0] = move_to;
      cpl_log2[0] = move_log2;
      rd_check(0, RegCplBaseLo);
      rd_check(0, RegCplSize);
    end

    // RESTART with ENABLE at 0 clears CPL_STOPPED and writes nothing yet
    if (restart_disabled) begin
      wr(0, RegCplCtrl, 32'h2);
      rd_check(0, RegStatus);
      wait_cycles(0, 1500);
      check(abj_model_prod(0) == failed, $sformatf("%0d entries written after RESTART with ENABLE at 0",
                                                  (abj_model_prod(0) - failed) & 'hFFFF));
      check(abj_model_pending(0) == 4, $sformatf("%0d descriptors pending after RESTART with ENABLE at 0",
                                                abj_model_pending(0)));
      wr(0, RegCplCtrl, 32'h1);
    end else begin
      wr(0, RegCplCtrl, 32'h3);
    end
    wait_done(0, 20_000);
    rd_check(0, RegStatus);
    rd_check(0, RegCplProd);
    rd_check(0, RegErrStatus);
    wr(0, RegErrStatus, 32'h1);
    if (move_to != 0)
      for (int i = 0; i < 32 * old_entries; i++)
        if (abj_mem_read8(old_base + longint'(i)) != 'hA5) begin
          fail($sformatf("old completion ring byte %0d written after the ring moved", i));
          break;
        end
  endtask

  task automatic test_probe_cpl_recover();
    mem_traffic(0, 75, 1, 20);
    setup_instance(0, 4, 3);
    for (int q = 0; q < 4; q++) enable_ring(0, q, 0);
    probe_cpl_failure(0, 0, 1'b1);
    probe_cpl_failure(64'h0000_0015_0400_0020, 3, 1'b0);
    probe_cpl_failure(64'h0000_0016_0500_0000, 5, 1'b1);
    read_all_registers(0);
    finish_test(2'b01);
  endtask
