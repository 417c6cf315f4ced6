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

  // Groups named repeat* take rate recovery past two laps of the circular buffer. The
  // specification gives no LOADER_WAIT figure for them, so their count is printed, not judged.
  function automatic bit repeat_group(string group);
    return group.len() >= 6 && group.substr(0, 5) == "repeat";
  endfunction

  // LOADER LEAD
  // LLR reads in 32-byte beats, first included and last excluded
  typedef struct {
    longint cycle;
    longint first;
    longint last;
  } llr_burst_t;

  // Result word 1 of a code block, watched at its top byte until DONE is written
  typedef struct {
    longint addr;
    longint cycle;
  } done_watch_t;

  llr_burst_t  llr_bursts[$];
  done_watch_t done_watch[$];
  bit          lead_log = 1'b0;

  always @(posedge clk) begin
    if (lead_log && rst_n[0]) begin
      if (axi_req[0].ar_valid && axi_rsp[0].ar_ready && axi_req[0].ar.id == 4'(IdLlr)) begin
        llr_burst_t b;
        b.cycle = cycle;
        b.first = longint'(axi_req[0].ar.addr) & ~longint'(31);
        b.last = b.first + 32 * (longint'(axi_req[0].ar.len) + 1);
        llr_bursts.push_back(b);
      end
      foreach (done_watch[i])
        if (done_watch[i].cycle < 0 && (abj_mem_read8(done_watch[i].addr) & 'h80) != 0)
          done_watch[i].cycle = cycle;
    end
  end

  // The expected word 1 has DONE set and its bytes start out complemented, so DONE reads 0 until
  // the design writes the entry.
  function automatic void watch_results(int number);
    for (int r = 0; r < jobs[number].num_cb; r++) begin
      longint addr = jobs[number].cb_addr + 16 * r + 7;
      check(jobs[number].cb_word1[r][31] && (abj_mem_read8(addr) & 'h80) == 0,
            $sformatf("loader: result word 1 of %s block %0d cannot show its write", jobs[number].label, r));
      done_watch.push_back('{addr, -1});
    end
  endfunction

  function automatic longint first_read(longint addr);
    foreach (llr_bursts[i])
      if (addr >= llr_bursts[i].first && addr < llr_bursts[i].last) return llr_bursts[i].cycle;
    return -1;
  endfunction

  // The loader must start each code block of a group before the decoder has finished the block
  // ahead of it, which the result write of that block bounds. A block counts as started at the
  // first read of its first whole beat, because the last read of the block ahead can end in the
  // beat that holds its first byte. A combining job is not judged at its first block, because its
  // HARQ reads wait for the write-back of the job ahead.
  function automatic void check_loader_lead(string group, int first_job, int first_case);
    longint prev_done = -1;
    string prev_name;
    longint least = -1;
    int pairs = 0;
    int watched = 0;
    longint input_beats = 0;
    longint read_beats = 0;
    longint first_done = -1;
    for (int k = first_job; k < jobs.size(); k++) begin
      ldpc_case_t s = ldpc_cases[first_case + k - first_job];
      longint start = jobs[k].in_addr;
      longint lo = jobs[k].in_addr & ~longint'(31);
      longint hi = (jobs[k].in_addr + jobs[k].in_bytes + 31) & ~longint'(31);

      // Beats read against beats of input, over the whole job
      input_beats += (hi - lo) / 32;
      foreach (llr_bursts[i])
        if (llr_bursts[i].first >= lo && llr_bursts[i].last <= hi)
          read_beats += (llr_bursts[i].last - llr_bursts[i].first) / 32;

      for (int r = 0; r < s.num_cb; r++) begin
        string name = $sformatf("%s block %0d", s.label, r);
        longint read = first_read((start + 31) & ~longint'(31));
        longint done = done_watch[watched++].cycle;
        check(read >= 0 && done >= 0, $sformatf("loader %s: %s has no logged LLR read or result write", group, name));
        if (prev_done >= 0 && read >= 0 && !(r == 0 && s.harq == 2)) begin
          check(read < prev_done, $sformatf("loader %s: first read of %s at cycle %0d, after the result write of %s at %0d",
                                            group, name, read, prev_name, prev_done));
          if (least < 0 || prev_done - read < least) least = prev_done - read;
          pairs++;
        end
        if (first_done < 0) first_done = done;
        prev_done = done;
        prev_name = name;
        start += longint'(s.e[r]);
      end
    end
    check(pairs > 0, $sformatf("loader %s: no pair of code blocks judged for the loader lead", group));
    $display("loader %s: each block read at least %0d cycles before the result write of the block ahead, %0d pairs",
             group, least, pairs);
    $display("loader %s: %0d LLR beats read for %0d beats of input, %.2f reads per beat", group, read_beats,
             input_beats, input_beats == 0 ? 0.0 : real'(read_beats) / real'(input_beats));
    if (watched > 1 && first_done >= 0 && prev_done > first_done)
      $display("loader %s: a code block finished every %.0f cycles over %0d blocks", group,
               real'(prev_done - first_done) / real'(watched - 1), watched);
  endfunction

  // Shard K of N (+loader_shard, +loader_shards) runs the groups whose index is K - 1 modulo N.
  // Every group starts with its own warm-up job and HARQ buffers, so it runs alone as well.
  task automatic test_ldpc_loader();
    localparam int Latency = 100;
    int n = 0;
    int shards = 1;
    int shard = 1;
    int group_index = 0;
    string kept = "";
    logic [31:0] wait_cycles_seen;
    void'($value$plusargs("loader_shards=%d", shards));
    void'($value$plusargs("loader_shard=%d", shard));
    if (shards < 1 || shard < 1) $fatal(1, "FAIL %s: shard %0d of %0d", test_name, shard, shards);
    foreach (ldpc_cases[c])
      if (c == 0 || group_of(ldpc_cases[c].label) != group_of(ldpc_cases[c-1].label)) begin
        if (group_index % shards == (shard - 1) % shards) kept = {kept, " ", group_of(ldpc_cases[c].label)};
        group_index++;
      end
    $display("loader shard %0d of %0d: groups%s", (shard - 1) % shards + 1, shards, kept);
    group_index = 0;
    start(100, Latency, Latency, 0);
    while (n < ldpc_cases.size()) begin
      string group = group_of(ldpc_cases[n].label);
      longint warm_lo, warm_hi;
      int blocks = 0;
      int seen;
      int warm_z = ldpc_cases[n].z;
      int first_job = jobs.size();
      int first_case = n;
      longint beats = 0;
      longint t0;
      if (group_index++ % shards != (shard - 1) % shards) begin
        while (n < ldpc_cases.size() && group_of(ldpc_cases[n].label) == group) n++;
        continue;
      end
      if (repeat_group(group)) begin
        llr_bursts.delete();
        done_watch.delete();
        lead_log = 1'b1;
      end
      submit_ldpc(0, ldpc_cases[n++]);
      if (lead_log) watch_results(jobs.size() - 1);
      warm_lo = jobs[jobs.size()-1].in_addr & ~longint'(31);
      warm_hi = jobs[jobs.size()-1].in_addr + jobs[jobs.size()-1].in_bytes;
      while (n < ldpc_cases.size() && group_of(ldpc_cases[n].label) == group) begin
        blocks += ldpc_cases[n].num_cb;
        for (int r = 0; r < ldpc_cases[n].num_cb; r++) beats += (longint'(ldpc_cases[n].e[r]) + 31) / 32;
        submit_ldpc(0, ldpc_cases[n++]);
        if (lead_log) watch_results(jobs.size() - 1);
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

      // The warm-up block of a floor or repeat group at Z of 128 or more lands for longer than the decoder
      // takes to load its edge list, so the count must have moved. A small block can land before
      // the edge list is in, and then the decoder never waits for it.
      reg_read(RegLoaderWait, wait_cycles_seen);
      $display("loader %s: LOADER_WAIT %0d cycles for the warm-up block", group, wait_cycles_seen);
      if ((floor_group(group) || repeat_group(group)) && warm_z >= 128)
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
      if (repeat_group(group)) begin
        lead_log = 1'b0;
        $display("loader %s: %.1f input beats per block after the warm-up", group, real'(beats) / real'(blocks));
        check_loader_lead(group, first_job, first_case);
      end
    end
  endtask

  // LOADER WAIT PER BLOCK
  // Each group is a job of one code block and the same job with three (labels ending _one and
  // _three), and a combining group writes the buffer they read first (_first). The jobs run one at
  // a time at a fixed 100 cycles of latency, each after a LOADER_WAIT_CLR write, so the wait of
  // blocks 2 and 3 is the count of the second job less that of the first, and it must be 0.
  // Groups named laps* are past two laps of the circular buffer, where loading a block may take up
  // to Qm E / 32 + 10 L + 600 cycles for L = E / (Ncb - F) laps. They are measured from one job
  // (test_ldpc_loader_series), and each later block may wait that load time less its decode.
  function automatic string part_of(string label);
    for (int i = label.len() - 1; i > 0; i--)
      if (label[i] == "_") return label.substr(i + 1, label.len() - 1);
    return "";
  endfunction

  function automatic bit laps_group(string group);
    return group.len() >= 4 && group.substr(0, 3) == "laps";
  endfunction

  function automatic string areas_of(int number);
    return $sformatf("LLR at 0x%0h, HARQ read at 0x%0h, HARQ write at 0x%0h", jobs[number].in_addr,
                     jobs[number].harq_rd_addr, jobs[number].harq_wr_addr);
  endfunction

  task automatic run_alone(ldpc_case_t s, output logic [31:0] wait_count, output int number);
    reg_write(RegLoaderWaitClr, 0);
    submit_ldpc(0, s);
    number = jobs.size() - 1;
    job_doorbell(0);
    wait_idle(watchdog_limit);
    reg_read(RegLoaderWait, wait_count);
  endtask

  // The first blocks of the two jobs must meet the same beat, burst and page ends, or their waits
  // differ. At BG1 with HARQ 2 they differed by -8 to +11 cycles with areas at random offsets, and
  // by -6 to +14 with only the offset within 64 bytes fixed, so every area of a group starts at one
  // offset within a 4 KB page, drawn per group.
  task automatic test_ldpc_loader_blocks();
    localparam int Latency = 100;
    int shards = 1;
    int shard = 1;
    int group_index = 0;
    int judged = 0;
    int n = 0;
    int loader_groups[3] = '{0, 0, 0};
    string rows[$];
    void'($value$plusargs("loader_shards=%d", shards));
    void'($value$plusargs("loader_shard=%d", shard));
    if (shards < 1 || shard < 1) $fatal(1, "FAIL %s: shard %0d of %0d", test_name, shard, shards);
    start(100, Latency, Latency, 0);
    while (n < ldpc_cases.size()) begin
      string group = group_of(ldpc_cases[n].label);
      bit have_one = 1'b0, have_three = 1'b0;
      logic [31:0] wait_one, wait_three, count;
      longint later;
      longint decode[3];
      int number, three_job = -1;
      if (group_index++ % shards != (shard - 1) % shards) begin
        while (n < ldpc_cases.size() && group_of(ldpc_cases[n].label) == group) n++;
        continue;
      end
      if (laps_group(group)) $fatal(1, "FAIL %s: group %s is past two laps, which ldpc_loader_series measures", test_name,
                                    group);
      alloc_phase = draw(0, 4095);
      while (n < ldpc_cases.size() && group_of(ldpc_cases[n].label) == group) begin
        ldpc_case_t s;
        s = ldpc_cases[n];
        n++;
        run_alone(s, count, number);
        case (part_of(s.label))
          "one": begin
            wait_one = count;
            have_one = 1'b1;
          end
          "three": begin
            wait_three = count;
            have_three = 1'b1;
            three_job = number;
          end
          default: ;
        endcase
        $display("loader %s: LOADER_WAIT %0d after %s alone, %s", group, count, s.label, areas_of(number));
      end
      if (!have_one || !have_three) $fatal(1, "FAIL %s: group %s lacks its _one or _three job", test_name, group);

      // Decode cycles of the three blocks from their result word 2
      for (int r = 0; r < 3; r++)
        decode[r] = longint'(unsigned'(abj_mem_read32(jobs[three_job].cb_addr + 16 * r + 8)));
      later = longint'(wait_three) - longint'(wait_one);
      begin
        ldpc_case_t s = ldpc_cases[n-1];
        $display("loader %s: BG%0d Z %0d K' %0d HARQ %0d Qm %0d E %0d, LOADER_WAIT %0d after one block and %0d after three, %0d for blocks 2 and 3, decode %0d %0d %0d cycles",
                 group, s.bg, s.z, s.kprime, s.harq, s.qm, s.e[0], wait_one, wait_three, later, decode[0], decode[1],
                 decode[2]);
        rows.push_back($sformatf("%2d %4d %4d %3d %6d %6d %10d %10d %10d", s.bg, s.harq, s.z, s.qm, s.e[0], alloc_phase,
                                 wait_one, wait_three, later));
        check(later == 0,
              $sformatf("loader %s: LOADER_WAIT %0d after three blocks and %0d after one, a difference of %0d where the specification allows none",
                        group, wait_three, wait_one, later));
        judged++;
        loader_groups[s.harq]++;
      end
    end
    foreach (loader_groups[h]) $display("cover loader_harq%0d_groups %0d", h, loader_groups[h]);
    $display("loader wait of blocks 2 and 3: MAXIT 2 without early stop, E = Ncb, memory latency %0d", Latency);
    $display("BG HARQ    Z  Qm      E offset wait 1 blk wait 3 blk difference");
    foreach (rows[i]) $display("%s", rows[i]);
    check(judged > 0, "no group of the shard was run");
  endtask

  // LOADER WAIT FROM ONE JOB
  // Each group is a job of three code blocks (_three). A combining group runs a first transmission
  // (_first) ahead of it, which writes the buffer that the job of three reads. Areas lie at random
  // byte offsets. LOADER_WAIT is read back to back while the job of three runs. The count stands
  // still while a block decodes, so its value during the first decode is the wait for block 1,
  // which the rule leaves out, and its later gain is the wait for blocks 2 and 3. That gain must be
  // 0, except in laps* groups, where a later block may wait its load time less the decode of the
  // block ahead, because the loader starts on a block when the decode ahead of it starts.
  // The decode of block r ends before its result write and lasts its DECODE_CYCLES D. The count
  // during it is the value of the last stretch that stood still for D cycles from D or more cycles
  // before that write. This holds while the result write follows the decode by less than a decode,
  // which is checked wherever a wait shows the start of the decode.
  typedef struct {
    longint start;
    longint stop;
    longint from;
    longint to;
  } wait_rise_t;

  typedef struct {
    longint start;  // cycle of the last read before the value first showed
    longint stop;   // cycle of the first read with another value
    longint value;
  } plateau_t;

  task automatic test_ldpc_loader_series();
    localparam int Latency = 100;
    int shards = 1;
    int shard = 1;
    int group_index = 0;
    int judged = 0;
    int n = 0;
    int harq_groups[3] = '{0, 0, 0};
    int laps_groups = 0;
    string rows[$];
    string laps_rows[$];
    void'($value$plusargs("loader_shards=%d", shards));
    void'($value$plusargs("loader_shard=%d", shard));
    if (shards < 1 || shard < 1) $fatal(1, "FAIL %s: shard %0d of %0d", test_name, shard, shards);
    alloc_phase = -1;
    start(100, Latency, Latency, 0);
    while (n < ldpc_cases.size()) begin
      string group = group_of(ldpc_cases[n].label);
      ldpc_case_t s;
      longint sample_cycle[$];
      logic [31:0] sample_value[$];
      wait_rise_t rises[$];
      logic [31:0] value, final_count;
      plateau_t plateaus[$];
      longint decode[3], done[3], gap[3];
      int stretch[3];
      longint block_wait[3], during[3];
      longint t0, acked, later;
      int number = -1;
      string gaps = "";
      if (group_index++ % shards != (shard - 1) % shards) begin
        while (n < ldpc_cases.size() && group_of(ldpc_cases[n].label) == group) n++;
        continue;
      end

      // Jobs ahead of the measured one
      while (n < ldpc_cases.size() && group_of(ldpc_cases[n].label) == group && part_of(ldpc_cases[n].label) != "three")
      begin
        run_alone(ldpc_cases[n], value, number);
        $display("loader %s: LOADER_WAIT %0d after %s alone, %s", group, value, ldpc_cases[n].label,
                 areas_of(number));
        n++;
      end
      if (n >= ldpc_cases.size() || group_of(ldpc_cases[n].label) != group)
        $fatal(1, "FAIL %s: group %s lacks its _three job", test_name, group);
      s = ldpc_cases[n++];
      if (s.num_cb != 3) $fatal(1, "FAIL %s: %s has %0d code blocks, not 3", test_name, s.label, s.num_cb);

      // Measured job
      llr_bursts.delete();
      done_watch.delete();
      lead_log = 1'b1;
      reg_write(RegLoaderWaitClr, 0);
      submit_ldpc(0, s);
      number = jobs.size() - 1;
      $display("loader %s: %s measured, %s", group, s.label, areas_of(number));
      watch_results(number);
      job_doorbell(0);
      t0 = cycle;
      while (outstanding() != 0) begin
        if (cycle - t0 > watchdog_limit) $fatal(1, "FAIL watchdog: %s without a completion after %0d cycles", s.label,
                                                 watchdog_limit);
        reg_read(RegLoaderWait, value);
        sample_cycle.push_back(cycle);
        sample_value.push_back(value);
      end
      reg_read(RegLoaderWait, final_count);
      lead_log = 1'b0;

      // The acknowledge process takes the bus only at a falling edge where it is free, which the
      // back-to-back reads never leave, so the completion ring would fill after 64 jobs. The test
      // waits for it here.
      acked = cycle;
      while (cpl_acked != cpl_count) begin
        if (cycle - acked > 10_000) $fatal(1, "FAIL watchdog: CPL_CONS not written within 10000 cycles");
        wait_cycles(0, 16);
      end

      // Rises of the count
      for (int i = 0; i < sample_value.size(); i++) begin
        longint previous = i == 0 ? 0 : longint'(sample_value[i-1]);
        longint since = i == 0 ? t0 : sample_cycle[i-1];
        if (longint'(sample_value[i]) < previous)
          check(1'b0, $sformatf("loader %s: LOADER_WAIT fell from %0d to %0d at cycle %0d", group, previous,
                                sample_value[i], sample_cycle[i] - t0));
        else if (longint'(sample_value[i]) > previous) begin
          if (rises.size() != 0 && rises[rises.size()-1].stop == since) begin
            rises[rises.size()-1].stop = sample_cycle[i];
            rises[rises.size()-1].to = longint'(sample_value[i]);
          end else begin
            rises.push_back('{since, sample_cycle[i], previous, longint'(sample_value[i])});
          end
        end
      end
      check(longint'(final_count) == (sample_value.size() == 0 ? 0 : longint'(sample_value[sample_value.size()-1])),
            $sformatf("loader %s: LOADER_WAIT %0d after the job, %0d at its completion", group, final_count,
                      sample_value.size() == 0 ? 0 : sample_value[sample_value.size()-1]));
      foreach (rises[i])
        $display("loader %s: LOADER_WAIT rose from %0d to %0d between cycles %0d and %0d of the job", group,
                 rises[i].from, rises[i].to, rises[i].start - t0, rises[i].stop - t0);

      // Value of the count during each decode
      for (int i = 0; i < sample_value.size(); i++)
        if (i == 0 || sample_value[i] != sample_value[i-1])
          plateaus.push_back('{i == 0 ? t0 : sample_cycle[i-1], sample_cycle[i], longint'(sample_value[i])});
        else
          plateaus[plateaus.size()-1].stop = sample_cycle[i];
      foreach (plateaus[i]) if (i + 1 < plateaus.size()) plateaus[i].stop = plateaus[i+1].start;
      for (int r = 0; r < 3; r++) begin
        int chosen = -1;
        int ahead = r == 0 ? 0 : stretch[r-1];
        decode[r] = longint'(unsigned'(abj_mem_read32(jobs[number].cb_addr + 16 * r + 8)));
        done[r] = done_watch[r].cycle;
        check(done[r] >= 0 && decode[r] > 0, $sformatf("loader %s: block %0d has no result write or no decode cycles",
                                                       group, r));
        foreach (plateaus[i])
          if (plateaus[i].stop - plateaus[i].start >= decode[r] && plateaus[i].start <= done[r] - decode[r]) chosen = i;
        stretch[r] = chosen;
        during[r] = chosen >= 0 ? plateaus[chosen].value : 0;
        check(chosen >= 0, $sformatf("loader %s: LOADER_WAIT stood still for no %0d cycles before the result write of block %0d",
                                     group, decode[r], r));

        // A wait just ahead of the decode shows when it started, and so how long after its end the
        // result was written.
        gap[r] = -1;
        if (chosen > ahead && plateaus[chosen].value > plateaus[chosen-1].value)
          gap[r] = done[r] - decode[r] - plateaus[chosen].start;
        gaps = {gaps, gap[r] >= 0 ? $sformatf(" %0d", gap[r]) : " -"};
        if (gap[r] >= decode[r])
          check(1'b0, $sformatf("loader %s: the result of block %0d was written %0d cycles after its decode, which is longer than the decode",
                                group, r, gap[r]));
      end

      block_wait[0] = during[0];
      block_wait[1] = during[1] - during[0];
      block_wait[2] = longint'(final_count) - during[1];
      later = longint'(final_count) - during[0];
      $display("loader %s: BG%0d Z %0d K' %0d NCB %0d RV %0d HARQ %0d Qm %0d E %0d, block waits %0d %0d %0d, %0d for blocks 2 and 3, decode %0d %0d %0d cycles, result write after decode end%s",
               group, s.bg, s.z, s.kprime, s.ncb, s.rv, s.harq, s.qm, s.e[0], block_wait[0], block_wait[1],
               block_wait[2], later, decode[0], decode[1], decode[2], gaps);
      rows.push_back($sformatf("%2d %4d %5d %5d %2d %4d %3d %6d %7d %7d %7d %7d", s.bg, s.z, s.kprime, s.ncb, s.rv,
                               s.harq, s.qm, s.e[0], block_wait[0], block_wait[1], block_wait[2], later));
      judged++;

      // Load time past two laps
      if (laps_group(group)) begin
        int ncb = s.ncb != 0 ? s.ncb : (s.bg == 1 ? 66 : 50) * s.z;
        int lap = ncb - ((s.bg == 1 ? 22 : 10) * s.z - s.kprime);
        real laps = real'(s.e[0]) / real'(lap);
        real load = real'(s.qm) * real'(s.e[0]) / 32.0 + 10.0 * laps + 600.0;
        real bound[3];
        for (int r = 1; r < 3; r++) begin
          bound[r] = load > real'(decode[r-1]) ? load - real'(decode[r-1]) : 0.0;
          check(real'(block_wait[r]) <= bound[r],
                $sformatf("loader %s: block %0d waited %0d cycles, above the bound of %.1f (load Qm E / 32 + 10 laps + 600 = %.1f cycles less the decode of %0d ahead)",
                          group, r + 1, block_wait[r], bound[r], load, decode[r-1]));
        end
        laps_rows.push_back($sformatf("%6d %6d %8.1f %3d %7d %7d %7d %7d %8.1f %8.1f %7d %7d", s.kprime, lap, laps, s.qm,
                                      s.e[0], block_wait[0], block_wait[1], block_wait[2], bound[1], bound[2], decode[0],
                                      decode[1]));
        laps_groups++;
      end else begin
        check(later == 0, $sformatf("loader %s: the decoder waited %0d cycles for blocks 2 and 3 (%0d and %0d) after %0d for block 1, the specification allows 0",
                                    group, later, block_wait[1], block_wait[2], block_wait[0]));
        harq_groups[s.harq]++;
      end
    end
    foreach (harq_groups[h]) $display("cover loader_series_harq%0d_groups %0d", h, harq_groups[h]);
    $display("cover loader_series_laps_groups %0d", laps_groups);
    $display("loader wait by block: MAXIT 2 without early stop, memory latency %0d, areas at random offsets", Latency);
    $display("BG    Z    K'   NCB RV HARQ  Qm      E   blk 1   blk 2   blk 3   later");
    foreach (rows[i]) $display("%s", rows[i]);
    if (laps_rows.size() != 0) begin
      $display("loader laps: load bound of blocks 2 and 3 against the decode of the block ahead");
      $display("    K'    lap laps/blk  Qm       E   blk 1   blk 2   blk 3  bound 2  bound 3 decode1 decode2");
      foreach (laps_rows[i]) $display("%s", laps_rows[i]);
    end
    check(judged > 0, "no group of the shard was run");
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
      "ldpc_loader_blocks": test_ldpc_loader_blocks();
      "ldpc_loader_series": test_ldpc_loader_series();
      "harq": test_ldpc_harq();
      "harq_faults": test_harq_faults();
      "ldpc_faults": test_ldpc_faults();
      "ldpc_stopped": test_ldpc_stopped();
      "ldpc_abort_small_z": test_ldpc_abort_small_z();
      "soak": test_soak();
      "ldpc_stop_next": test_ldpc_stop_next();
      default: test_ldpc_directed();
    endcase
  endtask
