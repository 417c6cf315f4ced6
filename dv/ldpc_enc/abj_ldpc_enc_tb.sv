// Testbench arithmetic mixes 32-bit counters with 64-bit addresses on purpose.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module abj_ldpc_enc_tb;
  import abj_pkg::*;
  import abj_enc_pkg::*;
  import abj_dma_tb_pkg::*;

  localparam int Slots = AbjDefaultCfg.JobSlots;
  localparam longint TableBg1 = 64'h0001_0000;
  localparam longint TableBg2 = 64'h0002_0000;
  localparam int ErrNone = 0;
  localparam int ErrIn = 1;
  localparam int ErrOut = 2;
  localparam int ErrTable = 3;
  localparam int PerfBudget = 842;  // cycles per code block at BG1, Z = 384, rate 1/3

  // REFERENCE MODEL
  localparam int ModelPayload = 8448;
  localparam int ModelTable = 10144;
  localparam int ModelOut = 32768;

  import "DPI-C" function int abj_model_enc_job_dpi(
    input  byte desc      [          64],
    input  byte payload   [ModelPayload],
    input  byte code_table[  ModelTable],
    input  int  table_len,
    output byte out       [    ModelOut]
  );

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint watchdog = 3_000_000;

  always #5ns clk = ~clk;

  always @(posedge clk) begin
    abj_dma_tb_pkg::cycle++;
    if (abj_dma_tb_pkg::cycle > watchdog) begin
      $display("entries valid %b head %0d setup %b table %b intake %b seq %b wr %b open %0d %0d",
               u_dut.valid_q, u_dut.head_q, u_dut.setup_done_q, u_dut.table_done_q,
               u_dut.intake_done_q, u_dut.seq_done_q, u_dut.wr_done_q, u_dut.open_q[0],
               u_dut.open_q[1]);
      $display("intake %s block %0d, table %s, sequence %s block %0d, writer %s, banks %b",
               u_dut.u_intake.state_q.name(), u_dut.u_intake.block_q, u_dut.u_table.state_q.name(),
               u_dut.seq_q.name(), u_dut.block_q, u_dut.u_out.state_q.name(), u_dut.bank_full_q);
      $fatal(1, "FAIL watchdog at cycle %0d", watchdog);
    end
  end

  // DMA CLIENTS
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

  for (genvar c = 0; c < DmaClients; c++) begin : gen_idle
    if (c != DmaEncIn) begin : gen_rd
      assign rd_req_valid[c] = 1'b0;
      assign rd_req[c]       = '0;
      assign rd_ready[c]     = 1'b1;
    end
    if (c != DmaEncOut) begin : gen_wr
      assign wr_req_valid[c] = 1'b0;
      assign wr_req[c]       = '0;
      assign wr_valid[c]     = 1'b0;
      assign wr[c]           = '0;
      assign wr_rsp_ready[c] = 1'b1;
    end
  end

  // DESIGN
  logic                    start_valid = 1'b0;
  logic                    start_ready;
  job_t                    start_job;
  logic                    result_valid;
  job_result_t             result;
  logic        [Slots-1:0] job_kill = '0;
  axi_addr_t   [      1:0] table_addr;

  assign table_addr = {axi_addr_t'(TableBg2), axi_addr_t'(TableBg1)};

  abj_ldpc_enc u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_valid_i  (start_valid),
      .start_ready_o  (start_ready),
      .start_i        (start_job),
      .result_valid_o (result_valid),
      .result_o       (result),
      .job_kill_i     (job_kill),
      .table_addr_i   (table_addr),
      .in_req_valid_o (rd_req_valid[DmaEncIn]),
      .in_req_ready_i (rd_req_ready[DmaEncIn]),
      .in_req_o       (rd_req[DmaEncIn]),
      .in_valid_i     (rd_valid[DmaEncIn]),
      .in_ready_o     (rd_ready[DmaEncIn]),
      .in_i           (rd[DmaEncIn]),
      .out_req_valid_o(wr_req_valid[DmaEncOut]),
      .out_req_ready_i(wr_req_ready[DmaEncOut]),
      .out_req_o      (wr_req[DmaEncOut]),
      .out_valid_o    (wr_valid[DmaEncOut]),
      .out_ready_i    (wr_ready[DmaEncOut]),
      .out_o          (wr[DmaEncOut]),
      .out_rsp_valid_i(wr_rsp_valid[DmaEncOut]),
      .out_rsp_ready_o(wr_rsp_ready[DmaEncOut]),
      .out_rsp_i      (wr_rsp[DmaEncOut])
  );

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  axi_rsp_t mem_rsp;
  axi_data_t junk = '0;

  // AXI leaves the data of a failing read beat undefined, so such beats carry random bits, held
  // while the beat waits.
  always @(posedge clk) begin
    if (!mem_rsp.r_valid || axi_req.r_ready) begin
      for (int w = 0; w < $bits(axi_data_t) / 32; w++) junk[32*w+:32] <= $urandom;
    end
  end

  always_comb begin
    axi_rsp = mem_rsp;
    if (mem_rsp.r_valid && mem_rsp.r.resp[1]) axi_rsp.r.data = junk;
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

  abj_dma_mem #(
      .WriteIds(16'h0AF0)
  ) u_axi_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (mem_rsp)
  );

  // JOBS
  typedef struct {
    int     bg;
    int     z;
    int     kprime;
    int     ncb;
    int     num_cb;
    int     rv;
    int     qm;
    int     crc16;
    int     e0;
    int     e1;
    int     e_switch;
    longint in_addr;
    longint out_addr;
    int     a_bytes;
    int     g_bits;
    int     kill;      // cycles from start to kill, -1 for none
    int     err;       // fault kind
    longint err_addr;  // first bus beat that answers err_resp
    int     err_resp;
    int     err_span;  // bus beats that answer err_resp
    int     slot;
  } job_rec_t;

  job_rec_t     jobs             [$];
  byte unsigned want_bytes       [longint unsigned];
  string        block_bits       [int]              [int];  // code-block bits in hex, [job][block]
  int           errors = 0;
  int           results_seen = 0;
  string        test_name;
  string        case_dir;
  bit           serial = 1'b0;
  int           inflight = Slots;

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("FAIL %s", what);
    end
  endfunction

  function automatic int hex_nibble(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    return c - "A" + 10;
  endfunction

  function automatic byte unsigned hex_byte(string s, int i);
    return byte'(16 * hex_nibble(s[2*i]) + hex_nibble(s[2*i+1]));
  endfunction

  task automatic load_cases();
    int       fd;
    int       n;
    string    line;
    string    data;
    longint   addr;
    int       job;
    int       block;
    job_rec_t j;
    fd = $fopen({case_dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL no jobs in %s", case_dir);
    while ($fgets(
        line, fd
    )) begin
      n = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d %h %h %d %d %d %d %h %d %d",
          job,
          j.bg,
          j.z,
          j.kprime,
          j.ncb,
          j.num_cb,
          j.rv,
          j.qm,
          j.crc16,
          j.e0,
          j.e1,
          j.e_switch,
          j.in_addr,
          j.out_addr,
          j.a_bytes,
          j.g_bits,
          j.kill,
          j.err,
          j.err_addr,
          j.err_resp,
          j.err_span
      );
      if (n != 21) $fatal(1, "FAIL job line not read: %s", line);
      j.slot = job % Slots;
      jobs.push_back(j);
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/mem.txt"}, "r");
    while ($fscanf(
        fd, "%h %s", addr, data
    ) == 2) begin
      for (int i = 0; i < data.len() / 2; i++) mem[addr+i] = hex_byte(data, i);
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/expect.txt"}, "r");
    while ($fscanf(
        fd, "%h %s", addr, data
    ) == 2) begin
      for (int i = 0; i < data.len() / 2; i++) want_bytes[addr+i] = hex_byte(data, i);
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/blocks.txt"}, "r");
    while ($fscanf(fd, "%d %d %s", job, block, data) == 3) block_bits[job][block] = data;
    $fclose(fd);
    for (int i = 0; i < jobs.size(); i++) run_model(i);
    for (int i = 0; i < jobs.size(); i++) begin
      if (jobs[i].err == ErrIn || jobs[i].err == ErrOut) mark_error(i);
    end
  endtask

  // The codeword of each job comes from the C model. The case files carry a second one from
  // py3gpp, and the two must agree before the design is compared with them.
  byte unsigned model_bytes        [int][$];
  int           model_disagree = 0;

  function automatic void run_model(int n);
    byte    desc      [          64];
    byte    payload   [ModelPayload];
    byte    image     [  ModelTable];
    byte    out       [    ModelOut];
    job_t   job;
    int     status;
    int     bytes;
    int     table_len;
    longint base;
    job       = job_word(n);
    table_len = (jobs[n].bg == 1) ? 32 + 8 * 4 * Bg1Edges : 32 + 8 * 4 * Bg2Edges;
    base      = (jobs[n].bg == 1) ? TableBg1 : TableBg2;
    bytes     = out_bytes(jobs[n]);
    for (int i = 0; i < 64; i++) desc[i] = job.desc[8*i+:8];
    for (int i = 0; i < ModelPayload; i++)
    payload[i] = (i < jobs[n].a_bytes) ? mem_read(jobs[n].in_addr + i) : 8'h00;
    for (int i = 0; i < ModelTable; i++) image[i] = (i < table_len) ? mem_read(base + i) : 8'h00;
    if (jobs[n].a_bytes > ModelPayload || bytes > ModelOut) begin
      check(1'b0, $sformatf(
            "job %0d exceeds the model arrays (%0d payload, %0d codeword bytes)",
            n,
            jobs[n].a_bytes,
            bytes
            ));
      return;
    end
    status = abj_model_enc_job_dpi(desc, payload, image, table_len, out);
    check(status == int'(StOk), $sformatf("model refused job %0d (%0d)", n, status));
    for (int b = 0; b < bytes; b++) begin
      model_bytes[n].push_back(byte'(out[b]));
      if (byte'(out[b]) != want_bytes[jobs[n].out_addr+b]) begin
        if (model_disagree < 4) begin
          check(1'b0, $sformatf(
                "job %0d codeword byte %0d: model %02x, py3gpp %02x",
                n,
                b,
                byte'(out[b]),
                want_bytes[jobs[n].out_addr+b]
                ));
        end
        model_disagree++;
      end
    end
  endfunction

  function automatic job_t job_word(int n);
    enc_desc_t d;
    job_t      job;
    job_rec_t  j;
    j               = jobs[n];
    d               = '0;
    d.ctrl.opcode   = 8'(OpLdpcEnc);
    d.ctrl.bg2      = 1'(j.bg - 1);
    d.ctrl.rv       = 2'(j.rv);
    d.ctrl.qm       = 4'(j.qm);
    d.ctrl.tb_crc16 = 1'(j.crc16);
    // Reserved fields of the decoder carry noise that the encoder must ignore.
    d.ctrl.harq     = 2'($urandom_range(3));
    d.ctrl.maxit    = 5'($urandom_range(31));
    d.reserved3     = 8'($urandom_range(255));
    d.tag           = 32'h5e00_0000 + 32'(n);
    d.z             = 9'(j.z);
    d.kprime        = 14'(j.kprime);
    d.ncb           = 16'(j.ncb);
    d.num_cb        = 8'(j.num_cb);
    d.in_addr       = 64'(j.in_addr);
    d.out_addr      = 64'(j.out_addr);
    d.e0            = 24'(j.e0);
    d.e1            = 24'(j.e1);
    d.e_switch      = 8'(j.e_switch);
    job.id          = job_id_t'(j.slot);
    job.queue_id    = 2'(n % 4);
    job.index       = 16'(n);
    job.desc        = desc_raw_t'(d);
    return job;
  endfunction

  // SUBMISSION
  // The start port is driven from a clocked block, so that the handshake is sampled at the
  // edge where the design samples it.
  int presented = 0;
  bit submit_on = 1'b0;

  function automatic void mark_error(int n);
    for (int b = 0; b < jobs[n].err_span; b++) begin
      err_beats[(jobs[n].err_addr>>5)+b] = 2'(jobs[n].err_resp);
    end
  endfunction

  task automatic watch(int n);
    if (jobs[n].err == ErrTable) mark_error(n);
    if (jobs[n].kill >= 0) begin
      fork
        automatic int index = n;
        begin
          repeat (jobs[index].kill) @(posedge clk);
          if (results_seen <= index) begin
            // The front end holds the kill from the stop until the result.
            job_kill[jobs[index].slot] <= 1'b1;
            while (results_seen <= index) @(posedge clk);
            job_kill[jobs[index].slot] <= 1'b0;
          end
        end
      join_none
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && submit_on) begin
      if (start_valid && start_ready) begin
        watch(presented - 1);
        start_valid <= 1'b0;
      end
      if ((!start_valid || start_ready) && presented < jobs.size() &&
          presented - results_seen < (serial ? 1 : inflight)) begin
        start_job   <= job_word(presented);
        start_valid <= 1'b1;
        presented++;
      end
    end
  end

  // RESULTS
  function automatic int out_bytes(job_rec_t j);
    return (j.g_bits + 7) / 8;
  endfunction

  int dump_fd = 0;

  function automatic void check_bytes(int n, job_rec_t j);
    int bytes;
    int bad;
    bytes = out_bytes(j);
    bad   = 0;
    if (dump_fd != 0) begin
      $fwrite(dump_fd, "%0d ", n);
      for (int b = 0; b < bytes; b++) $fwrite(dump_fd, "%02x", mem_read(j.out_addr + b));
      $fwrite(dump_fd, "\n");
    end
    for (int b = 0; b < bytes; b++) begin
      byte unsigned seen;
      seen = mem.exists(j.out_addr + b) ? mem[j.out_addr+b] : 8'hxx;
      if (!mem.exists(j.out_addr + b) || seen != model_bytes[n][b]) begin
        if (bad < 4) begin
          check(1'b0, $sformatf(
                "job %0d codeword byte %0d of %0d: %02x, model %02x",
                n,
                b,
                bytes,
                seen,
                model_bytes[n][b]
                ));
        end
        bad++;
      end
    end
    if (bad > 4) check(1'b0, $sformatf("job %0d: %0d codeword bytes differ", n, bad));
    check(!mem.exists(j.out_addr - 1) && !mem.exists(j.out_addr + bytes), $sformatf(
          "job %0d wrote outside its %0d codeword bytes", n, bytes));
  endfunction

  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      job_rec_t j;
      int       n;
      n = results_seen;
      if (n >= jobs.size()) begin
        check(1'b0, "result beyond the jobs started");
      end else begin
        j = jobs[n];
        check(result.id == job_id_t'(j.slot), $sformatf("job %0d result for slot %0d", n, result.id
              ));
        if (j.kill >= 0 && job_kill[j.slot]) begin
          check(result.status inside {StOk, StAborted}, $sformatf(
                "killed job %0d status %0d", n, result.status));
          $display("job %0d killed after %0d cycles: status %0d", n, j.kill, result.status);
        end else if (j.err != ErrNone) begin
          check(
              result.status == ((j.err_resp == 3) ? StDecErr : StSlvErr), $sformatf(
              "job %0d fault %0d status %0d, AXI response %0d", n, j.err, result.status, j.err_resp
              ));
          check(result.cb_done == '0, $sformatf("job %0d failed with CB_DONE %0d", n, result.cb_done
                ));
          $display("job %0d fault %0d at %h: status %0d", n, j.err, j.err_addr, result.status);
          if (j.err == ErrTable) begin
            for (int b = 0; b < j.err_span; b++) err_beats.delete((j.err_addr >> 5) + b);
          end
        end else begin
          check(result.status == StOk, $sformatf("job %0d status %0d", n, result.status));
          check(result.cb_done == 16'(j.num_cb), $sformatf(
                "job %0d CB_DONE %0d of %0d", n, result.cb_done, j.num_cb));
          check(result.decode_cycles > 0, $sformatf("job %0d with no cycles", n));
          check(
              !result.tb_crc_ok && !result.cb_crc_all && !result.harq_incomplete &&
                result.total_iterations == '0 && result.max_iterations == '0 &&
                result.syndrome_weight == '0 && result.hazard_stalls == '0 &&
                result.bank_stalls == '0,
              $sformatf("job %0d nonzero unused result fields", n));
          check_bytes(n, j);
          $display(
              "job %0d BG%0d Z %0d K' %0d C %0d rv %0d Qm %0d Ncb %0d E %0d/%0d from %0d, G %0d: %0d cycles",
              n, j.bg, j.z, j.kprime, j.num_cb, j.rv, j.qm, j.ncb, j.e0, j.e1, j.e_switch,
              j.g_bits, result.decode_cycles);
        end
      end
      results_seen++;
    end
  end

  // STORE MONITOR
  // Every systematic row written, and every edge row written before the kill of its job, is
  // compared with the code-block bits of the case and with the edge list of the registered table.
  int sys_rows_checked = 0;
  int edge_rows_checked = 0;
  int edge_rows_skipped = 0;  // rows written after the kill of their job

  // Job of a slot among those started and not reported
  function automatic int job_of_slot(job_id_t slot);
    for (int i = results_seen; i < presented; i++) begin
      if (jobs[i].slot == int'(slot)) return i;
    end
    return -1;
  endfunction

  function automatic bit block_bit(int n, int block, int pos);
    string s;
    byte unsigned b;
    if (pos >= jobs[n].kprime) return 1'b0;
    s = block_bits[n][block];
    b = hex_byte(s, pos / 8);
    return b[7-pos%8];
  endfunction

  function automatic logic [EdgeRecBits-1:0] edge_record(int n, int index);
    int               edges;
    int               set;
    int               a;
    longint           base;
    logic      [31:0] word;
    logic      [31:0] next;
    edge_rec_t        rec;
    edges = (jobs[n].bg == 1) ? Bg1Edges : Bg2Edges;
    a = jobs[n].z;
    set = 0;
    while (a % 2 == 0) a /= 2;
    set  = (a - 1) / 2;
    base = (jobs[n].bg == 1 ? TableBg1 : TableBg2) + 32 + 4 * edges * set;
    for (int k = 0; k < 4; k++) word[8*k+:8] = mem[base+4*index+k];
    next = '1;
    if (index + 1 < edges) for (int k = 0; k < 4; k++) next[8*k+:8] = mem[base+4*index+4+k];
    rec.row_end = index + 1 == edges || next[29:24] != word[29:24];
    rec.col     = word[22:16];
    rec.shift   = 9'(int'(word[8:0]) % jobs[n].z);
    return rec;
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.store_we && u_dut.intake_wr_valid && u_dut.intake_wr_ready) begin
      int n;
      int block;
      int col;
      n     = job_of_slot(u_dut.u_intake.job_q);
      block = int'(u_dut.u_intake.block_q);
      col   = int'(u_dut.intake_wr_addr) % SysRows;
      if (n >= 0 && block_bits.exists(n) && block_bits[n].exists(block)) begin
        for (int k = 0; k < StoreBits; k++) begin
          bit want;
          want = (k < jobs[n].z) ? block_bit(n, block, col * jobs[n].z + k) : 1'b0;
          if (u_dut.intake_wr_data[k] !== want) begin
            check(1'b0, $sformatf(
                  "job %0d block %0d column %0d bit %0d: %0b, expected %0b",
                  n,
                  block,
                  col,
                  k,
                  u_dut.intake_wr_data[k],
                  want
                  ));
            break;
          end
        end
        sys_rows_checked++;
      end else begin
        check(1'b0, $sformatf(
              "systematic row of an unknown job or block (slot %0d, block %0d)",
              u_dut.u_intake.job_q,
              block
              ));
      end
    end
    if (rst_n && u_dut.store_we && u_dut.table_wr_valid && u_dut.table_wr_ready) begin
      int n;
      int row;
      int edges;
      n     = job_of_slot(u_dut.u_table.job_q);
      row   = int'(u_dut.table_wr_addr) - EdgeBase;
      edges = (n >= 0 && jobs[n].bg == 1) ? Bg1Edges : Bg2Edges;
      // A stopped reader may still write the row it was filling, with slots of the row before.
      // Such a row is never read, so rows written after the job's kill are not compared.
      if (n < 0) begin
        check(1'b0, "edge row of an unknown job");
      end else if (job_kill[jobs[n].slot]) begin
        edge_rows_skipped++;
      end else begin
        for (int i = 0; i < EdgesPerRow; i++) begin
          logic [EdgeRecBits-1:0] want;
          want = (row * EdgesPerRow + i < edges) ? edge_record(n, row * EdgesPerRow + i) : '0;
          if (u_dut.table_wr_data[i*EdgeRecBits+:EdgeRecBits] !== want) begin
            check(1'b0, $sformatf(
                  "job %0d edge row %0d record %0d: %h, expected %h",
                  n,
                  row,
                  i,
                  u_dut.table_wr_data[i*EdgeRecBits+:EdgeRecBits],
                  want
                  ));
            break;
          end
        end
        edge_rows_checked++;
      end
    end
  end

  // BLOCK RATE
  // The cycles between the starts of rate matching of consecutive code blocks of one job
  int     rm_blocks = 0;
  longint rm_last = 0;
  int     rm_steady_max = 0;
  longint rm_steady_sum = 0;
  int     rm_steady_count = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.rm_start) begin
      // The first two blocks of a job fill the pipeline.
      if (u_dut.block_q >= 8'd2) begin
        int gap;
        gap = int'(cycle - rm_last);
        if (gap > rm_steady_max) rm_steady_max = gap;
        rm_steady_sum += gap;
        rm_steady_count++;
      end
      rm_last = cycle;
      rm_blocks++;
    end
  end

  // PHASE LENGTHS
  longint par_begin = 0;
  longint rm_begin = 0;
  longint fill_begin = 0;
  longint table_begin = 0;
  int     par_max = 0;
  int     rm_max = 0;
  int     fill_max = 0;
  int     table_max = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.par_start) par_begin = cycle;
      if (u_dut.par_done && int'(cycle - par_begin) > par_max) par_max = int'(cycle - par_begin);
      if (u_dut.rm_start) rm_begin = cycle;
      if (u_dut.rm_done && int'(cycle - rm_begin) > rm_max) rm_max = int'(cycle - rm_begin);
      if (u_dut.u_intake.state_q == u_dut.u_intake.StBlockCalc) fill_begin = cycle;
      if (u_dut.block_filled && int'(cycle - fill_begin) > fill_max)
        fill_max = int'(cycle - fill_begin);
      if (u_dut.table_start) table_begin = cycle;
      if (u_dut.table_done && int'(cycle - table_begin) > table_max)
        table_max = int'(cycle - table_begin);
    end
  end

  // COVER POINTS
  // Block shapes are sampled as the rate matcher takes a block. A stop counts as a kill when the
  // job has no error status of its own.
  int   job_bits = 0;  // codeword bits of the job ahead of the current block
  logic window_filler;
  logic long_e;
  logic qm6_phase;
  logic kill_stop;

  always_comb begin
    int lo;
    int gap;
    int lap;
    int first;
    lo    = int'(u_dut.blk_q.fill_start < u_dut.blk_q.ncb ? u_dut.blk_q.fill_start : u_dut.blk_q.ncb);
    gap   = int'(u_dut.blk_q.fill_end < u_dut.blk_q.ncb ? u_dut.blk_q.fill_end : u_dut.blk_q.ncb) - lo;
    lap   = int'(u_dut.blk_q.ncb) - gap;
    first = int'(u_dut.blk_q.k0);
    if (first >= lo + gap) first -= gap;
    else if (first >= lo) first = lo;
    if (first == lap) first = 0;
    // The selection steps over the filler when it takes non-filler index lo - 1 and then lo.
    window_filler = gap > 0 && lap > 0 && u_dut.blk_q.e > 1 &&
                    ((lo - 1 - first) % lap + lap) % lap < int'(u_dut.blk_q.e) - 1;
    long_e    = int'(u_dut.blk_q.e) > 2 * int'(u_dut.blk_q.ncb);
    qm6_phase = u_dut.blk_q.qm == 4'd6 && (u_dut.blk_q.first ? 0 : job_bits) % 8 != 0;
    kill_stop = u_dut.seq_stop && u_dut.status_q[u_dut.seq_e] == StOk;
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.rm_start) job_bits <= (u_dut.blk_q.first ? 0 : job_bits) + int'(u_dut.blk_q.e);
  end

  c_filler_in_window: cover property (@(posedge clk) disable iff (!rst_n) u_dut.rm_start && window_filler);
  c_e_above_2ncb: cover property (@(posedge clk) disable iff (!rst_n) u_dut.rm_start && long_e);
  c_qm6_bit_phase: cover property (@(posedge clk) disable iff (!rst_n) u_dut.rm_start && qm6_phase);
  c_kill_intake: cover property (@(posedge clk) disable iff (!rst_n)
                                 u_dut.u_intake.state_q != u_dut.u_intake.StIdle && job_kill[u_dut.u_intake.job_q]);
  c_kill_table: cover property (@(posedge clk) disable iff (!rst_n)
                                u_dut.u_table.state_q != u_dut.u_table.StIdle && job_kill[u_dut.u_table.job_q]);
  c_kill_wait: cover property (@(posedge clk) disable iff (!rst_n) kill_stop && u_dut.seq_q == u_dut.SeqIdle);
  c_kill_load: cover property (@(posedge clk) disable iff (!rst_n) kill_stop && u_dut.seq_q == u_dut.SeqLoad);
  c_kill_parity: cover property (@(posedge clk) disable iff (!rst_n) kill_stop && u_dut.seq_q == u_dut.SeqParity);
  c_kill_rm_wait: cover property (@(posedge clk) disable iff (!rst_n) kill_stop && u_dut.seq_q == u_dut.SeqRmWait);
  c_kill_rm: cover property (@(posedge clk) disable iff (!rst_n) kill_stop && u_dut.seq_q == u_dut.SeqRm);
  c_kill_out: cover property (@(posedge clk) disable iff (!rst_n)
                              u_dut.u_out.state_q == u_dut.u_out.StRun && job_kill[u_dut.u_out.job_q]);

  // SCENARIOS
  initial begin
    bit    perf;
    string line;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("cases=%s", case_dir)) $fatal(1, "FAIL no +cases directory");
    void'($value$plusargs("watchdog=%d", watchdog));
    if ($value$plusargs("dump=%s", line)) dump_fd = $fopen(line, "w");
    perf   = test_name == "perf";
    serial = test_name inside {"axi_error", "axi_error_data"};
    if (perf) begin
      lat_min = 100;
      lat_max = 100;
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      r_valid_pct = 100;
      b_valid_pct = 100;
      interleave = 1'b0;
    end else if (test_name == "behind") begin
      // Memory always ready with a short latency lets the waiting job's intake run ahead.
      lat_min = 2;
      lat_max = 8;
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      r_valid_pct = 100;
      b_valid_pct = 100;
      if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 1_000_000;
    end else if (test_name == "backpressure") begin
      lat_min = 1;
      lat_max = 200;
      ar_ready_pct = 30;
      aw_ready_pct = 30;
      w_ready_pct = 25;
      r_valid_pct = 30;
      b_valid_pct = 20;
    end else begin
      lat_min = 2 + $urandom_range(20);
      lat_max = lat_min + $urandom_range(120);
      ar_ready_pct = 50 + $urandom_range(50);
      aw_ready_pct = 50 + $urandom_range(50);
      w_ready_pct = 50 + $urandom_range(50);
      r_valid_pct = 50 + $urandom_range(50);
      b_valid_pct = 50 + $urandom_range(50);
    end
    $display("memory latency %0d to %0d, ready AR %0d AW %0d W %0d, valid R %0d B %0d", lat_min,
             lat_max, ar_ready_pct, aw_ready_pct, w_ready_pct, r_valid_pct, b_valid_pct);
    load_cases();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    submit_on = 1'b1;
    while (results_seen < jobs.size()) @(posedge clk);
    repeat (20) @(posedge clk);
    check(!result_valid, "result beyond the jobs started");
    check(sys_rows_checked > 0 && edge_rows_checked > 0, $sformatf(
          "store monitor saw %0d systematic and %0d edge rows", sys_rows_checked, edge_rows_checked
          ));
    $display("store rows checked: %0d systematic, %0d edge, %0d edge rows of killed jobs not compared",
             sys_rows_checked, edge_rows_checked, edge_rows_skipped);
    if (rm_steady_count > 0) begin
      $display("code blocks %0d, cycles per block in steady state: max %0d, mean %0d (%0d gaps)",
               rm_blocks, rm_steady_max, int'(rm_steady_sum / rm_steady_count), rm_steady_count);
    end
    $display(
        "longest phases in cycles: parity %0d, rate matching %0d, block intake %0d, edge list %0d",
        par_max, rm_max, fill_max, table_max);
    if (perf) begin
      check(rm_steady_count > 0 && rm_steady_max <= PerfBudget, $sformatf(
            "cycles per code block %0d, budget %0d", rm_steady_max, PerfBudget));
    end
    if (errors == 0) $display("PASS %s: %0d jobs", test_name, jobs.size());
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
