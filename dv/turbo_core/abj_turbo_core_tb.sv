// Testbench arithmetic mixes 32-bit counters with 64-bit addresses on purpose.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module abj_turbo_core_tb;
  import abj_pkg::*;
  import abj_dma_tb_pkg::*;

  localparam int Slots = AbjDefaultCfg.JobSlots;
  localparam int MaxIn = 3 * (TurboMaxK + 4);
  localparam int MaxOut = TurboMaxK / 8;
  localparam int HalfBudget = 80;

  // REFERENCE MODEL
  import "DPI-C" function int abj_model_turbo_decode_dpi(
    input  int  k,
    input  int  f1,
    input  int  f2,
    input  int  ext_scale,
    input  int  stop_crc,
    input  int  maxit,
    input  int  crc_sel,
    input  byte in_bytes  [ MaxIn],
    output byte out_bytes [MaxOut],
    output int  iterations,
    output int  crc_ok
  );
  import "DPI-C" function int abj_model_turbo_encode_dpi(
    input int k,
    input int f1,
    input int f2,
    input byte bits[TurboMaxK],
    output byte streams[MaxIn]
  );
  import "DPI-C" function int abj_model_turbo_crc_attach_dpi(
    input int crc_sel,
    inout byte bits[TurboMaxK],
    input int len
  );
  import "DPI-C" function int abj_model_turbo_qpp_dpi(
    input  int k,
    output int f1,
    output int f2
  );
  import "DPI-C" function int abj_model_turbo_size(input int index);
  import "DPI-C" function chandle abj_model_turbo_dpi_new();
  import "DPI-C" function int abj_model_turbo_dpi_init(
    input chandle h,
    input int k,
    input int f1,
    input int f2,
    input int ext_scale,
    input byte in_bytes[MaxIn]
  );
  import "DPI-C" function int abj_model_turbo_dpi_half(input chandle h);
  import "DPI-C" function int abj_model_turbo_dpi_step(
    input chandle h,
    input int siso,
    input int t,
    output int position,
    output int row,
    output int lane,
    output int ls,
    output int lp,
    output int la,
    output int e,
    output int le,
    output int hard
  );

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint watchdog = 2_000_000;

  always #5ns clk = ~clk;

  always @(posedge clk) begin
    abj_dma_tb_pkg::cycle++;
    if (abj_dma_tb_pkg::cycle > watchdog) $fatal(1, "FAIL watchdog at cycle %0d", watchdog);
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
    if (c != DmaTurboIn) begin : gen_rd
      assign rd_req_valid[c] = 1'b0;
      assign rd_req[c]       = '0;
      assign rd_ready[c]     = 1'b1;
    end
    if (c != DmaTurboOut) begin : gen_wr
      assign wr_req_valid[c] = 1'b0;
      assign wr_req[c]       = '0;
      assign wr_valid[c]     = 1'b0;
      assign wr[c]           = '0;
      assign wr_rsp_ready[c] = 1'b1;
    end
  end

  // DESIGN
  logic                                        start_valid = 1'b0;
  logic                                        start_ready;
  job_t                                        start_job;
  logic                                        result_valid;
  job_result_t                                 result;
  logic        [     Slots-1:0]                job_kill = '0;
  macro_req_t  [PoolMacros-1:0]                pool_req;
  logic        [PoolMacros-1:0][MacroBits-1:0] pool_rdata;
  macro_req_t  [LandMacros-1:0]                land_req;
  logic        [LandMacros-1:0][MacroBits-1:0] land_rdata;
  qfifo_req_t                                  qf_req;
  logic        [ QFifoBits-1:0]                qf_rdata;

  abj_turbo_core u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_valid_i     (start_valid),
      .start_ready_o     (start_ready),
      .start_i           (start_job),
      .result_valid_o    (result_valid),
      .result_o          (result),
      .job_kill_i        (job_kill),
      .in_req_valid_o    (rd_req_valid[DmaTurboIn]),
      .in_req_ready_i    (rd_req_ready[DmaTurboIn]),
      .in_req_o          (rd_req[DmaTurboIn]),
      .in_valid_i        (rd_valid[DmaTurboIn]),
      .in_ready_o        (rd_ready[DmaTurboIn]),
      .in_i              (rd[DmaTurboIn]),
      .out_req_valid_o   (wr_req_valid[DmaTurboOut]),
      .out_req_ready_i   (wr_req_ready[DmaTurboOut]),
      .out_req_o         (wr_req[DmaTurboOut]),
      .out_valid_o       (wr_valid[DmaTurboOut]),
      .out_ready_i       (wr_ready[DmaTurboOut]),
      .out_o             (wr[DmaTurboOut]),
      .out_rsp_valid_i   (wr_rsp_valid[DmaTurboOut]),
      .out_rsp_ready_o   (wr_rsp_ready[DmaTurboOut]),
      .out_rsp_i         (wr_rsp[DmaTurboOut]),
      .turbo_sel_i       (1'b1),
      .turbo_pool_req_o  (pool_req),
      .turbo_pool_rdata_i(pool_rdata),
      .turbo_land_req_o  (land_req),
      .turbo_land_rdata_i(land_rdata),
      .turbo_qf_req_o    (qf_req),
      .turbo_qf_rdata_i  (qf_rdata)
  );

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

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
      .WriteIds(16'h02F0)
  ) u_axi_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // SHARED MACROS
  // The LDPC side of the memory stays idle; the turbo engine owns every macro.
  abj_mem u_mem (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .land_empty_o      (),
      .land_we_i         (1'b0),
      .land_addr_i       ('0),
      .land_wdata_i      ('0),
      .land_commit_i     (1'b0),
      .land_re_i         (1'b0),
      .land_raddr_i      ('0),
      .land_rdata_o      (),
      .land_four_i       (1'b0),
      .land_release_i    (1'b0),
      .copy_start_i      (1'b0),
      .copy_chunks_i     (3'd1),
      .copy_landed_i     ('0),
      .copy_columns_i    (7'd1),
      .copy_core_cols_i  (7'd1),
      .copy_busy_o       (),
      .copy_done_o       (),
      .dec_busy_i        (1'b0),
      .pool_en_i         ('0),
      .pool_we_i         ('0),
      .pool_keep_i       ('0),
      .pool_row_i        ('0),
      .pool_wdata_i      ('0),
      .pool_rdata_o      (),
      .sign_re_i         (1'b0),
      .sign_raddr_i      ('0),
      .sign_rdata_o      (),
      .sign_we_i         (1'b0),
      .sign_waddr_i      ('0),
      .sign_wdata_i      ('0),
      .edge_next_i       (1'b0),
      .edge_en_i         (1'b0),
      .edge_we_i         (1'b0),
      .edge_addr_i       ('0),
      .edge_wdata_i      ('0),
      .edge_rdata_o      (),
      .list_en_i         (1'b0),
      .list_pos_i        ('0),
      .list_rdata_o      (),
      .turbo_sel_i       (1'b1),
      .turbo_pool_req_i  (pool_req),
      .turbo_pool_rdata_o(pool_rdata),
      .turbo_land_req_i  (land_req),
      .turbo_land_rdata_o(land_rdata)
  );

  abj_ram_1r1w #(
      .Words(QFifoWords),
      .Bits (QFifoBits)
  ) u_qfifo (
      .clk_i  (clk),
      .re_i   (qf_req.re),
      .raddr_i(qf_req.raddr),
      .rdata_o(qf_rdata),
      .we_i   (qf_req.we),
      .waddr_i(qf_req.waddr),
      .wdata_i(qf_req.wdata)
  );

  // JOBS
  typedef struct {
    int     k;
    int     f1;
    int     f2;
    int     ext_scale;
    int     stop_crc;
    int     maxit;
    int     crc_sel;
    longint in_addr;
    longint out_addr;
    int     kill_after;   // cycles from start to kill, -1 for none
    bit     kill_output;  // kill when the job's output request appears
    bit     kill_crc;     // kill in the cycle after the job's CRC passed
    bit     in_error;     // error beats in the input streams
    bit     out_error;    // error beat in the output bytes
    int     exp_iter;
    int     exp_crc;
    int     exp_status;
    int     slot;
  } job_rec_t;

  job_rec_t jobs                        [$];
  byte      job_in                      [int][ MaxIn];
  byte      job_out                     [int][MaxOut];
  int       errors = 0;
  int       results_seen = 0;
  int       halves_seen = 0;
  int       half_worst_margin = 1 << 30;
  string    test_name;

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("FAIL %s", what);
    end
  endfunction

  function automatic int gauss(int sigma);
    int sum = 0;
    for (int i = 0; i < 4; i++) sum += $urandom_range(2000) - 1000;
    return (sum * sigma) / 1155;
  endfunction

  // Builds a block with a CRC when one is selected, encodes it, adds noise of sigma/16 of the
  // amplitude and writes the three streams to memory.
  function automatic void make_job(int n, int k, int amp, int sigma, int maxit, int stop_crc,
                                   int crc_sel, int ext_scale);
    job_rec_t j;
    byte bits[TurboMaxK];
    byte streams[MaxIn];
    byte out[MaxOut];
    int rc;
    int iterations;
    int crc_ok;
    j.k         = k;
    j.ext_scale = ext_scale;
    j.stop_crc  = stop_crc;
    j.maxit     = maxit;
    j.crc_sel   = crc_sel;
    rc          = abj_model_turbo_qpp_dpi(k, j.f1, j.f2);
    if (rc != 0) $fatal(1, "FAIL no QPP coefficients for K = %0d", k);
    j.in_addr     = 64'h10_0000 + 64'(n) * 64'h1_0000 + $urandom_range(63);
    j.out_addr    = 64'h80_0000 + 64'(n) * 64'h1000 + $urandom_range(63);
    j.kill_after  = -1;
    j.kill_output = 1'b0;
    j.kill_crc    = 1'b0;
    j.in_error    = 1'b0;
    j.out_error   = 1'b0;
    j.slot        = n % Slots;
    for (int i = 0; i < TurboMaxK; i++) bits[i] = (i < k) ? byte'($urandom_range(1)) : 8'sd0;
    if (crc_sel != 0) void'(abj_model_turbo_crc_attach_dpi(crc_sel, bits, k));
    void'(abj_model_turbo_encode_dpi(k, j.f1, j.f2, bits, streams));
    for (int i = 0; i < MaxIn; i++) begin
      int v;
      if (i < 3 * (k + 4)) begin
        v = (streams[i] != 0 ? -amp : amp) + gauss(sigma * amp / 16);
        if (v > 127) v = 127;
        if (v < -128) v = -128;
        streams[i] = byte'(v);
        mem[j.in_addr+i] = byte'(v);
      end else begin
        streams[i] = 8'sd0;
      end
    end
    rc = abj_model_turbo_decode_dpi(k, j.f1, j.f2, ext_scale, stop_crc, maxit, crc_sel, streams,
                                    out, iterations, crc_ok);
    if (rc != 0) $fatal(1, "FAIL model refused job %0d (%0d)", n, rc);
    j.exp_iter   = iterations;
    j.exp_crc    = crc_ok;
    j.exp_status = StOk;
    job_in[n]    = streams;
    job_out[n]   = out;
    jobs.push_back(j);
  endfunction

  function automatic job_t job_word(int n);
    turbo_desc_t d;
    job_t        job;
    job_rec_t    j;
    j            = jobs[n];
    d            = '0;
    d.opcode     = 8'(OpTurbo);
    d.ext_scale  = 4'(j.ext_scale);
    d.stop_crc   = 1'(j.stop_crc);
    d.maxit      = 5'(j.maxit);
    d.crc_sel    = 2'(j.crc_sel);
    d.tag        = 32'h7000_0000 + 32'(n);
    d.k          = 13'(j.k);
    d.f1         = 10'(j.f1);
    d.f2         = 10'(j.f2);
    d.in_addr    = 64'(j.in_addr);
    d.out_addr   = 64'(j.out_addr);
    job.id       = job_id_t'(j.slot);
    job.queue_id = 2'(n % 4);
    job.index    = 16'(n);
    job.desc     = desc_raw_t'(d);
    return job;
  endfunction

  // First error beat of a byte range, as the job sees it in address order.
  function automatic int first_error(longint addr, int len);
    for (longint beat = addr >> 5; beat <= (addr + len - 1) >> 5; beat++) begin
      logic [1:0] r = beat_resp(beat << 5);
      if (r == 2'b10) return StSlvErr;
      if (r == 2'b11) return StDecErr;
    end
    return StOk;
  endfunction

  // Moves the job's input or output onto the next error beat of the map, so that it hits one.
  function automatic void place_on_error(int n, bit output_side);
    longint base;
    int     len;
    base = output_side ? jobs[n].out_addr : jobs[n].in_addr;
    len = output_side ? jobs[n].k / 8 : 3 * (jobs[n].k + 4);
    err_enable = 1'b1;
    while (first_error(base, len) == StOk) base += 32;
    err_enable = 1'b0;
    if (output_side) begin
      jobs[n].out_addr  = base;
      jobs[n].out_error = 1'b1;
    end else begin
      for (int i = 0; i < 3 * (jobs[n].k + 4); i++) mem[base+i] = job_in[n][i];
      jobs[n].in_addr  = base;
      jobs[n].in_error = 1'b1;
    end
  endfunction

  // SUBMISSION
  int submitted = 0;
  bit serial = 1'b0;  // each job waits for the previous result

  // The start port is driven from a clocked block, so that the handshake is sampled at the
  // edge where the design samples it.
  int presented = 0;
  bit submit_on = 1'b0;

  task automatic watch(int n);
    // Output errors start with the output request, after the block has landed.
    if (jobs[n].in_error) err_enable = 1'b1;
    if (jobs[n].out_error) begin
      fork
        begin
          while (!wr_req_valid[DmaTurboOut]) @(posedge clk);
          err_enable = 1'b1;
        end
      join_none
    end
    if (jobs[n].kill_after >= 0) begin
      fork
        automatic int slot = jobs[n].slot;
        automatic int index = n;
        begin
          if (jobs[index].kill_output) begin
            while (!(wr_req_valid[DmaTurboOut] && wr_req[DmaTurboOut].job == job_id_t'(slot)))
            @(posedge clk);
          end else if (jobs[index].kill_crc) begin
            while (!(u_dut.u_ctrl.state_q.name() == "SeqCrcWait" && u_dut.u_ctrl.crc_pass_q &&
                     u_dut.u_ctrl.job_q == job_id_t'(slot)))
            @(posedge clk);
          end else begin
            repeat (jobs[index].kill_after) @(posedge clk);
          end
          if (results_seen <= index) begin
            // The job controller holds the kill from the stop until the result.
            job_kill[slot] <= 1'b1;
            while (results_seen <= index) @(posedge clk);
            job_kill[slot] <= 1'b0;
          end
        end
      join_none
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && submit_on) begin
      if (start_valid && start_ready) begin
        watch(presented - 1);
        submitted++;
        start_valid <= 1'b0;
      end
      if ((!start_valid || start_ready) && presented < jobs.size() &&
          presented - results_seen < (serial ? 1 : Slots)) begin
        start_job   <= job_word(presented);
        start_valid <= 1'b1;
        presented++;
      end
    end
  end

  task automatic run_jobs();
    submit_on = 1'b1;
    while (results_seen < jobs.size()) @(posedge clk);
  endtask

  // RESULTS
  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      job_rec_t j;
      int       n;
      string    when;
      n = results_seen;
      if (n >= jobs.size()) begin
        check(1'b0, "result beyond the jobs started");
      end else begin
        j = jobs[n];
        check(result.id == job_id_t'(j.slot), $sformatf("job %0d result for slot %0d", n, result.id
              ));
        if (j.kill_after >= 0) begin
          check(result.status inside {StOk, StAborted}, $sformatf(
                "killed job %0d status %0d", n, result.status));
          when = j.kill_output ? "during its output" : j.kill_crc ? "after its CRC passed" :
              $sformatf("after %0d cycles", j.kill_after);
          $display("job %0d killed %s: status %0d", n, when, result.status);
        end else if (j.in_error) begin
          check(result.status == 8'(first_error(j.in_addr, 3 * (j.k + 4))), $sformatf(
                "job %0d input error status %0d", n, result.status));
        end else if (j.out_error) begin
          check(result.status == 8'(first_error(j.out_addr, j.k / 8)), $sformatf(
                "job %0d output error status %0d", n, result.status));
        end else begin
          check_result(n, j);
        end
        if (j.in_error || j.out_error) err_enable = 1'b0;
      end
      results_seen++;
    end
  end

  function automatic void check_result(int n, job_rec_t j);
    int m;
    m = j.k / 8;
    check(result.status == StOk, $sformatf("job %0d status %0d", n, result.status));
    check(result.total_iterations == 16'(j.exp_iter) && result.max_iterations == 8'(j.exp_iter),
          $sformatf(
          "job %0d iterations %0d/%0d, model %0d",
          n,
          result.total_iterations,
          result.max_iterations,
          j.exp_iter
          ));
    check(result.tb_crc_ok == 1'(j.exp_crc) && result.cb_crc_all == 1'(j.exp_crc), $sformatf(
          "job %0d CRC flags %0b %0b, model %0d", n, result.tb_crc_ok, result.cb_crc_all, j.exp_crc
          ));
    check(result.cb_done == 16'd1, $sformatf("job %0d CB_DONE %0d", n, result.cb_done));
    // Word 6 carries the longest half-iteration and word 5 the sum over the halves run. A CRC
    // stop can run one decoder-1 half beyond the passing iteration.
    check(result.hazard_stalls > 0 && result.hazard_stalls <= 32'(m + HalfBudget), $sformatf(
          "job %0d longest half-iteration %0d cycles, limit %0d",
          n,
          result.hazard_stalls,
          m + HalfBudget
          ));
    check(result.decode_cycles >= result.hazard_stalls
            && result.decode_cycles <= (2 * 32'(j.exp_iter) + 1) * result.hazard_stalls,
          $sformatf("job %0d decode cycles %0d against the longest half-iteration %0d",
                    n, result.decode_cycles, result.hazard_stalls));
    check(
        result.syndrome_weight == 0 && result.bank_stalls == 0 && !result.harq_incomplete,
        $sformatf("job %0d nonzero unused result fields", n));
    for (int b = 0; b < m; b++) begin
      byte unsigned seen;
      seen = mem_read(j.out_addr + b);
      if (seen != byte'(job_out[n][b])) begin
        check(
            1'b0, $sformatf(
            "job %0d K %0d output byte %0d: %02x, model %02x", n, j.k, b, seen, byte'(job_out[n][b])
            ));
        break;
      end
    end
    check(!mem.exists(j.out_addr - 1) && !mem.exists(j.out_addr + m), $sformatf(
          "job %0d wrote outside its output bytes", n));
    $display("job %0d K %0d: %0d iterations, CRC %0d, longest half-iteration %0d of %0d", n, j.k,
             j.exp_iter, j.exp_crc, result.hazard_stalls, m + HalfBudget);
  endfunction

  // HALF-ITERATION MONITOR
  // Every SISO input and output of a decoded job is compared with the model's step values, and
  // every half-iteration length is printed against K/8 + 80.
  chandle model;
  int     mon_job = -1;
  int     mon_m;
  int     fetch_q       [$];
  bit     mon_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.half_start) begin
        int n;
        if (!u_dut.decoder && u_dut.first_run) begin
          n = -1;
          for (int i = results_seen; i < jobs.size(); i++) begin
            if (u_dut.u_ctrl.job_q == job_id_t'(jobs[i].slot)) begin
              n = i;
              break;
            end
          end
          mon_on = n >= 0 && !jobs[n].in_error;
          if (mon_on) begin
            mon_job = n;
            mon_m   = jobs[n].k / 8;
            void'(abj_model_turbo_dpi_init(
                model, jobs[n].k, jobs[n].f1, jobs[n].f2, jobs[n].ext_scale, job_in[n]
            ));
          end
        end
        if (mon_on) void'(abj_model_turbo_dpi_half(model));
        fetch_q.delete();
      end
      if (u_dut.siso_fetch_valid) fetch_q.push_back(int'(u_dut.siso_fetch_step));
      if (u_dut.siso_in_valid && fetch_q.size() > 0) begin
        int t;
        t = fetch_q.pop_front();
        if (mon_on) begin
          for (int s = 0; s < 8; s++) begin
            int pos, row, lane, ls, lp, la, e, le, hard;
            logic [19:0] seen;
            void'(abj_model_turbo_dpi_step(model, s, t, pos, row, lane, ls, lp, la, e, le, hard));
            seen = u_dut.siso_in[s];
            if (seen != {6'(ls), 6'(lp), 8'(la)}) begin
              check(1'b0, $sformatf(
                    "job %0d decoder %0d step %0d SISO %0d input ls %0d lp %0d la %0d, model %0d %0d %0d",
                    mon_job,
                    u_dut.decoder + 1,
                    t,
                    s,
                    $signed(
                        seen[19:14]
                    ),
                    $signed(
                        seen[13:8]
                    ),
                    $signed(
                        seen[7:0]
                    ),
                    ls,
                    lp,
                    la
                    ));
              mon_on = 1'b0;
              break;
            end
          end
        end
      end
      if (u_dut.siso_out_valid && mon_on) begin
        int t;
        t = int'(u_dut.siso_out_step);
        for (int s = 0; s < 8; s++) begin
          int pos, row, lane, ls, lp, la, e, le, hard;
          void'(abj_model_turbo_dpi_step(model, s, t, pos, row, lane, ls, lp, la, e, le, hard));
          if (u_dut.siso_out_le[s] != 8'(le) || u_dut.siso_out_hard[s] != 1'(hard)) begin
            check(1'b0, $sformatf(
                  "job %0d decoder %0d step %0d SISO %0d out le %0d hard %0d, model %0d %0d",
                  mon_job,
                  u_dut.decoder + 1,
                  t,
                  s,
                  $signed(
                      u_dut.siso_out_le[s]
                  ),
                  u_dut.siso_out_hard[s],
                  le,
                  hard
                  ));
            mon_on = 1'b0;
            break;
          end
        end
      end
      if (u_dut.half_done) begin
        int m;
        m = int'(u_dut.m);
        halves_seen++;
        if (m + HalfBudget - int'(u_dut.half_cycles) < half_worst_margin)
          half_worst_margin = m + HalfBudget - int'(u_dut.half_cycles);
        $display("half-iteration: K %0d decoder %0d %0d cycles, limit %0d", 8 * m,
                 u_dut.decoder + 1, u_dut.half_cycles, m + HalfBudget);
        check(int'(u_dut.half_cycles) <= m + HalfBudget, $sformatf(
              "half-iteration of K %0d took %0d cycles", 8 * m, u_dut.half_cycles));
      end
    end
  end

  // SCENARIOS
  // COVER POINTS
  // Input bytes beyond +-31 are saturated where the landing unit packs them into words.
  logic in_sat_high;
  logic in_sat_low;

  always_comb begin
    in_sat_high = 1'b0;
    in_sat_low  = 1'b0;
    for (int k = 0; k < 8; k++) begin
      int value;
      value = int'($signed(u_dut.u_ctrl.u_land.placed[8*k+:8]));
      if (k >= int'(u_dut.u_ctrl.u_land.fill) &&
          k < int'(u_dut.u_ctrl.u_land.fill) + int'(u_dut.u_ctrl.u_land.take)) begin
        if (value > 31) in_sat_high = 1'b1;
        if (value < -31) in_sat_low = 1'b1;
      end
    end
  end

  covergroup cg_input @(posedge clk iff (rst_n && u_dut.u_ctrl.u_land.run));
    cp_high: coverpoint in_sat_high {bins seen = {1};}
    cp_low: coverpoint in_sat_low {bins seen = {1};}
  endgroup

  cg_input cov_input = new();

  initial begin
    int seed;
    int sizes[$];
    if (!$value$plusargs("test=%s", test_name)) test_name = "sizes";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model   = abj_model_turbo_dpi_new();
    lat_min = 2;
    lat_max = 40;

    case (test_name)
      // every K below is decoded back to back, so each block lands during the previous decode
      "sizes": begin
        sizes = '{40, 48, 1008, 104, 256, 512, 528, 1056};
        // every fourth block has most channel bytes beyond the sat6 range
        foreach (sizes[i])
        make_job(i, sizes[i], i % 4 == 3 ? 30 : 6, 10, 2 + i % 3, 0, i % 3, i % 16);
      end
      "large": begin
        sizes = '{6144, 4032, 2112, 6080};
        foreach (sizes[i]) make_job(i, sizes[i], 6, 9, 2, 0, 1 + i % 2, 0);
      end
      "random": begin
        for (int i = 0; i < 6; i++) begin
          int k;
          k = abj_model_turbo_size($urandom_range(i < 3 ? 100 : 187));
          make_job(i, k, 5 + $urandom_range(3), 8 + $urandom_range(6), 1 + $urandom_range(3),
                   $urandom_range(1), $urandom_range(2), $urandom_range(15));
        end
      end
      "crc_stop": begin
        make_job(0, 1008, 5, 15, 8, 1, 1, 12);
        make_job(1, 6144, 5, 15, 8, 1, 2, 12);
        make_job(2, 512, 3, 28, 3, 1, 1, 12);  // does not pass, runs to MAXIT
        make_job(3, 40, 6, 6, 6, 1, 2, 0);
      end
      "maxit": begin
        make_job(0, 1008, 5, 14, 5, 0, 1, 11);
        make_job(1, 48, 5, 12, 1, 0, 2, 15);
        make_job(2, 2048, 5, 14, 4, 1, 0, 8);  // STOP_CRC without a CRC changes nothing
      end
      "kill": begin
        make_job(0, 2048, 5, 12, 6, 0, 1, 0);
        make_job(1, 1008, 5, 12, 3, 0, 1, 0);
        make_job(2, 512, 5, 12, 2, 0, 2, 0);
        make_job(3, 4096, 5, 12, 4, 0, 1, 0);
        jobs[0].kill_after = 3000;  // during the decode
        jobs[2].kill_after = 20;  // while its block waits to land
        make_job(4, 1008, 5, 12, 2, 0, 1, 0);
        make_job(5, 528, 5, 12, 2, 0, 1, 0);
        jobs[4].kill_after  = 0;  // in its output stage, while job 5 decodes
        jobs[4].kill_output = 1'b1;
        make_job(6, 6144, 5, 12, 6, 0, 1, 0);
        make_job(7, 1008, 5, 12, 2, 0, 1, 0);
        jobs[7].kill_after = 4000;  // landed, while job 6 still decodes
        make_job(8, 1008, 5, 12, 6, 1, 1, 0);
        jobs[8].kill_after  = 0;  // in its output pass after the CRC passed
        jobs[8].kill_output = 1'b1;
        make_job(9, 1008, 5, 12, 6, 1, 1, 0);
        jobs[9].kill_after = 0;  // in the cycle after its CRC passed
        jobs[9].kill_crc   = 1'b1;
      end
      "axi_error": begin
        make_job(0, 1008, 5, 12, 2, 0, 1, 0);
        make_job(1, 512, 5, 12, 2, 0, 1, 0);
        make_job(2, 1008, 5, 12, 2, 0, 2, 0);
        place_on_error(0, 1'b0);
        place_on_error(2, 1'b1);
        serial = 1'b1;
      end
      default: $fatal(1, "FAIL unknown test %s", test_name);
    endcase

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    run_jobs();
    repeat (50) @(posedge clk);

    check(halves_seen > 0 || test_name == "axi_error", "no half-iteration was measured");
    $display("%0d jobs, %0d half-iterations, smallest margin to K/8 + 80: %0d cycles", jobs.size(),
             halves_seen, half_worst_margin);
    if (errors > 0) $fatal(1, "FAIL %0d mismatches in %s", errors, test_name);
    $display("PASS turbo_core %s", test_name);
    $finish;
  end

endmodule
