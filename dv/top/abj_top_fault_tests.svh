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
