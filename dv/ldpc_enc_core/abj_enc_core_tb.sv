// Parity engine and rate matcher on one store, against codewords and rate matching of py3gpp.
module abj_enc_core_tb;

  import abj_enc_pkg::*;

  localparam int unsigned MaxBlocks = 64;
  localparam int unsigned MaxJobs = 32;
  localparam int unsigned MaxBytes = 16384;
  localparam int unsigned ImageRows = EdgeRows + SysRows + ParityRows;
  localparam int unsigned BeatBytes = abj_pkg::AxiDataBits / 8;
  localparam int unsigned PhaseWatchdog = 100_000;
  localparam int unsigned RateLimit = 842;  // cycles per block at BG1, Z = 384, rate 1/3

  typedef struct {
    int job;
    int first;
    int last;
    int bg2;
    int z;
    int bank;
    int last_col;
    int ncb;
    int k0;
    int fill_start;
    int fill_end;
    int e;
    int e_per_qm;
    int qm;
    int kb;
    int cols;
    int rate;
    int clear_parity;
    int clear_rm;
  } block_t;

  typedef struct {
    int bits;
    int bytes;
    int killed;
  } job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // Reset falls at time 0, so the asynchronous resets act before the first clock edge.
  initial rst_n = 1'b0;

  // STORE
  // The read port goes to the parity engine, the rate matcher or the testbench by phase. The
  // write port takes the parity engine's write when the random grant allows, and otherwise may
  // take a junk write into the other systematic bank, as the landing of a next block would.
  typedef enum logic [1:0] {
    PhaseTb,
    PhaseParity,
    PhaseRm
  } phase_e;

  phase_e      phase = PhaseTb;
  logic        store_re;
  store_addr_t store_raddr;
  store_row_t  store_rdata;
  logic        store_we;
  store_addr_t store_waddr;
  store_row_t  store_wdata;

  logic        tb_re = 1'b0;
  store_addr_t tb_raddr = '0;
  logic        tb_we = 1'b0;
  store_addr_t tb_waddr = '0;
  store_row_t  tb_wdata = '0;

  abj_ram_1r1w #(
      .Words(StoreRows),
      .Bits (StoreBits)
  ) u_store (
      .clk_i  (clk),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i(store_wdata)
  );

  // DUT
  logic               clear = 1'b0;
  enc_block_t         block = '0;
  logic               parity_start = 1'b0;
  logic               parity_done;
  logic               parity_rd_en;
  store_addr_t        parity_rd_addr;
  logic               parity_wr_valid;
  logic               parity_wr_ready = 1'b0;
  store_addr_t        parity_wr_addr;
  store_row_t         parity_wr_data;

  logic               rm_start = 1'b0;
  logic               rm_done;
  logic               rm_rd_en;
  store_addr_t        rm_rd_addr;
  logic               beat_valid;
  logic               beat_ready = 1'b0;
  abj_pkg::axi_data_t beat;

  abj_enc_parity u_parity (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .clear_i   (clear),
      .start_i   (parity_start),
      .block_i   (block),
      .done_o    (parity_done),
      .rd_en_o   (parity_rd_en),
      .rd_addr_o (parity_rd_addr),
      .rd_data_i (store_rdata),
      .wr_valid_o(parity_wr_valid),
      .wr_ready_i(parity_wr_ready),
      .wr_addr_o (parity_wr_addr),
      .wr_data_o (parity_wr_data)
  );

  abj_enc_rm u_rm (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .start_i     (rm_start),
      .block_i     (block),
      .done_o      (rm_done),
      .rd_en_o     (rm_rd_en),
      .rd_addr_o   (rm_rd_addr),
      .rd_data_i   (store_rdata),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_o      (beat)
  );

  always_comb begin
    case (phase)
      PhaseParity: begin
        store_re    = parity_rd_en;
        store_raddr = parity_rd_addr;
      end
      PhaseRm: begin
        store_re    = rm_rd_en;
        store_raddr = rm_rd_addr;
      end
      default: begin
        store_re    = tb_re;
        store_raddr = tb_raddr;
      end
    endcase
    if (parity_wr_valid && parity_wr_ready) begin
      store_we    = 1'b1;
      store_waddr = parity_wr_addr;
      store_wdata = parity_wr_data;
    end else begin
      store_we    = tb_we;
      store_waddr = tb_waddr;
      store_wdata = tb_wdata;
    end
  end

  // CASES
  string            set_dir;
  int               num_blocks;
  int               num_jobs;
  block_t           blocks     [MaxBlocks];
  job_t             jobs       [  MaxJobs];
  store_row_t       image      [ImageRows];
  logic       [7:0] expected   [ MaxBytes];
  int               errors = 0;
  int               checks = 0;
  int               cycles = 0;

  always @(posedge clk) cycles <= cycles + 1;

  task automatic load_cases();
    int fd;
    int rc;
    fd = $fopen({set_dir, "/blocks.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL: no blocks.txt in %s", set_dir);
    if ($fscanf(fd, "%d", num_blocks) != 1 || num_blocks < 1 || num_blocks > MaxBlocks) begin
      $fatal(1, "FAIL: blocks.txt of %s has no valid block count", set_dir);
    end
    for (int b = 0; b < num_blocks; b++) begin
      block_t p;
      rc = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          p.job,
          p.first,
          p.last,
          p.bg2,
          p.z,
          p.bank,
          p.last_col,
          p.ncb,
          p.k0,
          p.fill_start,
          p.fill_end,
          p.e,
          p.e_per_qm,
          p.qm,
          p.kb,
          p.cols,
          p.rate,
          p.clear_parity,
          p.clear_rm
      );
      if (rc != 19) $fatal(1, "FAIL: blocks.txt of %s is malformed at block %0d", set_dir, b);
      blocks[b] = p;
    end
    $fclose(fd);
    fd = $fopen({set_dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL: no jobs.txt in %s", set_dir);
    if ($fscanf(fd, "%d", num_jobs) != 1 || num_jobs < 1 || num_jobs > MaxJobs) begin
      $fatal(1, "FAIL: jobs.txt of %s has no valid job count", set_dir);
    end
    for (int j = 0; j < num_jobs; j++) begin
      rc = $fscanf(fd, "%d %d %d", jobs[j].bits, jobs[j].bytes, jobs[j].killed);
      if (rc != 3 || jobs[j].bytes > MaxBytes) begin
        $fatal(1, "FAIL: jobs.txt of %s is malformed at job %0d", set_dir, j);
      end
    end
    $fclose(fd);
  endtask

  // BACKPRESSURE
  // Grants and beat acceptance are drawn at each falling edge, except in the rate blocks.
  int   grant_percent = 70;
  int   ready_percent = 60;
  logic rate_run = 1'b0;
  int   junk_writes = 0;
  int   other_bank = 0;

  // With +stall, grants and beat acceptance also stop for runs of up to 60 cycles.
  logic stall_mode = 1'b0;
  int   grant_stall = 0;
  int   ready_stall = 0;

  always @(negedge clk) begin
    if (stall_mode && grant_stall == 0 && $urandom_range(15) == 0) grant_stall = $urandom_range(60);
    if (stall_mode && ready_stall == 0 && $urandom_range(15) == 0) ready_stall = $urandom_range(60);
    parity_wr_ready = rate_run || (grant_stall == 0 && $urandom_range(99) < grant_percent);
    beat_ready      = rate_run || (ready_stall == 0 && $urandom_range(99) < ready_percent);
    if (grant_stall != 0) grant_stall--;
    if (ready_stall != 0) ready_stall--;
    if (phase != PhaseTb) begin
      tb_we = !rate_run && !(parity_wr_valid && parity_wr_ready) && $urandom_range(1) == 0;
      if (tb_we) begin
        tb_waddr = store_addr_t'(other_bank + $urandom_range(SysRows - 1));
        tb_wdata = {12{$urandom()}};
        junk_writes++;
      end
    end
  end

  // BEATS
  logic [7:0] received                                                                         [$];
  int         beats_outside = 0;
  logic       job_open = 1'b0;  // from the start of a job's first block to the end of its last

  always @(posedge clk) begin
    if (beat_valid && beat_ready) begin
      if (!job_open) beats_outside++;
      for (int k = 0; k < BeatBytes; k++) received.push_back(beat[8*k+:8]);
    end
  end

  // PORT CHECKS
  // Each engine reads and writes only in its own phase and only the rows of its block, and
  // each done is a single-cycle pulse.
  int   port_errors = 0;
  int   sys_base_now = 0;
  logic parity_done_q = 1'b0;
  logic rm_done_q = 1'b0;

  function automatic logic in_rows(input store_addr_t addr, input int first, input int count);
    return 32'(addr) >= first && 32'(addr) < first + count;
  endfunction

  always @(posedge clk) begin
    parity_done_q <= parity_done;
    rm_done_q     <= rm_done;
    if (rst_n) begin
      if (parity_rd_en && (phase != PhaseParity || !(in_rows(
              parity_rd_addr, EdgeBase, EdgeRows
          ) || in_rows(
              parity_rd_addr, sys_base_now, SysRows
          ) || in_rows(
              parity_rd_addr, ParityBase, ParityRows
          )))) begin
        port_errors++;
        $error("FAIL: parity engine reads row %0d in phase %s", parity_rd_addr, phase.name());
      end
      if (parity_wr_valid && (phase != PhaseParity || !in_rows(
              parity_wr_addr, ParityBase, ParityRows
          ))) begin
        port_errors++;
        $error("FAIL: parity engine writes row %0d in phase %s", parity_wr_addr, phase.name());
      end
      if (rm_rd_en && (phase != PhaseRm || !(in_rows(
              rm_rd_addr, sys_base_now + 2, SysRows - 2
          ) || in_rows(
              rm_rd_addr, ParityBase, ParityRows
          )))) begin
        port_errors++;
        $error("FAIL: rate matcher reads row %0d in phase %s", rm_rd_addr, phase.name());
      end
      if ((parity_done && parity_done_q) || (rm_done && rm_done_q)) begin
        port_errors++;
        $error("FAIL: done held for two cycles");
      end
    end
  end

  // PHASES
  task automatic write_row(input int addr, input store_row_t value);
    tb_we    = 1'b1;
    tb_waddr = store_addr_t'(addr);
    tb_wdata = value;
    @(negedge clk);
    tb_we = 1'b0;
  endtask

  task automatic load_store(input int b);
    int sys_base;
    $readmemh($sformatf("%s/block%0d.hex", set_dir, b), image);
    sys_base = (blocks[b].bank != 0) ? SysBase1 : SysBase0;
    for (int r = 0; r < EdgeRows; r++) write_row(EdgeBase + r, image[r]);
    for (int r = 0; r < SysRows; r++) write_row(sys_base + r, image[EdgeRows+r]);
    for (int r = 0; r < ParityRows; r++) write_row(ParityBase + r, {12{$urandom()}});
  endtask

  function automatic enc_block_t block_of(input int b);
    enc_block_t value;
    value.bg2        = blocks[b].bg2[0];
    value.z          = 9'(blocks[b].z);
    value.sys_bank   = blocks[b].bank[0];
    value.last_col   = ColBits'(blocks[b].last_col);
    value.ncb        = pos_t'(blocks[b].ncb);
    value.k0         = pos_t'(blocks[b].k0);
    value.fill_start = pos_t'(blocks[b].fill_start);
    value.fill_end   = pos_t'(blocks[b].fill_end);
    value.e          = EBits'(blocks[b].e);
    value.e_per_qm   = EBits'(blocks[b].e_per_qm);
    value.qm         = 4'(blocks[b].qm);
    value.first      = blocks[b].first[0];
    value.last       = blocks[b].last[0];
    return value;
  endfunction

  // Runs one phase from its start pulse to its done pulse, or clears it kill_at cycles in.
  task automatic run_phase(input phase_e which, input int kill_at, output int length,
                           output logic killed);
    int   start_cycle;
    logic done;
    phase = which;
    if (which == PhaseParity) parity_start = 1'b1;
    else rm_start = 1'b1;
    start_cycle = cycles;
    @(negedge clk);
    parity_start = 1'b0;
    rm_start     = 1'b0;
    killed       = 1'b0;
    done         = 1'b0;
    forever begin
      @(posedge clk);
      done = (which == PhaseParity) ? parity_done : rm_done;
      @(negedge clk);
      if (done) break;
      if (kill_at != 0 && cycles - start_cycle >= kill_at) begin
        clear = 1'b1;
        @(negedge clk);
        clear  = 1'b0;
        killed = 1'b1;
        break;
      end
      if (cycles - start_cycle > PhaseWatchdog) begin
        $fatal(1, "FAIL watchdog: phase %s not done after %0d cycles", which.name(), PhaseWatchdog);
      end
    end
    length = cycles - start_cycle;
    phase  = PhaseTb;
  endtask

  task automatic check_parity(input int b);
    int last;
    last = (blocks[b].last_col > blocks[b].kb + 3) ? blocks[b].last_col : blocks[b].kb + 3;
    for (int col = blocks[b].kb; col <= last; col++) begin
      store_row_t want;
      want     = image[EdgeRows+SysRows+col-blocks[b].kb];
      tb_re    = 1'b1;
      tb_raddr = store_addr_t'(ParityBase + col - blocks[b].kb);
      @(negedge clk);
      tb_re = 1'b0;
      checks++;
      if (store_rdata !== want) begin
        errors++;
        $error("FAIL block %0d: parity column %0d differs", b, col);
      end
    end
  endtask

  task automatic check_job(input int j);
    int want_bytes;
    if (jobs[j].bytes != 0) begin
      $readmemh($sformatf("%s/job%0d.hex", set_dir, j), expected, 0, jobs[j].bytes - 1);
    end
    want_bytes = (jobs[j].bits + 8 * BeatBytes - 1) / (8 * BeatBytes) * BeatBytes;
    checks++;
    if (received.size() != want_bytes) begin
      errors++;
      $error("FAIL job %0d: %0d bytes of beats for %0d bits, expected %0d", j, received.size(),
             jobs[j].bits, want_bytes);
    end
    for (int k = 0; k < received.size() && k < want_bytes; k++) begin
      logic [7:0] want;
      want = (k < jobs[j].bytes) ? expected[k] : 8'h00;
      if (received[k] !== want) begin
        errors++;
        $error("FAIL job %0d: byte %0d is %02h, expected %02h", j, k, received[k], want);
        break;
      end
    end
  endtask

  // SEQUENCE
  initial begin
    string test_name;
    int    rate_blocks;
    int    rate_worst;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "FAIL: no +test= given");
    if (!$value$plusargs("cases=%s", set_dir)) $fatal(1, "FAIL: no +cases= folder given");
    void'($value$plusargs("grant=%d", grant_percent));
    void'($value$plusargs("ready=%d", ready_percent));
    stall_mode = $test$plusargs("stall");
    load_cases();
    rate_blocks = 0;
    rate_worst  = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int b = 0; b < num_blocks; b++) begin
      int   parity_cycles;
      int   rm_cycles;
      logic killed;
      if (blocks[b].first != 0) begin
        received.delete();
        job_open = 1'b1;
      end
      load_store(b);
      block        = block_of(b);
      rate_run     = blocks[b].rate != 0;
      other_bank   = (blocks[b].bank != 0) ? SysBase0 : SysBase1;
      sys_base_now = (blocks[b].bank != 0) ? SysBase1 : SysBase0;
      rm_cycles    = 0;

      run_phase(PhaseParity, blocks[b].clear_parity, parity_cycles, killed);
      if (killed) begin
        $display("block %0d: killed %0d cycles into the parity pass", b, parity_cycles);
      end else begin
        check_parity(b);
        run_phase(PhaseRm, blocks[b].clear_rm, rm_cycles, killed);
        if (killed) $display("block %0d: killed %0d cycles into the rate matcher", b, rm_cycles);
      end
      if (killed) begin
        repeat (2) @(negedge clk);
        checks++;
        if (parity_wr_valid || beat_valid || parity_rd_en || rm_rd_en) begin
          errors++;
          $error("FAIL block %0d: a port is still active after the kill", b);
        end
      end
      $display({"block %0d: BG%0d Z=%0d E=%0d Qm=%0d Ncb=%0d k0=%0d last column %0d: ",
                "parity %0d cycles, rate matcher %0d"}, b, blocks[b].bg2 + 1, blocks[b].z,
                 blocks[b].e, blocks[b].qm, blocks[b].ncb, blocks[b].k0, blocks[b].last_col,
                 parity_cycles, rm_cycles);
      if (blocks[b].rate != 0) begin
        $display("rate: Qm=%0d block %0d takes %0d + %0d = %0d cycles, limit %0d", blocks[b].qm, b,
                 parity_cycles, rm_cycles, parity_cycles + rm_cycles, RateLimit);
        rate_blocks++;
        if (parity_cycles + rm_cycles > rate_worst) rate_worst = parity_cycles + rm_cycles;
        checks++;
        if (parity_cycles + rm_cycles > RateLimit) begin
          errors++;
          $error("FAIL block %0d: %0d cycles, more than %0d", b, parity_cycles + rm_cycles,
                 RateLimit);
        end
      end
      if (blocks[b].last != 0 || killed) job_open = 1'b0;
      if (blocks[b].last != 0 && jobs[blocks[b].job].killed == 0) check_job(blocks[b].job);
    end

    checks++;
    if (port_errors != 0) errors += port_errors;
    if (beats_outside != 0) begin
      errors++;
      $error("FAIL: %0d beats outside a job", beats_outside);
    end
    if (rate_blocks != 0) $display("rate: worst block %0d cycles of %0d", rate_worst, RateLimit);
    $display("%0d blocks, %0d checks, %0d junk writes beside the engines", num_blocks, checks,
             junk_writes);
    if (checks == 0) $fatal(1, "FAIL: nothing was checked");
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS enc_core_%s", test_name);
    $finish;
  end

endmodule
