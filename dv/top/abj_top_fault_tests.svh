  // FAULT TESTS
  int out_aw_count = 0;

  always @(posedge clk)
    if (jobs_on && rst_n[0] && axi_req[0].aw_valid && axi_rsp[0].aw_ready && axi_req[0].aw.id == 4'(IdLdpcOut))
      out_aw_count++;

  // One beat in the middle of an input or HARQ area, or the start of the output and result areas
  function automatic int fault_region(int number, string area, int resp);
    job_t j = jobs[number];
    longint middle;
    case (area)
      "llr": begin
        middle = j.in_addr + j.in_bytes / 2;
        return abj_mem_add_region(0, middle, middle + 32, RegionReadResp, resp);
      end
      "harqrd": begin
        middle = j.harq_rd_addr + j.harq_bytes / 2;
        return abj_mem_add_region(0, middle, middle + 32, RegionReadResp, resp);
      end
      "harqwr": begin
        middle = j.harq_wr_addr + j.harq_bytes / 2;
        return abj_mem_add_region(0, middle, middle + 32, RegionWriteResp, resp);
      end
      "out": return abj_mem_add_region(0, j.out_addr, j.out_addr + 1, RegionWriteResp, resp);
      "result": return abj_mem_add_region(0, j.cb_addr, j.cb_addr + longint'(16 * j.num_cb), RegionWriteResp, resp);
      default: $fatal(1, "FAIL %s: unknown fault area %s", test_name, area);
    endcase
    return -1;
  endfunction

  // DMA faults on each LDPC client and an abort during the output writes, one job at a time on
  // ring 0. The action of a job names the fault: slverr_AREA or decerr_AREA with AREA one of llr,
  // harqrd, harqwr, out and result, or abort_out.
  task automatic test_harq_faults();
    logic [31:0] data;
    start(85, 1, 40, 50);
    foreach (ldpc_cases[n]) begin
      ldpc_case_t s = ldpc_cases[n];
      int number = jobs.size();
      int region = -1;
      int split = 0;
      int seen;
      string kind, area;
      longint t0;
      while (split < s.action.len() && s.action[split] != "_") split++;
      kind = s.action.substr(0, split - 1);
      area = s.action.substr(split + 1, s.action.len() - 1);
      submit_ldpc(0, s);

      // A job with HARQ off has no write buffer to leave incomplete
      if (kind == "slverr" || kind == "decerr") begin
        region = fault_region(number, area, kind == "slverr" ? RespSlvErr : RespDecErr);
        expect_stopped(number, kind == "slverr" ? StSlvErr : StDecErr);
        jobs[number].entry[58] = s.harq != 0;
      end
      if (s.action == "abort_out") begin
        expect_stopped(number, StAborted);
        jobs[number].entry[58] = s.harq != 0;
      end
      seen = out_aw_count;
      job_doorbell(0);

      // The abort follows the first output burst of a job of several code blocks, so later blocks
      // still decode when it lands.
      if (s.action == "abort_out") begin
        t0 = cycle;
        while (out_aw_count == seen) begin
          if (cycle - t0 > 400_000) $fatal(1, "FAIL watchdog: %s wrote no output", s.label);
          wait_cycles(0, 1);
        end
        reg_write(qreg(0, QCtrl), 32'h100);
        $display("[%0d] ring 0 aborted at the first output write of %s", cycle, s.label);
      end
      wait_idle(watchdog_limit);
      if (region >= 0) begin
        abj_mem_remove_region(region);
        reg_read(RegErrStatus, data);
        check(data[8], $sformatf("%s: ERR_STATUS 0x%08h, AXI_JOB of ring 0 not set", s.label, data));
        reg_write(RegErrStatus, data);
      end
      if (s.action == "abort_out") begin
        t0 = cycle;
        do begin
          reg_read(qreg(0, QStatus), data);
          if (cycle - t0 > 20_000) $fatal(1, "FAIL watchdog: Q_STATUS.ABORTING did not clear");
        end while (data[1]);
        reg_write(qreg(0, QCtrl), ring_prio[0] << 4 | 1);
      end
    end
  endtask

  // DECERR on a turbo input read and SLVERR on a turbo output write, the pairs that
  // test_turbo_slverr leaves out, each followed by a clean job.
  task automatic test_turbo_faults();
    logic [31:0] value;
    int region;
    int number;
    start(90, 1, 24, 50);

    number = jobs.size();
    submit_turbo(1, turbo_spec(4096, 2, 200), "input_decerr");
    region = abj_mem_add_region(0, jobs[number].in_addr + 4096, jobs[number].in_addr + 4128, RegionReadResp,
                                RespDecErr);
    expect_stopped(number, StDecErr);
    job_doorbell(1);
    wait_idle(watchdog_limit);
    abj_mem_remove_region(region);
    reg_read(RegErrStatus, value);
    check(value[9], $sformatf("ERR_STATUS 0x%08h after DECERR on ring 1", value));
    reg_write(RegErrStatus, value);

    number = jobs.size();
    submit_turbo(0, turbo_spec(512, 2, 200), "output_slverr");
    region = abj_mem_add_region(0, jobs[number].out_addr, jobs[number].out_addr + 1, RegionWriteResp, RespSlvErr);
    expect_stopped(number, StSlvErr);
    job_doorbell(0);
    wait_idle(watchdog_limit);
    abj_mem_remove_region(region);
    reg_read(RegErrStatus, value);
    check(value[8], $sformatf("ERR_STATUS 0x%08h after SLVERR on ring 0", value));
    reg_write(RegErrStatus, value);

    // Clean blocks of every size class with room to stop on the CRC before MAXIT
    submit_turbo(1, turbo_spec(6144, 6, 200), "after_errors_k6144");
    submit_turbo(0, turbo_spec(40, 6, 200), "after_errors_k40");
    submit_turbo(2, turbo_spec(256, 6, 200), "after_errors_k256");
    submit_turbo(3, turbo_spec(1024, 6, 200), "after_errors_k1024");
    submit_turbo(2, turbo_spec(2048, 6, 200), "after_errors_k2048");
    submit_turbo(3, turbo_spec(4096, 6, 200), "after_errors_k4096");
    for (int q = 0; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // STOPS IN THE LOADER AND AT THE END OF THE WRITES
  // The watched area is a byte range and an AXI ID. A burst with that ID that touches the range
  // counts as a hit when its address is accepted.
  longint watch_lo = 0;
  longint watch_hi = 0;
  int     watch_id = -1;
  int     watch_hits = 0;

  always @(posedge clk) begin
    if (jobs_on && rst_n[0] && watch_id >= 0) begin
      if (axi_req[0].ar_valid && axi_rsp[0].ar_ready && int'(axi_req[0].ar.id) == watch_id &&
          longint'(axi_req[0].ar.addr) < watch_hi &&
          (longint'(axi_req[0].ar.addr) & ~longint'(31)) + 32 * (longint'(axi_req[0].ar.len) + 1) > watch_lo)
        watch_hits++;
      if (axi_req[0].aw_valid && axi_rsp[0].aw_ready && int'(axi_req[0].aw.id) == watch_id &&
          longint'(axi_req[0].aw.addr) < watch_hi &&
          (longint'(axi_req[0].aw.addr) & ~longint'(31)) + 32 * (longint'(axi_req[0].aw.len) + 1) > watch_lo)
        watch_hits++;
    end
  end

  // Byte range and AXI ID of an area of a job, and whether it is read
  task automatic fault_area(int number, ldpc_case_t s, string area, output longint lo, output longint hi,
                            output int id, output bit read);
    job_t j = jobs[number];
    longint first = j.in_addr;
    longint stride = j.harq_bytes / longint'(j.num_cb);
    read = 1'b1;
    case (area)
      "llr": begin
        lo = j.in_addr;
        hi = j.in_addr + j.in_bytes;
        id = IdLlr;
      end
      "llr1", "llr2": begin
        int block = area == "llr1" ? 1 : 2;
        for (int r = 0; r < block; r++) first += longint'(s.e[r]);
        lo = first;
        hi = first + longint'(s.e[block]);
        id = IdLlr;
      end
      "harqrd1": begin
        lo = j.harq_rd_addr + stride;
        hi = j.harq_rd_addr + 2 * stride;
        id = IdHarqRd;
      end
      "harqwr": begin
        lo = j.harq_wr_addr;
        hi = j.harq_wr_addr + j.harq_bytes;
        id = IdHarqWr;
        read = 1'b0;
      end
      "outlast": begin
        lo = j.out_addr + j.out_bytes - 1;
        hi = j.out_addr + j.out_bytes;
        id = IdLdpcOut;
        read = 1'b0;
      end
      "result": begin
        lo = j.cb_addr + 16 * (longint'(j.num_cb) - 1);
        hi = j.cb_addr + longint'(16 * j.num_cb);
        id = IdResult;
        read = 1'b0;
      end
      default: $fatal(1, "FAIL %s: unknown fault area %s", test_name, area);
    endcase
  endtask

  // An abort lands at the first burst into its area, whose responses are held back 3,000 cycles,
  // so the job has transactions in flight and has not committed. The timeout job has every input
  // held back and a limit of 1,500 cycles. An error response hits one beat in the middle of a read
  // area, or the whole of a write area. Each stopped job must end with its status while the next
  // job completes normally.
  task automatic test_ldpc_faults();
    logic [31:0] data;
    start(85, 1, 40, 50);
    for (int n = 0; n < ldpc_cases.size(); n++) begin
      ldpc_case_t s = ldpc_cases[n];
      int number = jobs.size();
      int region;
      int split = 0;
      int status;
      bit read;
      longint lo, hi, middle, t0;
      string kind, area;
      if (s.action == "none") begin
        submit_ldpc(1, s);
        job_doorbell(1);
        wait_idle(watchdog_limit);
        continue;
      end
      while (split < s.action.len() && s.action[split] != "_") split++;
      kind = s.action.substr(0, split - 1);
      area = s.action.substr(split + 1, s.action.len() - 1);
      submit_ldpc(0, s);
      fault_area(number, s, area, lo, hi, watch_id, read);
      status = kind == "abort" ? StAborted : (kind == "timeout" ? StTimeout : (kind == "slverr" ? StSlvErr : StDecErr));
      expect_stopped(number, status);
      jobs[number].entry[58] = s.harq != 0;
      if (kind == "slverr" || kind == "decerr") begin
        middle = read ? (lo + hi) / 2 : lo;
        region = abj_mem_add_region(0, middle, read ? middle + 1 : hi, read ? RegionReadResp : RegionWriteResp,
                                    kind == "slverr" ? RespSlvErr : RespDecErr);
      end else begin
        region = abj_mem_add_region(0, lo, hi, read ? RegionReadDelay : RegionWriteDelay, 3000);
      end
      if (kind == "timeout") reg_write(RegJobTimeout, 1500);

      // The next job waits on ring 1, except behind a timeout, whose limit it would share.
      if (kind != "timeout" && n + 1 < ldpc_cases.size() && ldpc_cases[n+1].action == "none") begin
        submit_ldpc(1, ldpc_cases[n+1]);
        n++;
      end
      watch_lo = lo;
      watch_hi = hi;
      watch_hits = 0;
      job_doorbell(0);
      job_doorbell(1);
      if (kind == "abort") begin
        t0 = cycle;
        while (watch_hits == 0) begin
          if (cycle - t0 > 400_000) $fatal(1, "FAIL watchdog: %s made no transfer with ID %0d into its area", s.label,
                                           watch_id);
          wait_cycles(0, 1);
        end
        reg_write(qreg(0, QCtrl), 32'h100);
        $display("[%0d] ring 0 aborted at the first transfer with ID %0d into the %s area of %s", cycle, watch_id,
                 area, s.label);
      end
      wait_idle(watchdog_limit);
      check(watch_hits != 0, $sformatf("%s: no transfer with ID %0d into its %s area", s.label, watch_id, area));
      watch_id = -1;
      abj_mem_remove_region(region);
      reg_read(RegStatus, data);
      check(!data[1], $sformatf("%s: STATUS 0x%08h, FATAL set", s.label, data));
      reg_read(RegErrStatus, data);
      check(data[8] == (kind == "slverr" || kind == "decerr") && data[1] == 1'b0,
            $sformatf("%s: ERR_STATUS 0x%08h after %s", s.label, data, kind));
      reg_write(RegErrStatus, data);
      if (kind == "timeout") reg_write(RegJobTimeout, 0);
      if (kind == "abort") begin
        t0 = cycle;
        do begin
          reg_read(qreg(0, QStatus), data);
          if (cycle - t0 > 20_000) $fatal(1, "FAIL watchdog: Q_STATUS.ABORTING did not clear");
        end while (data[1]);
        reg_write(qreg(0, QCtrl), ring_prio[0] << 4 | 1);
      end
    end
  endtask

  // STOPS AFTER A FINISHED CODE BLOCK
  // Each stopped job has three code blocks, and the completion entry of a stopped job says
  // CB_DONE 0 however many of them were decoded. The inputs of the third block are held back by
  // 30,000 cycles from its second beat on, so the job cannot commit while the first blocks decode.
  // A code block has finished when its result entry was written and answered OKAY, and that must
  // happen before the stop: before the abort write, before the job's descriptor fetch plus
  // JOB_TIMEOUT (its start comes later), or before the first error response. The DECERR job has
  // no inputs held back and meets the error on the beat of its last output byte, which holds
  // output of the third block only. (Result entries are 16 bytes, so the last one can share a
  // beat with the one before it, and an error there can come first.)
  localparam longint StopHold = 30_000;
  localparam longint StopTimeout = 15_000;

  longint stop_fetch_first = -1;   // first descriptor fetch since the job was announced
  longint stop_result_first = -1;  // first OKAY B response with the result ID since then
  longint stop_error_first = -1;   // first SLVERR or DECERR R beat or B response since then
  int     stop_result_okay = 0;

  always @(posedge clk) begin
    if (jobs_on && rst_n[0]) begin
      if (axi_req[0].ar_valid && axi_rsp[0].ar_ready && axi_req[0].ar.id == 4'(IdDesc) && stop_fetch_first < 0)
        stop_fetch_first = cycle;
      if (axi_rsp[0].b_valid && axi_req[0].b_ready) begin
        if (axi_rsp[0].b.resp[1]) begin
          if (stop_error_first < 0) stop_error_first = cycle;
        end else if (axi_rsp[0].b.id == 4'(IdResult)) begin
          stop_result_okay++;
          if (stop_result_first < 0) stop_result_first = cycle;
        end
      end
      if (axi_rsp[0].r_valid && axi_req[0].r_ready && axi_rsp[0].r.resp[1] && stop_error_first < 0)
        stop_error_first = cycle;
    end
  end

  // Result entries of a job whose DONE bit is in memory
  function automatic int blocks_done(int number);
    int done = 0;
    for (int r = 0; r < jobs[number].num_cb; r++)
      if (abj_mem_read32(jobs[number].cb_addr + 16 * r + 4) < 0) done++;
    return done;
  endfunction

  task automatic test_ldpc_stopped();
    logic [31:0] data;
    start(85, 1, 40, 50);
    for (int n = 0; n < ldpc_cases.size(); n++) begin
      ldpc_case_t s = ldpc_cases[n];
      int number = jobs.size();
      int hold = -1, region = -1;
      int split = 0;
      int status;
      int id;
      bit read;
      longint lo, hi, t0, stop_bound = -1;
      string kind, area;
      if (s.action == "none") begin
        submit_ldpc(1, s);
        job_doorbell(1);
        wait_idle(watchdog_limit);
        continue;
      end
      while (split < s.action.len() && s.action[split] != "_") split++;
      kind = s.action.substr(0, split - 1);
      area = s.action.substr(split + 1, s.action.len() - 1);
      submit_ldpc(0, s);
      fault_area(number, s, area, lo, hi, id, read);
      status = kind == "abort" ? StAborted : (kind == "timeout" ? StTimeout : (kind == "slverr" ? StSlvErr : StDecErr));
      expect_stopped(number, status);
      jobs[number].entry[58] = s.harq != 0;
      if (read) hold = abj_mem_add_region(0, lo + 32, hi, RegionReadDelay, int'(StopHold));
      if (kind == "slverr") region = abj_mem_add_region(0, (lo + hi) / 2, (lo + hi) / 2 + 1, RegionReadResp, RespSlvErr);
      if (kind == "decerr") region = abj_mem_add_region(0, lo, hi, RegionWriteResp, RespDecErr);
      if (kind == "timeout") reg_write(RegJobTimeout, 32'(StopTimeout));
      stop_fetch_first = -1;
      stop_result_first = -1;
      stop_error_first = -1;
      stop_result_okay = 0;
      job_doorbell(0);
      if (kind == "abort") begin
        t0 = cycle;
        while (stop_result_okay == 0 && pending[0].size() != 0) begin
          if (cycle - t0 > StopHold - 5_000) break;
          wait_cycles(0, 1);
        end
        wait_cycles(0, 1);
        stop_bound = cycle;
        $display("[%0d] %s: %0d result entries answered OKAY, %0d with DONE in memory, ring 0 aborted", cycle,
                 s.label, stop_result_okay, blocks_done(number));
        reg_write(qreg(0, QCtrl), 32'h100);
      end
      wait_idle(watchdog_limit);
      if (kind == "timeout") stop_bound = stop_fetch_first + StopTimeout;
      if (kind == "slverr" || kind == "decerr") stop_bound = stop_error_first;
      $display("%s: descriptor fetched at %0d, first result entry answered OKAY at %0d, first error response at %0d, stop at or after %0d, %0d result entries with DONE",
               s.label, stop_fetch_first, stop_result_first, stop_error_first, stop_bound, blocks_done(number));
      check(stop_result_first >= 0 && stop_bound >= 0 && stop_result_first < stop_bound,
            $sformatf("%s: no code block had finished before the stop (first result entry answered at %0d, stop at %0d)",
                      s.label, stop_result_first, stop_bound));
      check(blocks_done(number) >= 1, $sformatf("%s: no result entry with DONE in memory", s.label));
      if (hold >= 0) abj_mem_remove_region(hold);
      if (region >= 0) abj_mem_remove_region(region);
      reg_read(RegStatus, data);
      check(!data[1], $sformatf("%s: STATUS 0x%08h, FATAL set", s.label, data));
      reg_read(RegErrStatus, data);
      check(data[8] == (kind == "slverr" || kind == "decerr") && data[1] == 1'b0,
            $sformatf("%s: ERR_STATUS 0x%08h after %s", s.label, data, kind));
      reg_write(RegErrStatus, data);
      if (kind == "timeout") reg_write(RegJobTimeout, 0);
      if (kind == "abort") begin
        t0 = cycle;
        do begin
          reg_read(qreg(0, QStatus), data);
          if (cycle - t0 > 20_000) $fatal(1, "FAIL watchdog: Q_STATUS.ABORTING did not clear");
        end while (data[1]);
        reg_write(qreg(0, QCtrl), ring_prio[0] << 4 | 1);
      end
    end
    check(status_seen[StAborted] == 2 && status_seen[StTimeout] == 1 && status_seen[StSlvErr] == 1 &&
          status_seen[StDecErr] == 1, "the stopped jobs did not end with one abort pair, a timeout, SLVERR and DECERR");
  endtask

  // STOPS NEAR THE START OF A CODE BLOCK
  typedef struct {
    int    index;   // line of the stop list, from 0
    string a;
    string b;
    int    ring;    // ring of job B
    string means;   // none, slverr, abort or timeout
    int    block;
    int    moment;
  } stop_case_t;

  localparam longint StopHang = 150_000;  // cycles a case may take before it counts as a hang

  stop_case_t stop_cases[$];
  bit         stop_armed = 1'b0;
  longint     stop_lo[4];             // first LLR byte of each block of job A, and the end
  longint     stop_fetch = -1;        // first descriptor read from ring 0
  longint     stop_first_read = -1;   // first LLR read of job A
  longint     stop_reads[3];          // first LLR read that starts in each block
  longint     stop_error = -1;        // first error beat
  longint     stop_abort = -1;        // abort write accepted
  longint     stop_next_read = -1;    // first LLR read of job B

  always @(posedge clk) begin
    if (jobs_on && rst_n[0] && stop_armed) begin
      if (axi_req[0].ar_valid && axi_rsp[0].ar_ready) begin
        automatic longint a = longint'(axi_req[0].ar.addr);
        if (axi_req[0].ar.id == 4'(IdDesc) && a >= RingBase && a < RingBase + 'h1000 && stop_fetch < 0)
          stop_fetch = cycle;
        if (axi_req[0].ar.id == 4'(IdLlr) && a >= stop_lo[0] && a < stop_lo[3]) begin
          if (stop_first_read < 0) stop_first_read = cycle;
          for (int r = 0; r < 3; r++)
            if (a >= stop_lo[r] && a < stop_lo[r+1] && stop_reads[r] < 0) stop_reads[r] = cycle;
        end
        if (axi_req[0].ar.id == 4'(IdLlr) && (a < stop_lo[0] || a >= stop_lo[3]) && stop_next_read < 0)
          stop_next_read = cycle;
      end
      if (axi_rsp[0].r_valid && axi_req[0].r_ready && axi_rsp[0].r.resp[1] && stop_error < 0) stop_error = cycle;
      if (axil_req[0].aw_valid && axil_req[0].w_valid && axil_rsp[0].aw_ready && axil_rsp[0].w_ready &&
          int'(axil_req[0].aw.addr) == qreg(0, QCtrl) && axil_req[0].w.data[8] && stop_abort < 0)
        stop_abort = cycle;
    end
  end

  task automatic read_stops();
    string file = "stops.txt";
    int fd;
    stop_case_t c;
    string a, b, means;
    int ring, block, moment;
    int index = 0;
    void'($value$plusargs("stops=%s", file));
    fd = $fopen({case_dir, "/", file}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: cannot open %s/%s", test_name, case_dir, file);
    while ($fscanf(fd, "%s %s %d %s %d %d", a, b, ring, means, block, moment) == 6) begin
      c.index = index++;
      c.a = a;
      c.b = b;
      c.ring = ring;
      c.means = means;
      c.block = block;
      c.moment = moment;
      stop_cases.push_back(c);
    end
    $fclose(fd);
    if (stop_cases.size() == 0) $fatal(1, "FAIL %s: no stop in %s/%s", test_name, case_dir, file);
  endtask

  // Shard K of N (+stop_shard, +stop_shards) keeps the lines whose index is K - 1 modulo N. The
  // unstopped lines give the timeouts and early aborts their reference, so every shard keeps them.
  task automatic shard_stops();
    int shards = 1;
    int shard = 1;
    string kept = "";
    stop_case_t all[$] = stop_cases;
    void'($value$plusargs("stop_shards=%d", shards));
    void'($value$plusargs("stop_shard=%d", shard));
    if (shards < 1 || shard < 1) $fatal(1, "FAIL %s: shard %0d of %0d", test_name, shard, shards);
    stop_cases.delete();
    foreach (all[n])
      if (all[n].means == "none" || all[n].index % shards == (shard - 1) % shards) begin
        stop_cases.push_back(all[n]);
        kept = $sformatf("%s %0d", kept, all[n].index);
      end
    $display("stop shard %0d of %0d: %0d of %0d lines,%s", (shard - 1) % shards + 1, shards, stop_cases.size(),
             all.size(), kept);
  endtask

  function automatic ldpc_case_t case_named(string name);
    foreach (ldpc_cases[n])
      if (ldpc_cases[n].label == name) return ldpc_cases[n];
    $fatal(1, "FAIL %s: no job %s in the case file", test_name, name);
    return ldpc_cases[0];
  endfunction

  function automatic string shape(ldpc_case_t s);
    string text = $sformatf("BG%0d Z %0d K' %0d Qm %0d rv %0d HARQ %0d E", s.bg, s.z, s.kprime, s.qm, s.rv, s.harq);
    for (int r = 0; r < s.num_cb; r++) text = {text, $sformatf(" %0d", s.e[r])};
    return text;
  endfunction

  task automatic stop_wait(longint limit, output bit hung);
    longint t0 = cycle;
    hung = 1'b0;
    while (outstanding() != 0) begin
      if (cycle - t0 > limit) begin
        hung = 1'b1;
        return;
      end
      wait_cycles(0, 16);
    end
  endtask

  task automatic test_ldpc_stop_next();
    logic [31:0] data;
    longint reference[string];  // cycles from the descriptor read of A to the first read of each block
    int passed = 0, failed = 0, hangs = 0;
    longint nearest[string];
    longint farthest[string];
    llr_align = 32;
    read_stops();
    shard_stops();
    start(100, 2, 2, 0);
    foreach (stop_cases[n]) begin
      stop_case_t c = stop_cases[n];
      ldpc_case_t a = case_named(c.a);
      ldpc_case_t b = case_named(c.b);
      string label = $sformatf("stop %0d %s %s block %0d at %0d", c.index, c.means, c.a, c.block, c.moment);
      int number = jobs.size();
      int errors_before = errors;
      longint case_start = cycle;
      int region = -1;
      int status = c.means == "abort" ? StAborted : (c.means == "timeout" ? StTimeout : StSlvErr);
      longint limit = 0, landed, block_read, t0;
      bit hung, late = c.means == "timeout";
      string ref_key = $sformatf("%s %0d", c.a, c.block);

      submit_ldpc(0, a, label);
      stop_lo[0] = jobs[number].in_addr;
      for (int r = 0; r < 3; r++) stop_lo[r+1] = stop_lo[r] + (r < a.num_cb ? longint'(a.e[r]) : 0);
      if (stop_lo[0] % 32 != 0) $fatal(1, "FAIL %s: the inputs of %s are not on a beat boundary", test_name, label);
      if (c.means != "none") begin
        expect_stopped(number, status);
        jobs[number].entry[58] = a.harq != 0;
      end
      if (c.means == "slverr")
        region = abj_mem_add_region(0, stop_lo[c.block] + 32 * (longint'(c.moment) - 1),
                                    stop_lo[c.block] + 32 * (longint'(c.moment) - 1) + 1, RegionReadResp, RespSlvErr);
      if (c.means == "timeout") begin
        if (!reference.exists(ref_key)) $fatal(1, "FAIL %s: no unstopped run of %s before %s", test_name, c.a, label);
        limit = reference[ref_key] + longint'(c.moment);
        reg_write(RegJobTimeout, 32'(limit));
      end
      if (!late) submit_ldpc(c.ring, b, {label, " next"});
      stop_fetch = -1;
      stop_first_read = -1;
      stop_reads = '{-1, -1, -1};
      stop_error = -1;
      stop_abort = -1;
      stop_next_read = -1;
      stop_armed = 1'b1;
      job_doorbell(0);
      if (!late && c.ring != 0) job_doorbell(c.ring);

      // JOB_TIMEOUT is taken when a job starts, so it is cleared once A reads its inputs or ends,
      // and B is announced only then, to keep B from inheriting the short limit.
      if (late) begin
        t0 = cycle;
        while (stop_first_read < 0 && outstanding() != 0) begin
          if (cycle - t0 > StopHang) break;
          wait_cycles(0, 1);
        end
        reg_write(RegJobTimeout, 0);
        submit_ldpc(c.ring, b, {label, " next"});
        job_doorbell(c.ring);
      end

      // An abort before the first read of the block is timed from the descriptor read instead
      if (c.means == "abort") begin
        t0 = cycle;
        if (c.moment < 0) begin
          if (!reference.exists(ref_key)) $fatal(1, "FAIL %s: no unstopped run of %s before %s", test_name, c.a, label);
          while (stop_fetch < 0 && cycle - t0 < StopHang) wait_cycles(0, 1);
          while (cycle < stop_fetch + reference[ref_key] + longint'(c.moment)) wait_cycles(0, 1);
        end else begin
          while (stop_reads[c.block] < 0 && cycle - t0 < StopHang) wait_cycles(0, 1);
          while (cycle < stop_reads[c.block] + longint'(c.moment)) wait_cycles(0, 1);
        end
        reg_write(qreg(0, QCtrl), 32'h100);
      end

      stop_wait(StopHang, hung);
      stop_armed = 1'b0;

      // Landing of the stop from the first read of the block. A timeout lands some cycles later
      // than given, because the job starts after its descriptor read. A block that was never
      // read takes the time of its first read in the unstopped run.
      block_read = stop_reads[c.block];
      if (block_read < 0 && reference.exists(ref_key) && stop_fetch >= 0) block_read = stop_fetch + reference[ref_key];
      case (c.means)
        "slverr": landed = stop_error - block_read;
        "abort": landed = stop_abort - block_read;
        "timeout": landed = stop_fetch + limit - block_read;
        default: landed = 0;
      endcase
      if (c.means == "none") begin
        for (int r = 0; r < 2; r++)
          if (!reference.exists($sformatf("%s %0d", c.a, r)))
            reference[$sformatf("%s %0d", c.a, r)] = stop_reads[r] - stop_fetch;
        $display("%s: first reads of blocks 0 and 1 at %0d and %0d cycles after the descriptor read", label,
                 stop_reads[0] - stop_fetch, stop_reads[1] - stop_fetch);
      end else begin
        if (stop_reads[c.block] < 0) $display("%s: job A stopped before its block %0d was read", label, c.block);
        if (!nearest.exists(c.means) || landed < nearest[c.means]) nearest[c.means] = landed;
        if (!farthest.exists(c.means) || landed > farthest[c.means]) farthest[c.means] = landed;
      end
      if (c.means == "slverr") check(stop_error >= 0, $sformatf("%s: the SLVERR beat was never read", label));

      if (hung) begin
        hangs++;
        fail($sformatf("%s: hang, %0d jobs without a completion %0d cycles after the doorbell (A %s, B %s on ring %0d)",
                       label, outstanding(), StopHang, shape(a), shape(b), c.ring));
        if (region >= 0) abj_mem_remove_region(region);
        start(100, 2, 2, 0);
      end else begin
        if (region >= 0) abj_mem_remove_region(region);
        reg_read(RegStatus, data);
        check(!data[1], $sformatf("%s: STATUS 0x%08h, FATAL set", label, data));
        reg_read(RegErrStatus, data);
        check(data[8] == (c.means == "slverr") && data[1] == 1'b0,
              $sformatf("%s: ERR_STATUS 0x%08h after %s", label, data, c.means));
        reg_write(RegErrStatus, data);
        if (c.means == "abort") begin
          t0 = cycle;
          do begin
            reg_read(qreg(0, QStatus), data);
            if (cycle - t0 > 20_000) $fatal(1, "FAIL watchdog: Q_STATUS.ABORTING did not clear");
          end while (data[1]);
          reg_write(qreg(0, QCtrl), ring_prio[0] << 4 | 1);
        end
      end
      if (errors == errors_before) passed++;
      else failed++;
      $display("%s: %s, landed %0d cycles after the first read of the block, B read %0d cycles after that (%0d mismatches, cycles %0d to %0d), A %s, B %s %s on ring %0d",
               label, errors == errors_before ? "PASS" : "FAIL", landed, stop_next_read - block_read - landed,
               errors - errors_before, case_start, cycle, shape(a), c.b, shape(b), c.ring);
    end
    foreach (nearest[m])
      $display("%s stops landed from %0d to %0d cycles after the first read of their block", m, nearest[m], farthest[m]);
    $display("stops: %0d cases pass, %0d fail, %0d of them hangs", passed, failed, hangs);
  endtask

  // ABORTS AMONG SMALL-Z JOBS
  // Each step puts the abort jobs of the case list on ring 0, aborts ring 0 a swept number of
  // cycles after its doorbell and then rings ring 1 for the clean job, which runs beside the
  // stopped jobs. A ring-0 job may end OK, checked against the model, or ABORTED. The delays
  // start at +abort_first and are +abort_stride apart, +abort_steps of them. Small-Z blocks land
  // faster than the edge list is read, so the sweep meets aborts during the intake, the loads,
  // the decodes and the write-back.
  task automatic test_ldpc_abort_small_z();
    int first = 0;
    int stride = 157;
    int steps = 64;
    int aborted = 0;
    int finished = 0;
    logic [31:0] data;
    void'($value$plusargs("abort_first=%d", first));
    void'($value$plusargs("abort_stride=%d", stride));
    void'($value$plusargs("abort_steps=%d", steps));
    start(85, 1, 40, 50);
    for (int k = 0; k < steps; k++) begin
      int delay = first + k * stride;
      int aborted_before = status_seen[StAborted];
      longint t0;
      foreach (ldpc_cases[n]) begin
        ldpc_case_t s = ldpc_cases[n];
        submit_ldpc(s.action == "abort" ? 0 : 1, s, $sformatf("%s@%0d", s.label, delay));
      end
      allow_stop(0, StAborted);
      job_doorbell(0);
      wait_cycles(0, delay);
      $display("[%0d] step %0d: ring 0 aborted %0d cycles after its doorbell with %0d jobs pending", cycle, k, delay,
               pending[0].size());
      reg_write(qreg(0, QCtrl), 32'h100);
      job_doorbell(1);
      t0 = cycle;
      do begin
        reg_read(qreg(0, QStatus), data);
        if (cycle - t0 > 20_000)
          $fatal(1, "FAIL watchdog: Q_STATUS.ABORTING of ring 0 still set 20000 cycles after the abort at step %0d", k);
      end while (data[1]);
      wait_idle(watchdog_limit);
      reg_read(RegStatus, data);
      check(!data[1], $sformatf("step %0d: STATUS 0x%08h, FATAL set", k, data));
      reg_write(qreg(0, QCtrl), ring_prio[0] << 4 | 1);
      aborted += status_seen[StAborted] - aborted_before;
      if (status_seen[StAborted] == aborted_before) finished++;
    end
    $display("%0d steps, %0d jobs ended ABORTED, %0d steps with no job aborted", steps, aborted, finished);
    check(aborted > 0, "no job ended ABORTED in the sweep");
  endtask
