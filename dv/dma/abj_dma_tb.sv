// Testbench arithmetic mixes 32-bit counters with 64-bit addresses on purpose.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module abj_dma_tb;
  import abj_dma_tb_pkg::*;

  localparam int unsigned Clients = abj_pkg::DmaClients;
  localparam int unsigned RdFirst = 0;
  localparam int unsigned WrFirst = 5;
  localparam longint Watchdog = 400_000;
  // The first reader and the last writer ignore job_kill_i, as descriptor fetch and completion
  // writes do.
  localparam logic [Clients-1:0] RdClients = 12'b0000_0001_1111;
  localparam logic [Clients-1:0] WrClients = 12'b1111_1110_0000;
  localparam logic [Clients-1:0] KillClients = 12'b0111_1111_1110;

  // CLOCK AND CONTROL
  logic        clk = 1'b0;
  logic        rst_ni = 1'b1;
  logic        quiesce = 1'b0;
  logic        idle;
  logic  [3:0] job_kill = '0;
  logic  [3:0][1:0] job_error;
  string       test_name;

  always #1ns clk = !clk;

  always @(negedge clk) begin
    cycle++;
  end

  // DUT
  wire                    [Clients-1:0] rd_req_valid;
  logic                   [Clients-1:0] rd_req_ready;
  wire abj_pkg::dma_req_t [Clients-1:0] rd_req;
  logic                   [Clients-1:0] rd_valid;
  wire                    [Clients-1:0] rd_ready;
  abj_pkg::dma_rd_t       [Clients-1:0] rd;
  wire                    [Clients-1:0] wr_req_valid;
  logic                   [Clients-1:0] wr_req_ready;
  wire abj_pkg::dma_req_t [Clients-1:0] wr_req;
  wire                    [Clients-1:0] wr_valid;
  logic                   [Clients-1:0] wr_ready;
  wire abj_pkg::dma_wr_t  [Clients-1:0] wr;
  logic                   [Clients-1:0] wr_rsp_valid;
  wire                    [Clients-1:0] wr_rsp_ready;
  abj_pkg::dma_wr_rsp_t   [Clients-1:0] wr_rsp;
  abj_pkg::axi_req_t                    axi_req;
  abj_pkg::axi_rsp_t                    axi_rsp;

  abj_dma #(
      .RdClients  (RdClients),
      .WrClients  (WrClients),
      .KillClients(KillClients)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .quiesce_i     (quiesce),
      .idle_o        (idle),
      .job_kill_i    (job_kill),
      .job_error_o   (job_error),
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

  // The unit keeps its own memory model, rather than the top level's in dv/common. Its error map
  // answers SLVERR and DECERR on a fixed sparse set of beats over the whole address space, so that
  // random bursts anywhere meet errors, and the top level's region table cannot express that. It
  // also checks the unit's client IDs (0 to 4 read, 5 to 9 write), which differ from the engine's.
  abj_dma_mem u_mem (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // KILL HISTORY
  longint last_kill[4] = '{-100, -100, -100, -100};

  always @(posedge clk) begin
    for (int j = 0; j < 4; j++) begin
      if (job_kill[j]) begin
        last_kill[j] = longint'(cycle);
      end
    end
  end

  function automatic bit kill_seen_since(int unsigned job, longint unsigned accepted);
    return last_kill[job] > longint'(accepted);
  endfunction

  // READ CLIENTS
  for (genvar c = RdFirst; c < WrFirst; c++) begin : g_reader
    typedef struct {
      req_t            req;
      longint unsigned accepted;
      bit              must_kill;
      bit              fresh;      // must_kill still to be settled next cycle
    } open_t;

    logic              req_valid;
    abj_pkg::dma_req_t req;
    logic              ready;
    req_t              current;
    bit                presenting;
    open_t             open_q      [$];
    int unsigned       beat;
    bit                seen_killed;
    bit                seen_live;

    assign rd_req_valid[c] = req_valid;
    assign rd_req[c]       = req;
    assign rd_ready[c]     = ready;
    assign wr_req_valid[c] = 1'b0;
    assign wr_req[c]       = '0;
    assign wr_valid[c]     = 1'b0;
    assign wr[c]           = '0;
    assign wr_rsp_ready[c] = 1'b0;

    function automatic void check_beat(abj_pkg::dma_rd_t b);
      open_t       o;
      addr_t       a;
      int unsigned want_bytes;
      bit          want_last;
      o          = open_q[0];
      a          = o.req.addr + 32 * beat;
      want_bytes = (o.req.len - 32 * beat > 32) ? 32 : o.req.len - 32 * beat;
      want_last  = (32 * beat + want_bytes == o.req.len);
      if (b.bytes != 6'(want_bytes) || b.last != want_last)
        $error(
            "client %0d request %h+%0d beat %0d: bytes %0d last %0d, expected %0d %0d",
            c,
            o.req.addr,
            o.req.len,
            beat,
            b.bytes,
            b.last,
            want_bytes,
            want_last
        );
      if (b.killed) begin
        killed_beats++;
        seen_killed = 1'b1;
        if (!KillClients[c] || !kill_seen_since(o.req.job, o.accepted))
          $error(
              "client %0d request %h+%0d beat %0d killed but job %0d was not killed",
              c,
              o.req.addr,
              o.req.len,
              beat,
              o.req.job
          );
      end else begin
        seen_live = 1'b1;
        if (seen_killed)
          $error("client %0d request %h: live beat %0d after a killed one", c, o.req.addr, beat);
        if (o.must_kill)
          $error("client %0d request %h: beat %0d of a killed job not killed", c, o.req.addr, beat);
        if (b.resp != span_resp(a, want_bytes))
          $error(
              "client %0d request %h+%0d beat %0d: resp %0d, expected %0d",
              c,
              o.req.addr,
              o.req.len,
              beat,
              b.resp,
              span_resp(
                  a, want_bytes
              )
          );
        if (b.resp != 2'b00) error_beats++;
        if (b.resp[1] && b.data != '0)
          $error("client %0d request %h+%0d beat %0d: failing beat with data %h", c, o.req.addr,
                 o.req.len, beat, b.data);
        for (int unsigned j = 0; j < want_bytes; j++) begin
          if (!b.resp[1] && b.data[8*j+:8] != mem_read(a + j))
            $error(
                "client %0d request %h+%0d beat %0d byte %0d: %h, expected %h",
                c,
                o.req.addr,
                o.req.len,
                beat,
                j,
                b.data[8*j+:8],
                mem_read(
                    a + j
                )
            );
        end
      end
      if (want_last) begin
        if (seen_killed && seen_live) partial_reads++;
        void'(open_q.pop_front());
        done_count[c]++;
        beat        = 0;
        seen_killed = 1'b0;
        seen_live   = 1'b0;
      end else begin
        beat++;
      end
    endfunction

    always @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        req_valid <= 1'b0;
        ready     <= 1'b0;
        open_q.delete();
        presenting  = 1'b0;
        beat        = 0;
        seen_killed = 1'b0;
        seen_live   = 1'b0;
      end else begin
        bit free;
        foreach (open_q[i]) begin
          if (open_q[i].fresh) begin
            open_q[i].must_kill = KillClients[c] && job_kill[open_q[i].req.job];
            open_q[i].fresh     = 1'b0;
            if (open_q[i].must_kill) whole_kills++;
          end
        end
        free = !req_valid;
        if (req_valid && rd_req_ready[c]) begin
          open_t o;
          o.req       = current;
          o.accepted  = cycle;
          o.must_kill = 1'b0;
          o.fresh     = 1'b1;
          open_q.push_back(o);
          free = 1'b1;
        end
        if (free) begin
          presenting = 1'b0;
          if (todo[c].size() != 0 && chance(req_pct)) begin
            presenting = 1'b1;
            current = todo[c].pop_front();
            req_valid <= 1'b1;
            req.addr  <= abj_pkg::axi_addr_t'(current.addr);
            req.len   <= abj_pkg::DmaLenWidth'(current.len);
            req.job   <= abj_pkg::job_id_t'(current.job);
          end else begin
            req_valid <= 1'b0;
            req       <= 'x;
          end
        end
        if (rd_valid[c] && ready) begin
          if (open_q.size() == 0) $error("client %0d: read beat with no open request", c);
          else check_beat(rd[c]);
        end
        ready <= chance(rd_ready_pct);
      end
      open_count[c] = open_q.size() + todo[c].size() + 32'(presenting);
    end
  end

  // WRITE CLIENTS
  for (genvar c = WrFirst; c < Clients; c++) begin : g_writer
    typedef struct {
      req_t            req;
      longint unsigned accepted;
      bit              must_kill;
      bit              fresh;
    } open_t;

    logic              req_valid;
    abj_pkg::dma_req_t req;
    logic              data_valid;
    abj_pkg::dma_wr_t  data;
    logic              rsp_ready;
    req_t              current;
    bit                presenting;
    open_t             open_q     [$];
    req_t              data_q     [$];
    int unsigned       data_beat;

    assign wr_req_valid[c] = req_valid;
    assign wr_req[c]       = req;
    assign wr_valid[c]     = data_valid;
    assign wr[c]           = data;
    assign wr_rsp_ready[c] = rsp_ready;
    assign rd_req_valid[c] = 1'b0;
    assign rd_req[c]       = '0;
    assign rd_ready[c]     = 1'b0;

    function automatic void check_response(abj_pkg::dma_wr_rsp_t r);
      open_t o;
      bit    old_part;
      bit    any_new;
      o        = open_q.pop_front();
      old_part = 1'b0;
      any_new  = 1'b0;
      if (o.must_kill && !r.killed)
        $error("client %0d request %h: killed job not reported killed", c, o.req.addr);
      if (r.killed) begin
        killed_writes++;
        if (!KillClients[c] || !kill_seen_since(o.req.job, o.accepted))
          $error(
              "client %0d request %h+%0d reported killed but job %0d was not killed",
              c,
              o.req.addr,
              o.req.len,
              o.req.job
          );
      end else if (r.resp != span_resp(o.req.addr, o.req.len)) begin
        $error("client %0d request %h+%0d: resp %0d, expected %0d", c, o.req.addr, o.req.len,
               r.resp, span_resp(o.req.addr, o.req.len));
      end
      if (r.resp != 2'b00) error_beats++;

      // Bytes of a killed request are new up to a burst boundary and old after it.
      for (int unsigned j = 0; j < o.req.len; j++) begin
        addr_t        a;
        byte unsigned got;
        byte unsigned fresh_byte;
        byte unsigned old_byte;
        a          = o.req.addr + j;
        got        = mem_read(a);
        old_byte   = pattern(a);
        fresh_byte = (beat_resp(a) == 2'b00) ? write_byte(a, o.req.tag) : old_byte;
        if (!r.killed || o.must_kill) begin
          if (got != (o.must_kill ? old_byte : fresh_byte))
            $error(
                "client %0d request %h+%0d byte %0d: %h, expected %h",
                c,
                o.req.addr,
                o.req.len,
                j,
                got,
                o.must_kill ? old_byte : fresh_byte
            );
        end else if (got != old_byte || got != fresh_byte) begin
          if (!old_part && got == fresh_byte) begin
            any_new = 1'b1;
          end else if (got == old_byte) begin
            old_part = 1'b1;
          end else begin
            $error("client %0d killed request %h+%0d byte %0d: %h is neither %h nor %h", c,
                   o.req.addr, o.req.len, j, got, old_byte, fresh_byte);
          end
        end
      end
      if (r.killed && any_new && old_part) partial_writes++;

      // Bytes around the request
      for (int unsigned j = 1; j <= 48; j++) begin
        if (mem_read(o.req.addr - j) != pattern(o.req.addr - j))
          $error(
              "client %0d request %h+%0d wrote %0d bytes before it", c, o.req.addr, o.req.len, j
          );
        if (mem_read(o.req.addr + o.req.len - 1 + j) != pattern(o.req.addr + o.req.len - 1 + j))
          $error("client %0d request %h+%0d wrote %0d bytes past it", c, o.req.addr, o.req.len, j);
      end
      done_count[c]++;
    endfunction

    always @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        req_valid  <= 1'b0;
        data_valid <= 1'b0;
        rsp_ready  <= 1'b0;
        open_q.delete();
        data_q.delete();
        presenting = 1'b0;
        data_beat  = 0;
      end else begin
        bit free;
        foreach (open_q[i]) begin
          if (open_q[i].fresh) begin
            open_q[i].must_kill = KillClients[c] && job_kill[open_q[i].req.job];
            open_q[i].fresh     = 1'b0;
            if (open_q[i].must_kill) whole_kills++;
          end
        end

        // REQUEST
        free = !req_valid;
        if (req_valid && wr_req_ready[c]) begin
          open_t o;
          o.req       = current;
          o.accepted  = cycle;
          o.must_kill = 1'b0;
          o.fresh     = 1'b1;
          open_q.push_back(o);
          free = 1'b1;
        end
        if (free) begin
          presenting = 1'b0;
          if (todo[c].size() != 0 && chance(req_pct)) begin
            presenting = 1'b1;
            current = todo[c].pop_front();
            data_q.push_back(current);
            req_valid <= 1'b1;
            req.addr  <= abj_pkg::axi_addr_t'(current.addr);
            req.len   <= abj_pkg::DmaLenWidth'(current.len);
            req.job   <= abj_pkg::job_id_t'(current.job);
          end else begin
            req_valid <= 1'b0;
            req       <= 'x;
          end
        end

        // DATA, packed from byte 0
        free = !data_valid;
        if (data_valid && wr_ready[c]) begin
          free = 1'b1;
          if (32 * (data_beat + 1) >= data_q[0].len) begin
            void'(data_q.pop_front());
            data_beat = 0;
          end else begin
            data_beat++;
          end
        end
        if (free) begin
          if (data_q.size() != 0 && chance(wr_valid_pct)) begin
            req_t r;
            abj_pkg::dma_wr_t d;
            r = data_q[0];
            for (int unsigned j = 0; j < 32; j++) begin
              d.data[8*j+:8] = (32 * data_beat + j < r.len) ?
                  write_byte(r.addr + 32 * data_beat + j, r.tag) : 8'($urandom);
            end
            d.last = (32 * (data_beat + 1) >= r.len);
            data       <= d;
            data_valid <= 1'b1;
          end else begin
            data_valid <= 1'b0;
            data       <= 'x;
          end
        end

        // RESPONSE
        if (wr_rsp_valid[c] && rsp_ready) begin
          if (open_q.size() == 0) $error("client %0d: write response with no open request", c);
          else check_response(wr_rsp[c]);
        end
        rsp_ready <= chance(rsp_ready_pct);
      end
      open_count[c] = open_q.size() + data_q.size() + todo[c].size() + 32'(presenting);
    end
  end

  // BUS MONITORS
  abj_pkg::axi_req_t axi_req_q;
  abj_pkg::axi_rsp_t axi_rsp_q;
  longint unsigned   first_r_beat;
  longint unsigned   last_r_beat;
  longint unsigned   first_w_beat;
  longint unsigned   last_w_beat;
  int unsigned       r_beats;
  int unsigned       w_beats;

  always @(posedge clk) begin
    if (!rst_ni) begin
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || axi_req.r_ready || axi_req.b_ready)
        $error("bus handshake enabled in reset");
      if (rd_req_ready != '0 || wr_req_ready != '0 || wr_ready != '0 || rd_valid != '0 ||
          wr_rsp_valid != '0)
        $error("client handshake enabled in reset");
    end else begin
      if (quiesce && axi_req.ar_valid && !(axi_req_q.ar_valid && !axi_rsp_q.ar_ready))
        $error("new AR while quiesced");
      if (quiesce && axi_req.aw_valid && !(axi_req_q.aw_valid && !axi_rsp_q.aw_ready))
        $error("new AW while quiesced");
      if (quiesce && idle && (mem_reads_open != 0 || mem_writes_open != 0))
        $error(
            "idle with %0d reads and %0d writes open at the memory", mem_reads_open, mem_writes_open
        );
      if (axi_req.r_ready && axi_rsp.r_valid) begin
        if (r_beats == 0) first_r_beat = cycle;
        last_r_beat = cycle;
        r_beats++;
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (w_beats == 0) first_w_beat = cycle;
        last_w_beat = cycle;
        w_beats++;
      end
    end
    axi_req_q <= axi_req;
    axi_rsp_q <= axi_rsp;
  end

  // JOB ERROR REPORT
  // Every request carries its job in address bits 37:36, so the job of each burst on the bus is
  // known from its address. A failing R beat or B response of a client that follows job_kill_i
  // must show on job_error_o for that job in the next cycle, a read ahead of a write of the same
  // job, and nothing else may show there.
  localparam int unsigned JobBit = 36;

  int unsigned      ar_jobs[16][$];
  int unsigned      aw_jobs[16][$];
  logic [3:0][1:0]  error_expected;
  int unsigned      error_reports;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (ar_jobs[i]) ar_jobs[i].delete();
      foreach (aw_jobs[i]) aw_jobs[i].delete();
      error_expected = '0;
    end else begin
      logic [3:0][1:0] next;
      if (job_error !== error_expected)
        $error("job_error_o %b, expected %b", job_error, error_expected);
      for (int j = 0; j < 4; j++) if (job_error[j][1]) error_reports++;
      next = '0;
      if (axi_req.ar_valid && axi_rsp.ar_ready)
        ar_jobs[axi_req.ar.id].push_back((axi_req.ar.addr >> JobBit) & 3);
      if (axi_req.aw_valid && axi_rsp.aw_ready)
        aw_jobs[axi_req.aw.id].push_back((axi_req.aw.addr >> JobBit) & 3);
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        int unsigned job;
        job = aw_jobs[axi_rsp.b.id].pop_front();
        if (axi_rsp.b.resp[1] && KillClients[axi_rsp.b.id]) next[job] = axi_rsp.b.resp;
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        int unsigned job;
        job = ar_jobs[axi_rsp.r.id][0];
        if (axi_rsp.r.last) void'(ar_jobs[axi_rsp.r.id].pop_front());
        if (axi_rsp.r.resp[1] && KillClients[axi_rsp.r.id]) next[job] = axi_rsp.r.resp;
      end
      error_expected = next;
    end
  end

  always @(posedge clk) begin
    if (cycle > Watchdog)
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle);
  end

  // REQUEST GENERATION
  addr_t wr_next[Clients];

  function automatic addr_t read_base(int unsigned c);
    return 48'h0100_0000_0000 * (c + 1);
  endfunction

  function automatic void add_read(int unsigned c, addr_t addr, int unsigned len, int unsigned job);
    req_t r;
    r.addr = addr + (addr_t'(job) << JobBit);
    r.len  = len;
    r.job  = job;
    r.tag  = $urandom;
    todo[c].push_back(r);
  endfunction

  // Each write gets untouched memory with a gap on both sides.
  function automatic void add_write(int unsigned c, int unsigned offset, int unsigned len,
                                    int unsigned job, bit near_page_end = 1'b0);
    req_t  r;
    addr_t a;
    a = ((wr_next[c] + 64 + $urandom_range(96)) | 31) + 1;
    if (near_page_end) begin
      a = ((a | 12'hFFF) + 1 + 4096) - 32 * $urandom_range(20, 1);
    end
    r.addr     = a + offset + (addr_t'(job) << JobBit);
    r.len      = len;
    r.job      = job;
    r.tag      = $urandom;
    wr_next[c] = a + offset + len;
    todo[c].push_back(r);
  endfunction

  function automatic int unsigned random_len();
    case ($urandom_range(
        9
    ))
      0, 1, 2: return $urandom_range(64, 1);
      3, 4, 5: return $urandom_range(1024, 65);
      6, 7:    return $urandom_range(6000, 1025);
      default: return $urandom_range(20000, 6001);
    endcase
  endfunction

  function automatic void add_random(int unsigned per_client, int unsigned jobs = 1);
    for (int unsigned n = 0; n < per_client; n++) begin
      for (int unsigned c = RdFirst; c < WrFirst; c++) begin
        add_read(c, read_base(c) + $urandom_range(1 << 22), random_len(), $urandom_range(jobs - 1));
      end
      for (int unsigned c = WrFirst; c < Clients; c++) begin
        add_write(c, $urandom_range(31), random_len(), $urandom_range(jobs - 1));
      end
    end
  endfunction

  function automatic void randomize_knobs();
    ar_ready_pct  = $urandom_range(100, 20);
    aw_ready_pct  = $urandom_range(100, 20);
    w_ready_pct   = $urandom_range(100, 30);
    r_valid_pct   = $urandom_range(100, 30);
    b_valid_pct   = $urandom_range(100, 20);
    lat_min       = $urandom_range(10, 1);
    lat_max       = lat_min + $urandom_range(120);
    interleave    = $urandom_range(1);
    rd_ready_pct  = $urandom_range(100, 20);
    wr_valid_pct  = $urandom_range(100, 30);
    rsp_ready_pct = $urandom_range(100, 20);
    req_pct       = $urandom_range(100, 20);
  endfunction

  function automatic bit all_done();
    for (int unsigned c = 0; c < Clients; c++) begin
      if (open_count[c] != 0 || todo[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_done();
    do @(negedge clk); while (!all_done());
    wait_cycles(4);
    if (!idle) $error("idle_o low with no request open");
    if (mem_reads_open != 0 || mem_writes_open != 0)
      $error("memory still has %0d reads and %0d writes open", mem_reads_open, mem_writes_open);
  endtask

  task automatic apply_reset(int unsigned length);
    @(negedge clk);
    rst_ni = 1'b0;
    for (int unsigned c = 0; c < Clients; c++) todo[c].delete();
    repeat (length) @(negedge clk);
    rst_ni = 1'b1;
  endtask

  // TESTS
  task automatic test_basic();
    // every start offset against every length mod 32, and long requests over a 4 KB boundary
    for (int unsigned offset = 0; offset < 32; offset++) begin
      for (int unsigned rest = 0; rest < 32; rest++) begin
        int unsigned len;
        len = 1 + rest + 32 * $urandom_range(3);
        add_read(RdFirst + (offset + rest) % (WrFirst - RdFirst), read_base(0) + 4096 * $urandom_range(1000
                 ) + 32 * $urandom_range(127) + offset, len, 0);
        add_write(WrFirst + (offset + rest) % (WrFirst - RdFirst), offset, len, 0);
      end
      add_read(RdFirst + offset % (WrFirst - RdFirst), read_base(1) + 4096 * $urandom_range(1000
               ) + 4096 - 32 * $urandom_range(20, 1) + offset, 4096 + $urandom_range(4096), 0);
      add_write(WrFirst + offset % (WrFirst - RdFirst), offset, 4096 + $urandom_range(4096), 0, 1'b1);
    end
    wait_done();
  endtask

  task automatic test_multi();
    randomize_knobs();
    add_random(40);
    wait_done();
  endtask

  task automatic test_errors();
    randomize_knobs();
    err_enable = 1'b1;
    add_random(40, 4);
    wait_done();
    if (error_beats == 0) $error("no SLVERR or DECERR reached a client");
    if (error_reports == 0) $error("no failing response was reported for its job");
    $display("errors: %0d failing responses reported for their jobs", error_reports);
  endtask

  // Two failing beats next to each other, so that one client beat or one write request holds
  // both. The response of the earlier one must reach the client, SLVERR before DECERR as well as
  // DECERR before SLVERR.
  task automatic test_first();
    randomize_knobs();
    for (int unsigned offset = 1; offset < 32; offset++) begin
      for (int unsigned order = 0; order < 2; order++) begin
        addr_t       a;
        int unsigned c;
        req_t        w;
        c = RdFirst + (offset + order) % (WrFirst - RdFirst);
        a = read_base(c) + 4096 * (2 * offset + order) + 32 * $urandom_range(100);
        err_beats[(a >> 5) + 1] = order ? 2'b11 : 2'b10;
        err_beats[(a >> 5) + 2] = order ? 2'b10 : 2'b11;
        add_read(c, a + 32 + offset, 64 + $urandom_range(64), 0);
        // A write of 20 beats from a beat boundary takes a 16-beat burst and a 4-beat one.
        c = WrFirst + (offset + order) % (Clients - WrFirst);
        add_write(c, 0, 640 - $urandom_range(31), 0);
        w = todo[c][$];
        err_beats[(w.addr >> 5) + $urandom_range(15)] = order ? 2'b11 : 2'b10;
        err_beats[(w.addr >> 5) + 16 + $urandom_range(3)] = order ? 2'b10 : 2'b11;
      end
    end
    wait_done();
    if (error_beats == 0) $error("no SLVERR or DECERR reached a client");
    if (error_reports == 0) $error("no failing response was reported for its job");
  endtask

  task automatic test_quiesce();
    randomize_knobs();
    add_random(40);
    for (int unsigned round = 0; round < 3; round++) begin
      int unsigned waited;
      wait_cycles($urandom_range(900, 200));
      quiesce <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!idle && waited < 5000);
      if (!idle) $error("idle_o not asserted %0d cycles after quiesce", waited);
      repeat ($urandom_range(
          400, 100
      )) begin
        @(posedge clk);
        if (!idle) $error("idle_o dropped while quiesced");
      end
      quiesce <= 1'b0;
    end
    // short quiesce pulses, so that some rise just as an address is prepared
    repeat (400) begin
      wait_cycles($urandom_range(12, 1));
      quiesce <= 1'b1;
      wait_cycles($urandom_range(6, 1));
      quiesce <= 1'b0;
    end
    wait_done();
  endtask

  task automatic test_kill();
    int unsigned cut;
    randomize_knobs();
    // A long read and write of job 1, cut once data is moving
    add_read(2, read_base(2) + 32 * $urandom_range(1000) + $urandom_range(31), 65536, 1);
    add_write(5, $urandom_range(31), 32768, 1);
    add_random(10, 4);
    cut = 0;
    do begin
      @(posedge clk);
      cut++;
    end while (!(r_beats > 200 && w_beats > 200) && cut < 20000);
    job_kill[1] <= 1'b1;
    // Requests of job 1 accepted while it is killed must come back fully killed,
    // so they go to the front of each client's queue.
    for (int unsigned c = RdFirst; c < Clients; c++) begin
      if (c < WrFirst) add_read(c, read_base(c) + 32 * $urandom_range(9999), random_len(), 1);
      else add_write(c, $urandom_range(31), random_len(), 1);
      todo[c].push_front(todo[c].pop_back());
    end
    add_random(5, 4);
    wait_cycles($urandom_range(800, 300));
    cut = 0;
    while (whole_kills == 0 && cut < 20000) begin
      @(posedge clk);
      cut++;
    end
    job_kill[1] <= 1'b0;
    job_kill[3] <= 1'b1;
    add_random(5, 4);
    wait_cycles($urandom_range(300, 50));
    job_kill[3] <= 1'b0;
    add_random(10, 4);
    wait_done();
    if (partial_reads == 0) $error("no read request was cut by a kill");
    if (partial_writes == 0) $error("no write request was cut by a kill");
    if (whole_kills == 0) $error("no request was accepted while its job was killed");
    $display(
        "kill: %0d killed read beats, %0d cut reads, %0d killed writes, %0d cut writes, %0d requests killed whole",
        killed_beats, partial_reads, killed_writes, partial_writes, whole_kills);
  endtask

  task automatic test_reset();
    randomize_knobs();
    for (int unsigned round = 0; round < 3; round++) begin
      add_random(20);
      wait_cycles($urandom_range(1500, 300));
      apply_reset($urandom_range(6, 1));
      // traffic straight after reset
      add_read(0, read_base(0) + $urandom_range(1 << 20), random_len(), 0);
      add_write(4, $urandom_range(31), random_len(), 0);
    end
    add_random(10);
    wait_done();
  endtask

  task automatic test_perf();
    int unsigned latencies[2] = '{40, 100};
    ar_ready_pct  = 100;
    aw_ready_pct  = 100;
    w_ready_pct   = 100;
    r_valid_pct   = 100;
    b_valid_pct   = 100;
    interleave    = 1'b0;
    rd_ready_pct  = 100;
    wr_valid_pct  = 100;
    rsp_ready_pct = 100;
    req_pct       = 100;
    foreach (latencies[i]) begin
      real read_rate;
      real write_rate;
      lat_min = latencies[i];
      lat_max = latencies[i];
      r_beats = 0;
      add_read(2, read_base(2) + 5, 65536, 0);
      wait_done();
      read_rate = real'(r_beats) / real'(last_r_beat - first_r_beat + 1);
      w_beats   = 0;
      add_write(5, 9, 65536, 0);
      wait_done();
      write_rate = real'(w_beats) / real'(last_w_beat - first_w_beat + 1);
      $display(
          "perf at latency %0d: read %0d beats at %.3f beats per cycle, write %0d beats at %.3f beats per cycle",
          latencies[i], r_beats, read_rate, w_beats, write_rate);
      if (read_rate < 0.99) $error("read throughput %.3f beats per cycle", read_rate);
      if (write_rate < 0.99) $error("write throughput %.3f beats per cycle", write_rate);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    pattern_seed = {$urandom, $urandom};
    for (int unsigned c = 0; c < Clients; c++)
    wr_next[c] = 48'h8000_0000_0000 + 48'h0100_0000_0000 * c;
    #0.25ns rst_ni = 1'b0;
    wait_cycles(5);
    @(negedge clk) rst_ni = 1'b1;
    case (test_name)
      "basic":   test_basic();
      "multi":   test_multi();
      "errors":  test_errors();
      "first":   test_first();
      "quiesce": test_quiesce();
      "kill":    test_kill();
      "reset":   test_reset();
      "perf":    test_perf();
      default:   $fatal(1, "unknown test %s", test_name);
    endcase
    $display("done: %0d reads, %0d writes checked in %0d cycles",
             done_count[0] + done_count[1] + done_count[2] + done_count[3],
             done_count[4] + done_count[5] + done_count[6] + done_count[7], cycle);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
