module abj_top_ldpc_tb;
  import abj_pkg::*;
  import abj_dpi_pkg::*;
  import abj_ldpc_tb_pkg::*;

  // REFERENCE MODEL AND FILE ACCESS
  import "DPI-C" function int ldpc_top_load(input string path, input longint addr);
  import "DPI-C" function chandle abj_model_ldpc_dpi_new();
  import "DPI-C" function void abj_model_ldpc_dpi_free(input chandle state);
  import "DPI-C" function int abj_model_ldpc_job_dpi(input chandle state, input byte desc[64], input int ring,
                                                     input int index, output byte entry[32]);
  import "DPI-C" function int abj_model_ldpc_expected_count(input chandle state);
  import "DPI-C" function longint abj_model_ldpc_expected_addr(input chandle state, input int i);
  import "DPI-C" function int abj_model_ldpc_expected_data(input chandle state, input int i);
  import "DPI-C" function int abj_model_ldpc_chunks_dpi(input int z, output int chunks, output int lanes,
                                                        output int m);
  import "DPI-C" function int abj_model_ldpc_set_index(input int z);

  localparam longint WatchdogDefault = 500_000;
  localparam int MaxCb = 16;
  localparam int MaxShown = 8;  // mismatches printed per job, the rest are counted

  // REGISTER MAP
  localparam int RegStatus = 'h00C, RegCplBaseLo = 'h040, RegCplBaseHi = 'h044, RegCplSize = 'h048;
  localparam int RegCplProd = 'h04C, RegCplCons = 'h050, RegCplCtrl = 'h054;
  localparam int RegLoaderWait = 'h060, RegLoaderWaitClr = 'h064;
  localparam int QBaseLo = 'h00, QBaseHi = 'h04, QSize = 'h08, QHead = 'h0C, QCtrl = 'h14;

  function automatic int qreg(int q, int offset);
    return 'h100 + 'h20 * q + offset;
  endfunction

  localparam int StOk = 0, StNoCodeTable = 7;
  localparam int OpLdpc = 1, OpCodeLoad = 3;
  localparam int StAborted = 3, StSlvErr = 5;
  localparam int IdHarqRd = 3, IdHarqWr = 4, IdOut = 5, IdResult = 6;

  // MEMORY MAP
  localparam longint RingBase  = 64'h0000_00A0_1000_0000;
  localparam longint CplBase   = 64'h0000_00A0_2000_0000;
  localparam longint TableBase = 64'h0000_00A0_3000_0004;
  localparam longint DataBase  = 64'h0000_00A1_0000_0000;
  localparam int     RingLog2  = 4;
  localparam int     CplLog2   = 6;
  localparam longint Guard     = 32;  // bytes checked on each side of the output and the code-block table

  // CLOCK, RESET, DESIGN AND BUS MODELS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic mem_rst_n = 1'b1;

  always #5ns clk = ~clk;

  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  axi_req_t  axi_req;
  axi_rsp_t  axi_rsp;
  logic      irq;

  abj_top #(
    .Cfg       (AbjDefaultCfg),
    .axi_req_t (axi_req_t),
    .axi_rsp_t (axi_rsp_t),
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .s_axil_req_i(axil_req),
    .s_axil_rsp_o(axil_rsp),
    .m_axi_req_o (axi_req),
    .m_axi_rsp_i (axi_rsp),
    .irq_o       (irq)
  );

  abj_axil_bfm #(
    .Inst      (0),
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t)
  ) u_bfm (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_o (axil_req),
    .rsp_i (axil_rsp)
  );

  abj_ldpc_axi_mem #(
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_mem (
    .clk_i (clk),
    .rst_ni(mem_rst_n),
    .req_i (axi_req),
    .rsp_o (axi_rsp)
  );

  // JOB RECORDS
  typedef struct {
    string label;
    string llr_file;
    string order_file;
    int    bg;
    int    z;
    int    kprime;
    int    num_cb;
    int    rv;
    int    qm;
    int    ncb;
    int    offset;
    int    stop_syn;
    int    stop_crc;
    int    maxit;
    int    tb_crc16;
    int    layers;
    int    harq;
    int    rd_buf;     // HARQ buffers by number, -1 for none
    int    wr_buf;
    string action;     // none, together, abort_wb or slverr_wb
    int    e[MaxCb];
  } spec_t;

  typedef struct {
    string          label;
    int             ring;
    int             index;
    int             opcode;
    logic [255:0]   entry;      // expected words 0 to 4, words 5 to 7 are 0
    longint         out_addr;
    longint         out_bytes;
    longint         cb_bits;    // output bits per code block
    longint         cb_addr;
    int             num_cb;
    logic [31:0]    cb_word1[MaxCb];
    int             edge_cycles;  // lane-chunk edge updates per iteration
    longint         in_addr;
    longint         in_bytes;
    int             harq;
    longint         harq_rd_addr;
    longint         harq_wr_addr;
    longint         harq_bytes;   // num_cb buffers of S bytes
    int             expect_status;  // -1 for the model's, else a stopped job without memory checks
    bit             live;
  } job_t;

  spec_t  specs[$];
  job_t   jobs[$];
  int     pending[4][$];  // job numbers per ring, in ring order
  chandle model;

  // Bytes the model writes, bytes that must keep their value, and where the design may write
  byte    expect_byte[longint];
  byte    expect_mask[longint];  // bits of an expected byte that are compared, all when absent
  byte    keep_byte[longint];
  int     allow_job[longint];
  int     allow_id[longint];

  // STATE
  longint cycle = 0;
  longint watchdog_limit = WatchdogDefault;
  int     errors = 0;
  int     stray_writes = 0;
  int     stray_reads = 0;
  string  test_name;
  string  case_dir;
  int     seed;
  int     sw_head[4];
  int     ring_prio[4];
  int     cpl_count = 0;   // completion entries seen
  int     sw_cons = 0;
  int     checked = 0;
  int     dropped = 0;       // jobs lost to a reset, which get no completion
  longint bytes_checked = 0;  // expected bytes compared with memory
  int     sent_blocks = 0;    // jobs whose expected output equals the transport block sent
  int     ack_interval = 64;
  bit     bus_busy = 1'b0;
  longint next_addr = DataBase;
  longint table_addr[2];
  int     status_seen[16];
  real    util_worst = 100.0;
  int     util_jobs = 0;
  longint harq_buf[int];     // HARQ buffer addresses by number
  longint harq_wr_open[$];   // HARQ write bursts without their B response, in issue order

  // Last LLR read address accepted, for the loader test
  longint llr_ar_addr = 0;
  int     llr_ar_count = 0;

  always @(posedge clk) begin
    if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id == 4'd2) begin
      llr_ar_addr = longint'(axi_req.ar.addr);
      llr_ar_count++;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) $fatal(1, "FAIL watchdog: test %s ran past %0d cycles", test_name, watchdog_limit);
  end

  // Mismatches are printed and counted, and the test fails at its end, because an $error ends some
  // simulators at the first one and hides the rest.
  function automatic void fail(string text);
    errors++;
    $display("[%0d] MISMATCH %s", cycle, text);
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  function automatic int draw(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(abj_rand(30) % unsigned'(hi - lo + 1));
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // REGISTER ACCESS
  // Tasks of several processes share the bus model, so each access holds a lock.
  task automatic reg_write(int addr, logic [31:0] data);
    logic [1:0] resp;
    int expect_resp;
    while (bus_busy) @(negedge clk);
    bus_busy = 1'b1;
    u_bfm.write(12'(addr), data, 4'hF, resp, expect_resp);
    bus_busy = 1'b0;
    check(resp == 2'b00, $sformatf("register write 0x%03h answered %0d", addr, resp));
  endtask

  task automatic reg_read(int addr, output logic [31:0] data);
    logic [1:0] resp;
    int expect_resp, expect_value, expect_mask;
    while (bus_busy) @(negedge clk);
    bus_busy = 1'b1;
    u_bfm.read(12'(addr), data, resp, expect_resp, expect_value, expect_mask);
    bus_busy = 1'b0;
    check(resp == 2'b00, $sformatf("register read 0x%03h answered %0d", addr, resp));
  endtask

  // MEMORY MODEL TIMING
  task automatic mem_timing(int ready_pct, int lat_min, int lat_max, int reorder_pct);
    u_mem.ready_pct = ready_pct;
    u_mem.lat_min = lat_min;
    u_mem.lat_max = lat_max;
    u_mem.reorder_pct = reorder_pct;
    $display("memory: ready %0d %%, latency %0d to %0d cycles, reorder %0d %%", ready_pct, lat_min, lat_max,
             reorder_pct);
  endtask

  // TEST INPUTS
  task automatic read_cases();
    int fd;
    int n;
    string label, llr_file, order_file, action;
    int bg, z, kprime, num_cb, rv, qm, ncb, offset, stop_syn, stop_crc, maxit, tb_crc16, layers;
    int harq, rd_buf, wr_buf;
    spec_t s;
    fd = $fopen({case_dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: cannot open %s/jobs.txt", test_name, case_dir);
    forever begin
      n = $fscanf(fd, "%s %s %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s", label, llr_file, order_file,
                  bg, z, kprime, num_cb, rv, qm, ncb, offset, stop_syn, stop_crc, maxit, tb_crc16, layers, harq,
                  rd_buf, wr_buf, action);
      if (n <= 0) break;
      s.label = label;
      s.llr_file = llr_file;
      s.order_file = order_file;
      s.bg = bg;
      s.z = z;
      s.kprime = kprime;
      s.num_cb = num_cb;
      s.rv = rv;
      s.qm = qm;
      s.ncb = ncb;
      s.offset = offset;
      s.stop_syn = stop_syn;
      s.stop_crc = stop_crc;
      s.maxit = maxit;
      s.tb_crc16 = tb_crc16;
      s.layers = layers;
      s.harq = harq;
      s.rd_buf = rd_buf;
      s.wr_buf = wr_buf;
      s.action = action;
      if (n != 20 || s.num_cb < 1 || s.num_cb > MaxCb)
        $fatal(1, "FAIL %s: unreadable job %0d in %s/jobs.txt", test_name, specs.size(), case_dir);
      for (int r = 0; r < s.num_cb; r++)
        if ($fscanf(fd, "%d", s.e[r]) != 1)
          $fatal(1, "FAIL %s: job %s lacks E of code block %0d", test_name, s.label, r);
      specs.push_back(s);
    end
    $fclose(fd);
    if (specs.size() == 0) $fatal(1, "FAIL %s: no job in %s/jobs.txt", test_name, case_dir);
    $display("%0d jobs read from %s", specs.size(), case_dir);
  endtask

  // Byte-aligned areas at random offsets, with room for the guard bytes between them
  function automatic longint alloc(longint bytes, longint align = 1);
    longint addr = next_addr + 2 * Guard + longint'(draw(0, 63));
    addr = (addr + align - 1) / align * align;
    next_addr = addr + bytes;
    return addr;
  endfunction

  // DESCRIPTORS
  function automatic logic [511:0] ldpc_desc(spec_t s, int tag, longint in_addr, longint out_addr,
                                             longint cb_addr, longint order_addr, longint harq_rd_addr = 0,
                                             longint harq_wr_addr = 0);
    logic [511:0] d = '0;
    d[31:0] = 32'(OpLdpc) | 32'(s.bg - 1) << 8 | 32'(s.rv) << 9 | 32'(s.qm) << 11 | 32'(s.harq) << 15 |
              32'(s.offset) << 17 | 32'(s.stop_syn) << 19 | 32'(s.stop_crc) << 20 | 32'(s.maxit) << 21 |
              32'(s.tb_crc16) << 26;
    d[256+:64] = harq_rd_addr;
    d[320+:64] = harq_wr_addr;
    d[63:32] = tag;
    d[95:64] = 32'(s.z) | 32'(s.kprime) << 16;
    d[127:96] = 32'(s.ncb) | 32'(s.num_cb) << 16 | 32'(s.layers) << 24;
    d[128+:64] = in_addr;
    d[192+:64] = out_addr;
    d[384+:64] = cb_addr;
    d[448+:64] = order_addr;
    return d;
  endfunction

  function automatic logic [511:0] code_load_desc(int bg, int tag);
    logic [511:0] d = '0;
    d[31:0] = 32'(OpCodeLoad) | 32'(bg - 1) << 8;
    d[63:32] = tag;
    d[128+:64] = table_addr[bg-1];
    return d;
  endfunction

  // Edges of the decoded rows, read from the code table in memory
  function automatic int decoded_edges(int bg, int z, int layers);
    int edges = bg == 1 ? 316 : 197;
    int rows = layers != 0 ? layers : (bg == 1 ? 46 : 42);
    longint base = table_addr[bg-1] + 32 + 4 * edges * abj_model_ldpc_set_index(z);
    int count = 0;
    for (int e = 0; e < edges; e++)
      if (int'(abj_mem_read32(base + 4 * e) >>> 24 & 'h3F) < rows) count++;
    return count;
  endfunction

  // Runs the model on the descriptor, sets up the checks and places it in the ring. The doorbell
  // is separate so that several descriptors can be announced at once.
  task automatic submit(int ring, logic [511:0] desc, string label, longint out_addr = 0, longint out_bytes = 0,
                        longint cb_bits = 0, longint cb_addr = 0, int num_cb = 0, int edge_cycles = 0,
                        longint harq_wr_addr = 0, longint harq_stride = 0, longint harq_used = 0);
    job_t j;
    byte d[64];
    byte entry[32];
    int number = jobs.size();
    int slot;
    int count;
    int status;
    if (pending[ring].size() >= (1 << RingLog2)) begin
      doorbell(ring);
      while (pending[ring].size() >= (1 << RingLog2)) wait_cycles(16);
    end
    for (int b = 0; b < 64; b++) d[b] = desc[8*b+:8];
    j.label = label;
    j.ring = ring;
    j.index = sw_head[ring];
    j.opcode = int'(desc[7:0]);
    j.out_addr = out_addr;
    j.out_bytes = out_bytes;
    j.cb_bits = cb_bits;
    j.cb_addr = cb_addr;
    j.num_cb = num_cb;
    j.edge_cycles = edge_cycles;
    j.in_addr = 0;
    j.in_bytes = 0;
    j.harq = int'(desc[16:15]);
    j.harq_rd_addr = desc[256+:64];
    j.harq_wr_addr = harq_wr_addr;
    j.harq_bytes = harq_stride * longint'(num_cb);
    j.expect_status = -1;
    j.live = 1'b1;
    status = abj_model_ldpc_job_dpi(model, d, ring, j.index, entry);
    if (status != 0) $fatal(1, "FAIL %s: the model returned %0d for %s", test_name, status, label);
    for (int b = 0; b < 32; b++) j.entry[8*b+:8] = entry[b];
    for (int r = 0; r < MaxCb; r++) j.cb_word1[r] = '0;

    // Expected writes: output bytes and word 1 of each code-block entry
    count = abj_model_ldpc_expected_count(model);
    for (int i = 0; i < count; i++) begin
      longint a = abj_model_ldpc_expected_addr(model, i);
      byte v = byte'(abj_model_ldpc_expected_data(model, i));
      if (a >= out_addr && a < out_addr + out_bytes) begin
        allow_id[a] = IdOut;
      end else if (a >= cb_addr && a < cb_addr + 16 * num_cb && (a - cb_addr) % 16 >= 4 &&
                   (a - cb_addr) % 16 < 8) begin
        allow_id[a] = IdResult;
        j.cb_word1[int'((a-cb_addr)/16)][8*int'((a-cb_addr)%4)+:8] = v;
      end else if (harq_stride > 0 && a >= harq_wr_addr && a < harq_wr_addr + j.harq_bytes) begin
        allow_id[a] = IdHarqWr;
      end else begin
        $fatal(1, "FAIL %s: the model writes 0x%h outside the areas of %s", test_name, a, label);
      end
      expect_byte[a] = v;
      allow_job[a] = number;
    end

    // Performance words may be written, and every other byte of the windows must keep its value
    for (int r = 0; r < num_cb; r++)
      for (int k = 8; k < 16; k++) begin
        allow_job[cb_addr+longint'(16*r)+longint'(k)] = number;
        allow_id[cb_addr+longint'(16*r)+longint'(k)] = IdResult;
      end
    // The bits of a buffer's last byte past position Ncb - 1 and the bytes up to the next block's
    // buffer carry no soft value, so they may be written with anything.
    for (int r = 0; r < num_cb && harq_stride > 0; r++) begin
      longint first = harq_wr_addr + harq_stride * longint'(r);
      if ((harq_used * 6) % 8 != 0) expect_mask[first+(harq_used*6+7)/8-1] = byte'((1 << ((harq_used * 6) % 8)) - 1);
      for (longint a = first + (harq_used * 6 + 7) / 8; a < first + harq_stride; a++) begin
        allow_job[a] = number;
        allow_id[a] = IdHarqWr;
      end
    end
    if (num_cb > 0) begin
      for (longint a = out_addr - Guard; a < out_addr + out_bytes + Guard; a++) protect(a);
      for (longint a = cb_addr - Guard; a < cb_addr + longint'(16 * num_cb) + Guard; a++) protect(a);
      for (longint a = harq_wr_addr - Guard; a < harq_wr_addr + j.harq_bytes + Guard && harq_stride > 0; a++)
        protect(a);
    end

    slot = sw_head[ring] % (1 << RingLog2);
    for (int b = 0; b < 64; b++) abj_mem_write8(RingBase + longint'('h1000 * ring + 64 * slot) + longint'(b), int'(d[b]));
    sw_head[ring] = (sw_head[ring] + 1) & 'hFFFF;
    jobs.push_back(j);
    pending[ring].push_back(number);
  endtask

  // An expected byte starts as its complement, so a missing write cannot match by chance.
  function automatic void protect(longint a);
    if (expect_byte.exists(a)) abj_mem_write8(a, int'(byte'(~expect_byte[a])));
    else if (!allow_job.exists(a)) keep_byte[a] = byte'(abj_mem_read8(a));
  endfunction

  task automatic submit_ldpc(int ring, spec_t s, string label = "");
    longint in_addr, out_addr, cb_addr, order_addr = 0;
    longint harq_rd_addr = 0, harq_wr_addr = 0, ncb, stride;
    longint total_e = 0;
    longint l_cb = s.num_cb > 1 ? 24 : 0;
    longint out_bytes = longint'(s.num_cb) * (longint'(s.kprime) - l_cb) / 8;
    int chunks, lanes, m;
    int loaded;
    for (int r = 0; r < s.num_cb; r++) total_e += longint'(s.e[r]);
    in_addr = alloc(total_e);
    loaded = ldpc_top_load({case_dir, "/", s.llr_file}, in_addr);
    if (longint'(loaded) != total_e)
      $fatal(1, "FAIL %s: %s holds %0d LLRs, the job needs %0d", test_name, s.llr_file, loaded, total_e);
    if (s.order_file != "-") begin
      order_addr = alloc(2 * 316, 2);
      if (ldpc_top_load({case_dir, "/", s.order_file}, order_addr) <= 0)
        $fatal(1, "FAIL %s: cannot load %s", test_name, s.order_file);
    end
    cb_addr = alloc(16 * s.num_cb);
    for (int r = 0; r < s.num_cb; r++) abj_mem_write32(cb_addr + 16 * r, s.e[r]);
    out_addr = alloc(out_bytes);
    void'(abj_model_ldpc_chunks_dpi(s.z, chunks, lanes, m));

    // HARQ buffers of S bytes per code block, S = ceil(6 Ncb / 8) rounded up to 32
    ncb = s.ncb != 0 ? longint'(s.ncb) : longint'(s.bg == 1 ? 66 : 50) * longint'(s.z);
    stride = ((6 * ncb + 7) / 8 + 31) / 32 * 32;
    if (s.harq != 0) begin
      if (s.rd_buf >= 0 && !harq_buf.exists(s.rd_buf)) harq_buf[s.rd_buf] = alloc(stride * s.num_cb);
      if (s.wr_buf >= 0 && !harq_buf.exists(s.wr_buf)) harq_buf[s.wr_buf] = alloc(stride * s.num_cb);
      if (s.rd_buf >= 0) harq_rd_addr = harq_buf[s.rd_buf];
      if (s.wr_buf >= 0) harq_wr_addr = harq_buf[s.wr_buf];
    end
    submit(ring, ldpc_desc(s, 32'h1D00_0000 | jobs.size(), in_addr, out_addr, cb_addr, order_addr, harq_rd_addr,
                           harq_wr_addr),
           label != "" ? label : s.label, out_addr, out_bytes, longint'(s.kprime) - l_cb, cb_addr, s.num_cb,
           decoded_edges(s.bg, s.z, s.layers) * chunks, harq_wr_addr, s.harq != 0 ? stride : 0, ncb);
    jobs[jobs.size()-1].in_addr = in_addr;
    jobs[jobs.size()-1].in_bytes = total_e;
    check_sent(s, jobs[jobs.size()-1]);
  endtask

  // Where the model finds the transport-block CRC good, its output must be the block that was sent.
  // This guards the test set-up (addresses, E layout, bit order), not the design.
  task automatic check_sent(spec_t s, job_t j);
    string path = {case_dir, "/", s.llr_file.substr(0, s.llr_file.len() - 5), ".tb"};
    longint sent_addr;
    bit zero = 1'b1;
    if (!j.entry[56]) return;
    for (longint i = 0; i < j.out_bytes; i++)
      if (expect_byte.exists(j.out_addr + i) && expect_byte[j.out_addr+i] != 0) zero = 1'b0;
    if (zero) begin
      $display("note: %s decodes to an all-zero block, which passes the CRC", j.label);
      return;
    end
    sent_addr = alloc(j.out_bytes);
    if (longint'(ldpc_top_load(path, sent_addr)) != j.out_bytes)
      $fatal(1, "FAIL %s: %s does not hold the %0d bytes of %s", test_name, path, j.out_bytes, j.label);
    for (longint i = 0; i < j.out_bytes; i++)
      if (!expect_byte.exists(j.out_addr + i) || expect_byte[j.out_addr+i] != byte'(abj_mem_read8(sent_addr + i)))
        $fatal(1, "FAIL %s: the model decodes %s to other bytes than were sent (offset %0d)", test_name, j.label, i);
    sent_blocks++;
  endtask

  task automatic doorbell(int ring);
    reg_write(qreg(ring, QHead), sw_head[ring]);
  endtask

  // A job stopped on purpose completes with that status and HARQ_INCOMPLETE, and writes 0 in the
  // flags and counts. Its areas may hold any partial result.
  function automatic void expect_stopped(int number, int status);
    logic [255:0] e = '0;
    e[31:0] = jobs[number].entry[31:0];
    e[39:32] = 8'(status);
    e[41:40] = jobs[number].entry[41:40];
    e[55:48] = jobs[number].entry[55:48];
    e[58] = 1'b1;
    e[79:64] = jobs[number].entry[79:64];
    jobs[number].entry = e;
    jobs[number].expect_status = status;
  endfunction

  // HARQ reads of a job wait for the B responses of every HARQ write of the jobs started before it.
  // All jobs of these tests run on ring 0, so start order is submission order.
  function automatic int harq_writer(longint a);
    foreach (jobs[n])
      if (jobs[n].harq_bytes > 0 && a >= jobs[n].harq_wr_addr && a < jobs[n].harq_wr_addr + jobs[n].harq_bytes)
        return n;
    return -1;
  endfunction

  // A burst may start at the aligned beat that holds the first byte of the buffer.
  function automatic void check_harq_read(longint a);
    int reader = -1;
    foreach (jobs[n])
      if (jobs[n].live && jobs[n].harq == 2 && a >= (jobs[n].harq_rd_addr & ~longint'(31)) &&
          a < jobs[n].harq_rd_addr + jobs[n].harq_bytes)
        reader = n;
    if (reader < 0) begin
      fail($sformatf("HARQ read at 0x%h outside the read buffer of every running job", a));
      return;
    end
    foreach (harq_wr_open[k]) begin
      int writer = harq_writer(harq_wr_open[k]);
      if (writer >= 0 && writer < reader)
        fail($sformatf("HARQ read of %s at 0x%h while the HARQ write of %s at 0x%h has no B response",
                       jobs[reader].label, a, jobs[writer].label, harq_wr_open[k]));
    end
  endfunction

  longint harq_aw_addr = 0;
  int     harq_aw_count = 0;

  always @(posedge clk) begin
    if (!rst_n) harq_wr_open.delete();
    else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready && axi_req.aw.id == 4'(IdHarqWr)) begin
        harq_aw_addr = longint'(axi_req.aw.addr);
        harq_aw_count++;
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id == 4'(IdHarqRd))
        check_harq_read(longint'(axi_req.ar.addr));
      if (axi_rsp.b_valid && axi_req.b_ready && axi_rsp.b.id == 4'(IdHarqWr) && harq_wr_open.size() != 0)
        void'(harq_wr_open.pop_front());
      if (axi_req.aw_valid && axi_rsp.aw_ready && axi_req.aw.id == 4'(IdHarqWr))
        harq_wr_open.push_back(longint'(axi_req.aw.addr));
    end
  end

  // COMPLETION CHECKS
  function automatic string status_name(int status);
    string names[9] = '{"OK", "DESC_ERROR", "UNSUPPORTED", "ABORTED", "TIMEOUT", "SLVERR", "DECERR",
                        "NO_CODE_TABLE", "TABLE_ERROR"};
    if (status >= 0 && status < 9) return names[status];
    return $sformatf("status %0d", status);
  endfunction

  function automatic string where(job_t j, longint a);
    if (a >= j.out_addr - Guard && a < j.out_addr + j.out_bytes + Guard) begin
      if (a < j.out_addr || a >= j.out_addr + j.out_bytes)
        return $sformatf("output guard byte %0d", a - j.out_addr);
      return $sformatf("code block %0d output byte offset %0d", 8 * (a - j.out_addr) / j.cb_bits, a - j.out_addr);
    end
    if (j.harq_bytes > 0 && a >= j.harq_wr_addr - Guard && a < j.harq_wr_addr + j.harq_bytes + Guard)
      return $sformatf("HARQ write buffer byte offset %0d", a - j.harq_wr_addr);
    if (a < j.cb_addr || a >= j.cb_addr + 16 * j.num_cb)
      return $sformatf("code-block table guard byte %0d", a - j.cb_addr);
    return $sformatf("code block %0d table word %0d byte %0d", (a - j.cb_addr) / 16, ((a - j.cb_addr) % 16) / 4,
                     (a - j.cb_addr) % 4);
  endfunction

  function automatic void check_data_write(data_write_t w);
    if (allow_job.exists(w.addr) && allow_id[w.addr] == w.id && jobs[allow_job[w.addr]].live) return;
    stray_writes++;
    if (stray_writes <= 20)
      fail($sformatf("write with ID %0d of 0x%02h at 0x%h, where no running job writes with that ID%s", w.id,
                     w.data, w.addr, allow_job.exists(w.addr) ? $sformatf(" (area of %s, ID %0d)",
                     jobs[allow_job[w.addr]].label, allow_id[w.addr]) : ""));
  endfunction

  // An LLR burst covers only beats that hold LLRs of a running job, so unscheduled blocks read none.
  function automatic void check_llr_read(read_t r);
    longint first = r.addr & ~longint'(31);
    longint last = first + 32 * longint'(r.beats);
    foreach (jobs[n]) begin
      longint lo = jobs[n].in_addr & ~longint'(31);
      longint hi = (jobs[n].in_addr + jobs[n].in_bytes + 31) & ~longint'(31);
      if (jobs[n].live && jobs[n].in_bytes > 0 && first >= lo && last <= hi) return;
    end
    stray_reads++;
    if (stray_reads <= 20)
      fail($sformatf("LLR read of %0d beats at 0x%h outside the LLRs of every running job", r.beats, r.addr));
  endfunction

  // Checks memory and the performance words once the entry has arrived, then releases the areas.
  function automatic void check_job_memory(int number, logic [255:0] seen_entry);
    job_t j = jobs[number];
    int shown = 0;
    int bad = 0;
    string tag = $sformatf("%s (ring %0d index %0d)", j.label, j.ring, j.index);
    for (int pass = 0; pass < 3; pass++) begin
      longint lo = pass == 0 ? j.out_addr - Guard : (pass == 1 ? j.cb_addr - Guard : j.harq_wr_addr - Guard);
      longint hi = pass == 0 ? j.out_addr + j.out_bytes + Guard :
                   (pass == 1 ? j.cb_addr + longint'(16 * j.num_cb) + Guard : j.harq_wr_addr + j.harq_bytes + Guard);
      if (j.num_cb == 0 || pass == 2 && j.harq_bytes == 0) break;
      for (longint a = lo; a < hi; a++) begin
        byte seen = byte'(abj_mem_read8(a));
        bit expected = expect_byte.exists(a) && allow_job[a] == number && j.expect_status < 0;
        byte mask = expect_mask.exists(a) ? expect_mask[a] : 8'hFF;
        if (expected) bytes_checked++;
        if (expected && ((seen ^ expect_byte[a]) & mask) != 0 ||
            !expected && keep_byte.exists(a) && seen != keep_byte[a] && !(allow_job.exists(a) && allow_job[a] == number)) begin
          bad++;
          if (shown++ < MaxShown)
            fail($sformatf("%s, %s at 0x%h: expected 0x%02h, seen 0x%02h%s", tag, where(j, a), a,
                           expected ? expect_byte[a] : keep_byte[a], seen, expected ? "" : " (must not change)"));
        end
        if (allow_job.exists(a) && allow_job[a] == number) begin
          expect_byte.delete(a);
          expect_mask.delete(a);
          allow_job.delete(a);
          allow_id.delete(a);
        end
        keep_byte.delete(a);
      end
    end
    if (bad > MaxShown) fail($sformatf("%s: %0d bytes differ in all", tag, bad));

    // Performance counts, against limits only
    if (j.opcode == OpLdpc && seen_entry[39:32] == 8'(StOk)) begin
      int unsigned decode = seen_entry[191:160];
      int unsigned hazard = seen_entry[223:192];
      int unsigned bank = seen_entry[255:224];
      int iterations = int'(seen_entry[111:96]);
      longint unsigned edge_cycles = longint'(j.edge_cycles) * longint'(iterations);
      longint unsigned cb_decode_sum = 0;
      for (int r = 0; r < j.num_cb; r++) begin
        int unsigned cb_decode = abj_mem_read32(j.cb_addr + 16 * r + 8);
        int unsigned cb_stalls = abj_mem_read32(j.cb_addr + 16 * r + 12);
        if (!j.cb_word1[r][31]) continue;
        cb_decode_sum += longint'(cb_decode);
        check(cb_decode > 0, $sformatf("%s code block %0d: DECODE_CYCLES is 0", tag, r));
        check(longint'(cb_decode) < watchdog_limit, $sformatf("%s code block %0d: DECODE_CYCLES %0d past the test length",
                                                    tag, r, cb_decode));
        check(32'(cb_stalls[15:0]) <= cb_decode && 32'(cb_stalls[31:16]) <= cb_decode,
              $sformatf("%s code block %0d: stalls %0d and %0d above DECODE_CYCLES %0d", tag, r, cb_stalls[15:0],
                        cb_stalls[31:16], cb_decode));
        $display("  code block %0d: %0d iterations, %0d decode cycles, %0d edge cycles (%.1f %%), %0d hazard and %0d bank stalls",
                 r, j.cb_word1[r][4:0], cb_decode, j.edge_cycles * int'(j.cb_word1[r][4:0]),
                 cb_decode == 0 ? 0.0 : 100.0 * real'(j.edge_cycles * int'(j.cb_word1[r][4:0])) / real'(cb_decode),
                 cb_stalls[15:0], cb_stalls[31:16]);
      end
      if (iterations > 0) begin
        check(decode > 0, $sformatf("%s: DECODE_CYCLES is 0 with %0d iterations", tag, iterations));
        check(hazard <= decode && bank <= decode,
              $sformatf("%s: stalls %0d and %0d above DECODE_CYCLES %0d", tag, hazard, bank, decode));
        $display("  job: %0d decode cycles (code blocks %0d), %0d edge cycles, utilization %.1f %%, %0d hazard and %0d bank stalls",
                 decode, cb_decode_sum, edge_cycles, decode == 0 ? 0.0 : 100.0 * real'(edge_cycles) / real'(decode),
                 hazard, bank);
        if (decode != 0 && 100.0 * real'(edge_cycles) / real'(decode) < util_worst)
          util_worst = 100.0 * real'(edge_cycles) / real'(decode);
        util_jobs++;
      end
    end
    jobs[number].live = 1'b0;
  endfunction

  function automatic longint cpl_entry(int count);
    int slot = count % (1 << CplLog2);
    return CplBase + longint'(32 * slot);
  endfunction

  function automatic void check_completion(cpl_write_t c);
    logic [255:0] w;
    longint expect_addr = cpl_entry(cpl_count);
    int ring;
    int number;
    job_t j;
    string tag;
    for (int i = 0; i < 8; i++) w[32*i+:32] = abj_mem_read32(c.addr + 4 * i);
    cpl_count++;
    check(c.addr == expect_addr, $sformatf("completion entry written at 0x%h, expected entry %0d at 0x%h", c.addr,
                                           cpl_count - 1, expect_addr));
    ring = int'(w[41:40]);
    if (pending[ring].size() == 0) begin
      fail($sformatf("completion on ring %0d with nothing pending there: tag 0x%08h %s index %0d", ring, w[31:0],
                     status_name(int'(w[39:32])), w[79:64]));
      return;
    end
    number = pending[ring].pop_front();
    j = jobs[number];
    tag = $sformatf("%s (ring %0d index %0d)", j.label, ring, j.index);
    status_seen[w[35:32]]++;
    $display("[%0d] completion %s: %s, %0d code blocks, %0d iterations (largest %0d), syndrome weight %0d, TB CRC %0d, CB CRC %0d",
             cycle, tag, status_name(int'(w[39:32])), w[95:80], w[111:96], w[119:112], w[159:128], w[56], w[57]);
    if (w[79:64] != 16'(j.index))
      fail($sformatf("ring %0d: completion for index %0d, expected index %0d (%s) in ring order", ring, w[79:64],
                     j.index, j.label));
    if (w[39:32] != j.entry[39:32])
      fail($sformatf("%s: status %s, expected %s", tag, status_name(int'(w[39:32])),
                     status_name(int'(j.entry[39:32]))));
    if (w[31:0] != j.entry[31:0]) fail($sformatf("%s: TAG 0x%08h, expected 0x%08h", tag, w[31:0], j.entry[31:0]));
    if (w[63:40] != j.entry[63:40])
      fail($sformatf("%s: word 1 0x%08h, expected 0x%08h (queue, opcode, TB_CRC_OK, CB_CRC_ALL, HARQ_INCOMPLETE)",
                     tag, w[63:32], j.entry[63:32]));
    if (w[95:80] != j.entry[95:80])
      fail($sformatf("%s: CB_DONE %0d, expected %0d", tag, w[95:80], j.entry[95:80]));
    if (w[127:96] != j.entry[127:96])
      fail($sformatf("%s: word 3 0x%08h (ITERATIONS %0d, MAX_ITERATIONS %0d), expected 0x%08h (%0d, %0d)", tag,
                     w[127:96], w[111:96], w[119:112], j.entry[127:96], j.entry[111:96], j.entry[119:112]));
    if (w[159:128] != j.entry[159:128])
      fail($sformatf("%s: SYNDROME_WEIGHT %0d, expected %0d", tag, w[159:128], j.entry[159:128]));
    check_job_memory(number, w);
    checked++;
  endfunction

  // Data writes are checked as they land and entries when their B response returns.
  initial begin
    forever begin
      @(posedge clk);
      while (u_mem.llr_log.size() != 0) check_llr_read(u_mem.llr_log.pop_front());
      while (u_mem.data_log.size() != 0) check_data_write(u_mem.data_log.pop_front());
      while (u_mem.cpl_log.size() != 0) check_completion(u_mem.cpl_log.pop_front());
    end
  end

  // Checked entries are overwritten with a pattern before CPL_CONS passes them.
  initial begin
    forever begin
      wait_cycles(ack_interval);
      while (bus_busy) @(negedge clk);
      bus_busy = 1'b1;
      if (rst_n && cpl_count != sw_cons) begin
        logic [1:0] resp;
        int expect_resp;
        for (int i = sw_cons; i < cpl_count; i++) abj_mem_fill(cpl_entry(i), 32, 'hA5);
        sw_cons = cpl_count;
        u_bfm.write(12'(RegCplCons), 32'(sw_cons & 'hFFFF), 4'hF, resp, expect_resp);
        check(resp == 2'b00, $sformatf("CPL_CONS write answered %0d", resp));
      end
      bus_busy = 1'b0;
    end
  end

  function automatic int outstanding();
    int n = 0;
    for (int q = 0; q < 4; q++) n += pending[q].size();
    return n;
  endfunction

  task automatic wait_idle(longint limit);
    longint start = cycle;
    while (outstanding() != 0) begin
      if (cycle - start > limit)
        $fatal(1, "FAIL watchdog: %0d jobs without a completion after %0d cycles", outstanding(), limit);
      wait_cycles(16);
    end
  endtask

  // SETUP
  // The bus lock is held across the reset so that no register access straddles it.
  task automatic reset_engine(int cycles);
    while (bus_busy) @(negedge clk);
    bus_busy = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    abj_model_reset(0);
    wait_cycles(cycles);
    @(negedge clk);
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
    wait_cycles(3);
    u_mem.data_log.delete();
    u_mem.cpl_log.delete();
    u_mem.llr_log.delete();
    cpl_count = 0;
    sw_cons = 0;
    for (int q = 0; q < 4; q++) begin
      sw_head[q] = 0;
      pending[q].delete();
    end
    expect_byte.delete();
    keep_byte.delete();
    allow_job.delete();
    allow_id.delete();
    foreach (jobs[n]) begin
      if (jobs[n].live) dropped++;
      jobs[n].live = 1'b0;
    end
    if (model != null) abj_model_ldpc_dpi_free(model);
    model = abj_model_ldpc_dpi_new();
    harq_buf.delete();
    expect_mask.delete();
    bus_busy = 1'b0;
  endtask

  task automatic setup_rings();
    reg_write(RegCplCtrl, 0);
    reg_write(RegCplBaseLo, CplBase[31:0]);
    reg_write(RegCplBaseHi, 32'(CplBase >> 32));
    reg_write(RegCplSize, CplLog2);
    abj_mem_fill(CplBase, 32 << CplLog2, 'hA5);
    reg_write(RegCplCtrl, 1);
    for (int q = 0; q < 4; q++) begin
      longint base = RingBase + 'h1000 * q;
      reg_write(qreg(q, QBaseLo), base[31:0]);
      reg_write(qreg(q, QBaseHi), 32'(base >> 32));
      reg_write(qreg(q, QSize), RingLog2);
      reg_write(qreg(q, QCtrl), ring_prio[q] << 4 | 1);
    end
  endtask

  task automatic load_tables();
    table_addr[0] = TableBase;
    table_addr[1] = TableBase + 'h4004;
    for (int bg = 1; bg <= 2; bg++)
      if (ldpc_top_load($sformatf("%s/code_table_bg%0d.bin", case_dir, bg), table_addr[bg-1]) <= 0)
        $fatal(1, "FAIL %s: no code table for BG%0d in %s", test_name, bg, case_dir);
  endtask

  task automatic code_load();
    logic [31:0] status;
    submit(0, code_load_desc(1, 32'hC0DE_0001), "code_load_bg1");
    submit(0, code_load_desc(2, 32'hC0DE_0002), "code_load_bg2");
    doorbell(0);
    wait_idle(20_000);
    reg_read(RegStatus, status);
    check(status[4:3] == 2'b11, $sformatf("STATUS 0x%08h after both code loads, BG1_LOADED and BG2_LOADED not set",
                                          status));
  endtask

  task automatic start(int ready_pct, int lat_min, int lat_max, int reorder_pct);
    mem_timing(ready_pct, lat_min, lat_max, reorder_pct);
    reset_engine(5);
    setup_rings();
    load_tables();
    code_load();
  endtask

  // TESTS
  // Every job of the case file on ring 0, announced in groups of up to four.
  task automatic test_directed();
    start(90, 1, 24, 50);
    for (int n = 0; n < specs.size(); n++) begin
      submit_ldpc(0, specs[n]);
      if (n % 4 == 3 || n == specs.size() - 1) doorbell(0);
    end
    wait_idle(watchdog_limit);
  endtask

  // Three jobs on each ring, one doorbell per ring, written back to back
  task automatic test_queues();
    ring_prio = '{0, 1, 1, 3};
    start(80, 4, 40, 70);
    for (int n = 0; n < specs.size(); n++) submit_ldpc(n % 4, specs[n]);
    for (int q = 0; q < 4; q++) doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  task automatic test_random();
    int count = 8;
    void'($value$plusargs("jobs=%d", count));
    for (int q = 0; q < 4; q++) ring_prio[q] = draw(0, 3);
    ack_interval = draw(8, 400);
    start(draw(40, 100), 1, draw(1, 120), draw(0, 100));
    $display("ring priorities %0d %0d %0d %0d, acknowledge every %0d cycles", ring_prio[0], ring_prio[1],
             ring_prio[2], ring_prio[3], ack_interval);
    for (int n = 0; n < count; n++) begin
      int pick = draw(0, specs.size() - 1);
      int ring = draw(0, 3);
      submit_ldpc(ring, specs[pick], $sformatf("%s#%0d", specs[pick].label, n));
      if (draw(0, 1) == 1) doorbell(ring);
      if (draw(0, 3) == 0) wait_cycles(draw(1, 3000));
    end
    for (int q = 0; q < 4; q++) doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // The first job runs two blocks of 20 fixed iterations, at least 19,000 cycles of edge updates
  // each, so a reset 12,000 cycles after its first LLR read lands inside the decode. The second job
  // then runs once without code tables and once with them.
  task automatic test_reset_mid();
    logic [31:0] status;
    int llr_reads;
    longint start_cycle;
    start(90, 1, 24, 50);
    llr_reads = u_mem.ar_count[2];
    submit_ldpc(0, specs[0]);
    doorbell(0);
    start_cycle = cycle;
    while (u_mem.ar_count[2] == llr_reads) begin
      if (pending[0].size() == 0) $fatal(1, "FAIL %s: the long job completed without reading LLRs", test_name);
      if (cycle - start_cycle > 100_000) $fatal(1, "FAIL watchdog: no LLR read within 100000 cycles");
      wait_cycles(1);
    end
    wait_cycles(12_000);
    check(pending[0].size() == 1, "the long job completed before the reset");
    $display("[%0d] reset with %0d reads and %0d writes open, %0d output and %0d result bursts written", cycle,
             u_mem.reads_open, u_mem.writes_open, u_mem.aw_count[IdOut], u_mem.aw_count[IdResult]);
    while (u_mem.llr_log.size() != 0) check_llr_read(u_mem.llr_log.pop_front());
    while (u_mem.data_log.size() != 0) check_data_write(u_mem.data_log.pop_front());
    reset_engine(4);
    reg_read(RegStatus, status);
    check(status[4:3] == 2'b00, $sformatf("STATUS 0x%08h after reset, code tables still registered", status));
    setup_rings();
    submit_ldpc(1, specs[1], {specs[1].label, "_no_table"});
    doorbell(1);
    wait_idle(20_000);
    code_load();
    submit_ldpc(1, specs[1]);
    doorbell(1);
    wait_idle(watchdog_limit);
    check(status_seen[StNoCodeTable] == 1, "no NO_CODE_TABLE completion after the reset");
  endtask

  // One job at a time with a fast memory, judged against the specification's 85 % figure.
  task automatic test_utilization();
    start(100, 1, 4, 0);
    for (int n = 0; n < specs.size(); n++) begin
      submit_ldpc(0, specs[n]);
      doorbell(0);
      wait_idle(watchdog_limit);
    end
    $display("utilization: lowest %.1f %% of decode cycles with edge updates over %0d jobs, specification 85 %%",
             util_worst, util_jobs);
    check(util_jobs == specs.size(), $sformatf("utilization measured on %0d of %0d jobs", util_jobs, specs.size()));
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

  task automatic test_loader();
    localparam int Latency = 100;
    int n = 0;
    logic [31:0] wait_cycles_seen;
    start(100, Latency, Latency, 0);
    while (n < specs.size()) begin
      string group = group_of(specs[n].label);
      longint warm_lo, warm_hi;
      int blocks = 0;
      int seen;
      longint t0;
      submit_ldpc(0, specs[n++]);
      warm_lo = jobs[jobs.size()-1].in_addr & ~longint'(31);
      warm_hi = jobs[jobs.size()-1].in_addr + jobs[jobs.size()-1].in_bytes;
      while (n < specs.size() && group_of(specs[n].label) == group) begin
        blocks += specs[n].num_cb;
        submit_ldpc(0, specs[n++]);
      end
      reg_write(RegLoaderWaitClr, 0);
      seen = llr_ar_count;
      doorbell(0);

      // The first LLR read past the warm-up block
      t0 = cycle;
      while (llr_ar_count == seen || (llr_ar_addr >= warm_lo && llr_ar_addr < warm_hi)) begin
        if (cycle - t0 > 200_000) $fatal(1, "FAIL watchdog: %s: no LLR read past the warm-up block", group);
        if (llr_ar_count != seen) seen = llr_ar_count;
        wait_cycles(1);
      end
      wait_cycles(Latency + 16 + 50);

      // The warm-up block of the floor group lands for longer than the decoder takes to load its
      // edge list, so the count must have moved. A small block can land before the edge list
      // is in, and then the decoder never waits for it.
      reg_read(RegLoaderWait, wait_cycles_seen);
      $display("loader %s: LOADER_WAIT %0d cycles for the warm-up block", group, wait_cycles_seen);
      if (group == "floor")
        check(wait_cycles_seen != 0, $sformatf("loader %s: LOADER_WAIT did not count the warm-up block",
                                               group));
      reg_write(RegLoaderWaitClr, 0);
      wait_idle(watchdog_limit);
      reg_read(RegLoaderWait, wait_cycles_seen);
      $display("loader %s: LOADER_WAIT %0d cycles over the %0d code blocks after the warm-up, memory latency %0d",
               group, wait_cycles_seen, blocks, Latency);
      // BG1 Z = 384 with E = Ncb at two iterations, without and with HARQ combining
      if (group == "floor" || group == "harq")
        check(wait_cycles_seen == 0, $sformatf("loader %s: LOADER_WAIT %0d, the specification allows 0",
                                               group, wait_cycles_seen));
    end
  endtask

  // HARQ processes on ring 0, one job at a time unless a job is announced together with the next.
  // An abort_wb job is aborted at its first HARQ write burst, a slverr_wb job meets SLVERR in the
  // middle of its write buffer, and both must leave the buffer they read intact.
  task automatic test_harq();
    logic [31:0] data;
    start(85, 1, 40, 50);
    for (int n = 0; n < specs.size(); n++) begin
      spec_t s = specs[n];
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
      doorbell(0);
      if (s.action == "abort_wb") begin
        t0 = cycle;
        while (harq_aw_count == seen || harq_writer(harq_aw_addr) != number) begin
          if (cycle - t0 > 400_000) $fatal(1, "FAIL watchdog: %s made no HARQ write", s.label);
          if (pending[0].size() == 0) break;
          wait_cycles(1);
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

  // END OF TEST
  task automatic finish_test();
    wait_cycles(200);
    while (u_mem.llr_log.size() != 0) check_llr_read(u_mem.llr_log.pop_front());
    while (u_mem.data_log.size() != 0) check_data_write(u_mem.data_log.pop_front());
    check(outstanding() == 0, $sformatf("%0d descriptors have no completion", outstanding()));
    check(checked + dropped == jobs.size(), $sformatf("%0d completions checked for %0d descriptors, %0d lost to reset",
                                                      checked, jobs.size(), dropped));
    check(bytes_checked > 0, "no expected byte was compared");
    check(u_mem.cpl_log.size() == 0, "completion entries after the last expected one");
    check(u_mem.violations == 0, $sformatf("%0d AXI manager violations", u_mem.violations));
    check(u_bfm.protocol_errors == 0, "AXI-Lite protocol errors");
    for (int st = 0; st < 9; st++) $display("cover status_%s %0d", status_name(st), status_seen[st]);
    $display("cover reordered_responses %0d", u_mem.reordered);
    $display("cover most_reads_open %0d", u_mem.most_reads);
    $display("cover most_writes_open %0d", u_mem.most_writes);
    $display("cover stalled_cycles %0d", u_mem.stalled);
    $display("%0d completions and %0d written bytes checked against the model in %0d cycles, %0d jobs decode to the block sent",
             checked, bytes_checked, cycle, sent_blocks);
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  endtask

  // Reset falls before the first clock edge, so the asynchronous reset acts on a random start state.
  initial begin
    #1ns;
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "FAIL: no +test= given");
    if (!$value$plusargs("cases=%s", case_dir)) $fatal(1, "FAIL: no +cases= folder given");
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom);
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    $display("abj_top_ldpc_tb: test %s seed %0d", test_name, seed);
    abj_mem_init(seed);
    ring_prio = '{0, 0, 0, 0};
    for (int st = 0; st < 16; st++) status_seen[st] = 0;
    read_cases();
    case (test_name)
      "single_cb", "multi_cb", "qm_rv", "rv3_filler", "long_e", "limited_ncb", "stop_modes", "unscheduled":
        test_directed();
      "queues": test_queues();
      "random": test_random();
      "reset_mid": test_reset_mid();
      "utilization": test_utilization();
      "loader": test_loader();
      "harq": test_harq();
      default: $fatal(1, "FAIL: unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
