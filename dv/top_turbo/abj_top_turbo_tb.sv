module abj_top_turbo_tb;
  import abj_pkg::*;
  import abj_dpi_pkg::*;
  import abj_turbo_tb_pkg::*;

  // REFERENCE MODELS, INPUTS AND FILE ACCESS
  import "DPI-C" function int turbo_top_load(
    input string  path,
    input longint addr
  );
  import "DPI-C" function int turbo_top_block(
    input int k,
    input int f1,
    input int f2,
    input int crc_sel,
    input int seed,
    input int snr_centi_db,
    input longint addr,
    input longint sent_addr
  );
  import "DPI-C" function int abj_model_turbo_qpp_dpi(
    input  int k,
    output int f1,
    output int f2
  );
  import "DPI-C" function int abj_model_turbo_job_dpi(
    input byte desc[64],
    input int ring,
    input int index,
    output byte entry[32],
    output int out_len,
    output longint out_addr,
    output byte out_bytes[768]
  );
  import "DPI-C" function chandle abj_model_ldpc_dpi_new();
  import "DPI-C" function void abj_model_ldpc_dpi_free(input chandle state);
  import "DPI-C" function int abj_model_ldpc_job_dpi(
    input chandle state,
    input byte desc[64],
    input int ring,
    input int index,
    output byte entry[32]
  );
  import "DPI-C" function int abj_model_ldpc_expected_count(input chandle state);
  import "DPI-C" function longint abj_model_ldpc_expected_addr(
    input chandle state,
    input int i
  );
  import "DPI-C" function int abj_model_ldpc_expected_data(
    input chandle state,
    input int i
  );

  localparam longint WatchdogDefault = 2_000_000;
  localparam int MaxShown = 8;  // mismatches printed per job, the rest are counted
  localparam int Sizes = 188;
  localparam int NoiseOnly = -99999;  // SNR value that asks for uniform random input bytes instead of a block

  // REGISTER MAP
  localparam int RegStatus = 'h00C, RegErrStatus = 'h010, RegCplBaseLo = 'h040, RegCplBaseHi = 'h044;
  localparam int RegCplSize = 'h048, RegCplCons = 'h050, RegCplCtrl = 'h054;
  localparam int QBaseLo = 'h00, QBaseHi = 'h04, QSize = 'h08, QHead = 'h0C, QCtrl = 'h14, QStatus = 'h18;

  function automatic int qreg(int q, int offset);
    return 'h100 + 'h20 * q + offset;
  endfunction

  localparam int StOk = 0, StUnsupported = 2, StAborted = 3, StSlverr = 5, StDecerr = 6;
  localparam int OpLdpc = 1, OpTurbo = 2, OpCodeLoad = 3;
  localparam int IdLdpcOut = 5, IdResult = 6, IdTurboOut = 9;

  // MEMORY MAP
  localparam longint RingBase = 64'h0000_00B0_1000_0000;
  localparam longint CplBase = 64'h0000_00B0_2000_0000;
  localparam longint TableBase = 64'h0000_00B0_3000_0004;
  localparam longint DataBase = 64'h0000_00B1_0000_0000;
  localparam int RingLog2 = 4;
  localparam int CplLog2 = 6;
  localparam longint Guard = 32;  // bytes checked on each side of every output area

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

  abj_turbo_axi_mem #(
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
    int           k;
    logic [255:0] entry;      // expected words 0 to 4, words 5 to 7 are performance counts
    bit           loose;      // stopped job: status checked, output bytes may be partly written
    longint       out_addr;
    longint       out_bytes;
    longint       cb_addr;
    int           num_cb;
    longint       in_addr;
    longint       in_bytes;
    int           in_id;
    bit           live;
    longint       posted;     // cycle at which the descriptor was placed
  } job_t;

  typedef struct {
    string label;
    string llr_file;
    int    bg;
    int    z;
    int    kprime;
    int    num_cb;
    int    fields[10];  // rv qm ncb offset stop_syn stop_crc maxit tb_crc16 layers E
  } ldpc_spec_t;

  job_t jobs[$];
  ldpc_spec_t ldpc_specs[$];
  int pending[4][$];  // job numbers per ring, in ring order
  chandle ldpc_model;

  byte expect_byte[longint];
  byte keep_byte[longint];
  int allow_job[longint];
  int allow_id[longint];

  // STATE
  longint cycle = 0;
  longint watchdog_limit = WatchdogDefault;
  int errors = 0;
  int stray_writes = 0;
  int stray_reads = 0;
  string test_name;
  string case_dir = "";
  int seed;
  int sw_head[4];
  int ring_prio[4];
  int cpl_count = 0;
  int sw_cons = 0;
  int checked = 0;
  int dropped = 0;
  longint bytes_checked = 0;
  int sent_blocks = 0;
  int ack_interval = 64;
  bit bus_busy = 1'b0;
  longint next_addr = DataBase;
  int status_seen[16];
  int turbo_ok = 0;
  int over_limit = 0;  // turbo jobs with a half-iteration above K/8 + 80

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) $fatal(1, "FAIL watchdog: test %s ran past %0d cycles", test_name, watchdog_limit);
  end

  // Mismatches are counted and the test fails at its end, so that one run shows them all.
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

  task automatic mem_timing(int ready_pct, int lat_min, int lat_max, int reorder_pct);
    u_mem.ready_pct = ready_pct;
    u_mem.lat_min = lat_min;
    u_mem.lat_max = lat_max;
    u_mem.reorder_pct = reorder_pct;
    $display("memory: ready %0d %%, latency %0d to %0d cycles, reorder %0d %%", ready_pct, lat_min, lat_max,
             reorder_pct);
  endtask

  function automatic longint alloc(longint bytes, longint align = 1);
    longint addr = next_addr + 2 * Guard + longint'(draw(0, 63));
    addr = (addr + align - 1) / align * align;
    next_addr = addr + bytes;
    return addr;
  endfunction

  // An expected byte starts as its complement, so a missing write cannot match by chance.
  function automatic void protect(longint a);
    if (expect_byte.exists(a)) abj_mem_write8(a, int'(byte'(~expect_byte[a])));
    else if (!allow_job.exists(a)) keep_byte[a] = byte'(abj_mem_read8(a));
  endfunction

  function automatic void place(int ring, logic [511:0] desc);
    int slot = sw_head[ring] % (1 << RingLog2);
    for (int b = 0; b < 64; b++)
    abj_mem_write8(RingBase + longint'('h1000 * ring + 64 * slot) + longint'(b), int'(desc[8*b+:8]));
    sw_head[ring] = (sw_head[ring] + 1) & 'hFFFF;
  endfunction

  task automatic doorbell(int ring);
    reg_write(qreg(ring, QHead), sw_head[ring]);
  endtask

  task automatic ring_space(int ring);
    if (pending[ring].size() >= (1 << RingLog2)) begin
      doorbell(ring);
      while (pending[ring].size() >= (1 << RingLog2)) wait_cycles(16);
    end
  endtask

  // TURBO JOBS
  function automatic logic [511:0] turbo_desc(turbo_spec_t s, int f1, int f2, int tag, longint in_addr,
                                              longint out_addr);
    logic [511:0] d = '0;
    d[31:0] = 32'(OpTurbo) | 32'(s.ext_scale) << 16 | 32'(s.stop_crc) << 20 | 32'(s.maxit) << 21 | 32'(s.crc_sel) << 26;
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

  task automatic submit_turbo(int ring, turbo_spec_t s, string label = "");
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
    ring_space(ring);
    if (abj_model_turbo_qpp_dpi(s.k, f1, f2) != 0) $fatal(1, "FAIL %s: K = %0d is no LTE size", test_name, s.k);
    j.label = label != "" ? label : $sformatf("turbo_k%0d_it%0d_snr%0d", s.k, s.maxit, s.snr);
    if (label == "" && s.snr == NoiseOnly) j.label = $sformatf("noise_k%0d_it%0d", s.k, s.maxit);
    j.ring = ring;
    j.index = sw_head[ring];
    j.opcode = OpTurbo;
    j.k = s.k;
    j.loose = 1'b0;
    j.in_addr = alloc(in_bytes);
    j.in_bytes = in_bytes;
    j.in_id = 8;
    j.out_bytes = longint'(s.k) / 8;
    j.out_addr = alloc(j.out_bytes);
    j.cb_addr = 0;
    j.num_cb = 0;
    j.live = 1'b1;
    sent_addr = alloc(j.out_bytes);
    if (s.snr == NoiseOnly) begin
      for (longint b = 0; b < in_bytes; b++) abj_mem_write8(j.in_addr + b, draw(-128, 127));
    end else if (turbo_top_block(s.k, f1, f2, s.crc_sel, seed * 7919 + number, s.snr, j.in_addr, sent_addr) != 0)
      $fatal(1, "FAIL %s: no inputs for %s", test_name, j.label);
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
    j.posted = cycle;
    place(ring, desc);
    jobs.push_back(j);
    pending[ring].push_back(number);
  endtask

  // A job the testbench stops: the entry carries the status and zero results, and any output
  // byte of the job may be written.
  function automatic void expect_stopped(int number, int status);
    jobs[number].entry[39:32] = 8'(status);
    jobs[number].entry[57:56] = 2'b00;
    jobs[number].entry[255:96] = '0;
    jobs[number].loose = 1'b1;
    for (longint a = jobs[number].out_addr; a < jobs[number].out_addr + jobs[number].out_bytes; a++) begin
      if (expect_byte.exists(a)) expect_byte.delete(a);
      allow_job[a] = number;
      allow_id[a]  = IdTurboOut;
    end
  endfunction

  // LDPC JOBS
  task automatic read_ldpc_cases();
    int fd;
    int n;
    string label, llr_file;
    ldpc_spec_t s;
    int v[13];
    fd = $fopen({case_dir, "/mixed.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: cannot open %s/mixed.txt", test_name, case_dir);
    forever begin
      n = $fscanf(
          fd,
          "%s %s %d %d %d %d %d %d %d %d %d %d %d %d %d",
          label,
          llr_file,
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          v[7],
          v[8],
          v[9],
          v[10],
          v[11],
          v[12]
      );
      if (n <= 0) break;
      if (n != 15) $fatal(1, "FAIL %s: unreadable job %0d in %s/mixed.txt", test_name, ldpc_specs.size(), case_dir);
      s.label = label;
      s.llr_file = llr_file;
      s.bg = v[0];
      s.z = v[1];
      s.kprime = v[2];
      s.num_cb = 1;
      for (int i = 0; i < 10; i++) s.fields[i] = v[3+i];
      ldpc_specs.push_back(s);
    end
    $fclose(fd);
    if (ldpc_specs.size() == 0) $fatal(1, "FAIL %s: no LDPC job in %s", test_name, case_dir);
  endtask

  function automatic logic [511:0] code_load_desc(int bg, int tag);
    logic [511:0] d = '0;
    d[31:0] = 32'(OpCodeLoad) | 32'(bg - 1) << 8;
    d[63:32] = tag;
    d[128+:64] = TableBase + (bg == 2 ? 'h4004 : 0);
    return d;
  endfunction

  // Runs the LDPC model on a descriptor and records its expected writes.
  task automatic submit_model_ldpc(int ring, logic [511:0] desc, string label, longint in_addr = 0,
                                   longint in_bytes = 0, longint out_addr = 0, longint out_bytes = 0,
                                   longint cb_addr = 0, int num_cb = 0);
    job_t j;
    byte d[64];
    byte entry[32];
    int number = jobs.size();
    ring_space(ring);
    for (int b = 0; b < 64; b++) d[b] = desc[8*b+:8];
    j.label = label;
    j.ring = ring;
    j.index = sw_head[ring];
    j.opcode = int'(desc[7:0]);
    j.k = 0;
    j.loose = 1'b0;
    j.in_addr = in_addr;
    j.in_bytes = in_bytes;
    j.in_id = 2;
    j.out_addr = out_addr;
    j.out_bytes = out_bytes;
    j.cb_addr = cb_addr;
    j.num_cb = num_cb;
    j.live = 1'b1;
    if (abj_model_ldpc_job_dpi(ldpc_model, d, ring, j.index, entry) != 0)
      $fatal(1, "FAIL %s: the LDPC model refused %s", test_name, label);
    for (int b = 0; b < 32; b++) j.entry[8*b+:8] = entry[b];
    for (int i = 0; i < abj_model_ldpc_expected_count(ldpc_model); i++) begin
      longint a = abj_model_ldpc_expected_addr(ldpc_model, i);
      expect_byte[a] = byte'(abj_model_ldpc_expected_data(ldpc_model, i));
      allow_job[a] = number;
      allow_id[a] = a >= out_addr && a < out_addr + out_bytes ? IdLdpcOut : IdResult;
    end
    for (int r = 0; r < num_cb; r++)
      for (int k = 8; k < 16; k++) begin
        allow_job[cb_addr+longint'(16*r)+longint'(k)] = number;
        allow_id[cb_addr+longint'(16*r)+longint'(k)]  = IdResult;
      end
    if (num_cb > 0) begin
      for (longint a = out_addr - Guard; a < out_addr + out_bytes + Guard; a++) protect(a);
      for (longint a = cb_addr - Guard; a < cb_addr + 16 * num_cb + Guard; a++) protect(a);
    end
    j.posted = cycle;
    place(ring, desc);
    jobs.push_back(j);
    pending[ring].push_back(number);
  endtask

  task automatic submit_ldpc(int ring, ldpc_spec_t s);
    longint in_addr, out_addr, cb_addr;
    longint e = longint'(s.fields[9]);
    longint out_bytes = longint'(s.kprime) / 8;
    logic [511:0] d = '0;
    in_addr = alloc(e);
    if (longint'(turbo_top_load({case_dir, "/", s.llr_file}, in_addr)) != e)
      $fatal(1, "FAIL %s: %s does not hold %0d LLRs", test_name, s.llr_file, e);
    cb_addr = alloc(16);
    abj_mem_write32(cb_addr, int'(e));
    out_addr = alloc(out_bytes);
    d[31:0] = 32'(OpLdpc) | 32'(s.bg - 1) << 8 | 32'(s.fields[0]) << 9 | 32'(s.fields[1]) << 11 |
              32'(s.fields[3]) << 17 | 32'(s.fields[4]) << 19 | 32'(s.fields[5]) << 20 | 32'(s.fields[6]) << 21 |
              32'(s.fields[7]) << 26;
    d[63:32] = 32'h1D00_0000 | jobs.size();
    d[95:64] = 32'(s.z) | 32'(s.kprime) << 16;
    d[127:96] = 32'(s.fields[2]) | 32'(1) << 16 | 32'(s.fields[8]) << 24;
    d[128+:64] = in_addr;
    d[192+:64] = out_addr;
    d[384+:64] = cb_addr;
    submit_model_ldpc(ring, d, s.label, in_addr, e, out_addr, out_bytes, cb_addr, 1);
  endtask

  task automatic code_load();
    logic [31:0] status;
    for (int bg = 1; bg <= 2; bg++)
      if (turbo_top_load($sformatf("%s/code_table_bg%0d.bin", case_dir, bg), TableBase + (bg == 2 ? 'h4004 : 0)) <= 0)
        $fatal(1, "FAIL %s: no code table for BG%0d in %s", test_name, bg, case_dir);
    submit_model_ldpc(0, code_load_desc(1, 32'hC0DE_0001), "code_load_bg1");
    submit_model_ldpc(0, code_load_desc(2, 32'hC0DE_0002), "code_load_bg2");
    doorbell(0);
    wait_idle(50_000);
    reg_read(RegStatus, status);
    check(status[4:3] == 2'b11, $sformatf("STATUS 0x%08h after both code loads", status));
  endtask

  // COMPLETION CHECKS
  function automatic string status_name(int status);
    string names[9] = '{
        "OK",
        "DESC_ERROR",
        "UNSUPPORTED",
        "ABORTED",
        "TIMEOUT",
        "SLVERR",
        "DECERR",
        "NO_CODE_TABLE",
        "TABLE_ERROR"
    };
    if (status >= 0 && status < 9) return names[status];
    return $sformatf("status %0d", status);
  endfunction

  function automatic void check_data_write(data_write_t w);
    if (allow_job.exists(w.addr) && allow_id[w.addr] == w.id && jobs[allow_job[w.addr]].live) return;
    stray_writes++;
    if (stray_writes <= 20)
      fail($sformatf(
           "write with ID %0d of 0x%02h at 0x%h, where no running job writes with that ID", w.id, w.data, w.addr));
  endfunction

  // Input bursts stay inside the inputs of a running job of the right kind.
  function automatic void check_input_read(read_t r);
    longint first = r.addr & ~longint'(31);
    longint last = first + 32 * longint'(r.beats);
    foreach (jobs[n]) begin
      longint lo = jobs[n].in_addr & ~longint'(31);
      longint hi = (jobs[n].in_addr + jobs[n].in_bytes + 31) & ~longint'(31);
      if (jobs[n].live && jobs[n].in_bytes > 0 && jobs[n].in_id == r.id && first >= lo && last <= hi) return;
    end
    stray_reads++;
    if (stray_reads <= 20)
      fail($sformatf(
           "read with ID %0d of %0d beats at 0x%h outside the inputs of every running job", r.id, r.beats, r.addr));
  endfunction

  function automatic void check_job_memory(int number, logic [255:0] seen_entry);
    job_t j = jobs[number];
    int shown = 0;
    int bad = 0;
    string tag = $sformatf("%s (ring %0d index %0d)", j.label, j.ring, j.index);
    for (int pass = 0; pass < 2; pass++) begin
      longint lo = pass == 0 ? j.out_addr - Guard : j.cb_addr - Guard;
      longint hi = pass == 0 ? j.out_addr + j.out_bytes + Guard : j.cb_addr + longint'(16 * j.num_cb) + Guard;
      if (pass == 0 && j.out_bytes == 0 || pass == 1 && j.num_cb == 0) continue;
      for (longint a = lo; a < hi; a++) begin
        byte seen = byte'(abj_mem_read8(a));
        bit  expected = expect_byte.exists(a) && allow_job.exists(a) && allow_job[a] == number;
        if (expected) bytes_checked++;
        if (expected && seen != expect_byte[a] || !expected && keep_byte.exists(a) && seen != keep_byte[a]) begin
          bad++;
          if (shown++ < MaxShown)
            fail($sformatf(
                 "%s, byte offset %0d at 0x%h: expected 0x%02h, seen 0x%02h%s",
                 tag,
                 a - lo - Guard,
                 a,
                 expected ? expect_byte[a] : keep_byte[a],
                 seen,
                 expected ? "" : " (must not change)"
                 ));
        end
        if (allow_job.exists(a) && allow_job[a] == number) begin
          expect_byte.delete(a);
          allow_job.delete(a);
          allow_id.delete(a);
        end
        keep_byte.delete(a);
      end
    end
    if (bad > MaxShown) fail($sformatf("%s: %0d bytes differ in all", tag, bad));

    // Performance words of a decoded turbo job. A half-iteration is at most K/8 + 80 cycles and
    // has no bank-conflict stall. The floor of M = K/8 cycles per half-iteration assumes a SISO
    // takes at most one trellis step per cycle. A CRC stop may add one decoder-1 half-iteration.
    if (j.opcode == OpTurbo && seen_entry[39:32] == 8'(StOk)) begin
      longint decode = longint'(seen_entry[191:160]);
      longint half_max = longint'(seen_entry[223:192]);
      longint bank = longint'(seen_entry[255:224]);
      longint halves = 2 * longint'(seen_entry[111:96]);
      longint limit = longint'(j.k) / 8 + 80;
      longint floor_cycles = longint'(j.k) / 8;
      turbo_ok++;
      if (half_max > limit) over_limit++;
      check(half_max <= limit, $sformatf("%s: HALF_ITERATION_MAX %0d above K/8 + 80 = %0d", tag, half_max, limit));
      check(half_max >= floor_cycles, $sformatf(
            "%s: HALF_ITERATION_MAX %0d below K/8 = %0d", tag, half_max, floor_cycles));
      check(bank == 0, $sformatf("%s: %0d bank-conflict stall cycles", tag, bank));
      check(decode >= half_max + (halves - 1) * floor_cycles && decode <= (halves + 1) * half_max, $sformatf(
            "%s: DECODE_CYCLES %0d for %0d half-iterations with HALF_ITERATION_MAX %0d", tag, decode, halves, half_max
            ));
      check(decode <= cycle - j.posted, $sformatf(
            "%s: DECODE_CYCLES %0d, and the job was posted %0d cycles ago", tag, decode, cycle - j.posted));
      $display("  turbo K %0d: %0d half-iterations, %0d decode cycles, at most %0d per half-iteration (K/8 + 80 = %0d)",
               j.k, halves, decode, half_max, limit);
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
    check(c.addr == expect_addr, $sformatf("completion entry written at 0x%h, expected 0x%h", c.addr, expect_addr));
    ring = int'(w[41:40]);
    if (pending[ring].size() == 0) begin
      fail(
          $sformatf(
          "completion on ring %0d with nothing pending there: tag 0x%08h %s", ring, w[31:0], status_name(int'(w[39:32]))
          ));
      return;
    end
    number = pending[ring].pop_front();
    j = jobs[number];
    tag = $sformatf("%s (ring %0d index %0d)", j.label, ring, j.index);
    status_seen[w[35:32]]++;
    $display("[%0d] completion %s: %s, CB_DONE %0d, %0d iterations, CRC %0d/%0d", cycle, tag, status_name(
             int'(w[39:32])), w[95:80], w[111:96], w[56], w[57]);
    if (w[79:64] != 16'(j.index))
      fail($sformatf("ring %0d: completion for index %0d, expected %0d", ring, w[79:64], j.index));
    if (w[39:32] != j.entry[39:32])
      fail($sformatf("%s: status %s, expected %s", tag, status_name(int'(w[39:32])), status_name(int'(j.entry[39:32]))
           ));
    if (w[31:0] != j.entry[31:0]) fail($sformatf("%s: TAG 0x%08h, expected 0x%08h", tag, w[31:0], j.entry[31:0]));
    if (w[63:40] != j.entry[63:40])
      fail($sformatf("%s: word 1 0x%08h, expected 0x%08h", tag, w[63:32], j.entry[63:32]));
    if (!j.loose && w[95:80] != j.entry[95:80])
      fail($sformatf("%s: CB_DONE %0d, expected %0d", tag, w[95:80], j.entry[95:80]));
    if (w[159:96] != j.entry[159:96])
      fail($sformatf(
           "%s: words 3 and 4 0x%016h, expected 0x%016h (ITERATIONS, MAX_ITERATIONS, SYNDROME_WEIGHT)",
           tag,
           w[159:96],
           j.entry[159:96]
           ));
    check_job_memory(number, w);
    checked++;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      while (u_mem.llr_log.size() != 0) check_input_read(u_mem.llr_log.pop_front());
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

  // Waits for the first input read after a count, or returns early once the ring has nothing pending.
  task automatic wait_input_read(int id, int reads_before, int ring, longint limit);
    longint start = cycle;
    while (u_mem.ar_count[id] == reads_before && pending[ring].size() != 0) begin
      if (cycle - start > limit) $fatal(1, "FAIL watchdog: no read with ID %0d within %0d cycles", id, limit);
      wait_cycles(1);
    end
  endtask

  // SETUP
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
    sw_cons   = 0;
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
    if (ldpc_model != null) abj_model_ldpc_dpi_free(ldpc_model);
    ldpc_model = abj_model_ldpc_dpi_new();
    bus_busy   = 1'b0;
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

  task automatic start(int ready_pct, int lat_min, int lat_max, int reorder_pct);
    mem_timing(ready_pct, lat_min, lat_max, reorder_pct);
    reset_engine(5);
    setup_rings();
  endtask

  // TESTS
  // Every LTE size once, in groups: size i belongs to group i mod groups. One or two
  // iterations keep the run short; rings rotate.
  task automatic test_sizes();
    int group = 0;
    int groups = 4;
    int count = 0;
    void'($value$plusargs("group=%d", group));
    void'($value$plusargs("groups=%d", groups));
    start(90, 1, 24, 50);
    for (int i = group; i < Sizes; i += groups) begin
      submit_turbo(count % 4, turbo_spec(lte_size(i), draw(1, 2), draw(-100, 250), draw(0, 2), draw(0, 1), draw(0, 15)
                   ));
      count++;
      if (count % 4 == 0) for (int q = 0; q < 4; q++) doorbell(q);
    end
    for (int q = 0; q < 4; q++) doorbell(q);
    wait_idle(watchdog_limit);
    check(count == (Sizes - group + groups - 1) / groups, $sformatf("%0d sizes submitted", count));
  endtask

  // The smallest and largest block with each CRC select and extrinsic scales at both ends.
  task automatic test_k40_k6144();
    start(90, 1, 24, 50);
    submit_turbo(0, turbo_spec(40, 4, 200, 1, 1, 12), "k40_crc24a");
    submit_turbo(1, turbo_spec(40, 3, 0, 2, 0, 0), "k40_crc24b_scale16");
    submit_turbo(2, turbo_spec(40, 2, 500, 0, 0, 1), "k40_nocrc_scale1");
    submit_turbo(3, turbo_spec(40, 31, -300, 1, 1, 15), "k40_maxit31");
    for (int q = 0; q < 4; q++) doorbell(q);
    submit_turbo(0, turbo_spec(6144, 6, -110, 1, 1, 12), "k6144_crc24a");
    submit_turbo(1, turbo_spec(6144, 4, -120, 2, 0, 11), "k6144_crc24b");
    submit_turbo(2, turbo_spec(6144, 2, 300, 0, 1, 0), "k6144_nocrc");
    for (int q = 0; q < 4; q++) doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // CRC stop after one iteration, STOP_CRC without a CRC select, a block that never passes, and
  // MAXIT at 1 and 31.
  task automatic test_stop();
    start(90, 1, 16, 30);
    submit_turbo(0, turbo_spec(1024, 8, 800, 1, 1, 12), "crc24a_stop_clean");
    submit_turbo(0, turbo_spec(1024, 8, 800, 2, 1, 12), "crc24b_stop_clean");
    submit_turbo(0, turbo_spec(1024, 5, 800, 0, 1, 12), "stop_without_crc_sel");
    submit_turbo(0, turbo_spec(512, 31, -600, 1, 1, 12), "no_convergence_maxit31");
    submit_turbo(0, turbo_spec(512, 1, 100, 2, 0, 12), "maxit1");
    submit_turbo(0, turbo_spec(2048, 12, -80, 1, 1, 12), "crc_stop_noisy");
    doorbell(0);
    wait_idle(watchdog_limit);
  endtask

  // LDPC and TURBO jobs interleaved over the four rings, so the engines hand the shared
  // memories back and forth.
  task automatic test_mixed();
    int count = 10;
    void'($value$plusargs("jobs=%d", count));
    ring_prio = '{0, 1, 1, 2};
    start(85, 2, 40, 60);
    read_ldpc_cases();
    code_load();
    for (int n = 0; n < count; n++) begin
      int ring = n % 4;
      if (n % 2 == 0) submit_ldpc(ring, ldpc_specs[(n/2)%ldpc_specs.size()]);
      else submit_turbo(ring, turbo_spec(lte_size(draw(0, Sizes - 1)), draw(1, 3), draw(0, 200), 1, 1, 12));
      if (n % 3 == 2) doorbell(ring);
    end
    for (int q = 0; q < 4; q++) doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // An abort of ring 1 while its turbo job decodes. A job on ring 0 is not affected, and ring 1
  // decodes again once enabled.
  task automatic test_abort();
    logic [31:0] value;
    int reads;
    start(90, 1, 24, 50);
    submit_turbo(0, turbo_spec(1024, 2, 200), "ring0_neighbour");
    reads = u_mem.ar_count[8];
    submit_turbo(1, turbo_spec(6144, 8, -600, 1, 1, 12), "ring1_aborted");
    submit_turbo(1, turbo_spec(512, 2, 200), "ring1_behind");
    doorbell(1);
    wait_input_read(8, reads, 1, 100_000);
    wait_cycles(3000);
    expect_stopped(1, StAborted);
    expect_stopped(2, StAborted);
    reg_write(qreg(1, QCtrl), 32'h100);
    doorbell(0);
    wait_idle(watchdog_limit);
    reg_read(qreg(1, QStatus), value);
    check(value[1:0] == 2'b00, $sformatf("Q_STATUS 0x%08h after the abort completed", value));
    reg_write(qreg(1, QCtrl), 1);
    submit_turbo(1, turbo_spec(1024, 3, 200), "ring1_after_abort");
    doorbell(1);
    wait_idle(watchdog_limit);
  endtask

  // SLVERR on a turbo input read and DECERR on a turbo output write, each followed by a clean job.
  task automatic test_slverr();
    logic [31:0] value;
    int region;
    start(90, 1, 24, 50);
    submit_turbo(2, turbo_spec(2048, 2, 200), "input_slverr");
    region = abj_mem_add_region(0, jobs[0].in_addr + 2048, jobs[0].in_addr + 2080, RegionReadResp, 2);
    expect_stopped(0, StSlverr);
    doorbell(2);
    wait_idle(watchdog_limit);
    abj_mem_remove_region(region);
    reg_read(RegErrStatus, value);
    check(value[10], $sformatf("ERR_STATUS 0x%08h after SLVERR on ring 2", value));
    reg_write(RegErrStatus, value);
    submit_turbo(3, turbo_spec(1024, 2, 200), "output_decerr");
    region = abj_mem_add_region(0, jobs[1].out_addr, jobs[1].out_addr + 1, RegionWriteResp, 3);
    expect_stopped(1, StDecerr);
    doorbell(3);
    wait_idle(watchdog_limit);
    abj_mem_remove_region(region);
    reg_read(RegErrStatus, value);
    check(value[11], $sformatf("ERR_STATUS 0x%08h after DECERR on ring 3", value));
    reg_write(RegErrStatus, value);
    submit_turbo(2, turbo_spec(1024, 2, 200), "after_errors_ring2");
    submit_turbo(3, turbo_spec(40, 2, 200), "after_errors_ring3");
    doorbell(2);
    doorbell(3);
    wait_idle(watchdog_limit);
  endtask

  // A reset while a long turbo job decodes, then the same kind of job from a fresh set-up.
  task automatic test_reset_mid();
    int reads;
    start(90, 1, 24, 50);
    reads = u_mem.ar_count[8];
    submit_turbo(0, turbo_spec(6144, 8, -600, 1, 1, 12), "reset_victim");
    doorbell(0);
    wait_input_read(8, reads, 0, 100_000);
    wait_cycles(4000);
    check(pending[0].size() == 1, "the long job completed before the reset");
    $display("[%0d] reset with %0d reads and %0d writes open", cycle, u_mem.reads_open, u_mem.writes_open);
    while (u_mem.llr_log.size() != 0) check_input_read(u_mem.llr_log.pop_front());
    while (u_mem.data_log.size() != 0) check_data_write(u_mem.data_log.pop_front());
    reset_engine(4);
    setup_rings();
    submit_turbo(0, turbo_spec(6144, 3, -100, 1, 1, 12), "after_reset_k6144");
    submit_turbo(1, turbo_spec(40, 2, 300), "after_reset_k40");
    doorbell(0);
    doorbell(1);
    wait_idle(watchdog_limit);
  endtask

  // Random sizes, parameters, rings and memory timing.
  task automatic test_random();
    int count = 12;
    void'($value$plusargs("jobs=%d", count));
    for (int q = 0; q < 4; q++) ring_prio[q] = draw(0, 3);
    ack_interval = draw(8, 400);
    start(draw(30, 100), 1, draw(1, 150), draw(0, 100));
    for (int n = 0; n < count; n++) begin
      int ring = draw(0, 3);
      submit_turbo(ring, turbo_spec(
                   lte_size(draw(0, Sizes - 1)), draw(1, 6), draw(-200, 400), draw(0, 2), draw(0, 1), draw(0, 15)));
      if (draw(0, 1) == 1) doorbell(ring);
      if (draw(0, 3) == 0) wait_cycles(draw(1, 5000));
    end
    for (int q = 0; q < 4; q++) doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // Uniform random bytes over the whole signed range, no code block at all. Every stream value
  // saturates to sat6 and the metrics grow faster than for a coded block.
  task automatic test_random_llr();
    int count = 8;
    void'($value$plusargs("jobs=%d", count));
    start(90, 1, 24, 50);
    submit_turbo(0, turbo_spec(40, 1, NoiseOnly, 0, 0, 8), "noise_k40");
    submit_turbo(1, turbo_spec(6144, 1, NoiseOnly, 1, 0, 8), "noise_k6144");
    submit_turbo(2, turbo_spec(1024, 3, NoiseOnly, 2, 1, 0), "noise_k1024_scale16");
    for (int n = 3; n < count; n++)
      submit_turbo(n % 4, turbo_spec(
                   lte_size(draw(0, Sizes - 1)), draw(1, 4), NoiseOnly, draw(0, 2), draw(0, 1), draw(0, 15)));
    for (int q = 0; q < 4; q++) doorbell(q);
    wait_idle(watchdog_limit);
  endtask

  // One job at a time on a fast memory, each half-iteration against K/8 + 80.
  task automatic test_cycles();
    int sizes[6] = '{40, 512, 1024, 2048, 4096, 6144};
    start(100, 1, 4, 0);
    foreach (sizes[i]) begin
      submit_turbo(0, turbo_spec(sizes[i], 4, -600, 1, 0, 12), $sformatf("cycles_k%0d", sizes[i]));
      doorbell(0);
      wait_idle(watchdog_limit);
    end
    check(turbo_ok == 6, $sformatf("%0d of 6 turbo jobs decoded", turbo_ok));
    $display("decode cycles: %0d of %0d turbo jobs with a half-iteration above K/8 + 80", over_limit, turbo_ok);
  endtask

  // END OF TEST
  task automatic finish_test();
    wait_cycles(200);
    while (u_mem.llr_log.size() != 0) check_input_read(u_mem.llr_log.pop_front());
    while (u_mem.data_log.size() != 0) check_data_write(u_mem.data_log.pop_front());
    check(outstanding() == 0, $sformatf("%0d descriptors have no completion", outstanding()));
    check(checked + dropped == jobs.size(), $sformatf(
          "%0d completions checked for %0d descriptors, %0d lost to reset", checked, jobs.size(), dropped));
    check(bytes_checked > 0, "no expected byte was compared");
    check(u_mem.cpl_log.size() == 0, "completion entries after the last expected one");
    check(u_mem.violations == 0, $sformatf("%0d AXI manager violations", u_mem.violations));
    check(u_bfm.protocol_errors == 0, "AXI-Lite protocol errors");
    for (int st = 0; st < 9; st++) $display("cover status_%s %0d", status_name(st), status_seen[st]);
    $display("cover turbo_ok %0d", turbo_ok);
    $display("cover turbo_reads %0d", u_mem.ar_count[8]);
    $display("cover turbo_writes %0d", u_mem.aw_count[9]);
    $display("cover error_responses %0d", u_mem.error_beats);
    $display("cover reordered_responses %0d", u_mem.reordered);
    $display("cover stalled_cycles %0d", u_mem.stalled);
    $display(
        "%0d completions and %0d written bytes checked against the models in %0d cycles, %0d blocks checked against the bits sent",
        checked, bytes_checked, cycle, sent_blocks);
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  endtask

  initial begin
    #1ns;
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "FAIL: no +test= given");
    void'($value$plusargs("cases=%s", case_dir));
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom);
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    $display("abj_top_turbo_tb: test %s seed %0d", test_name, seed);
    abj_mem_init(seed);
    ring_prio = '{0, 0, 0, 0};
    for (int st = 0; st < 16; st++) status_seen[st] = 0;
    case (test_name)
      "sizes": test_sizes();
      "k40_k6144": test_k40_k6144();
      "stop": test_stop();
      "mixed": test_mixed();
      "abort": test_abort();
      "slverr": test_slverr();
      "reset_mid": test_reset_mid();
      "random": test_random();
      "cycles": test_cycles();
      "random_llr": test_random_llr();
      default: $fatal(1, "FAIL: unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
