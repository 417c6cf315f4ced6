  // JOB-LEVEL CHECKS
  // The LDPC, HARQ and turbo tests run on instance 0. Each descriptor goes through the LDPC or
  // turbo model when it is posted, and every byte the model writes is compared once its
  // completion entry has arrived. Every other byte near the job's areas must keep its value.
  localparam int MaxCb = 16;
  localparam int MaxShown = 8;  // mismatches printed per job, the rest are counted
  localparam int TurboSizes = 188;
  localparam int NoiseOnly = -99999;  // SNR value that asks for uniform random input bytes instead of a block

  // MEMORY MAP
  localparam longint RingBase  = 64'h0000_00A0_1000_0000;
  localparam longint CplBase   = 64'h0000_00A0_2000_0000;
  localparam longint TableBase = 64'h0000_00A0_3000_0004;
  localparam longint DataBase  = 64'h0000_00A1_0000_0000;
  localparam int     RingLog2  = 4;
  localparam int     CplLog2   = 6;
  localparam longint Guard     = 32;  // bytes checked on each side of every written area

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
  } ldpc_case_t;

  typedef struct {
    int k;
    int ext_scale;
    int stop_crc;
    int maxit;
    int crc_sel;
    int snr;        // hundredths of a dB
  } turbo_spec_t;

  typedef struct {
    string        label;
    int           ring;
    int           index;
    int           opcode;
    logic [255:0] entry;          // expected words 0 to 4, words 5 to 7 are performance counts
    int           expect_status;  // -1 for the model's, else a job stopped without memory checks
    longint       out_addr;
    longint       out_bytes;
    longint       cb_bits;        // LDPC output bits per code block
    longint       cb_addr;
    int           num_cb;
    logic [31:0]  cb_word1[MaxCb];
    int           edge_cycles;    // lane-chunk edge updates per iteration
    longint       in_addr;
    longint       in_bytes;
    int           in_id;
    int           harq;
    longint       harq_rd_addr;
    longint       harq_wr_addr;
    longint       harq_bytes;     // num_cb buffers of S bytes
    int           k;              // turbo block size
    longint       posted;         // cycle at which the descriptor was placed
    longint       completed;      // cycle at which its entry was checked
    bit           live;
    int           may_stop;       // bit per status (ABORTED, TIMEOUT) that may replace the model's
    bit           harq_written;   // a stopped job that reports its HARQ buffer complete
    bit           touched;        // an input, HARQ read or data write of the job was seen
  } job_t;

  ldpc_case_t ldpc_cases[$];
  job_t       jobs[$];
  int         pending[4][$];  // job numbers per ring, in ring order
  chandle     ldpc_model;

  // Bytes the model writes, bytes that must keep their value, and where the design may write
  byte        expect_byte[longint];
  byte        expect_mask[longint];  // bits of an expected byte that are compared, all when absent
  byte        keep_byte[longint];
  int         allow_job[longint];
  int         allow_id[longint];

  // STATE
  bit         jobs_on = 1'b0;
  int         stray_writes = 0;
  int         stray_reads = 0;
  int         job_head[4];
  int         ring_prio[4];
  int         cpl_count = 0;      // completion entries seen
  int         cpl_acked = 0;
  int         checked = 0;
  int         dropped = 0;        // jobs lost to a reset, which get no completion
  longint     bytes_checked = 0;  // expected bytes compared with memory
  int         sent_blocks = 0;    // jobs whose expected output equals the block sent
  int         ack_interval = 64;
  bit         timed_ack = 1'b1;   // the acknowledge process below runs, else the test acknowledges
  bit         bus_busy = 1'b0;
  longint     next_addr = DataBase;
  longint     code_table[2];
  int         status_seen[16];
  real        util_worst = 100.0;
  int         util_jobs = 0;
  int         turbo_ok = 0;
  int         over_limit = 0;     // turbo jobs with a half-iteration above K/8 + 80
  longint     harq_buf[int];      // HARQ buffer addresses by number
  longint     harq_wr_open[$];    // HARQ write bursts without their B response, in issue order
  longint     llr_align = 1;      // alignment of the LLR area of an LDPC job

  // BUS MONITORS
  longint     llr_ar_addr = 0;
  int         llr_ar_count = 0;
  longint     harq_aw_addr = 0;
  int         harq_aw_count = 0;

  always @(posedge clk) begin
    if (jobs_on && rst_n[0] && axi_req[0].ar_valid && axi_rsp[0].ar_ready && axi_req[0].ar.id == 4'(IdLlr)) begin
      llr_ar_addr = longint'(axi_req[0].ar.addr);
      llr_ar_count++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n[0]) begin
      harq_wr_open.delete();
    end else if (jobs_on) begin
      if (axi_req[0].aw_valid && axi_rsp[0].aw_ready && axi_req[0].aw.id == 4'(IdHarqWr)) begin
        harq_aw_addr = longint'(axi_req[0].aw.addr);
        harq_aw_count++;
      end
      if (axi_req[0].ar_valid && axi_rsp[0].ar_ready && axi_req[0].ar.id == 4'(IdHarqRd))
        check_harq_read(longint'(axi_req[0].ar.addr));
      if (axi_rsp[0].b_valid && axi_req[0].b_ready && axi_rsp[0].b.id == 4'(IdHarqWr) && harq_wr_open.size() != 0)
        void'(harq_wr_open.pop_front());
      if (axi_req[0].aw_valid && axi_rsp[0].aw_ready && axi_req[0].aw.id == 4'(IdHarqWr))
        harq_wr_open.push_back(longint'(axi_req[0].aw.addr));
    end
  end

  // REGISTER ACCESS
  // Tasks of several processes share the bus model, so each access holds a lock. The tests call
  // these from dozens of places and Verilator copies a task into every caller, so one process
  // makes the accesses and the callers only queue them.
  typedef struct {
    bit          write;
    int          addr;
    logic [31:0] data;
  } job_access_t;

  job_access_t job_accesses[$];
  int          job_accesses_issued = 0;
  int          job_accesses_served = 0;
  logic [31:0] job_read_data[int];

  task automatic job_access(bit write, int addr, inout logic [31:0] data);
    int ticket = job_accesses_issued;
    job_accesses.push_back('{write, addr, data});
    job_accesses_issued++;
    wait (job_accesses_served > ticket);
    data = job_read_data[ticket];
    job_read_data.delete(ticket);
  endtask

  task automatic reg_write(int addr, logic [31:0] data);
    job_access(1'b1, addr, data);
  endtask

  task automatic reg_read(int addr, output logic [31:0] data);
    data = '0;
    job_access(1'b0, addr, data);
  endtask

  initial begin
    job_access_t access;
    logic [1:0]  resp;
    int          expect_resp, expect_value, expect_mask;
    forever begin
      wait (job_accesses_issued > job_accesses_served);
      access = job_accesses.pop_front();
      while (bus_busy) @(negedge clk);
      bus_busy = 1'b1;
      if (access.write) g_inst[0].u_bfm.write(12'(access.addr), access.data, 4'hF, resp, expect_resp);
      else g_inst[0].u_bfm.read(12'(access.addr), access.data, resp, expect_resp, expect_value, expect_mask);
      bus_busy = 1'b0;
      check(resp == 2'b00, $sformatf("register %s 0x%03h answered %0d", access.write ? "write" : "read", access.addr,
                                     resp));
      job_read_data[job_accesses_served] = access.data;
      job_accesses_served++;
    end
  end

  task automatic mem_timing(int ready_pct, int lat_min, int lat_max, int reorder_pct);
    mem_traffic(0, ready_pct, lat_min, lat_max);
    u_mem.reorder_pct[0] = reorder_pct;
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
    ldpc_case_t s;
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
        $fatal(1, "FAIL %s: unreadable job %0d in %s/jobs.txt", test_name, ldpc_cases.size(), case_dir);
      for (int r = 0; r < s.num_cb; r++)
        if ($fscanf(fd, "%d", s.e[r]) != 1)
          $fatal(1, "FAIL %s: job %s lacks E of code block %0d", test_name, s.label, r);
      ldpc_cases.push_back(s);
    end
    $fclose(fd);
    if (ldpc_cases.size() == 0) $fatal(1, "FAIL %s: no job in %s/jobs.txt", test_name, case_dir);
    $display("%0d jobs read from %s", ldpc_cases.size(), case_dir);
  endtask

  // Byte-aligned areas at random offsets, with room for the guard bytes between them. A test can
  // fix the offset of every area within a 4 KB page (alloc_phase), so that jobs it compares see the
  // same beat, burst and page boundaries.
  int alloc_phase = -1;

  function automatic longint alloc(longint bytes, longint align = 1);
    longint addr = next_addr + 2 * Guard + longint'(draw(0, 63));
    if (alloc_phase >= 0) addr = (next_addr + 2 * Guard + 4095) / 4096 * 4096 + longint'(alloc_phase);
    addr = (addr + align - 1) / align * align;
    next_addr = addr + bytes;
    return addr;
  endfunction

  // An expected byte starts as its complement, so a missing write cannot match by chance.
  function automatic void protect(longint a);
    if (expect_byte.exists(a)) abj_mem_write8(a, int'(byte'(~expect_byte[a])));
    else if (!allow_job.exists(a)) keep_byte[a] = byte'(abj_mem_read8(a));
  endfunction

  // RINGS
  // The doorbell is separate from the placement, so that several descriptors are announced at once.
  task automatic job_doorbell(int ring);
    reg_write(qreg(ring, QHead), job_head[ring]);
  endtask

  task automatic job_ring_space(int ring);
    if (pending[ring].size() >= (1 << RingLog2)) begin
      job_doorbell(ring);
      while (pending[ring].size() >= (1 << RingLog2)) wait_cycles(0, 16);
    end
  endtask

  task automatic place(int ring, logic [511:0] desc, job_t j);
    int slot = job_head[ring] % (1 << RingLog2);
    for (int b = 0; b < 64; b++)
      abj_mem_write8(RingBase + longint'('h1000 * ring + 64 * slot) + longint'(b), int'(desc[8*b+:8]));
    job_head[ring] = (job_head[ring] + 1) & 'hFFFF;
    j.posted = cycle;
    pending[ring].push_back(jobs.size());
    jobs.push_back(j);
  endtask

  function automatic job_t new_job(int ring, logic [511:0] desc, string label);
    job_t j;
    j.label = label;
    j.ring = ring;
    j.index = job_head[ring];
    j.opcode = int'(desc[7:0]);
    j.entry = '0;
    j.expect_status = -1;
    j.out_addr = 0;
    j.out_bytes = 0;
    j.cb_bits = 0;
    j.cb_addr = 0;
    j.num_cb = 0;
    for (int r = 0; r < MaxCb; r++) j.cb_word1[r] = '0;
    j.edge_cycles = 0;
    j.in_addr = 0;
    j.in_bytes = 0;
    j.in_id = IdLlr;
    j.harq = 0;
    j.harq_rd_addr = 0;
    j.harq_wr_addr = 0;
    j.harq_bytes = 0;
    j.k = 0;
    j.posted = 0;
    j.completed = -1;
    j.live = 1'b1;
    j.may_stop = 0;
    j.harq_written = 1'b0;
    j.touched = 1'b0;
    return j;
  endfunction

  // LDPC JOBS
  function automatic logic [511:0] ldpc_desc(ldpc_case_t s, int tag, longint in_addr, longint out_addr,
                                             longint cb_addr, longint order_addr, longint harq_rd_addr = 0,
                                             longint harq_wr_addr = 0);
    logic [511:0] d = '0;
    d[31:0] = 32'(OpLdpc) | 32'(s.bg - 1) << 8 | 32'(s.rv) << 9 | 32'(s.qm) << 11 | 32'(s.harq) << 15 |
              32'(s.offset) << 17 | 32'(s.stop_syn) << 19 | 32'(s.stop_crc) << 20 | 32'(s.maxit) << 21 |
              32'(s.tb_crc16) << 26;
    d[63:32] = tag;
    d[95:64] = 32'(s.z) | 32'(s.kprime) << 16;
    d[127:96] = 32'(s.ncb) | 32'(s.num_cb) << 16 | 32'(s.layers) << 24;
    d[128+:64] = in_addr;
    d[192+:64] = out_addr;
    d[256+:64] = harq_rd_addr;
    d[320+:64] = harq_wr_addr;
    d[384+:64] = cb_addr;
    d[448+:64] = order_addr;
    return d;
  endfunction

  // Edges of the decoded rows, read from the code table in memory
  function automatic int decoded_edges(int bg, int z, int layers);
    int edges = bg == 1 ? 316 : 197;
    int rows = layers != 0 ? layers : (bg == 1 ? 46 : 42);
    longint base = code_table[bg-1] + 32 + 4 * edges * abj_model_ldpc_set_index(z);
    int count = 0;
    for (int e = 0; e < edges; e++)
      if (int'(abj_mem_read32(base + 4 * e) >>> 24 & 'h3F) < rows) count++;
    return count;
  endfunction

  // Runs the LDPC model on the descriptor, sets up the checks and places it in the ring.
  task automatic submit(int ring, logic [511:0] desc, string label, longint out_addr = 0, longint out_bytes = 0,
                        longint cb_bits = 0, longint cb_addr = 0, int num_cb = 0, int edge_cycles = 0,
                        longint harq_wr_addr = 0, longint harq_stride = 0, longint harq_used = 0);
    job_t j;
    byte d[64];
    byte entry[32];
    int number = jobs.size();
    int count;
    int status;
    job_ring_space(ring);
    for (int b = 0; b < 64; b++) d[b] = desc[8*b+:8];
    j = new_job(ring, desc, label);
    j.out_addr = out_addr;
    j.out_bytes = out_bytes;
    j.cb_bits = cb_bits;
    j.cb_addr = cb_addr;
    j.num_cb = num_cb;
    j.edge_cycles = edge_cycles;
    j.harq = int'(desc[16:15]);
    j.harq_rd_addr = desc[256+:64];
    j.harq_wr_addr = harq_wr_addr;
    j.harq_bytes = harq_stride * longint'(num_cb);
    status = abj_model_ldpc_job_dpi(ldpc_model, d, ring, j.index, entry);
    if (status != 0) $fatal(1, "FAIL %s: the LDPC model returned %0d for %s", test_name, status, label);
    for (int b = 0; b < 32; b++) j.entry[8*b+:8] = entry[b];
    enc_register(desc, int'(j.entry[39:32]));

    // Expected writes: output bytes and word 1 of each code-block entry
    count = abj_model_ldpc_expected_count(ldpc_model);
    for (int i = 0; i < count; i++) begin
      longint a = abj_model_ldpc_expected_addr(ldpc_model, i);
      byte v = byte'(abj_model_ldpc_expected_data(ldpc_model, i));
      if (a >= out_addr && a < out_addr + out_bytes) begin
        allow_id[a] = IdLdpcOut;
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
    place(ring, desc, j);
  endtask

  // SUBMISSION
  // The tests submit jobs from over fifty places, so one process runs the submissions, for the
  // reason given under REGISTER ACCESS.
  typedef enum int {
    SubmitLdpc,
    SubmitTurbo,
    SubmitPlain  // a descriptor that writes no data, such as CODE_LOAD
  } submission_e;

  typedef struct {
    submission_e  kind;
    int           ring;
    ldpc_case_t   ldpc;
    turbo_spec_t  spec;
    logic [511:0] desc;
    string        label;
  } submission_t;

  submission_t submissions[$];
  int          submissions_issued = 0;
  int          submissions_served = 0;

  task automatic submit_job(submission_t request);
    int ticket = submissions_issued;
    submissions.push_back(request);
    submissions_issued++;
    wait (submissions_served > ticket);
  endtask

  task automatic submit_ldpc(int ring, ldpc_case_t s, string label = "");
    submission_t request;
    request.kind = SubmitLdpc;
    request.ring = ring;
    request.ldpc = s;
    request.label = label;
    submit_job(request);
  endtask

  task automatic submit_turbo(int ring, turbo_spec_t s, string label = "");
    submission_t request;
    request.kind = SubmitTurbo;
    request.ring = ring;
    request.spec = s;
    request.label = label;
    submit_job(request);
  endtask

  task automatic submit_plain(int ring, logic [511:0] desc, string label);
    submission_t request;
    request.kind = SubmitPlain;
    request.ring = ring;
    request.desc = desc;
    request.label = label;
    submit_job(request);
  endtask

  initial begin
    submission_t request;
    forever begin
      wait (submissions_issued > submissions_served);
      request = submissions.pop_front();
      case (request.kind)
        SubmitLdpc: place_ldpc(request.ring, request.ldpc, request.label);
        SubmitTurbo: place_turbo(request.ring, request.spec, request.label);
        default: submit(request.ring, request.desc, request.label);
      endcase
      submissions_served++;
    end
  end

  task automatic place_ldpc(int ring, ldpc_case_t s, string label);
    longint in_addr, out_addr, cb_addr, order_addr = 0;
    longint harq_rd_addr = 0, harq_wr_addr = 0, ncb, stride;
    longint total_e = 0;
    longint l_cb = s.num_cb > 1 ? 24 : 0;
    longint out_bytes = longint'(s.num_cb) * (longint'(s.kprime) - l_cb) / 8;
    int chunks, lanes, m;
    int loaded;
    for (int r = 0; r < s.num_cb; r++) total_e += longint'(s.e[r]);
    in_addr = alloc(total_e, llr_align);
    loaded = abj_mem_load({case_dir, "/", s.llr_file}, in_addr);
    if (longint'(loaded) != total_e)
      $fatal(1, "FAIL %s: %s holds %0d LLRs, the job needs %0d", test_name, s.llr_file, loaded, total_e);
    if (s.order_file != "-") begin
      order_addr = alloc(2 * 316, 2);
      if (abj_mem_load({case_dir, "/", s.order_file}, order_addr) <= 0)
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
  task automatic check_sent(ldpc_case_t s, job_t j);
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
    if (longint'(abj_mem_load(path, sent_addr)) != j.out_bytes)
      $fatal(1, "FAIL %s: %s does not hold the %0d bytes of %s", test_name, path, j.out_bytes, j.label);
    for (longint i = 0; i < j.out_bytes; i++)
      if (!expect_byte.exists(j.out_addr + i) || expect_byte[j.out_addr+i] != byte'(abj_mem_read8(sent_addr + i)))
        $fatal(1, "FAIL %s: the model decodes %s to other bytes than were sent (offset %0d)", test_name, j.label, i);
    sent_blocks++;
  endtask

  // TURBO JOBS
  function automatic logic [511:0] turbo_desc(turbo_spec_t s, int f1, int f2, int tag, longint in_addr,
                                              longint out_addr);
    logic [511:0] d = '0;
    d[31:0] = 32'(OpTurbo) | 32'(s.ext_scale) << 16 | 32'(s.stop_crc) << 20 | 32'(s.maxit) << 21 |
              32'(s.crc_sel) << 26;
    d[63:32] = tag;
    d[95:64] = 32'(s.k);
    d[127:96] = 32'(f1) | 32'(f2) << 16;
    d[128+:64] = in_addr;
    d[192+:64] = out_addr;
    return d;
  endfunction

  function automatic turbo_spec_t turbo_spec(int k, int maxit, int snr, int crc_sel = 1, int stop_crc = 1,
                                             int ext_scale = 12);
    turbo_spec_t s;
    s.k = k;
    s.maxit = maxit;
    s.snr = snr;
    s.crc_sel = crc_sel;
    s.stop_crc = stop_crc;
    s.ext_scale = ext_scale;
    return s;
  endfunction

  function automatic int lte_size(int index);
    if (index < 60) return 40 + 8 * index;
    if (index < 92) return 512 + 16 * (index - 59);
    if (index < 124) return 1024 + 32 * (index - 91);
    return 2048 + 64 * (index - 123);
  endfunction

  task automatic place_turbo(int ring, turbo_spec_t s, string label);
    job_t j;
    byte d[64];
    byte entry[32];
    byte out[768];
    int out_len;
    longint model_out_addr;
    int f1, f2;
    int number = jobs.size();
    longint in_bytes = 3 * (longint'(s.k) + 4);
    longint sent_addr;
    logic [511:0] desc;
    job_ring_space(ring);
    if (abj_model_turbo_qpp_dpi(s.k, f1, f2) != 0) $fatal(1, "FAIL %s: K = %0d is no LTE size", test_name, s.k);
    if (label == "") label = s.snr == NoiseOnly ? $sformatf("noise_k%0d_it%0d", s.k, s.maxit)
                                                : $sformatf("turbo_k%0d_it%0d_snr%0d", s.k, s.maxit, s.snr);
    desc = '0;
    desc[7:0] = 8'(OpTurbo);
    j = new_job(ring, desc, label);
    j.k = s.k;
    j.in_addr = alloc(in_bytes);
    j.in_bytes = in_bytes;
    j.in_id = IdTurboIn;
    j.out_bytes = longint'(s.k) / 8;
    j.out_addr = alloc(j.out_bytes);
    sent_addr = alloc(j.out_bytes);
    if (s.snr == NoiseOnly) begin
      for (longint b = 0; b < in_bytes; b++) abj_mem_write8(j.in_addr + b, draw(-128, 127));
    end else if (abj_turbo_block(s.k, f1, f2, s.crc_sel, seed * 7919 + number, s.snr, j.in_addr, sent_addr) != 0) begin
      $fatal(1, "FAIL %s: no inputs for %s", test_name, j.label);
    end
    desc = turbo_desc(s, f1, f2, 32'h7B00_0000 | number, j.in_addr, j.out_addr);
    for (int b = 0; b < 64; b++) d[b] = desc[8*b+:8];
    if (abj_model_turbo_job_dpi(d, ring, j.index, entry, out_len, model_out_addr, out) != 0)
      $fatal(1, "FAIL %s: the turbo model refused %s", test_name, j.label);
    for (int b = 0; b < 32; b++) j.entry[8*b+:8] = entry[b];
    if (out_len != 0 && (model_out_addr != j.out_addr || longint'(out_len) != j.out_bytes))
      $fatal(1, "FAIL %s: the model writes %0d bytes at 0x%h for %s", test_name, out_len, model_out_addr, j.label);
    for (int b = 0; b < out_len; b++) begin
      expect_byte[j.out_addr+longint'(b)] = out[b];
      allow_job[j.out_addr+longint'(b)] = number;
      allow_id[j.out_addr+longint'(b)] = IdTurboOut;
    end
    for (longint a = j.out_addr - Guard; a < j.out_addr + j.out_bytes + Guard; a++) protect(a);

    // A passing CRC must mean the block that was sent, which guards the set-up, not the design.
    if (out_len != 0 && j.entry[56] && s.crc_sel != 0 && s.snr != NoiseOnly) begin
      for (int b = 0; b < out_len; b++)
        if (out[b] != byte'(abj_mem_read8(sent_addr + longint'(b))))
          $fatal(1, "FAIL %s: the model passes the CRC of %s with other bytes than were sent", test_name, j.label);
      sent_blocks++;
    end
    place(ring, desc, j);
  endtask

  // STOPPED JOBS
  // A job stopped on purpose completes with that status and writes 0 in the flags and counts,
  // CB_DONE included, whatever it had decoded. An LDPC job reports HARQ_INCOMPLETE. Its areas may
  // hold any partial result.
  function automatic void expect_stopped(int number, int status);
    logic [255:0] e = '0;
    if (jobs[number].opcode == OpTurbo) begin
      jobs[number].entry[39:32] = 8'(status);
      jobs[number].entry[57:56] = 2'b00;
      jobs[number].entry[95:80] = '0;
      jobs[number].entry[255:96] = '0;
      for (longint a = jobs[number].out_addr; a < jobs[number].out_addr + jobs[number].out_bytes; a++) begin
        if (expect_byte.exists(a)) expect_byte.delete(a);
        allow_job[a] = number;
        allow_id[a]  = IdTurboOut;
      end
    end else begin
      e[31:0] = jobs[number].entry[31:0];
      e[39:32] = 8'(status);
      e[41:40] = jobs[number].entry[41:40];
      e[55:48] = jobs[number].entry[55:48];
      e[58] = 1'b1;
      e[79:64] = jobs[number].entry[79:64];
      jobs[number].entry = e;
    end
    jobs[number].expect_status = status;
  endfunction

  // A job that may have been stopped by an abort or a timeout of the test. An LDPC job with HARQ
  // reports HARQ_INCOMPLETE unless every write to its buffer returned OKAY, and then the buffer
  // must hold the model's values. A 0 from a job stopped before any transfer is not caught here.
  function automatic bit stop_allowed(job_t j, int status);
    return status < 32 && j.may_stop[status];
  endfunction

  function automatic void accept_stop(int number, int status, bit harq_incomplete);
    $display("[%0d] %s (ring %0d index %0d) stopped with %s, which the test allows", cycle, jobs[number].label,
             jobs[number].ring, jobs[number].index, status_name(status));
    expect_stopped(number, status);
    if (jobs[number].opcode != OpLdpc) begin
      jobs[number].entry[58] = 1'b0;
      return;
    end
    jobs[number].entry[58] = jobs[number].harq != 0 && harq_incomplete;
    jobs[number].harq_written = jobs[number].harq_bytes > 0 && !harq_incomplete && jobs[number].touched;
  endfunction

  // HARQ ORDER
  // HARQ reads of a job wait for the B responses of every HARQ write of the jobs started before it.
  // Jobs are numbered in submission order, which is start order on one ring. Across rings a job
  // with a higher number can start first, but then every HARQ read of it has returned before the
  // other job writes, so the check below still holds. A job completes only after the B responses
  // of its writes, so the writer of an open write is still live. Completed jobs are passed over,
  // because a later job can write the same buffer again.
  function automatic int harq_writer(longint a);
    foreach (jobs[n])
      if (jobs[n].live && jobs[n].harq_bytes > 0 && a >= jobs[n].harq_wr_addr &&
          a < jobs[n].harq_wr_addr + jobs[n].harq_bytes)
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
    jobs[reader].touched = 1'b1;
    foreach (harq_wr_open[k]) begin
      int writer = harq_writer(harq_wr_open[k]);
      if (writer >= 0 && writer < reader)
        fail($sformatf("HARQ read of %s at 0x%h while the HARQ write of %s at 0x%h has no B response",
                       jobs[reader].label, a, jobs[writer].label, harq_wr_open[k]));
    end
  endfunction

  // WRITE AND READ CHECKS
  function automatic string where(job_t j, longint a);
    if (a >= j.out_addr - Guard && a < j.out_addr + j.out_bytes + Guard) begin
      if (a < j.out_addr || a >= j.out_addr + j.out_bytes)
        return $sformatf("output guard byte %0d", a - j.out_addr);
      if (j.cb_bits == 0) return $sformatf("output byte offset %0d", a - j.out_addr);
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
    if (allow_job.exists(w.addr) && allow_id[w.addr] == w.id && jobs[allow_job[w.addr]].live) begin
      jobs[allow_job[w.addr]].touched = 1'b1;
      return;
    end
    stray_writes++;
    if (stray_writes <= 20)
      fail($sformatf("write with ID %0d of 0x%02h at 0x%h, where no running job writes with that ID%s", w.id,
                     w.data, w.addr, allow_job.exists(w.addr) ? $sformatf(" (area of %s, ID %0d)",
                     jobs[allow_job[w.addr]].label, allow_id[w.addr]) : ""));
  endfunction

  // An input burst covers only beats that hold inputs of a running job of the right kind, so
  // unscheduled blocks read none. The encoder reads its code table with its payload ID.
  function automatic void check_input_read(read_t r);
    longint first = r.addr & ~longint'(31);
    longint last = first + 32 * longint'(r.beats);
    if (r.id == IdEncIn && enc_table_read(first, last)) return;
    foreach (jobs[n]) begin
      longint lo = jobs[n].in_addr & ~longint'(31);
      longint hi = (jobs[n].in_addr + jobs[n].in_bytes + 31) & ~longint'(31);
      if (jobs[n].live && jobs[n].in_bytes > 0 && jobs[n].in_id == r.id && first >= lo && last <= hi) begin
        jobs[n].touched = 1'b1;
        return;
      end
    end
    stray_reads++;
    if (stray_reads <= 20)
      fail($sformatf("read with ID %0d of %0d beats at 0x%h outside the inputs of every running job", r.id,
                     r.beats, r.addr));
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
      if (pass == 0 && j.out_bytes == 0 || pass == 1 && j.num_cb == 0 || pass == 2 && j.harq_bytes == 0) continue;
      for (longint a = lo; a < hi; a++) begin
        byte seen = byte'(abj_mem_read8(a));
        bit expected = expect_byte.exists(a) && allow_job.exists(a) && allow_job[a] == number &&
                       (j.expect_status < 0 || pass == 2 && j.harq_written);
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
    if (seen_entry[39:32] == 8'(StOk) && j.opcode == OpLdpc) check_ldpc_counts(j, tag, seen_entry);
    if (seen_entry[39:32] == 8'(StOk) && j.opcode == OpTurbo) check_turbo_counts(j, tag, seen_entry);
    if (j.opcode == OpLdpcEnc) enc_check_entry(number, seen_entry);
    jobs[number].live = 1'b0;
  endfunction

  // PERFORMANCE WORDS
  // LDPC counts are checked against limits only, and give the utilization.
  function automatic void check_ldpc_counts(job_t j, string tag, logic [255:0] seen_entry);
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
  endfunction

  // A turbo half-iteration is at most K/8 + 80 cycles and has no bank-conflict stall. The floor
  // of M = K/8 cycles per half-iteration assumes a SISO takes at most one trellis step per cycle.
  // A CRC stop may add one decoder-1 half-iteration.
  function automatic void check_turbo_counts(job_t j, string tag, logic [255:0] seen_entry);
    longint decode = longint'(seen_entry[191:160]);
    longint half_max = longint'(seen_entry[223:192]);
    longint bank = longint'(seen_entry[255:224]);
    longint halves = 2 * longint'(seen_entry[111:96]);
    longint limit = longint'(j.k) / 8 + 80;
    longint floor_cycles = longint'(j.k) / 8;
    turbo_ok++;
    if (half_max > limit) over_limit++;
    check(half_max <= limit, $sformatf("%s: HALF_ITERATION_MAX %0d above K/8 + 80 = %0d", tag, half_max, limit));
    check(half_max >= floor_cycles, $sformatf("%s: HALF_ITERATION_MAX %0d below K/8 = %0d", tag, half_max,
                                              floor_cycles));
    check(bank == 0, $sformatf("%s: %0d bank-conflict stall cycles", tag, bank));
    check(decode >= half_max + (halves - 1) * floor_cycles && decode <= (halves + 1) * half_max,
          $sformatf("%s: DECODE_CYCLES %0d for %0d half-iterations with HALF_ITERATION_MAX %0d", tag, decode,
                    halves, half_max));
    check(decode <= cycle - j.posted, $sformatf("%s: DECODE_CYCLES %0d, and the job was posted %0d cycles ago",
                                                tag, decode, cycle - j.posted));
    $display("  turbo K %0d: %0d half-iterations, %0d decode cycles, at most %0d per half-iteration (K/8 + 80 = %0d)",
             j.k, halves, decode, half_max, limit);
  endfunction

  // COMPLETION CHECKS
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
    jobs[number].completed = cycle;
    j = jobs[number];
    tag = $sformatf("%s (ring %0d index %0d)", j.label, ring, j.index);
    status_seen[w[35:32]]++;
    if (stop_allowed(j, int'(w[39:32])) && j.expect_status < 0 && w[39:32] != j.entry[39:32]) begin
      accept_stop(number, int'(w[39:32]), w[58]);
      j = jobs[number];
    end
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
      if (!jobs_on) continue;
      while (u_mem.llr_log[0].size() != 0) check_input_read(u_mem.llr_log[0].pop_front());
      while (u_mem.data_log[0].size() != 0) check_data_write(u_mem.data_log[0].pop_front());
      while (u_mem.cpl_log[0].size() != 0) check_completion(u_mem.cpl_log[0].pop_front());
    end
  end

  // Checked entries are overwritten with a pattern before CPL_CONS passes them.
  initial begin
    forever begin
      wait_cycles(0, ack_interval);
      if (!jobs_on || !timed_ack) continue;
      while (bus_busy) @(negedge clk);
      bus_busy = 1'b1;
      if (rst_n[0] && cpl_count != cpl_acked) begin
        logic [1:0] resp;
        int expect_resp;
        for (int i = cpl_acked; i < cpl_count; i++) abj_mem_fill(cpl_entry(i), 32, 'hA5);
        cpl_acked = cpl_count;
        g_inst[0].u_bfm.write(12'(RegCplCons), 32'(cpl_acked & 'hFFFF), 4'hF, resp, expect_resp);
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
      wait_cycles(0, 16);
    end
  endtask

  // Waits for the first input read after a count, or returns early once the ring has nothing pending.
  task automatic wait_input_read(int id, int reads_before, int ring, longint limit);
    longint start = cycle;
    while (u_mem.ar_count[0][id] == reads_before && pending[ring].size() != 0) begin
      if (cycle - start > limit) $fatal(1, "FAIL watchdog: no read with ID %0d within %0d cycles", id, limit);
      wait_cycles(0, 1);
    end
  endtask

  // SETUP
  // The bus lock is held across the reset so that no register access straddles it.
  task automatic reset_engine(int cycles);
    while (bus_busy) @(negedge clk);
    bus_busy = 1'b1;
    @(negedge clk);
    rst_n[0] = 1'b0;
    mem_rst_n[0] = 1'b0;
    abj_model_reset(0);
    wait_cycles(0, cycles);
    @(negedge clk);
    rst_n[0] = 1'b1;
    mem_rst_n[0] = 1'b1;
    wait_cycles(0, 3);
    u_mem.data_log[0].delete();
    u_mem.cpl_log[0].delete();
    u_mem.llr_log[0].delete();
    cpl_count = 0;
    cpl_acked = 0;
    for (int q = 0; q < 4; q++) begin
      job_head[q] = 0;
      pending[q].delete();
    end
    expect_byte.delete();
    expect_mask.delete();
    keep_byte.delete();
    allow_job.delete();
    allow_id.delete();
    foreach (jobs[n]) begin
      if (jobs[n].live) dropped++;
      jobs[n].live = 1'b0;
    end
    if (ldpc_model != null) abj_model_ldpc_dpi_free(ldpc_model);
    ldpc_model = abj_model_ldpc_dpi_new();
    enc_register('0, -1);
    harq_buf.delete();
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
    code_table[0] = TableBase;
    code_table[1] = TableBase + 'h4004;
    for (int bg = 1; bg <= 2; bg++)
      if (abj_mem_load($sformatf("%s/code_table_bg%0d.bin", case_dir, bg), code_table[bg-1]) <= 0)
        $fatal(1, "FAIL %s: no code table for BG%0d in %s", test_name, bg, case_dir);
  endtask

  task automatic code_load();
    logic [31:0] status;
    submit_plain(0, d_code_load(1'b0, 32'hC0DE_0001, code_table[0]), "code_load_bg1");
    submit_plain(0, d_code_load(1'b1, 32'hC0DE_0002, code_table[1]), "code_load_bg2");
    job_doorbell(0);
    wait_idle(50_000);
    reg_read(RegStatus, status);
    check(status[4:3] == 2'b11, $sformatf("STATUS 0x%08h after both code loads, BG1_LOADED and BG2_LOADED not set",
                                          status));
  endtask

  // Both code tables are loaded and registered where the test has a case folder.
  task automatic start(int ready_pct, int lat_min, int lat_max, int reorder_pct);
    mem_timing(ready_pct, lat_min, lat_max, reorder_pct);
    reset_engine(5);
    setup_rings();
    if (case_dir != "") begin
      load_tables();
      code_load();
    end
  endtask

  // Reset falls before the first clock edge, so the asynchronous reset acts on a random start
  // state. Instance 1 stays in reset, with its clock stopped.
  task automatic start_jobs();
    for (int i = 0; i < Instances; i++) begin
      rst_n[i] = 1'b1;
      mem_rst_n[i] = 1'b1;
    end
    #1ns;
    for (int i = 0; i < Instances; i++) begin
      rst_n[i] = 1'b0;
      mem_rst_n[i] = 1'b0;
    end
    u_mem.fe_model[0] = 1'b0;
    u_mem.job_logs[0] = 1'b1;
    ring_prio = '{0, 0, 0, 0};
    for (int st = 0; st < 16; st++) status_seen[st] = 0;
    jobs_on = 1'b1;
    if (case_dir != "") read_cases();
  endtask

  // END OF TEST
  task automatic finish_jobs();
    wait_cycles(0, 200);
    while (u_mem.llr_log[0].size() != 0) check_input_read(u_mem.llr_log[0].pop_front());
    while (u_mem.data_log[0].size() != 0) check_data_write(u_mem.data_log[0].pop_front());
    check(outstanding() == 0, $sformatf("%0d descriptors have no completion", outstanding()));
    check(checked + dropped == jobs.size(), $sformatf("%0d completions checked for %0d descriptors, %0d lost to reset",
                                                      checked, jobs.size(), dropped));
    check(bytes_checked > 0, "no expected byte was compared");
    check(u_mem.cpl_log[0].size() == 0, "completion entries after the last expected one");
    check(u_mem.violations == 0, $sformatf("%0d AXI manager violations", u_mem.violations));
    check(g_inst[0].u_bfm.protocol_errors == 0, "AXI-Lite protocol errors");
    for (int st = 0; st < 9; st++) $display("cover status_%s %0d", status_name(st), status_seen[st]);
    $display("cover turbo_ok %0d", turbo_ok);
    $display("cover turbo_reads %0d", u_mem.ar_count[0][IdTurboIn]);
    $display("cover turbo_writes %0d", u_mem.aw_count[0][IdTurboOut]);
    $display("cover error_responses %0d", u_mem.error_beats[0]);
    $display("cover reordered_responses %0d", u_mem.reordered[0]);
    $display("cover most_reads_open %0d", u_mem.most_reads[0]);
    $display("cover most_writes_open %0d", u_mem.most_writes[0]);
    $display("cover stalled_cycles %0d", u_mem.stalled[0]);
    $display("%0d completions and %0d written bytes checked against the models in %0d cycles, %0d jobs decode to the block sent",
             checked, bytes_checked, cycle, sent_blocks);
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  endtask
