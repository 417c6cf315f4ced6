module abj_cb_ctrl_tb;
  import abj_pkg::*;

  localparam longint Watchdog = 400_000;
  localparam int Slots = AbjDefaultCfg.JobSlots;
  localparam logic [47:0] TableBg1 = 48'h1_0000;
  localparam logic [47:0] TableBg2 = 48'h2_0000;
  localparam int JobDesc = 2;  // the two code loads come first in the vector files

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5ns clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DESIGN
  axi_req_t                     axi_req;
  axi_rsp_t                     axi_rsp;

  logic        [DmaClients-1:0] rd_req_valid;
  logic        [DmaClients-1:0] rd_req_ready;
  dma_req_t    [DmaClients-1:0] rd_req;
  logic        [DmaClients-1:0] rd_valid;
  logic        [DmaClients-1:0] rd_ready;
  dma_rd_t     [DmaClients-1:0] rd;
  logic        [DmaClients-1:0] wr_req_valid;
  logic        [DmaClients-1:0] wr_req_ready;
  dma_req_t    [DmaClients-1:0] wr_req;
  logic        [DmaClients-1:0] wr_valid;
  logic        [DmaClients-1:0] wr_ready;
  dma_wr_t     [DmaClients-1:0] wr;
  logic        [DmaClients-1:0] wr_rsp_valid;
  logic        [DmaClients-1:0] wr_rsp_ready;
  dma_wr_rsp_t [DmaClients-1:0] wr_rsp;

  logic                         start_valid = 1'b0;
  logic                         start_ready;
  job_t                         start_job;
  logic                         result_valid;
  job_result_t                  result;
  logic        [     Slots-1:0] job_kill = '0;
  axi_addr_t   [           1:0] table_addr;
  logic        [          31:0] loader_wait;
  logic                         loader_wait_clear = 1'b0;

  assign table_addr = {TableBg2, TableBg1};

  abj_ldpc u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .start_valid_i      (start_valid),
      .start_ready_o      (start_ready),
      .start_i            (start_job),
      .result_valid_o     (result_valid),
      .result_o           (result),
      .job_kill_i         (job_kill),
      .table_addr_i       (table_addr),
      .table_req_valid_o  (rd_req_valid[DmaTable]),
      .table_req_ready_i  (rd_req_ready[DmaTable]),
      .table_req_o        (rd_req[DmaTable]),
      .table_valid_i      (rd_valid[DmaTable]),
      .table_ready_o      (rd_ready[DmaTable]),
      .table_i            (rd[DmaTable]),
      .llr_req_valid_o    (rd_req_valid[DmaLlr]),
      .llr_req_ready_i    (rd_req_ready[DmaLlr]),
      .llr_req_o          (rd_req[DmaLlr]),
      .llr_valid_i        (rd_valid[DmaLlr]),
      .llr_ready_o        (rd_ready[DmaLlr]),
      .llr_i              (rd[DmaLlr]),
      .out_req_valid_o    (wr_req_valid[DmaOut]),
      .out_req_ready_i    (wr_req_ready[DmaOut]),
      .out_req_o          (wr_req[DmaOut]),
      .out_valid_o        (wr_valid[DmaOut]),
      .out_ready_i        (wr_ready[DmaOut]),
      .out_o              (wr[DmaOut]),
      .out_rsp_valid_i    (wr_rsp_valid[DmaOut]),
      .out_rsp_ready_o    (wr_rsp_ready[DmaOut]),
      .out_rsp_i          (wr_rsp[DmaOut]),
      .result_req_valid_o (wr_req_valid[DmaResult]),
      .result_req_ready_i (wr_req_ready[DmaResult]),
      .result_req_o       (wr_req[DmaResult]),
      .result_wr_valid_o  (wr_valid[DmaResult]),
      .result_wr_ready_i  (wr_ready[DmaResult]),
      .result_wr_o        (wr[DmaResult]),
      .result_rsp_valid_i (wr_rsp_valid[DmaResult]),
      .result_rsp_ready_o (wr_rsp_ready[DmaResult]),
      .result_rsp_i       (wr_rsp[DmaResult]),
      .harq_rd_req_valid_o(rd_req_valid[DmaHarqRd]),
      .harq_rd_req_ready_i(rd_req_ready[DmaHarqRd]),
      .harq_rd_req_o      (rd_req[DmaHarqRd]),
      .harq_rd_valid_i    (rd_valid[DmaHarqRd]),
      .harq_rd_ready_o    (rd_ready[DmaHarqRd]),
      .harq_rd_i          (rd[DmaHarqRd]),
      .harq_wr_req_valid_o(wr_req_valid[DmaHarqWr]),
      .harq_wr_req_ready_i(wr_req_ready[DmaHarqWr]),
      .harq_wr_req_o      (wr_req[DmaHarqWr]),
      .harq_wr_valid_o    (wr_valid[DmaHarqWr]),
      .harq_wr_ready_i    (wr_ready[DmaHarqWr]),
      .harq_wr_o          (wr[DmaHarqWr]),
      .harq_wr_rsp_valid_i(wr_rsp_valid[DmaHarqWr]),
      .harq_wr_rsp_ready_o(wr_rsp_ready[DmaHarqWr]),
      .harq_wr_rsp_i      (wr_rsp[DmaHarqWr]),
      .loader_wait_clear_i(loader_wait_clear),
      .loader_wait_o      (loader_wait),
      .turbo_sel_i        (1'b0),
      .turbo_pool_req_i   ('0),
      .turbo_pool_rdata_o (),
      .turbo_land_req_i   ('0),
      .turbo_land_rdata_o (),
      .turbo_qf_req_i     ('0),
      .turbo_qf_rdata_o   ()
  );

  for (genvar c = 0; c < DmaClients; c++) begin : g_idle
    if (c != DmaTable && c != DmaLlr && c != DmaHarqRd) begin : g_rd
      assign rd_req_valid[c] = 1'b0;
      assign rd_req[c]       = '0;
      assign rd_ready[c]     = 1'b1;
    end
    if (c != DmaOut && c != DmaResult && c != DmaHarqWr) begin : g_wr
      assign wr_req_valid[c] = 1'b0;
      assign wr_req[c]       = '0;
      assign wr_valid[c]     = 1'b0;
      assign wr[c]           = '0;
      assign wr_rsp_ready[c] = 1'b1;
    end
  end

  abj_dma u_dma (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .quiesce_i     (1'b0),
      .idle_o        (),
      .job_kill_i    (job_kill),
      .job_error_o   (),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i      (rd_req),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_o          (rd),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_req_i      (wr_req),
      .wr_valid_i    (wr_valid),
      .wr_ready_o    (wr_ready),
      .wr_i          (wr),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_ready_i(wr_rsp_ready),
      .wr_rsp_o      (wr_rsp),
      .m_axi_req_o   (axi_req),
      .m_axi_rsp_i   (axi_rsp)
  );

  // MEMORY
  byte unsigned mem               [longint];
  bit           written           [longint];
  int           read_latency = 20;
  int           write_latency = 0;  // from the last W beat to its B response
  int           stall_pct = 0;

  typedef struct {
    longint addr;
    int     beats;
    int     id;
    longint due;
  } burst_t;

  burst_t read_q                                           [$];
  burst_t write_q                                          [$];
  longint err_lo = -1;  // SLVERR region of the fault tests
  longint err_hi = -1;
  bit     err_on_write = 1'b0;
  int     b_q                                              [$];
  longint b_due_q                                          [$];
  bit     b_err_q                                          [$];
  bit     w_err = 1'b0;
  int     r_beat = 0;
  int     w_beat = 0;

  function automatic bit stall();
    return stall_pct > 0 && ($urandom % 100) < stall_pct;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      read_q.delete();
      write_q.delete();
      b_q.delete();
      b_due_q.delete();
      b_err_q.delete();
      r_beat <= 0;
      w_beat <= 0;
    end else begin
      // address channels
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        read_q.push_back('{addr: longint'(axi_req.ar.addr), beats: int'(axi_req.ar.len) + 1,
                         id: int'(axi_req.ar.id), due: cycle + longint'(read_latency)});
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        write_q.push_back('{addr: longint'(axi_req.aw.addr), beats: int'(axi_req.aw.len) + 1,
                          id: int'(axi_req.aw.id), due: 0});
      end
      axi_rsp.ar_ready <= !stall();
      axi_rsp.aw_ready <= !stall();

      // read data
      if (!axi_rsp.r_valid || axi_req.r_ready) begin
        axi_rsp.r_valid <= 1'b0;
        if (read_q.size() > 0 && read_q[0].due <= cycle && !stall()) begin
          automatic burst_t head = read_q[0];
          automatic longint base = head.addr + 32 * r_beat;
          axi_rsp.r_valid <= 1'b1;
          axi_rsp.r.id <= axi_id_t'(head.id);
          axi_rsp.r.resp  <= (!err_on_write && base + 32 > err_lo && base < err_hi) ?
                             AxiRespSlvErr : AxiRespOkay;
          axi_rsp.r.last <= r_beat == head.beats - 1;
          for (int b = 0; b < 32; b++) begin
            axi_rsp.r.data[8*b+:8] <= mem.exists(base + longint'(b)) ? mem[base+longint'(b)] :
                8'hA5;
          end
          // AXI leaves the data of a failing read beat undefined.
          if (table_error && base + 32 > err_lo && base < err_hi) begin
            for (int w = 0; w < 8; w++) axi_rsp.r.data[32*w+:32] <= $urandom;
          end
          if (r_beat == head.beats - 1) begin
            r_beat <= 0;
            void'(read_q.pop_front());
          end else begin
            r_beat <= r_beat + 1;
          end
        end
      end

      // write data
      axi_rsp.w_ready <= !stall();
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (write_q.size() == 0) begin
          $error("W beat before its AW");
        end else begin
          automatic longint base = write_q[0].addr + 32 * w_beat;
          for (int b = 0; b < 32; b++) begin
            if (axi_req.w.strb[b]) begin
              automatic longint a = base + longint'(b);
              if (written.exists(a)) $error("byte %0h written twice", a);
              mem[a] = axi_req.w.data[8*b+:8];
              written[a] = 1'b1;
              if (err_on_write && a >= err_lo && a < err_hi) w_err = 1'b1;
            end
          end
          if (axi_req.w.last != (w_beat == write_q[0].beats - 1)) $error("WLAST misplaced");
          if (w_beat == write_q[0].beats - 1) begin
            b_q.push_back(write_q[0].id);
            b_due_q.push_back(cycle + longint'(write_latency));
            b_err_q.push_back(w_err);
            w_err = 1'b0;
            void'(write_q.pop_front());
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end

      // write responses
      if (!axi_rsp.b_valid || axi_req.b_ready) begin
        axi_rsp.b_valid <= 1'b0;
        if (b_q.size() > 0 && b_due_q[0] <= cycle && !stall()) begin
          void'(b_due_q.pop_front());
          axi_rsp.b_valid <= 1'b1;
          axi_rsp.b.id    <= axi_id_t'(b_q.pop_front());
          axi_rsp.b.resp  <= b_err_q.pop_front() ? AxiRespSlvErr : AxiRespOkay;
        end
      end
    end
  end

  // VECTOR FILES
  function automatic void load_image(string path, ref byte unsigned image[longint]);
    int fd;
    string token;
    longint addr = 0;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token[0] == "@") begin
        void'($sscanf(token.substr(1, token.len() - 1), "%h", addr));
      end else begin
        void'($sscanf(token, "%h", value));
        image[addr] = byte'(value);
        addr++;
      end
    end
    $fclose(fd);
  endfunction

  function automatic void load_bytes(string path, int count, ref byte unsigned data[]);
    int fd;
    int value;
    data = new[count];
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", value) != 1) $fatal(1, "%s ends after %0d bytes", path, i);
      data[i] = byte'(value);
    end
    $fclose(fd);
  endfunction

  function automatic int unsigned word_at(byte unsigned data[], int offset);
    return {data[offset+3], data[offset+2], data[offset+1], data[offset]};
  endfunction

  // TEST
  // Every job runs the same descriptor in the next slot, or with +mix the odd jobs run the
  // descriptor of a second case placed elsewhere in memory. Jobs are offered back to back, so
  // the loader starts a job while the decoder side still works on the one before. With +sweep
  // the testbench runs the groups of a sweep list, each after a reset, and the jobs of a group
  // one after another, so that the loader wait is counted for each job alone.
  localparam int Variants = 4;

  string test_name;
  string mix_name = "";
  string sweep_name = "";
  string run_name;
  string vectors;  // folder of the job vectors that the test's preparation wrote
  string groups[$];
  int errors = 0;
  int jobs = 1;
  int total_jobs = 0;
  bit serial = 1'b0;  // each job waits for the result of the one before
  longint kill_after = -1;  // kill the first job this many cycles after its start
  bit llr_error = 1'b0;  // SLVERR on the LLRs of the last code block of the first job
  bit out_error = 1'b0;  // SLVERR on a write of the first output byte
  bit table_error = 1'b0;  // SLVERR with random data on the code tables for the first job
  bit fault_job = 1'b0;  // the first job ends with a stop
  byte unsigned expected[longint];
  int expected_variant[longint];
  byte unsigned descs[];
  byte unsigned cpls[Variants][];
  job_t job[Variants];
  string variant_name[Variants];
  int variants = 1;
  longint cb_addr[Variants];
  longint in_addr[Variants];
  longint out_addr[Variants];
  longint llr_addr;
  int num_cb[Variants];
  longint first_start = 0;
  longint group_start = 0;
  int checked_jobs = 0;
  int results_base = 0;
  int loader_wait_max = -1;  // checked limit of the loader wait count, none when negative
  int warmup_min = 0;  // least wait expected for the first code block
  int over_limit = 0;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic int variant(int n);
    return n % variants;
  endfunction

  function automatic int job_of_slot(job_id_t slot);
    return (int'(slot) + Slots - 1) % Slots;
  endfunction

  function automatic job_t job_in_slot(int n);
    job_t value = job[variant(n)];
    value.id = job_id_t'((n + 1) % Slots);
    return value;
  endfunction

  task automatic load_case(int v, string name);
    string prefix = {vectors, "/", name};
    byte unsigned image[longint];
    load_image({prefix, ".mem"}, mem);
    load_image({prefix, ".exp"}, image);
    foreach (image[a]) begin
      expected[a] = image[a];
      expected_variant[a] = v;
    end
    load_bytes({prefix, ".desc"}, 64 * (JobDesc + 1), descs);
    load_bytes({prefix, ".cpl"}, 32 * (JobDesc + 1), cpls[v]);
    job[v] = '0;
    job[v].index = 16'(JobDesc);
    for (int b = 0; b < 64; b++) job[v].desc[8*b+:8] = descs[64*JobDesc+b];
    cb_addr[v]  = longint'(job[v].desc[48*8+:48]);
    in_addr[v]  = longint'(job[v].desc[16*8+:48]);
    out_addr[v] = longint'(job[v].desc[24*8+:48]);
    num_cb[v]   = int'(job[v].desc[14*8+:8]);
    variant_name[v] = name;
  endtask

  task automatic read_groups(string path);
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, fd) > 0) begin
      if (line.len() > 1) groups.push_back(line);
    end
    $fclose(fd);
  endtask

  function automatic void split_words(string line, ref string words[$]);
    int start = 0;
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " " || line[i] == "\n") begin
        if (i > start) words.push_back(line.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  initial begin
    string names[$];
    if (!$value$plusargs("test=%s", test_name)) test_name = "one_cb";
    void'($value$plusargs("sweep=%s", sweep_name));
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors folder given");
    if (!$value$plusargs("name=%s", run_name)) run_name = sweep_name != "" ? sweep_name : test_name;
    void'($value$plusargs("latency=%d", read_latency));
    void'($value$plusargs("write_latency=%d", write_latency));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("kill=%d", kill_after));
    void'($value$plusargs("loader_wait_max=%d", loader_wait_max));
    void'($value$plusargs("warmup_min=%d", warmup_min));
    void'($value$plusargs("mix=%s", mix_name));
    llr_error = $test$plusargs("llr_error");
    out_error = $test$plusargs("out_error");
    table_error = $test$plusargs("table_error");
    fault_job = kill_after >= 0 || llr_error || out_error || table_error;
    serial = sweep_name != "";

    if (serial) begin
      read_groups({vectors, "/", sweep_name, ".list"});
      if (groups.size() == 0) $fatal(1, "sweep %s lists no jobs", sweep_name);
    end else begin
      groups.push_back(mix_name != "" ? {test_name, " ", mix_name} : test_name);
    end

    foreach (groups[g]) begin
      split_words(groups[g], names);
      run_group(names);
    end

    if (serial) begin
      $display("sweep %s: %0d jobs, %0d over the loader wait limit", sweep_name, total_jobs,
               over_limit);
    end
    if (errors > 0) $fatal(1, "%0d mismatches in %s", errors, run_name);
    $display("PASS cb_ctrl_%s (%0d jobs, %0d cycles)", run_name, total_jobs, cycle);
    $finish;
  end

  // GROUP
  task automatic run_group(string names[$]);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);

    mem.delete();
    written.delete();
    expected.delete();
    expected_variant.delete();
    variants = names.size();
    if (variants > Variants) $fatal(1, "group of %0d jobs, at most %0d", variants, Variants);
    for (int v = 0; v < variants; v++) load_case(v, names[v]);
    if (serial) jobs = variants;

    llr_addr    = in_addr[0];
    landing_job = '0;
    cb_index    = 0;
    if (llr_error) begin
      err_lo = in_addr[0];
      for (int r = 0; r < num_cb[0] - 1; r++) err_lo += longint'(cb_e(0, r));
      err_hi = err_lo + longint'(cb_e(0, num_cb[0] - 1));
    end
    if (table_error) begin
      err_lo = longint'(TableBg1);
      err_hi = longint'(TableBg2) + 64'h1_0000;
    end
    if (out_error) begin
      err_on_write = 1'b1;
      err_lo = out_addr[0];
      err_hi = out_addr[0] + 1;
    end

    checked_jobs = 0;
    results_base = results_seen;
    group_start  = cycle;
    reset_times();
    loader_arms = loader_armed + 1;
    start_job   = job_in_slot(0);

    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    fork
      offer_jobs();
      check_results();
    join
    total_jobs += jobs;
  endtask

  // Handshakes are sampled at the falling edge, where every design output has settled.
  task automatic offer_jobs();
    for (int n = 0; n < jobs; n++) begin
      if (serial && n > 0) begin
        wait (checked_jobs == n);
        @(posedge clk);
        reset_times();
        loader_arms = loader_armed + 1;
      end
      start_job   <= job_in_slot(n);
      start_valid <= 1'b1;
      do @(negedge clk); while (!start_ready);
      @(posedge clk);
      if (n == 0) first_start = cycle;
      if (serial) start_valid <= 1'b0;
    end
    start_valid <= 1'b0;
  endtask

  // FAILING TABLE DATA
  // Every code-table word that leaves the table reader while it holds a failing beat must be the
  // zero of a stopped read, never the data of that beat.
  bit table_beat_failed = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_valid[DmaTable] && rd_ready[DmaTable]) begin
        table_beat_failed <= !rd[DmaTable].killed && rd[DmaTable].resp[1];
      end
      if (table_beat_failed && u_dut.core_tbl_valid && u_dut.core_tbl_ready) begin
        check(u_dut.core_tbl_data == '0, $sformatf(
              "code-table word %h of a failing beat reached the decoder", u_dut.core_tbl_data));
      end
    end
  end

  // KILL
  // The slot stays killed until its result, as the job controller holds it in its stop state.
  initial begin
    @(posedge rst_n);
    if (kill_after >= 0) begin
      wait (first_start > 0);
      while (cycle < first_start + kill_after) @(posedge clk);
      job_kill[1] <= 1'b1;
      do @(negedge clk); while (!(result_valid && result.id == job_id_t'(1)));
      @(posedge clk);
      job_kill[1] <= 1'b0;
    end
  end

  // RESULT CHECKS
  task automatic check_memory(int n, int v);
    foreach (expected[a]) begin
      if (expected_variant[a] != v) continue;
      if (!written.exists(a)) begin
        check(0, $sformatf("job %0d: byte %0h not written", n, a));
      end else if (mem[a] != expected[a]) begin
        check(0, $sformatf("job %0d: byte %0h is %02h, model %02h", n, a, mem[a], expected[a]));
      end
    end
    foreach (written[a]) begin
      if (!expected.exists(a) || expected_variant[a] != v) begin
        automatic longint offset = a - cb_addr[v];
        automatic bit perf = offset >= 0 && offset < 16 * longint'(num_cb[v]) && (offset % 16) >= 8;
        check(perf, $sformatf("job %0d: unexpected write at %0h", n, a));
      end
    end
    check(written.size() > 0, $sformatf("job %0d wrote nothing", n));
  endtask

  task automatic check_results();
    int unsigned w1;
    int unsigned w2;
    int unsigned w3;
    int unsigned w4;
    int unsigned job_wait;
    for (int n = 0; n < jobs; n++) begin
      automatic int v = variant(n);
      automatic longint cba = cb_addr[v];
      w1 = word_at(cpls[v], 32 * JobDesc + 4);
      w2 = word_at(cpls[v], 32 * JobDesc + 8);
      w3 = word_at(cpls[v], 32 * JobDesc + 12);
      w4 = word_at(cpls[v], 32 * JobDesc + 16);
      do @(negedge clk); while (!result_valid);
      job_wait = loader_wait;
      $display(
          "job %0d at cycle %0d: status %0d tb_crc_ok %0d cb_crc_all %0d cb_done %0d iterations %0d max %0d weight %0d decode_cycles %0d hazard %0d bank %0d",
          n, cycle, result.status, result.tb_crc_ok, result.cb_crc_all, result.cb_done,
          result.total_iterations, result.max_iterations, result.syndrome_weight,
          result.decode_cycles, result.hazard_stalls, result.bank_stalls);
      for (int r = 0; r < num_cb[v]; r++) begin
        $display("  code block %0d: word 1 %08h, model %08h", r, {
                 mem[cba+16*r+7], mem[cba+16*r+6], mem[cba+16*r+5], mem[cba+16*r+4]}, {
                 expected[cba+16*r+7], expected[cba+16*r+6], expected[cba+16*r+5],
                 expected[cba+16*r+4]});
      end
      check(result.id == job_id_t'((n + 1) % Slots), $sformatf(
            "job %0d: result for slot %0d", n, result.id));
      if (n == 0 && fault_job) begin
        if (kill_after >= 0) begin
          check(result.status == 8'(StAborted), $sformatf("killed job has status %0d", result.status
                ));
        end else begin
          check(result.status == 8'(StSlvErr), $sformatf(
                "job with an AXI error has status %0d", result.status));
        end
        err_lo = -1;
        err_hi = -1;
      end else begin
        check(result.status == w1[7:0], $sformatf("status %0d, model %0d", result.status, w1[7:0]));
        check(result.tb_crc_ok == w1[24], "TB_CRC_OK differs from the model");
        check(result.cb_crc_all == w1[25], "CB_CRC_ALL differs from the model");
        check(result.harq_incomplete == w1[26], "HARQ_INCOMPLETE differs from the model");
        check(result.cb_done == w2[31:16], $sformatf(
              "CB_DONE %0d, model %0d", result.cb_done, w2[31:16]));
        check(result.total_iterations == w3[15:0], $sformatf(
              "ITERATIONS %0d, model %0d", result.total_iterations, w3[15:0]));
        check(result.max_iterations == w3[23:16], $sformatf(
              "MAX_ITERATIONS %0d, model %0d", result.max_iterations, w3[23:16]));
        check(result.syndrome_weight == w4, $sformatf(
              "SYNDROME_WEIGHT %0d, model %0d", result.syndrome_weight, w4));
        check_memory(n, v);
      end
      written.delete();

      // per-job loader wait
      if (serial) begin
        $display("sweep %s: loader wait %0d cycles after the first code block (%0d before it),",
                 variant_name[v], job_wait, warmup_wait, " rate recovery up to %0d,", rr_most,
                 " pass up to %0d, hand-over up to %0d,", pass_most, handover_most,
                 " decoder period at least %0d,", period_least, " margin %s",
                 least_margin(decoded_blocks));
        show_block_times(timed_blocks > decoded_blocks ? timed_blocks : decoded_blocks);
        // A wait over the limit is counted and fails the run at its end, so that one run
        // reports every point of the sweep under both simulators.
        check(warmup_wait >= warmup_min, $sformatf(
              "%s: loader wait %0d cycles for the first code block, at least %0d expected",
              variant_name[v], warmup_wait, warmup_min));
        if (loader_wait_max >= 0 && job_wait > loader_wait_max) begin
          over_limit++;
          errors++;
          $display("over the limit: %s waited %0d cycles after the first code block, limit %0d",
                   variant_name[v], job_wait, loader_wait_max);
        end
      end
      checked_jobs = n + 1;
    end

    // nothing may move after the last result
    repeat (200) @(posedge clk);
    check(written.size() == 0, "writes after the last result");
    if (!serial) begin
      $display("landing: %0d blocks checked, %0d read-backs", landed_blocks, landing_reads);
      $display("loader wait: %0d cycles for the first code block, %0d after its decode started",
               warmup_wait, loader_wait);
      $display("loader times: rate recovery up to %0d cycles, pass up to %0d,", rr_most,
               pass_most, " hand-over up to %0d, decoder period at least %0d,", handover_most,
               period_least, " margin %s", least_margin(decoded_blocks));
      show_block_times(timed_blocks > decoded_blocks ? timed_blocks : decoded_blocks);
      if (loader_wait_max >= 0) begin
        check(warmup_wait >= warmup_min, $sformatf(
              "loader wait %0d cycles for the first code block, at least %0d expected",
              warmup_wait,
              warmup_min
              ));
        check(loader_wait <= loader_wait_max, $sformatf(
              "loader wait %0d cycles after the first code block, limit %0d",
              loader_wait,
              loader_wait_max
              ));
      end
    end
  endtask

  int results_seen = 0;

  // LOADER WAIT
  // The first code block waits for its landing with nothing to decode meanwhile. Its count is
  // kept and the counter is cleared when its decode starts, so that the rest is measured alone.
  // The test arms this for the first block of a run, or of every job with +sweep.
  int unsigned warmup_wait = 0;
  int loader_arms = 0;
  int loader_armed = 0;

  always @(posedge clk) begin
    loader_wait_clear <= 1'b0;
    if (rst_n && loader_armed != loader_arms && u_dut.core_cb_start) begin
      warmup_wait       <= loader_wait;
      loader_armed      <= loader_arms;
      loader_wait_clear <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      if (results_seen - results_base == jobs) $error("result beyond the jobs started");
      results_seen <= results_seen + 1;
    end
  end

  // LANDING IMAGE PER CODE BLOCK
  // Rows written by rate recovery are kept here and compared with the model's landing image
  // when the block is committed. Read-backs of accumulated rows are counted.
  import "DPI-C" function int abj_model_ldpc_rate_recover_dpi(
    input int bg,
    input int z,
    input int kprime,
    input int ncb,
    input int rv,
    input int qm,
    input int e,
    input byte in_llr[131072],
    output byte llr[26112]
  );
  import "DPI-C" function int abj_model_ldpc_landing_dpi(
    input  int  bg,
    input  int  z,
    input  byte llr [26112],
    output byte rows[33792]
  );

  localparam int LandRows = 264;

  logic [127:0][5:0] landing           [LandRows];
  int                landing_reads = 0;
  int                landed_blocks = 0;
  int                cb_index = 0;

  function automatic int unsigned cb_e(int v, int r);
    longint a = cb_addr[v] + 16 * longint'(r);
    return {mem[a+3], mem[a+2], mem[a+1], mem[a]};
  endfunction

  job_id_t landing_job = '0;

  function automatic byte unsigned mem_byte(longint a);
    return mem.exists(a) ? mem[a] : 8'hA5;
  endfunction

  // A combining block lands sat6(stored + new) at every position below Ncb but filler, which
  // stays +31. The stored values are those in memory now, written by an earlier job.
  function automatic void combine_stored(ldpc_desc_t d, int r, ref byte llr[26112]);
    int z = int'(d.z);
    int k = (d.ctrl.bg2 ? 10 : 22) * z;
    int ncb = d.ncb != 0 ? int'(d.ncb) : (d.ctrl.bg2 ? 50 : 66) * z;
    longint stride = longint'(((6 * ncb + 7) / 8 + 31) / 32 * 32);
    longint base = longint'(d.harq_rd_addr) + longint'(r) * stride;
    for (int p = 0; p < ncb; p++) begin
      int stored = 0;
      int sum;
      if (p >= int'(d.kprime) - 2 * z && p < k - 2 * z) continue;
      for (int t = 0; t < 6; t++) begin
        int position = 6 * p + t;
        int offset = position / 8;
        byte unsigned value = mem_byte(base + longint'(offset));
        if (value[position%8]) stored |= 1 << t;
      end
      if (stored >= 32) stored -= 64;
      sum = stored + int'(llr[2*z+p]);
      llr[2*z+p] = byte'(sum > 31 ? 31 : (sum < -31 ? -31 : sum));
    end
  endfunction

  task automatic check_landing();
    byte in_llr[131072];
    byte llr[26112];
    byte rows[33792];
    int e;
    int count;
    int landed_rows;
    int bad = 0;
    ldpc_desc_t d;
    int v;
    v = variant(job_of_slot(u_dut.u_ctrl.load_job));
    d = ldpc_desc_t'(job[v].desc);
    if (u_dut.u_ctrl.load_job != landing_job) begin
      landing_job = u_dut.u_ctrl.load_job;
      cb_index    = 0;
      llr_addr    = in_addr[v];
    end
    while (cb_e(
        v, cb_index
    ) == 0) begin
      cb_index++;
    end
    e = int'(cb_e(v, cb_index));
    for (int i = 0; i < e; i++) in_llr[i] = byte'(mem[llr_addr+longint'(i)]);
    if (abj_model_ldpc_rate_recover_dpi(
            d.ctrl.bg2 ? 2 : 1,
            int'(d.z),
            int'(d.kprime),
            int'(d.ncb),
            int'(d.ctrl.rv),
            int'(d.ctrl.qm),
            e,
            in_llr,
            llr
        ) != 0)
      $fatal(1, "model refused the rate recovery of code block %0d", cb_index);
    if (d.ctrl.harq == 2'(HarqCombine)) combine_stored(d, cb_index, llr);
    count = abj_model_ldpc_landing_dpi(d.ctrl.bg2 ? 2 : 1, int'(d.z), llr, rows);
    // Rows past the landed columns are never written, because the decoder fills those columns
    // with zeros itself, so they are left out.
    landed_rows = int'(u_dut.u_ctrl.u_land.u_load.landed_q) *
        int'(u_dut.u_ctrl.u_land.u_load.chunks_q);
    check(landed_rows <= count, $sformatf(
          "code block %0d: %0d landed rows, the model has %0d", cb_index, landed_rows, count));
    for (int r = 0; r < landed_rows && r < count; r++) begin
      for (int i = 0; i < 128; i++) begin
        if ($isunknown(landing[r][i]) || byte'($signed(landing[r][i])) != rows[128*r+i]) bad++;
      end
    end
    check(bad == 0, $sformatf(
          "code block %0d: %0d landing values differ from the model", cb_index, bad));
    llr_addr += longint'(e);
    cb_index++;
    landed_blocks++;
  endtask

  always @(posedge clk) begin
    if (rst_n && u_dut.core_land_we) landing[u_dut.core_land_addr] <= u_dut.core_land_wdata;
    if (rst_n && u_dut.core_land_re) landing_reads <= landing_reads + 1;
    if (rst_n && u_dut.core_land_commit) check_landing();
  end

  // LOADER TIMES
  // Rate recovery runs from the loader's commit wait to the last row of rate recovery, the pass
  // from there to the combiner's done (none with HARQ off), the hand-over from the record to the
  // next landing start, and the decoder period from one decode start to the next. The margin of
  // a block runs from the arrival of its record at the decoder side to the first cycle that side
  // is free to take it, so a negative margin is the wait of that block. Each is kept per block
  // of the job, and the largest (the least for the period and the margin) over the blocks after
  // the first is reported. A combining block with E = 0 has no rate recovery, so all of its
  // commit time counts as pass.
  localparam int TimedBlocks = 256;

  longint rr_start = -1;
  longint rr_end = -1;
  longint push_cycle = -1;
  longint record_cycle = -1;
  longint rr_most = 0;
  longint pass_most = 0;
  longint handover_most = 0;
  longint period_least = -1;
  int     timed_blocks = 0;
  int     decoded_blocks = 0;
  longint block_rr[TimedBlocks];
  longint block_pass[TimedBlocks];
  longint block_handover[TimedBlocks];
  longint block_period[TimedBlocks];
  longint block_record[TimedBlocks];
  longint block_free[TimedBlocks];
  longint block_wait[TimedBlocks];
  logic   decoder_free;
  logic   record_arrived;
  logic   other_taken;  // a skip or end record, after which the decoder side is free again

  assign decoder_free = u_dut.u_ctrl.u_seq.state_q.name() == "SqRecord" &&
      !u_dut.u_ctrl.u_seq.op_busy_i && !u_dut.u_ctrl.u_seq.core_cb_busy_i;
  assign record_arrived = u_dut.u_ctrl.u_seq.rec_valid_i && !u_dut.u_ctrl.u_seq.rec_skip_i &&
      !u_dut.u_ctrl.u_seq.rec_end_i;
  assign other_taken = u_dut.u_ctrl.u_seq.rec_valid_i && u_dut.u_ctrl.u_seq.rec_ready_o &&
      (u_dut.u_ctrl.u_seq.rec_skip_i || u_dut.u_ctrl.u_seq.rec_end_i);

  function automatic void reset_times();
    rr_start       = -1;
    rr_end         = -1;
    push_cycle     = -1;
    record_cycle   = -1;
    rr_most        = 0;
    pass_most      = 0;
    handover_most  = 0;
    period_least   = -1;
    timed_blocks   = 0;
    decoded_blocks = 0;
    foreach (block_rr[b]) begin
      block_rr[b]       = -1;
      block_pass[b]     = -1;
      block_handover[b] = -1;
      block_period[b]   = -1;
      block_record[b]   = -1;
      block_free[b]     = -1;
      block_wait[b]     = 0;
    end
  endfunction

  function automatic string block_time(longint value);
    return value < 0 ? "-" : $sformatf("%0d", value);
  endfunction

  function automatic string block_margin(int b);
    if (block_record[b] < 0 || block_free[b] < 0) return "-";
    return $sformatf("%0d", block_free[b] - block_record[b]);
  endfunction

  // The first block of a job has no margin, because its record and decode only wait for each
  // other.
  function automatic string least_margin(int blocks);
    longint least = 0;
    bit seen = 1'b0;
    for (int b = 1; b < blocks && b < TimedBlocks; b++) begin
      if (block_record[b] < 0 || block_free[b] < 0) continue;
      if (!seen || block_free[b] - block_record[b] < least) least = block_free[b] - block_record[b];
      seen = 1'b1;
    end
    return seen ? $sformatf("%0d", least) : "-";
  endfunction

  function automatic void show_block_times(int blocks);
    for (int b = 0; b < blocks && b < TimedBlocks; b++) begin
      $display("  block %0d times: loader wait %0d, margin %s, rate recovery %s, pass %s,", b,
               block_wait[b], block_margin(b), block_time(block_rr[b]), block_time(block_pass[b]
               ), " hand-over %s, decoder period %s", block_time(block_handover[b]),
               block_time(block_period[b]));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.u_ctrl.u_land.u_load.state_q != $past(u_dut.u_ctrl.u_land.u_load.state_q))
    begin
      if (u_dut.u_ctrl.u_land.u_load.state_q.name() == "LdLand") begin
        if (push_cycle >= 0) begin
          if (timed_blocks < TimedBlocks) block_handover[timed_blocks] = cycle - push_cycle;
          if (cycle - push_cycle > handover_most) handover_most = cycle - push_cycle;
        end
      end
      if (u_dut.u_ctrl.u_land.u_load.state_q.name() == "LdCommit") begin
        rr_start = cycle;
        rr_end   = -1;
      end
      if (u_dut.u_ctrl.u_land.u_load.state_q.name() == "LdPush" && rr_start >= 0) begin
        automatic longint rr = rr_end >= 0 ? rr_end - rr_start : 0;
        automatic longint pass = cycle - rr_start - rr;
        if (timed_blocks < TimedBlocks) begin
          block_rr[timed_blocks]   = rr;
          block_pass[timed_blocks] = pass;
        end
        if (timed_blocks > 0) begin
          if (rr > rr_most) rr_most = rr;
          if (pass > pass_most) pass_most = pass;
        end
        push_cycle = cycle;
        timed_blocks++;
      end
    end
    if (rst_n && u_dut.u_ctrl.u_land.u_load.rr_done_i) rr_end = cycle + 1;

    // decoder side
    if (rst_n && decoded_blocks < TimedBlocks) begin
      if (u_dut.u_ctrl.rec_wait) block_wait[decoded_blocks]++;
      if (decoder_free && block_free[decoded_blocks] < 0) block_free[decoded_blocks] = cycle;
      if (record_arrived && block_record[decoded_blocks] < 0) block_record[decoded_blocks] = cycle;
      if (other_taken) block_free[decoded_blocks] = -1;
    end
    if (rst_n && u_dut.u_ctrl.u_seq.state_q != $past(u_dut.u_ctrl.u_seq.state_q) &&
        u_dut.u_ctrl.u_seq.state_q.name() == "SqDecode") begin
      if (record_cycle >= 0) begin
        if (decoded_blocks < TimedBlocks) block_period[decoded_blocks] = cycle - record_cycle;
        if (period_least < 0 || cycle - record_cycle < period_least)
          period_least = cycle - record_cycle;
      end
      record_cycle = cycle;
      decoded_blocks++;
    end
  end

  // TRACE
  bit trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_dut.u_ctrl.start_fire) $display("%0d: job in slot %0d taken", cycle, start_job.id);

      if (u_dut.u_ctrl.u_land.u_load.state_q != $past(u_dut.u_ctrl.u_land.u_load.state_q))
        $display("%0d: loader %s", cycle, u_dut.u_ctrl.u_land.u_load.state_q.name());
      if (u_dut.u_ctrl.u_seq.state_q != $past(u_dut.u_ctrl.u_seq.state_q))
        $display("%0d: decoder side %s", cycle, u_dut.u_ctrl.u_seq.state_q.name());
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle - group_start > Watchdog) begin
      $display("loader %s, decoder side %s, output pass %s, landing empty %0d",
               u_dut.u_ctrl.u_land.u_load.state_q.name(), u_dut.u_ctrl.u_seq.state_q.name(),
               u_dut.u_ctrl.u_outpass.state_q.name(), u_dut.core_land_empty);
      $fatal(1, "watchdog: no result after %0d cycles", cycle - group_start);
    end
  end

endmodule
