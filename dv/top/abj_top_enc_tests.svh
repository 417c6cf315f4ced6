  // ENCODER TESTS
  // LDPC_ENC jobs run on instance 0 beside decode jobs. Each encode job goes through the model when
  // it is posted, like a decode job, and its codeword bytes, the guard bytes around them and its
  // entry are compared when the entry arrives. The model's codeword must also equal the one the
  // case generator wrote with its own encoder, which guards the set-up and the model.
  localparam int EncBlockTarget = 842;  // steady-state cycles per BG1 Z = 384 block at rate 1/3

  typedef struct {
    string label;
    string pay_file;
    string cw_file;
    string noise_file;
    string tb_file;
    int    bg;
    int    z;
    int    kprime;
    int    num_cb;
    int    rv;
    int    qm;
    int    ncb;
    int    tb_crc16;
    int    e0;
    int    e1;
    int    e_switch;
    int    in_off;
    int    out_off;
    int    maxit;
    string action;
  } enc_case_t;

  enc_case_t enc_cases[$];
  int        enc_ok = 0;          // encode jobs completed OK and compared
  int        enc_reference = 0;   // encode jobs whose model codeword equals the generator's
  longint    enc_cycles[int];     // DECODE_CYCLES of OK encode jobs, by job number
  longint    enc_committed[int];  // last codeword B response of an encode job, by job number
  longint    enc_tables[$];       // code table areas that ID 10 may read, pairs of first and end
  enc_case_t enc_shapes[int];     // by job number
  int        enc_status[int];     // status of each encode entry, by job number
  int        enc_hits[string];

  // CASE FILE
  task automatic read_enc_cases();
    int fd;
    int n;
    enc_case_t s;
    string label, pay_file, cw_file, noise_file, tb_file, action;
    int bg, z, kprime, num_cb, rv, qm, ncb, tb_crc16, e0, e1, e_switch, in_off, out_off, maxit;
    fd = $fopen({case_dir, "/enc_jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: cannot open %s/enc_jobs.txt", test_name, case_dir);
    forever begin
      n = $fscanf(fd, "%s %s %s %s %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s", label, pay_file, cw_file,
                  noise_file, tb_file, bg, z, kprime, num_cb, rv, qm, ncb, tb_crc16, e0, e1, e_switch, in_off,
                  out_off, maxit, action);
      if (n <= 0) break;
      if (n != 20) $fatal(1, "FAIL %s: unreadable encode job %0d in %s/enc_jobs.txt", test_name, enc_cases.size(),
                          case_dir);
      s.label = label;
      s.pay_file = pay_file;
      s.cw_file = cw_file;
      s.noise_file = noise_file;
      s.tb_file = tb_file;
      s.bg = bg;
      s.z = z;
      s.kprime = kprime;
      s.num_cb = num_cb;
      s.rv = rv;
      s.qm = qm;
      s.ncb = ncb;
      s.tb_crc16 = tb_crc16;
      s.e0 = e0;
      s.e1 = e1;
      s.e_switch = e_switch;
      s.in_off = in_off;
      s.out_off = out_off;
      s.maxit = maxit;
      s.action = action;
      enc_cases.push_back(s);
    end
    $fclose(fd);
    if (enc_cases.size() == 0) $fatal(1, "FAIL %s: no encode job in %s/enc_jobs.txt", test_name, case_dir);
    $display("%0d encode jobs read from %s", enc_cases.size(), case_dir);
  endtask

  function automatic enc_case_t enc_named(string name);
    foreach (enc_cases[n])
      if (enc_cases[n].label == name) return enc_cases[n];
    $fatal(1, "FAIL %s: no encode job %s in the case file", test_name, name);
    return enc_cases[0];
  endfunction

  // DERIVED SIZES
  function automatic int enc_e(enc_case_t s, int r);
    return r < s.e_switch ? s.e0 : s.e1;
  endfunction

  function automatic longint enc_bits(enc_case_t s);
    return longint'(s.e_switch) * longint'(s.e0) + (longint'(s.num_cb) - longint'(s.e_switch)) * longint'(s.e1);
  endfunction

  function automatic longint enc_payload_bytes(enc_case_t s);
    int l_cb = s.num_cb > 1 ? 24 : 0;
    return (longint'(s.num_cb) * (longint'(s.kprime) - longint'(l_cb)) - longint'(s.tb_crc16 != 0 ? 16 : 24)) / 8;
  endfunction

  function automatic string enc_shape(enc_case_t s);
    return $sformatf("BG%0d Z %0d K' %0d C %0d rv %0d Qm %0d NCB %0d CRC%s E0 %0d E1 %0d E_SWITCH %0d", s.bg, s.z,
                     s.kprime, s.num_cb, s.rv, s.qm, s.ncb, s.tb_crc16 != 0 ? "16" : "24A", s.e0, s.e1, s.e_switch);
  endfunction

  function automatic logic [511:0] enc_desc(enc_case_t s, int tag, longint in_addr, longint out_addr);
    /*verilator no_inline_task*/
    logic [511:0] d = '0;
    d[31:0] = 32'(OpLdpcEnc) | 32'(s.bg - 1) << 8 | 32'(s.rv) << 9 | 32'(s.qm) << 11 | 32'(s.tb_crc16) << 26;
    d[63:32] = tag;
    d[95:64] = 32'(s.z) | 32'(s.kprime) << 16;
    d[127:96] = 32'(s.ncb) | 32'(s.num_cb) << 16;
    d[128+:64] = in_addr;
    d[192+:64] = out_addr;
    d[256+:24] = 24'(s.e0);
    d[288+:24] = 24'(s.e1);
    d[320+:8] = 8'(s.e_switch);
    return d;
  endfunction

  // MODEL
  // The encoder model is a function of the descriptor, the payload and the image of the table
  // registered for the base graph. The testbench follows the registration from the CODE_LOAD jobs
  // it posts, which the LDPC model runs in posting order.
  longint enc_registered[2] = '{0, 0};

  // A status below 0 forgets both registrations, as a reset does.
  function automatic void enc_register(logic [511:0] desc, int status);
    if (status < 0) enc_registered = '{0, 0};
    if (int'(desc[7:0]) == OpCodeLoad && status == StOk) enc_registered[desc[8]] = desc[128+:64];
  endfunction

  // Status of the job, and its codeword bytes when OK. table_addr 0 means no registration.
  function automatic int enc_model_run(logic [511:0] desc, longint table_addr, output byte out[$]);
    byte d[64];
    byte payload[EncPayloadBytes];
    byte image[EncTableBytes];
    byte codeword[EncOutBytes];
    int payload_bytes, out_bytes, status;
    int table_len = desc[8] ? 32 + 8 * 4 * 197 : 32 + 8 * 4 * 316;
    longint in_addr = desc[128+:64];
    out.delete();
    for (int b = 0; b < 64; b++) d[b] = desc[8*b+:8];
    status = abj_model_enc_sizes_dpi(d, payload_bytes, out_bytes);
    if (status != StOk) return status;
    if (table_addr == 0) return StNoCodeTable;
    if (payload_bytes > EncPayloadBytes || out_bytes > EncOutBytes)
      $fatal(1, "FAIL %s: a job of %0d payload and %0d codeword bytes is past the model's arrays", test_name,
             payload_bytes, out_bytes);
    for (int b = 0; b < payload_bytes; b++) payload[b] = byte'(abj_mem_read8(in_addr + longint'(b)));
    for (int b = 0; b < table_len; b++) image[b] = byte'(abj_mem_read8(table_addr + longint'(b)));
    status = abj_model_enc_job_dpi(d, payload, image, table_len, codeword);
    if (status < 0) $fatal(1, "FAIL %s: the encoder model returned %0d", test_name, status);
    if (status == StOk) for (int b = 0; b < out_bytes; b++) out.push_back(codeword[b]);
    return status;
  endfunction

  // The entry of an encode job: CB_DONE is NUM_CB when OK, and every count is 0.
  function automatic logic [255:0] enc_entry(logic [511:0] desc, int status, int ring, int index);
    logic [255:0] e = '0;
    e[31:0] = desc[63:32];
    e[39:32] = 8'(status);
    e[41:40] = 2'(ring);
    e[55:48] = desc[7:0];
    e[79:64] = 16'(index);
    if (status == StOk) e[95:80] = 16'(desc[119:112]);
    return e;
  endfunction

  // TABLE READS
  // Payload and code table reads share ID 10, so a read with that ID may also fall in a table.
  function automatic bit enc_table_read(longint first, longint last);
    for (int bg = 0; bg < 2; bg++) begin
      if (code_table[bg] != 0 && first >= (code_table[bg] & ~longint'(31)) && last <= code_table[bg] + 'h2800 + 32)
        return 1'b1;
    end
    for (int k = 0; k + 1 < enc_tables.size(); k += 2)
      if (first >= (enc_tables[k] & ~longint'(31)) && last <= enc_tables[k+1] + 32) return 1'b1;
    return 1'b0;
  endfunction

  // SUBMISSION
  // Encode jobs, and decode jobs whose inputs the test has written to memory, are placed by one
  // process of their own, for the reason given under REGISTER ACCESS.
  typedef enum int {
    EncPlace,
    EncDecodeFromMemory
  } enc_kind_e;

  typedef struct {
    enc_kind_e  kind;
    int         ring;
    enc_case_t  enc;
    ldpc_case_t ldpc;
    longint     in_addr;
    bit         either;  // the codeword may come from the current or the next registered table
    bit         after_load;  // the job runs after the other table's CODE_LOAD, so its reference is that table's
    string      label;
  } enc_request_t;

  enc_request_t enc_requests[$];
  int           enc_issued = 0;
  int           enc_served = 0;
  int           enc_last = -1;  // job number of the last placement

  task automatic enc_submit(enc_request_t request, output int number);
    int ticket = enc_issued;
    enc_requests.push_back(request);
    enc_issued++;
    wait (enc_served > ticket);
    number = enc_last;
  endtask

  task automatic submit_enc(int ring, enc_case_t s, string label = "", bit either = 1'b0, bit after_load = 1'b0);
    enc_request_t request;
    int number;
    request.kind = EncPlace;
    request.ring = ring;
    request.enc = s;
    request.either = either;
    request.after_load = after_load;
    request.label = label;
    enc_submit(request, number);
  endtask

  task automatic submit_decode_from(int ring, ldpc_case_t s, longint in_addr, string label);
    enc_request_t request;
    int number;
    request.kind = EncDecodeFromMemory;
    request.ring = ring;
    request.ldpc = s;
    request.in_addr = in_addr;
    request.label = label;
    enc_submit(request, number);
  endtask

  initial begin
    enc_request_t request;
    forever begin
      wait (enc_issued > enc_served);
      request = enc_requests.pop_front();
      if (request.kind == EncPlace)
        place_enc(request.ring, request.enc, request.label, request.either, request.after_load);
      else place_decode_from(request.ring, request.ldpc, request.in_addr, request.label);
      enc_last = jobs.size() - 1;
      enc_served++;
    end
  end

  // Codewords the model predicts for either table, kept for jobs that may use either
  byte    enc_either[int][$];
  byte    enc_other[int][$];
  longint enc_alt_addr[int];
  longint enc_other_table = 0;

  function automatic void enc_compare_reference(string label, enc_case_t s, byte model[$], longint reference,
                                                longint bytes);
    int differ = 0;
    for (longint i = 0; i < bytes; i++) begin
      byte mine = byte'(abj_mem_read8(reference + i));
      byte theirs = i < longint'(model.size()) ? model[i] : ~mine;
      if (theirs != mine && differ++ < MaxShown)
        fail($sformatf("%s: codeword byte %0d of the model 0x%02h, of the reference encoder 0x%02h (%s)", label, i,
                       theirs, mine, enc_shape(s)));
    end
    if (differ > MaxShown) fail($sformatf("%s: the model and the reference encoder differ in %0d bytes", label, differ));
    if (differ == 0) enc_reference++;
  endfunction

  task automatic place_enc(int ring, enc_case_t s, string label, bit either, bit after_load);
    job_t j;
    logic [511:0] desc;
    logic [255:0] entry;
    int number = jobs.size();
    int status;
    int loaded;
    byte codeword[$];
    byte other[$];
    longint in_bytes = enc_payload_bytes(s);
    longint g = enc_bits(s);
    longint out_bytes = (g + 7) / 8;
    longint in_addr, out_addr, reference;
    job_ring_space(ring);
    if (label == "") label = s.label;
    in_addr = alloc(in_bytes + 32, 32) + longint'(s.in_off);
    out_addr = alloc(out_bytes + 32, 32) + longint'(s.out_off);
    loaded = abj_mem_load({case_dir, "/", s.pay_file}, in_addr);
    if (longint'(loaded) != in_bytes)
      $fatal(1, "FAIL %s: %s holds %0d payload bytes, the job needs %0d", test_name, s.pay_file, loaded, in_bytes);
    desc = enc_desc(s, 32'h1E00_0000 | number, in_addr, out_addr);
    j = new_job(ring, desc, label);
    status = enc_model_run(desc, enc_registered[s.bg-1], codeword);
    entry = enc_entry(desc, status, ring, j.index);
    j.entry = entry;
    j.out_addr = out_addr;
    j.out_bytes = out_bytes;
    j.in_addr = in_addr;
    j.in_bytes = in_bytes;
    j.in_id = IdEncIn;
    check(entry[39:32] == 8'(StOk), $sformatf("%s: the model predicts %s for a legal encode job with both tables (%s)",
                                              label, status_name(int'(entry[39:32])), enc_shape(s)));

    // Expected codeword, and the generator's codeword beside it
    reference = alloc(out_bytes + 1);
    if (after_load) s.cw_file = {s.label, "_alt.cw"};
    if (out_bytes > 0 && longint'(abj_mem_load({case_dir, "/", s.cw_file}, reference)) != out_bytes)
      $fatal(1, "FAIL %s: %s does not hold the %0d codeword bytes of %s", test_name, s.cw_file, out_bytes, label);
    check(status != StOk || longint'(codeword.size()) == out_bytes,
          $sformatf("%s: the model gives %0d codeword bytes for G = %0d", label, codeword.size(), g));
    foreach (codeword[i]) begin
      longint a = out_addr + longint'(i);
      if (either) enc_either[number].push_back(codeword[i]);
      else expect_byte[a] = codeword[i];
      allow_job[a] = number;
      allow_id[a] = IdEncOut;
    end
    if (status == StOk) enc_compare_reference(label, s, codeword, reference, out_bytes);

    // A job that may use the table registered next also gets that table's codeword, from the
    // model and from the generator.
    if (either) begin
      enc_alt_addr[number] = alloc(out_bytes + 1);
      if (out_bytes > 0 &&
          longint'(abj_mem_load({case_dir, "/", s.label, "_alt.cw"}, enc_alt_addr[number])) != out_bytes)
        $fatal(1, "FAIL %s: no codeword of %s for the other table", test_name, label);
      if (enc_other_table == 0) $fatal(1, "FAIL %s: no other table for %s", test_name, label);
      void'(enc_model_run(desc, enc_other_table, other));
      enc_compare_reference({label, " with the other table"}, s, other, enc_alt_addr[number], out_bytes);
      enc_other[number] = other;
    end

    // A job of no codeword bit keeps the bytes around its address as well
    for (longint a = out_addr - Guard; a < out_addr + out_bytes + Guard; a++) protect(a);
    enc_shapes[number] = s;
    place(ring, desc, j);
    $display("[%0d] posted %s on ring %0d index %0d: %s, payload at 0x%h, codeword of %0d bits at 0x%h", cycle, label,
             ring, j.index, enc_shape(s), in_addr, g, out_addr);
  endtask

  // A decode job whose LLRs are already in memory at in_addr
  task automatic place_decode_from(int ring, ldpc_case_t s, longint in_addr, string label);
    longint cb_addr, out_addr;
    longint l_cb = s.num_cb > 1 ? 24 : 0;
    longint out_bytes = longint'(s.num_cb) * (longint'(s.kprime) - l_cb) / 8;
    longint total_e = 0;
    int chunks, lanes, m;
    for (int r = 0; r < s.num_cb; r++) total_e += longint'(s.e[r]);
    cb_addr = alloc(16 * s.num_cb);
    for (int r = 0; r < s.num_cb; r++) abj_mem_write32(cb_addr + 16 * r, s.e[r]);
    out_addr = alloc(out_bytes);
    void'(abj_model_ldpc_chunks_dpi(s.z, chunks, lanes, m));
    submit(ring, ldpc_desc(s, 32'h1D00_0000 | jobs.size(), in_addr, out_addr, cb_addr, 0), label, out_addr, out_bytes,
           longint'(s.kprime) - l_cb, cb_addr, s.num_cb, decoded_edges(s.bg, s.z, s.layers) * chunks);
    jobs[jobs.size()-1].in_addr = in_addr;
    jobs[jobs.size()-1].in_bytes = total_e;
  endtask

  // STOPPED ENCODE JOBS
  // The entry keeps tag, ring, opcode and index, and every other field is 0. The codeword may hold
  // any part of the output.
  function automatic void enc_expect_stopped(int number, int status);
    expect_stopped(number, status);
    jobs[number].entry[58] = 1'b0;
  endfunction

  // COMPLETION HOOK
  // Called from check_job_memory for every LDPC_ENC entry. DECODE_CYCLES counts from the encoder
  // taking the job to its commit, so it lies within the time since the job was posted, and the
  // stall words are 0.
  function automatic void enc_check_entry(int number, logic [255:0] seen_entry);
    job_t j = jobs[number];
    longint decode = longint'(seen_entry[191:160]);
    string tag = $sformatf("%s (ring %0d index %0d)", j.label, j.ring, j.index);
    int shown = 0;
    enc_status[number] = int'(seen_entry[39:32]);

    // The codeword area of a job with G = 0 is not visited by check_job_memory
    if (j.out_bytes == 0)
      for (longint a = j.out_addr - Guard; a < j.out_addr + Guard; a++)
        if (keep_byte.exists(a) && byte'(abj_mem_read8(a)) != keep_byte[a] && shown++ < MaxShown)
          fail($sformatf("%s: byte at offset %0d of its empty codeword changed to 0x%02h", tag, a - j.out_addr,
                         abj_mem_read8(a)));
    if (seen_entry[39:32] != 8'(StOk)) return;
    check(decode <= cycle - j.posted, $sformatf("%s: DECODE_CYCLES %0d, and the job was posted %0d cycles ago", tag,
                                                decode, cycle - j.posted));
    check(j.out_bytes == 0 || decode > 0, $sformatf("%s: DECODE_CYCLES 0 for a codeword of %0d bytes", tag,
                                                     j.out_bytes));
    check(seen_entry[255:192] == '0, $sformatf("%s: words 6 and 7 0x%08h 0x%08h, expected 0", tag,
                                               seen_entry[223:192], seen_entry[255:224]));
    if (j.expect_status < 0 && !enc_either.exists(number)) enc_ok++;
    enc_cycles[number] = decode;
    $display("  encode job: %0d codeword bytes, DECODE_CYCLES %0d", j.out_bytes, decode);
  endfunction

  // BUS MONITORS
  // The last codeword B response of each encode job marks its commit. B responses of one ID come
  // in the order of their AW.
  longint enc_aw_open[$];

  always @(posedge clk) begin
    if (!rst_n[0]) begin
      enc_aw_open.delete();
    end else if (jobs_on) begin
      if (axi_rsp[0].b_valid && axi_req[0].b_ready && axi_rsp[0].b.id == 4'(IdEncOut) && enc_aw_open.size() != 0) begin
        automatic longint a = enc_aw_open.pop_front();
        automatic int owner = enc_owner(a);
        if (owner >= 0) enc_committed[owner] = cycle;
      end
      if (axi_req[0].aw_valid && axi_rsp[0].aw_ready && axi_req[0].aw.id == 4'(IdEncOut))
        enc_aw_open.push_back(longint'(axi_req[0].aw.addr));
    end
  end

  // The live encode job whose codeword holds a write address (bursts start at an aligned beat)
  function automatic int enc_owner(longint a);
    foreach (jobs[n])
      if (jobs[n].opcode == OpLdpcEnc && a >= (jobs[n].out_addr & ~longint'(31)) &&
          a < jobs[n].out_addr + jobs[n].out_bytes)
        return n;
    return -1;
  endfunction

  // Reads or writes of an AXI ID that touch a byte range. A watch is armed before the doorbell of
  // its job, so that an early transfer is not missed, and two can be armed at once.
  localparam int Watches = 2;

  int     enc_watch_id[Watches] = '{-1, -1};
  longint enc_watch_lo[Watches];
  longint enc_watch_hi[Watches];
  int     enc_watch_hits[Watches] = '{0, 0};

  function automatic bit enc_touches(int w, int id, longint addr, int len);
    return id == enc_watch_id[w] && addr < enc_watch_hi[w] && (addr & ~longint'(31)) + 32 * (longint'(len) + 1) >
           enc_watch_lo[w];
  endfunction

  always @(posedge clk) begin
    if (jobs_on && rst_n[0]) begin
      for (int w = 0; w < Watches; w++) begin
        if (enc_watch_id[w] < 0) continue;
        if (axi_req[0].ar_valid && axi_rsp[0].ar_ready &&
            enc_touches(w, int'(axi_req[0].ar.id), longint'(axi_req[0].ar.addr), int'(axi_req[0].ar.len)))
          enc_watch_hits[w]++;
        if (axi_req[0].aw_valid && axi_rsp[0].aw_ready &&
            enc_touches(w, int'(axi_req[0].aw.id), longint'(axi_req[0].aw.addr), int'(axi_req[0].aw.len)))
          enc_watch_hits[w]++;
      end
    end
  end

  function automatic void enc_arm(int w, int id, longint lo, longint hi);
    enc_watch_lo[w] = lo;
    enc_watch_hi[w] = hi;
    enc_watch_hits[w] = 0;
    enc_watch_id[w] = id;
  endfunction

  task automatic enc_wait_armed(int w, longint limit, string what);
    longint t0 = cycle;
    while (enc_watch_hits[w] == 0) begin
      if (cycle - t0 > limit) $fatal(1, "FAIL watchdog: %s not seen within %0d cycles", what, limit);
      wait_cycles(0, 1);
    end
    enc_watch_id[w] = -1;
    $display("[%0d] %s", cycle, what);
  endtask

  // Write data beats with their cycle, for the throughput test. W follows the order of AW over all IDs.
  typedef struct {
    int     id;
    longint addr;
    int     len;
    int     beat;
  } enc_burst_t;

  enc_burst_t enc_w_order[$];
  longint     enc_mark_addr[$];  // byte addresses whose write cycle is wanted
  longint     enc_mark_cycle[$];

  always @(posedge clk) begin
    if (!rst_n[0]) begin
      enc_w_order.delete();
    end else if (jobs_on) begin
      if (axi_req[0].aw_valid && axi_rsp[0].aw_ready)
        enc_w_order.push_back('{int'(axi_req[0].aw.id), longint'(axi_req[0].aw.addr), int'(axi_req[0].aw.len), 0});
      if (axi_req[0].w_valid && axi_rsp[0].w_ready && enc_w_order.size() != 0) begin
        automatic longint beat_addr = (enc_w_order[0].addr & ~longint'(31)) + 32 * longint'(enc_w_order[0].beat);
        if (enc_w_order[0].id == IdEncOut)
          foreach (enc_mark_addr[k])
            if (enc_mark_cycle[k] < 0 && enc_mark_addr[k] >= beat_addr && enc_mark_addr[k] < beat_addr + 32 &&
                axi_req[0].w.strb[5'(enc_mark_addr[k]-beat_addr)])
              enc_mark_cycle[k] = cycle;
        enc_w_order[0].beat++;
        if (axi_req[0].w.last) void'(enc_w_order.pop_front());
      end
    end
  end

  // SHARED STEPS
  task automatic enc_run_all(int shard, int shards);
    int placed = 0;
    for (int n = 0; n < enc_cases.size(); n++) begin
      if (n % shards != shard) continue;
      submit_enc(placed % 4, enc_cases[n]);
      placed++;
      if (placed % 3 == 0) for (int q = 0; q < 4; q++) job_doorbell(q);
      if (placed == 2) submit_ldpc(3, ldpc_cases[0], "decode_neighbour");
    end
    for (int q = 0; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);
    check(placed > 0, $sformatf("shard %0d of %0d holds no job", shard, shards));
  endtask

  task automatic enc_clear_errors(string what, int ring, bit expect_job_error);
    logic [31:0] data;
    reg_read(RegStatus, data);
    check(!data[1], $sformatf("%s: STATUS 0x%08h, FATAL set", what, data));
    reg_read(RegErrStatus, data);
    check(data[8+ring] == expect_job_error && data[1] == 1'b0,
          $sformatf("%s: ERR_STATUS 0x%08h, AXI_JOB of ring %0d expected %0b", what, data, ring, expect_job_error));
    reg_write(RegErrStatus, data);
  endtask

  task automatic enc_wait_abort_done(int ring);
    logic [31:0] data;
    longint t0 = cycle;
    do begin
      reg_read(qreg(ring, QStatus), data);
      if (cycle - t0 > 100_000) $fatal(1, "FAIL watchdog: Q_STATUS.ABORTING of ring %0d did not clear", ring);
    end while (data[1]);
    reg_write(qreg(ring, QCtrl), ring_prio[ring] << 4 | 1);
  endtask

  function automatic int enc_number_of(string label);
    for (int n = jobs.size() - 1; n >= 0; n--)
      if (jobs[n].label == label) return n;
    $fatal(1, "FAIL %s: no job %s was posted", test_name, label);
    return -1;
  endfunction

  // BASIC AND LIMITED-NCB CASES
  // Every job of the folder, rings in turn, with a decode job among them. A shard runs the jobs
  // whose number leaves it as remainder.
  task automatic test_enc_directed();
    int shard = 0;
    int shards = 1;
    void'($value$plusargs("shard=%d", shard));
    void'($value$plusargs("shards=%d", shards));
    start(85, 1, 30, 50);
    enc_run_all(shard, shards);
    check(enc_reference > 0, "no codeword of the model was compared with the reference encoder");
  endtask

  // DESCRIPTOR CHECKS
  // Each row changes fields of a legal job: BG1 Z = 64 K' = 1000, one code block, Qm 2, rv 0,
  // E0 = E1 = 2000, E_SWITCH 0. Rows with a legal value complete NO_CODE_TABLE before the tables
  // are registered and OK after, and the others DESC_ERROR at any time. A row runs alone, so
  // that only the descriptor and completion IDs may move.
  typedef struct {
    string name;
    bit    legal;
    int    bg;
    int    z;
    int    kprime;
    int    num_cb;
    int    qm;
    int    ncb;
    int    tb_crc16;
    int    e0;
    int    e1;
    int    e_switch;
    int    poke;   // a descriptor bit set on top, -1 for none
  } enc_row_t;

  function automatic enc_row_t enc_row(string name, bit legal, int bg = 1, int z = 64, int kprime = 1000,
                                       int num_cb = 1, int qm = 2, int ncb = 0, int tb_crc16 = 0, int e0 = 2000,
                                       int e1 = 2000, int e_switch = 0, int poke = -1);
    /*verilator no_inline_task*/
    enc_row_t r;
    r.name = name;
    r.legal = legal;
    r.bg = bg;
    r.z = z;
    r.kprime = kprime;
    r.num_cb = num_cb;
    r.qm = qm;
    r.ncb = ncb;
    r.tb_crc16 = tb_crc16;
    r.e0 = e0;
    r.e1 = e1;
    r.e_switch = e_switch;
    r.poke = poke;
    return r;
  endfunction

  enc_row_t enc_rows[$];

  task automatic enc_fill_rows();
    // Illegal values
    enc_rows.push_back(enc_row("z_17", 0, .z(17), .kprime(100)));
    enc_rows.push_back(enc_row("z_0", 0, .z(0), .kprime(100)));
    enc_rows.push_back(enc_row("z_400", 0, .z(400), .kprime(1000)));
    enc_rows.push_back(enc_row("z_511", 0, .z(511), .kprime(1000)));
    enc_rows.push_back(enc_row("qm_0", 0, .qm(0)));
    enc_rows.push_back(enc_row("qm_3", 0, .qm(3), .e0(2001), .e1(2001)));
    enc_rows.push_back(enc_row("qm_5", 0, .qm(5), .e0(2000), .e1(2000)));
    enc_rows.push_back(enc_row("qm_7", 0, .qm(7), .e0(2002), .e1(2002)));
    enc_rows.push_back(enc_row("qm_9", 0, .qm(9), .e0(1998), .e1(1998)));
    enc_rows.push_back(enc_row("qm_15", 0, .qm(15), .e0(1995), .e1(1995)));
    enc_rows.push_back(enc_row("num_cb_0", 0, .num_cb(0)));
    enc_rows.push_back(enc_row("kprime_2z", 0, .kprime(128)));
    enc_rows.push_back(enc_row("kprime_above_k", 0, .kprime(1416)));
    enc_rows.push_back(enc_row("kprime_0", 0, .kprime(0)));
    enc_rows.push_back(enc_row("ncb_k_2z_minus_1", 0, .ncb(1279)));
    enc_rows.push_back(enc_row("ncb_1", 0, .ncb(1)));
    enc_rows.push_back(enc_row("ncb_n_plus_1", 0, .ncb(4225)));
    enc_rows.push_back(enc_row("bg2_ncb_n_plus_1", 0, .bg(2), .z(64), .kprime(600), .ncb(3201)));
    enc_rows.push_back(enc_row("a_odd_bits", 0, .kprime(1001)));
    enc_rows.push_back(enc_row("a_4_bits", 0, .kprime(1004)));
    enc_rows.push_back(enc_row("a_0", 0, .z(2), .kprime(24)));
    enc_rows.push_back(enc_row("a_0_crc16", 0, .z(2), .kprime(16), .tb_crc16(1)));
    enc_rows.push_back(enc_row("a_minus_8", 0, .z(2), .kprime(16)));
    enc_rows.push_back(enc_row("lcb_kprime_24", 0, .z(8), .kprime(24), .num_cb(8)));
    enc_rows.push_back(enc_row("lcb_kprime_20", 0, .z(8), .kprime(20), .num_cb(2)));
    enc_rows.push_back(enc_row("e_switch_above_c", 0, .e_switch(2)));
    enc_rows.push_back(enc_row("e_switch_255", 0, .num_cb(3), .kprime(1000), .e_switch(255)));
    enc_rows.push_back(enc_row("e0_not_qm", 0, .qm(4), .e0(2002), .e1(2000), .e_switch(1)));
    enc_rows.push_back(enc_row("e1_not_qm", 0, .qm(6), .e0(1998), .e1(2000), .e_switch(0)));
    enc_rows.push_back(enc_row("e1_not_qm_switch", 0, .num_cb(2), .kprime(1000), .qm(8), .e0(2000), .e1(2004),
                               .e_switch(1)));
    enc_rows.push_back(enc_row("e0_odd_qm2", 0, .num_cb(2), .kprime(1000), .e0(1), .e1(2000), .e_switch(1)));
    enc_rows.push_back(enc_row("in_addr_bit48", 0, .poke(128 + 48)));
    enc_rows.push_back(enc_row("in_addr_bit63", 0, .poke(128 + 63)));
    enc_rows.push_back(enc_row("out_addr_bit48", 0, .poke(192 + 48)));
    enc_rows.push_back(enc_row("out_addr_bit55", 0, .poke(192 + 55)));

    // Legal values next to a limit, and reserved fields with bits set
    enc_rows.push_back(enc_row("kprime_2z_plus_1", 1, .z(16), .kprime(33), .num_cb(8), .e0(96), .e1(96)));
    enc_rows.push_back(enc_row("kprime_k", 1, .kprime(1408)));
    enc_rows.push_back(enc_row("ncb_k_2z", 1, .ncb(1280)));
    enc_rows.push_back(enc_row("ncb_n", 1, .ncb(4224)));
    enc_rows.push_back(enc_row("a_8_crc16", 1, .bg(2), .z(3), .kprime(24), .tb_crc16(1), .e0(60), .e1(60)));
    enc_rows.push_back(enc_row("a_8_crc24", 1, .z(2), .kprime(32), .e0(40), .e1(40)));
    enc_rows.push_back(enc_row("e_switch_c_e1_odd", 1, .qm(4), .e0(2000), .e1(2001), .e_switch(1)));
    enc_rows.push_back(enc_row("e_switch_0_e0_odd", 1, .qm(6), .e0(2001), .e1(1998)));
    enc_rows.push_back(enc_row("g_0", 1, .num_cb(2), .kprime(1000), .e0(0), .e1(0), .e_switch(2)));
    enc_rows.push_back(enc_row("e0_0_e1", 1, .num_cb(2), .kprime(1000), .e0(0), .e1(1000), .e_switch(1)));
    enc_rows.push_back(enc_row("qm_1_odd_e", 1, .qm(1), .e0(1999), .e1(1999)));
    enc_rows.push_back(enc_row("qm_8", 1, .qm(8), .e0(2000), .e1(2000)));
    enc_rows.push_back(enc_row("num_cb_255", 1, .z(2), .kprime(32), .num_cb(255), .e0(8), .e1(8)));
    enc_rows.push_back(enc_row("z_384_k", 1, .z(384), .kprime(8448), .e0(25344), .e1(25344)));
    enc_rows.push_back(enc_row("bg2_z_384_ncb_n", 1, .bg(2), .z(384), .kprime(3840), .ncb(19200), .e0(4000),
                               .e1(4000)));
    enc_rows.push_back(enc_row("harq_3", 1, .poke(16)));
    enc_rows.push_back(enc_row("maxit_0_offset_3", 1, .poke(17)));
    enc_rows.push_back(enc_row("stop_bits", 1, .poke(19)));
    enc_rows.push_back(enc_row("layers_byte", 1, .poke(96 + 31)));
    enc_rows.push_back(enc_row("e0_bit31", 1, .poke(256 + 31)));
    enc_rows.push_back(enc_row("e1_bit24", 1, .poke(288 + 24)));
    enc_rows.push_back(enc_row("e_switch_bit15", 1, .poke(320 + 15)));
    enc_rows.push_back(enc_row("reserved_0x2c", 1, .poke(352 + 7)));
    enc_rows.push_back(enc_row("reserved_0x3f", 1, .poke(504 + 7)));
    enc_rows.push_back(enc_row("ctrl_bit27", 1, .poke(27)));
  endtask

  // MAXIT 0 rides on the OFFSET row, HARQ 3 on its own, and every poke of a reserved field on top
  // of a legal job.
  function automatic enc_case_t enc_row_case(enc_row_t r);
    enc_case_t s;
    s.label = r.name;
    s.pay_file = "";
    s.cw_file = "";
    s.noise_file = "-";
    s.tb_file = "-";
    s.bg = r.bg;
    s.z = r.z;
    s.kprime = r.kprime;
    s.num_cb = r.num_cb;
    s.rv = 0;
    s.qm = r.qm;
    s.ncb = r.ncb;
    s.tb_crc16 = r.tb_crc16;
    s.e0 = r.e0;
    s.e1 = r.e1;
    s.e_switch = r.e_switch;
    s.in_off = 0;
    s.out_off = 0;
    s.maxit = 0;
    s.action = "none";
    return s;
  endfunction

  // Placed directly, because the row's payload is drawn here. Rows whose sizes make no sense get
  // a small area, which the engine must not touch.
  task automatic place_row(int ring, enc_row_t r, string label);
    job_t j;
    logic [511:0] desc;
    logic [255:0] entry;
    enc_case_t s = enc_row_case(r);
    int number = jobs.size();
    int status;
    byte codeword[$];
    bit legal_sizes = r.legal;
    longint in_bytes = legal_sizes ? enc_payload_bytes(s) : 64;
    longint out_bytes = legal_sizes ? (enc_bits(s) + 7) / 8 : 64;
    longint in_addr = alloc(in_bytes + 32, 32) + longint'(draw(0, 31));
    longint out_addr = alloc(out_bytes + 32, 32) + longint'(draw(0, 31));
    job_ring_space(ring);
    for (longint b = 0; b < in_bytes; b++) abj_mem_write8(in_addr + b, draw(0, 255));
    desc = enc_desc(s, 32'h1F00_0000 | number, in_addr, out_addr);
    case (r.poke)
      -1: ;
      16: desc[16:15] = 2'd3;
      17: begin
        desc[18:17] = 2'd3;
        desc[25:21] = 5'd0;
      end
      19: desc[20:19] = 2'b11;
      default: desc[r.poke] = 1'b1;
    endcase
    j = new_job(ring, desc, label);
    status = enc_model_run(desc, enc_registered[r.bg-1], codeword);
    entry = enc_entry(desc, status, ring, j.index);
    j.entry = entry;
    j.in_addr = in_addr;
    j.in_bytes = in_bytes;
    j.in_id = IdEncIn;
    j.out_addr = out_addr;
    j.out_bytes = out_bytes;
    check(status != StOk || longint'(codeword.size()) == out_bytes,
          $sformatf("row %s: the model gives %0d codeword bytes for %0d", r.name, codeword.size(), out_bytes));
    foreach (codeword[i]) begin
      expect_byte[out_addr+longint'(i)] = codeword[i];
      allow_job[out_addr+longint'(i)] = number;
      allow_id[out_addr+longint'(i)] = IdEncOut;
    end
    for (longint a = out_addr - Guard; a < out_addr + out_bytes + Guard; a++) protect(a);
    place(ring, desc, j);
  endtask

  task automatic run_row(enc_row_t r, int expect_status, string when);
    int number = jobs.size();
    int ring = draw(0, 3);
    int moved = 0;
    snapshot_ids(0);
    place_row(ring, r, {r.name, "_", when});
    check(int'(jobs[number].entry[39:32]) == expect_status,
          $sformatf("row %s %s: the model predicts %s, the row expects %s", r.name, when,
                    status_name(int'(jobs[number].entry[39:32])), status_name(expect_status)));
    job_doorbell(ring);
    wait_idle(200_000);
    if (expect_status == StOk) return;
    for (int id = 0; id < 16; id++)
      if (id != IdDesc && id != IdCpl) moved += reads_since(0, id) + writes_since(0, id);
    check(moved == 0, $sformatf("row %s %s: %0d transfers beside the descriptor and completion IDs", r.name, when,
                                moved));
  endtask

  task automatic enc_code_load_one(bit bg2);
    logic [31:0] status;
    submit_plain(0, d_code_load(bg2, 32'hC0DE_0010 | 32'(bg2), code_table[bg2]), $sformatf("code_load_bg%0d", bg2 + 1));
    job_doorbell(0);
    wait_idle(50_000);
    reg_read(RegStatus, status);
    check(status[3+bg2], $sformatf("STATUS 0x%08h after the code load of BG%0d", status, bg2 + 1));
  endtask

  task automatic test_enc_desc();
    int illegal = 0;
    int legal = 0;
    mem_timing(90, 1, 20, 50);
    reset_engine(5);
    setup_rings();
    load_tables();
    enc_fill_rows();

    // No table registered
    foreach (enc_rows[k]) begin
      run_row(enc_rows[k], enc_rows[k].legal ? StNoCodeTable : StDescError, "no_table");
      if (enc_rows[k].legal) legal++;
      else illegal++;
    end

    // BG1 alone, then both
    enc_code_load_one(1'b0);
    foreach (enc_rows[k])
      if (enc_rows[k].legal) run_row(enc_rows[k], enc_rows[k].bg == 1 ? StOk : StNoCodeTable, "bg1_table");
    enc_code_load_one(1'b1);
    foreach (enc_rows[k]) run_row(enc_rows[k], enc_rows[k].legal ? StOk : StDescError, "both_tables");
    $display("descriptor checks: %0d illegal and %0d legal rows", illegal, legal);
    check(status_seen[StNoCodeTable] >= legal, $sformatf("%0d NO_CODE_TABLE completions for %0d legal rows",
                                                         status_seen[StNoCodeTable], legal));
    check(status_seen[StDescError] == 2 * illegal, $sformatf("%0d DESC_ERROR completions for %0d illegal rows run twice",
                                                             status_seen[StDescError], illegal));
  endtask

  // LOOPBACK
  // Each job is encoded, the engine's codeword is mapped to LLR bytes through the noise table of
  // the case (two bytes per bit, for bit 0 and bit 1), and an LDPC job with the same rv, Qm, Ncb
  // and E decodes it. Its output must be the transport block that was sent, with both CRC flags.
  task automatic test_enc_loopback();
    start(85, 1, 30, 50);
    foreach (enc_cases[k]) begin
      enc_case_t s = enc_cases[k];
      ldpc_case_t d;
      int enc_number, dec_number;
      longint g = enc_bits(s);
      longint noise, llr, sent;
      longint tb_bytes = enc_payload_bytes(s) + (s.tb_crc16 != 0 ? 2 : 3);
      int bad = 0;
      submit_enc(k % 4, s);
      enc_number = jobs.size() - 1;
      job_doorbell(k % 4);
      wait_idle(watchdog_limit);
      check(jobs[enc_number].entry[39:32] == 8'(StOk), $sformatf("%s: the model does not complete the encode job OK",
                                                                   s.label));

      // Channel
      noise = alloc(2 * g);
      if (longint'(abj_mem_load({case_dir, "/", s.noise_file}, noise)) != 2 * g)
        $fatal(1, "FAIL %s: %s does not hold %0d noise bytes", test_name, s.noise_file, 2 * g);
      llr = alloc(g + 32, 32) + longint'(draw(0, 31));
      for (longint n = 0; n < g; n++) begin
        int bit_value = (abj_mem_read8(jobs[enc_number].out_addr + n / 8) >> (7 - n % 8)) & 1;
        abj_mem_write8(llr + n, abj_mem_read8(noise + 2 * n + longint'(bit_value)));
      end

      // Decode with the same rate matching
      d = ldpc_cases[0];
      d.label = {s.label, "_decode"};
      d.llr_file = "-";
      d.order_file = "-";
      d.bg = s.bg;
      d.z = s.z;
      d.kprime = s.kprime;
      d.num_cb = s.num_cb;
      d.rv = s.rv;
      d.qm = s.qm;
      d.ncb = s.ncb;
      d.offset = 1;
      d.stop_syn = 1;
      d.stop_crc = 0;
      d.maxit = s.maxit;
      d.tb_crc16 = s.tb_crc16;
      d.layers = 0;
      d.harq = 0;
      d.rd_buf = -1;
      d.wr_buf = -1;
      d.action = "none";
      for (int r = 0; r < s.num_cb; r++) d.e[r] = enc_e(s, r);
      submit_decode_from((k + 1) % 4, d, llr, d.label);
      dec_number = jobs.size() - 1;
      check(jobs[dec_number].entry[57:56] == 2'b11,
            $sformatf("%s: the model decodes the engine's codeword with TB_CRC_OK %0b and CB_CRC_ALL %0b", s.label,
                      jobs[dec_number].entry[56], jobs[dec_number].entry[57]));
      job_doorbell((k + 1) % 4);
      wait_idle(watchdog_limit);

      // The decoded bits against the block sent, read from memory after the entry
      sent = alloc(tb_bytes);
      if (longint'(abj_mem_load({case_dir, "/", s.tb_file}, sent)) != tb_bytes)
        $fatal(1, "FAIL %s: %s does not hold %0d bytes", test_name, s.tb_file, tb_bytes);
      check(jobs[dec_number].out_bytes == tb_bytes, $sformatf("%s: %0d decoded bytes for a block of %0d", s.label,
                                                              jobs[dec_number].out_bytes, tb_bytes));
      for (longint i = 0; i < tb_bytes; i++)
        if (abj_mem_read8(jobs[dec_number].out_addr + i) != abj_mem_read8(sent + i) && bad++ < MaxShown)
          fail($sformatf("%s: decoded byte %0d is 0x%02h, the block sent has 0x%02h", s.label, i,
                         abj_mem_read8(jobs[dec_number].out_addr + i), abj_mem_read8(sent + i)));
      if (bad == 0) sent_blocks++;
      $display("loopback %s: %0d codeword bits, decoded to the block sent: %s", s.label, g, bad == 0 ? "yes" : "no");
    end
    check(sent_blocks == enc_cases.size(), $sformatf("%0d of %0d transport blocks came back", sent_blocks,
                                                     enc_cases.size()));
  endtask

  // E1: LONG DECODE AHEAD OF ENCODE JOBS
  // Ring 0 holds a decode job of 16 blocks at MAXIT 8 and four encode jobs behind it, ring 1 six
  // encode jobs. The encode jobs of ring 0 commit early and wait for the decode entry, and they
  // must not take the slots that ring 1 needs, so every ring-1 entry comes before the decode entry.
  task automatic test_enc_long_decode();
    string ring0[4] = '{"small_a", "small_b", "small_d", "small_a"};
    string ring1[6] = '{"small_b", "small_c", "small_a", "small_d", "small_b", "small_a"};
    int decode;
    longint last_ring1 = 0;
    start(90, 1, 20, 30);
    submit_ldpc(0, case_named("long16"));
    decode = jobs.size() - 1;
    foreach (ring0[k]) submit_enc(0, enc_named(ring0[k]), $sformatf("ring0_%s_%0d", ring0[k], k));
    foreach (ring1[k]) submit_enc(1, enc_named(ring1[k]), $sformatf("ring1_%s_%0d", ring1[k], k));
    job_doorbell(0);
    wait_cycles(0, 200);
    job_doorbell(1);
    wait_idle(watchdog_limit);
    for (int n = decode + 1; n < jobs.size(); n++) begin
      if (jobs[n].ring == 1) begin
        check(jobs[n].completed < jobs[decode].completed,
              $sformatf("%s completed at cycle %0d, after the decode job of ring 0 at %0d", jobs[n].label,
                        jobs[n].completed, jobs[decode].completed));
        if (jobs[n].completed > last_ring1) last_ring1 = jobs[n].completed;
      end
    end
    check(enc_committed.exists(decode + 1) && enc_committed[decode+1] < jobs[decode].completed,
          $sformatf("%s, the first encode job of ring 0, did not commit before the decode entry", jobs[decode+1].label));
    $display("ring 1: last entry at cycle %0d, decode entry of ring 0 at %0d", last_ring1, jobs[decode].completed);
  endtask

  // E2: START ORDER D1, E2, E3
  // D1 (decode) and E2 (encode) on ring 0, and E3 (encode) on ring 1 once E2 has started. E2 commits
  // while D1 decodes and its entry follows D1's, and E3's entry comes before D1's.
  task automatic test_enc_start_order();
    int d1, e2, e3;
    start(90, 1, 20, 30);
    submit_ldpc(0, case_named("long3"), "D1");
    d1 = jobs.size() - 1;
    submit_enc(0, enc_named("small_c"), "E2");
    e2 = jobs.size() - 1;
    submit_enc(1, enc_named("small_a"), "E3");
    e3 = jobs.size() - 1;
    enc_arm(0, IdEncIn, jobs[e2].in_addr, jobs[e2].in_addr + jobs[e2].in_bytes);
    job_doorbell(0);
    enc_wait_armed(0, 200_000, "first payload read of E2");
    job_doorbell(1);
    wait_idle(watchdog_limit);
    check(enc_committed.exists(e2) && enc_committed[e2] < jobs[d1].completed,
          $sformatf("E2 committed at %0d, the entry of D1 came at %0d", enc_committed.exists(e2) ? enc_committed[e2] : -1,
                    jobs[d1].completed));
    check(jobs[e2].completed > jobs[d1].completed, "E2's entry came before D1's");
    check(jobs[e3].completed < jobs[d1].completed,
          $sformatf("E3's entry at %0d came after D1's at %0d, while E3 committed at %0d", jobs[e3].completed,
                    jobs[d1].completed, enc_committed.exists(e3) ? enc_committed[e3] : -1));
    $display("entries: E3 at %0d, D1 at %0d, E2 at %0d (committed at %0d)", jobs[e3].completed, jobs[d1].completed,
             jobs[e2].completed, enc_committed.exists(e2) ? enc_committed[e2] : -1);
  endtask

  // E4: CODE_LOAD WHILE AN ENCODE JOB WAITS
  // Ring 0 holds a long encode job and one behind it at Z = 56 (set 3), which waits in the encoder.
  // A CODE_LOAD of another BG1 table (set 3 differs in one shift) starts on ring 1 and a BG1 decode
  // job at Z = 36 (set 4, the same in both) on ring 2 behind it. The decode entry must come before
  // the encode entries, and the waiting job's codeword must be that of one of the two tables. A
  // job at Z = 56 posted after the load must use the new table.
  task automatic test_enc_code_load();
    longint alt = alloc(16384, 4);
    int long_job, waiting, load, decode, after;
    bit old_table = 1'b1;
    bit new_table = 1'b1;
    if (abj_mem_load({case_dir, "/code_table_bg1_alt.bin"}, alt) <= 0)
      $fatal(1, "FAIL %s: no other table in %s", test_name, case_dir);
    enc_tables.push_back(alt);
    enc_tables.push_back(alt + 'h2800);
    enc_other_table = alt;
    ring_prio = '{0, 2, 1, 0};
    start(90, 1, 20, 30);
    submit_enc(0, enc_named("long8"));
    long_job = jobs.size() - 1;
    submit_enc(0, enc_named("table_wait"), "table_wait", 1'b1);
    waiting = jobs.size() - 1;
    enc_arm(0, IdEncIn, jobs[long_job].in_addr, jobs[long_job].in_addr + jobs[long_job].in_bytes);
    job_doorbell(0);
    enc_wait_armed(0, 200_000, "first payload read of the long encode job");
    wait_cycles(0, 300);
    submit_plain(1, d_code_load(1'b0, 32'hC0DE_00A1, alt), "code_load_other_bg1");
    load = jobs.size() - 1;
    submit_ldpc(2, case_named("dec_a"), "decode_after_load");
    decode = jobs.size() - 1;
    job_doorbell(1);
    job_doorbell(2);
    wait_idle(watchdog_limit);
    check(jobs[load].completed < jobs[long_job].completed, "the CODE_LOAD entry came after the long encode job's");
    check(jobs[decode].completed < jobs[long_job].completed && jobs[decode].completed < jobs[waiting].completed,
          $sformatf("the decode entry at %0d waited for the encode entries at %0d and %0d", jobs[decode].completed,
                    jobs[long_job].completed, jobs[waiting].completed));

    // Either table for the job that waited
    for (longint i = 0; i < jobs[waiting].out_bytes; i++) begin
      byte seen = byte'(abj_mem_read8(jobs[waiting].out_addr + i));
      if (i >= longint'(enc_either[waiting].size()) || seen != enc_either[waiting][i]) old_table = 1'b0;
      if (i >= longint'(enc_other[waiting].size()) || seen != enc_other[waiting][i]) new_table = 1'b0;
    end
    check(old_table || new_table, "the job that waited during the CODE_LOAD wrote a codeword of neither table");
    $display("the waiting job used the %s table", old_table ? "old" : (new_table ? "new" : "no"));

    // After the load the model has the new table, and the reference of the new table must agree
    submit_enc(0, enc_named("table_wait"), "table_after_load", 1'b0, 1'b1);
    after = jobs.size() - 1;
    job_doorbell(0);
    wait_idle(watchdog_limit);
    for (longint i = 0; i < jobs[after].out_bytes; i++)
      check(abj_mem_read8(jobs[after].out_addr + i) == abj_mem_read8(enc_alt_addr[waiting] + i),
            $sformatf("table_after_load: codeword byte %0d is not that of the new table", i));
  endtask

  // ABORT AND TIMEOUT IN MID-JOB
  // Ring 0 is aborted at the first codeword write of a long encode job, with a second encode job
  // behind it, a decode job on ring 1 and an encode job on ring 2. Then a JOB_TIMEOUT stops a long
  // encode job whose payload reads past its fourth block are held back, with a decode job started
  // before the limit was written and an encode job posted after it was cleared.
  task automatic test_enc_stop();
    int victim, behind, region;
    longint block_bytes;
    enc_case_t long_case = enc_named("long8");
    start(90, 1, 20, 30);

    // Abort
    submit_ldpc(1, case_named("dec_z384"), "abort_neighbour_decode");
    submit_enc(2, enc_named("small_c"), "abort_neighbour_encode");
    submit_enc(0, long_case, "abort_victim");
    victim = jobs.size() - 1;
    submit_enc(0, enc_named("small_a"), "abort_behind");
    behind = jobs.size() - 1;
    enc_expect_stopped(victim, StAborted);
    enc_expect_stopped(behind, StAborted);
    enc_arm(0, IdEncOut, jobs[victim].out_addr, jobs[victim].out_addr + jobs[victim].out_bytes);
    for (int q = 0; q < 3; q++) job_doorbell(q);
    enc_wait_armed(0, 400_000, "first codeword write of the job to abort");
    reg_write(qreg(0, QCtrl), 32'h100);
    wait_idle(watchdog_limit);
    enc_wait_abort_done(0);
    enc_clear_errors("abort", 0, 1'b0);
    submit_enc(0, enc_named("small_b"), "after_abort");
    job_doorbell(0);
    wait_idle(watchdog_limit);

    // Timeout
    submit_ldpc(1, case_named("long3"), "timeout_neighbour_decode");
    job_doorbell(1);
    wait_input_read(IdLlr, u_mem.ar_count[0][IdLlr], 1, 100_000);
    reg_write(RegJobTimeout, 8000);
    submit_enc(0, long_case, "timeout_victim");
    victim = jobs.size() - 1;
    enc_expect_stopped(victim, StTimeout);
    block_bytes = jobs[victim].in_bytes / 8;
    region = abj_mem_add_region(0, jobs[victim].in_addr + 4 * block_bytes, jobs[victim].in_addr + jobs[victim].in_bytes,
                                RegionReadDelay, 30_000);
    enc_arm(0, IdEncIn, jobs[victim].in_addr, jobs[victim].in_addr + jobs[victim].in_bytes);
    job_doorbell(0);
    enc_wait_armed(0, 200_000, "first payload read of the job to time out");
    reg_write(RegJobTimeout, 0);
    submit_enc(2, enc_named("small_d"), "timeout_neighbour_encode");
    job_doorbell(2);
    wait_idle(watchdog_limit);
    abj_mem_remove_region(region);
    enc_clear_errors("timeout", 0, 1'b0);
    check(status_seen[StAborted] == 2 && status_seen[StTimeout] == 1,
          $sformatf("%0d ABORTED and %0d TIMEOUT entries, expected 2 and 1", status_seen[StAborted],
                    status_seen[StTimeout]));
  endtask

  // SLVERR AND DECERR ON EACH ENCODER CLIENT
  // The payload read (one beat in its middle), the code table read (one beat in the middle of the
  // job's edge array, BG2 set 0, which no other job of the case reads) and the codeword write
  // (every beat). A decode job on ring 1 and an encode job on ring 2 are announced with each fault.
  task automatic test_enc_faults();
    string areas[3] = '{"payload", "table", "codeword"};
    enc_case_t victim_case = enc_named("small_b");
    start(85, 1, 30, 50);
    foreach (areas[a]) begin
      for (int resp = RespSlvErr; resp <= RespDecErr; resp++) begin
        int number, region;
        longint lo, edges;
        string label = $sformatf("%s_%s", areas[a], resp == RespSlvErr ? "slverr" : "decerr");
        submit_enc(0, victim_case, label);
        number = jobs.size() - 1;
        submit_ldpc(1, case_named("dec_a"), {label, "_neighbour_decode"});
        submit_enc(2, enc_named("small_a"), {label, "_neighbour_encode"});
        enc_expect_stopped(number, resp == RespSlvErr ? StSlvErr : StDecErr);
        case (a)
          0: begin
            lo = jobs[number].in_addr + jobs[number].in_bytes / 2;
            region = abj_mem_add_region(0, lo, lo + 1, RegionReadResp, resp);
          end
          1: begin
            edges = code_table[1] + 32 + 4 * 197 * abj_model_ldpc_set_index(victim_case.z);
            region = abj_mem_add_region(0, edges + 2 * 197, edges + 2 * 197 + 1, RegionReadResp, resp);
          end
          default:
            region = abj_mem_add_region(0, jobs[number].out_addr, jobs[number].out_addr + jobs[number].out_bytes,
                                        RegionWriteResp, resp);
        endcase
        for (int q = 0; q < 3; q++) job_doorbell(q);
        wait_idle(watchdog_limit);
        abj_mem_remove_region(region);
        enc_clear_errors(label, 0, 1'b1);
      end
    end
    check(status_seen[StSlvErr] == 3 && status_seen[StDecErr] == 3,
          $sformatf("%0d SLVERR and %0d DECERR entries, expected 3 each", status_seen[StSlvErr], status_seen[StDecErr]));
  endtask

  // E7: RESET IN MID-ENCODE
  // A HARQ first transmission and two encode jobs complete, then a long encode job runs on ring 0
  // and the combining retransmission on ring 1 when the reset comes. The outputs of the completed
  // jobs and the HARQ buffer that the combine reads keep their bytes, no transaction starts after
  // the reset, and every ring is idle. Both jobs then run again from a fresh set-up.
  task automatic test_enc_reset_mid();
    byte kept[longint];
    longint a;
    longint buffer;
    int first, combine, encode;
    int ar_before, aw_before;
    int changed = 0;
    logic [31:0] data;
    start(90, 1, 20, 30);
    submit_ldpc(1, case_named("harq_first"));
    first = jobs.size() - 1;
    submit_enc(2, enc_named("small_a"), "done_before_reset_a");
    submit_enc(3, enc_named("small_c"), "done_before_reset_c");
    for (int q = 1; q < 4; q++) job_doorbell(q);
    wait_idle(watchdog_limit);
    for (int n = 0; n < jobs.size(); n++)
      for (longint a = jobs[n].out_addr; a < jobs[n].out_addr + jobs[n].out_bytes; a++) kept[a] = byte'(abj_mem_read8(a));
    for (longint a = jobs[first].harq_wr_addr; a < jobs[first].harq_wr_addr + jobs[first].harq_bytes; a++)
      kept[a] = byte'(abj_mem_read8(a));

    submit_enc(0, enc_named("long8"), "reset_victim_encode");
    encode = jobs.size() - 1;
    submit_ldpc(1, case_named("harq_combine"), "reset_victim_combine");
    combine = jobs.size() - 1;
    enc_arm(0, IdHarqRd, jobs[first].harq_wr_addr, jobs[first].harq_wr_addr + jobs[first].harq_bytes);
    enc_arm(1, IdEncOut, jobs[encode].out_addr, jobs[encode].out_addr + jobs[encode].out_bytes);
    job_doorbell(0);
    job_doorbell(1);
    enc_wait_armed(0, 400_000, "first HARQ read of the combining job");
    enc_wait_armed(1, 400_000, "first codeword write of the long encode job");
    wait_cycles(0, 500);
    check(pending[0].size() == 1 && pending[1].size() == 1, "a job completed before the reset");
    $display("[%0d] reset with %0d reads and %0d writes open, %0d HARQ reads of the combine so far", cycle,
             u_mem.reads_open[0], u_mem.writes_open[0], u_mem.ar_count[0][IdHarqRd]);
    while (u_mem.llr_log[0].size() != 0) check_input_read(u_mem.llr_log[0].pop_front());
    while (u_mem.data_log[0].size() != 0) check_data_write(u_mem.data_log[0].pop_front());
    // The combine after the reset reads the same buffer, which the reset leaves in memory
    buffer = harq_buf[0];
    reset_engine(4);
    harq_buf[0] = buffer;
    ar_before = u_mem.ar_new[0];
    aw_before = u_mem.aw_new[0];
    wait_cycles(0, 2000);
    check(u_mem.ar_new[0] == ar_before && u_mem.aw_new[0] == aw_before,
          $sformatf("%0d reads and %0d writes started after the reset", u_mem.ar_new[0] - ar_before,
                    u_mem.aw_new[0] - aw_before));
    reg_read(RegStatus, data);
    check(data[5:3] == 3'b000, $sformatf("STATUS 0x%08h after the reset, BUSY or a table still set", data));
    reg_read(RegCplProd, data);
    check(data == 0, $sformatf("CPL_PROD 0x%08h after the reset", data));
    for (int q = 0; q < 4; q++) begin
      reg_read(qreg(q, QStatus), data);
      check(data == 0, $sformatf("ring %0d: Q_STATUS 0x%08h after the reset", q, data));
      reg_read(qreg(q, QTail), data);
      check(data == 0, $sformatf("ring %0d: Q_TAIL 0x%08h after the reset", q, data));
    end
    if (kept.first(a) != 0)
      do
        if (byte'(abj_mem_read8(a)) != kept[a] && changed++ < MaxShown)
          fail($sformatf("byte 0x%h changed from 0x%02h to 0x%02h across the reset", a, kept[a], abj_mem_read8(a)));
      while (kept.next(a) != 0);
    check(changed == 0, $sformatf("%0d bytes of completed outputs or the HARQ read buffer changed", changed));

    setup_rings();
    code_load();
    submit_enc(0, enc_named("long8"), "after_reset_encode");
    submit_ldpc(1, case_named("harq_combine"), "after_reset_combine");
    job_doorbell(0);
    job_doorbell(1);
    wait_idle(watchdog_limit);
  endtask

  // BACKPRESSURE
  // Encode and decode jobs on all rings, first with every channel slow, then with slow writes and
  // fast reads, then the reverse.
  task automatic test_enc_backpressure();
    string encode[6] = '{"small_a", "small_b", "small_c", "small_d", "medium", "two"};
    string decode[3] = '{"dec_a", "dec_b", "dec_z384"};
    ring_prio = '{1, 0, 1, 2};
    start(35, 10, 150, 80);
    for (int phase = 0; phase < 3; phase++) begin
      if (phase == 1) begin
        mem_timing(100, 1, 10, 50);
        u_mem.aw_ready_pct[0] = 20;
        u_mem.w_ready_pct[0] = 15;
        u_mem.b_valid_pct[0] = 25;
        u_mem.write_lat_max[0] = 200;
        $display("memory: writes slowed, W ready 15 %%, B valid 25 %%");
      end
      if (phase == 2) begin
        mem_timing(100, 1, 10, 50);
        u_mem.ar_ready_pct[0] = 20;
        u_mem.r_valid_pct[0] = 15;
        u_mem.read_lat_max[0] = 200;
        $display("memory: reads slowed, R valid 15 %%");
      end
      for (int k = 0; k < 8; k++) begin
        int ring = draw(0, 3);
        if (k % 3 == 2) submit_ldpc(ring, case_named(decode[draw(0, 2)]), $sformatf("decode_%0d_%0d", phase, k));
        else submit_enc(ring, enc_named(encode[draw(0, 5)]), $sformatf("encode_%0d_%0d", phase, k));
        if (draw(0, 1) == 1) job_doorbell(ring);
      end
      for (int q = 0; q < 4; q++) job_doorbell(q);
      wait_idle(watchdog_limit);
    end
    $display("cover stalled_cycles_backpressure %0d", u_mem.stalled[0]);
  endtask

  // THROUGHPUT
  // BG1, Z = 384, E = 25,344 per block, 100 cycles of memory latency, with decode jobs kept on
  // ring 1. The steady-state figure is taken twice: from DECODE_CYCLES of an eight-block and a
  // two-block job, and from the codeword write of the last byte of blocks 1 to 6 of the
  // eight-block job. Block 7 is left out of the second, because the rest of a job is written as
  // soon as it is buffered while earlier bytes wait for a full request.
  bit throughput_feed = 1'b0;

  task automatic test_enc_throughput();
    localparam int Latency = 100;
    enc_case_t two = enc_named("two");
    enc_case_t eight = enc_named("long8");
    int two_job, eight_job;
    longint block_bytes = longint'(eight.e0) / 8;
    real per_block_jobs, per_block_bus;
    int llr_reads;
    start(100, Latency, Latency, 0);
    throughput_feed = 1'b1;
    fork
      while (throughput_feed) begin
        if (pending[1].size() < 2) begin
          submit_ldpc(1, case_named("dec_z384"), "decode_beside");
          job_doorbell(1);
        end
        wait_cycles(0, 16);
      end
      begin
        wait_cycles(0, 3000);
        submit_enc(0, two, "two_blocks");
        two_job = jobs.size() - 1;
        job_doorbell(0);
        while (jobs[two_job].live) wait_cycles(0, 16);
        submit_enc(0, eight, "eight_blocks");
        eight_job = jobs.size() - 1;
        enc_mark_addr.delete();
        enc_mark_cycle.delete();
        for (int r = 0; r < 8; r++) begin
          enc_mark_addr.push_back(jobs[eight_job].out_addr + block_bytes * (longint'(r) + 1) - 1);
          enc_mark_cycle.push_back(-1);
        end
        llr_reads = u_mem.ar_count[0][IdLlr];
        job_doorbell(0);
        while (jobs[eight_job].live) wait_cycles(0, 16);
        check(u_mem.ar_count[0][IdLlr] > llr_reads, "no decode job read LLRs while the eight-block job ran");
        throughput_feed = 1'b0;
      end
    join
    wait_idle(watchdog_limit);
    check(enc_cycles.exists(two_job) && enc_cycles.exists(eight_job), "an encode job of the measurement did not complete OK");
    if (!enc_cycles.exists(two_job) || !enc_cycles.exists(eight_job)) return;
    foreach (enc_mark_cycle[r])
      check(enc_mark_cycle[r] >= 0, $sformatf("no codeword write seen for the last byte of block %0d", r));
    per_block_jobs = real'(enc_cycles[eight_job] - enc_cycles[two_job]) / 6.0;
    per_block_bus = real'(enc_mark_cycle[6] - enc_mark_cycle[1]) / 5.0;
    $display("throughput: DECODE_CYCLES %0d for 8 blocks and %0d for 2, %.1f cycles per block", enc_cycles[eight_job],
             enc_cycles[two_job], per_block_jobs);
    $display("throughput: last codeword byte of blocks 1 and 6 written at cycles %0d and %0d, %.1f cycles per block",
             enc_mark_cycle[1], enc_mark_cycle[6], per_block_bus);
    $display("throughput: specification %0d cycles per block at BG1 Z = 384 rate 1/3 with decode jobs running",
             EncBlockTarget);
    check(per_block_jobs <= real'(EncBlockTarget), $sformatf("%.1f cycles per block from the job counts, above %0d",
                                                             per_block_jobs, EncBlockTarget));
    check(per_block_bus <= real'(EncBlockTarget), $sformatf("%.1f cycles per block from the codeword writes, above %0d",
                                                            per_block_bus, EncBlockTarget));
  endtask

  // TWO INSTANCES
  // A front-end test: the front-end model checks every entry of both instances, and the encoder
  // model predicts the codeword of each encode job at its posting. Codewords and the
  // guard bytes around them are compared once every job of the instance has completed. Decode
  // jobs and short jobs run beside them, and instance 1 is quiesced and reset while instance 0
  // keeps encoding.
  longint fe_next[Instances];
  longint fe_addr[Instances][$];
  byte    fe_byte[Instances][$];
  int     fe_encoded[Instances] = '{default: 0};

  task automatic fe_code_loads(int inst);
    for (int bg2 = 0; bg2 < 2; bg2++) post(inst, 0, d_code_load(bit'(bg2), new_tag(inst), table_addr(inst, bg2)));
    doorbell(inst, 0);
    wait_done(inst, 20_000);
  endtask

  function automatic enc_case_t fe_shape(int kind);
    case (kind % 4)
      0: return enc_row_case(enc_row("fe_bg1_z64", 1));
      1: return enc_row_case(enc_row("fe_bg2_z36", 1, .bg(2), .z(36), .kprime(328), .num_cb(3), .qm(6), .e0(606),
                                     .e1(612), .e_switch(1)));
      2: return enc_row_case(enc_row("fe_bg1_z384", 1, .z(384), .kprime(8448), .num_cb(2), .qm(4), .e0(12000),
                                     .e1(12004), .e_switch(1)));
      default: return enc_row_case(enc_row("fe_bg2_z15", 1, .bg(2), .z(15), .kprime(120), .num_cb(4), .qm(1),
                                           .e0(0), .e1(301), .e_switch(2)));
    endcase
  endfunction

  task automatic fe_post_encode(int inst, int q, int kind);
    enc_case_t s = fe_shape(kind);
    longint in_bytes = enc_payload_bytes(s);
    longint out_bytes = (enc_bits(s) + 7) / 8;
    longint in_addr = fe_next[inst] + 64 + longint'(draw(0, 31));
    longint out_addr = (in_addr + in_bytes + 127) / 32 * 32 + longint'(draw(0, 31));
    desc_t desc;
    byte codeword[$];
    fe_next[inst] = (out_addr + out_bytes + 127) / 32 * 32;
    for (longint b = 0; b < in_bytes; b++) abj_mem_write8(in_addr + b, draw(0, 255));
    desc = enc_desc(s, new_tag(inst), in_addr, out_addr);
    if (enc_model_run(desc, table_addr(inst, s.bg - 1), codeword) != StOk)
      fail($sformatf("instance %0d: the model does not complete %s OK", inst, s.label));
    check(longint'(codeword.size()) == out_bytes, $sformatf("instance %0d: the model writes %0d bytes for a codeword of %0d",
                                                           inst, codeword.size(), out_bytes));

    // An expected byte starts as its complement, so a missing write cannot match by chance
    foreach (codeword[i]) begin
      fe_addr[inst].push_back(out_addr + longint'(i));
      fe_byte[inst].push_back(codeword[i]);
      abj_mem_write8(out_addr + longint'(i), ~int'(codeword[i]) & 'hFF);
    end
    for (longint a = out_addr - Guard; a < out_addr + out_bytes + Guard; a++) begin
      if (a >= out_addr && a < out_addr + out_bytes) continue;
      fe_addr[inst].push_back(a);
      fe_byte[inst].push_back(byte'(abj_mem_read8(a)));
    end
    post(inst, q, desc);
    fe_encoded[inst]++;
  endtask

  task automatic fe_traffic(int inst, int count);
    for (int k = 0; k < count; k++) begin
      int q = draw(0, 3);
      case (draw(0, 5))
        0: post(inst, q, d_ldpc_good(bit'(draw(0, 1)), new_tag(inst), 0));
        1: post(inst, q, d_quick(new_tag(inst), draw(0, 5)));
        default: fe_post_encode(inst, q, draw(0, 3));
      endcase
      if (draw(0, 2) == 0) doorbell(inst, q);
    end
    for (int q = 0; q < 4; q++) doorbell(inst, q);
  endtask

  task automatic fe_check_codewords(int inst);
    int bad = 0;
    for (int k = 0; k < fe_addr[inst].size(); k++)
      if (byte'(abj_mem_read8(fe_addr[inst][k])) != fe_byte[inst][k] && bad++ < MaxShown)
        fail($sformatf("instance %0d: byte at 0x%h is 0x%02h, expected 0x%02h", inst, fe_addr[inst][k],
                       abj_mem_read8(fe_addr[inst][k]), fe_byte[inst][k]));
    check(bad == 0, $sformatf("instance %0d: %0d codeword or guard bytes differ", inst, bad));
    $display("instance %0d: %0d encode jobs, %0d codeword and guard bytes compared", inst, fe_encoded[inst],
             fe_addr[inst].size());
    fe_addr[inst].delete();
    fe_byte[inst].delete();
  endtask

  task automatic fe_setup(int inst, int prio_shift);
    setup_instance(inst, 5, 3);
    write_table(table_addr(inst, 0), 1'b0, 0);
    write_table(table_addr(inst, 1), 1'b1, 0);
    for (int q = 0; q < 4; q++) enable_ring(inst, q, (q + prio_shift) % 4);
    fe_code_loads(inst);
  endtask

  task automatic test_two_instances_enc();
    mem_traffic(0, 70, 1, 30);
    mem_traffic(1, 60, 1, 40);
    for (int i = 0; i < 2; i++) begin
      fe_next[i] = ring_base[i][0] + 64'h0400_0000;
      fe_setup(i, i);
    end
    fork
      begin
        fe_traffic(0, 16);
        wait_done(0, 400_000);
      end
      begin
        fe_traffic(1, 16);
        wait_done(1, 400_000);
      end
    join
    fe_check_codewords(0);
    fe_check_codewords(1);

    // Instance 1 quiesced and reset while instance 0 encodes
    fork
      begin
        fe_traffic(0, 16);
        wait_done(0, 400_000);
      end
      begin
        fe_traffic(1, 6);
        wait_cycles(1, 300);
        quiesce_check(1);
        reset_instance(1, 1'b0, 1'b1);
        fe_addr[1].delete();
        fe_byte[1].delete();
        fe_setup(1, 2);

        // The reset cleared the model's decode counts, which the end of the test compares with
        // the output writes since the start, so instance 1 decodes again.
        post(1, 1, d_ldpc_good(1'b0, new_tag(1), 0));
        post(1, 2, d_turbo(new_tag(1), 40, 2, 1));
        fe_traffic(1, 6);
        wait_done(1, 400_000);
      end
    join
    fe_check_codewords(0);
    fe_check_codewords(1);
    check(fe_encoded[0] > 0 && fe_encoded[1] > 0, "an instance posted no encode job");
    read_all_registers(0);
    read_all_registers(1);
    finish_test(2'b11);
  endtask

  // COVER POINTS
  // Counted over the encode jobs that completed OK, and over the stopped ones by status

  function automatic void enc_hit(string name);
    if (!enc_hits.exists(name)) enc_hits[name] = 0;
    enc_hits[name]++;
  endfunction

  function automatic string enc_z_class(int z);
    if (z < 128) return "z_below_128";
    if (z % 128 == 0) return "z_multiple_of_128";
    if (z == 320 || z == 352) return "z320_or_352";
    return "z_other";
  endfunction

  // Whether the window of E bits from k0 steps over a filler position, and whether it wraps
  function automatic void enc_window(enc_case_t s, int e, output bit filler, output bit wraps);
    int k = s.bg == 1 ? 22 * s.z : 10 * s.z;
    int n = (s.bg == 1 ? 66 : 50) * s.z;
    int ncb = s.ncb != 0 ? s.ncb : n;
    int lo = s.kprime - 2 * s.z;
    int hi = k - 2 * s.z;
    int numerator[2][4] = '{'{0, 17, 33, 56}, '{0, 13, 25, 43}};
    int k0 = int'(longint'(numerator[s.bg-1][s.rv]) * longint'(ncb) / longint'(n)) * s.z;
    int taken = 0;
    filler = 1'b0;
    wraps = 1'b0;
    for (int j = 0; taken < e; j++) begin
      int position = (k0 + j) % ncb;
      if (position >= lo && position < hi) filler = 1'b1;
      else taken++;
      if (k0 + j >= ncb) wraps = 1'b1;
    end
  endfunction

  task automatic enc_cover();
    string names[$] = '{"enc_rv0", "enc_rv1", "enc_rv2", "enc_rv3", "enc_qm1", "enc_qm2", "enc_qm4", "enc_qm6",
                       "enc_qm8", "enc_ncb_full", "enc_ncb_limited", "enc_crc16", "enc_crc24a", "enc_one_cb",
                       "enc_multi_cb_switch", "enc_e_zero_block", "enc_g_zero", "enc_e_not_byte", "enc_filler_in_window",
                       "enc_rv3_short_e", "enc_repetition", "enc_aborted", "enc_timeout", "enc_slverr", "enc_decerr"};
    int in_align[32];
    int out_align[32];
    int in_kinds = 0;
    int out_kinds = 0;
    int class_z[4] = '{2, 128, 320, 144};
    foreach (names[k]) enc_hits[names[k]] = 0;
    for (int bg = 1; bg <= 2; bg++)
      foreach (class_z[c]) enc_hits[$sformatf("enc_bg%0d_%s", bg, enc_z_class(class_z[c]))] = 0;
    foreach (in_align[a]) begin
      in_align[a] = 0;
      out_align[a] = 0;
    end
    foreach (enc_status[n]) begin
      if (enc_status[n] == StAborted) enc_hit("enc_aborted");
      if (enc_status[n] == StTimeout) enc_hit("enc_timeout");
      if (enc_status[n] == StSlvErr) enc_hit("enc_slverr");
      if (enc_status[n] == StDecErr) enc_hit("enc_decerr");
    end
    foreach (enc_shapes[n]) begin
      enc_case_t s = enc_shapes[n];
      int n_full = (s.bg == 1 ? 66 : 50) * s.z;
      bit zero_block = 1'b0;
      if (!enc_status.exists(n) || enc_status[n] != StOk || jobs[n].expect_status >= 0) continue;
      enc_hit($sformatf("enc_bg%0d_%s", s.bg, enc_z_class(s.z)));
      enc_hit($sformatf("enc_rv%0d", s.rv));
      enc_hit($sformatf("enc_qm%0d", s.qm));
      enc_hit(s.ncb != 0 && s.ncb < n_full ? "enc_ncb_limited" : "enc_ncb_full");
      enc_hit(s.tb_crc16 != 0 ? "enc_crc16" : "enc_crc24a");
      if (s.num_cb == 1) enc_hit("enc_one_cb");
      if (s.num_cb > 1 && s.e_switch > 0 && s.e_switch < s.num_cb) enc_hit("enc_multi_cb_switch");
      if (enc_bits(s) == 0) enc_hit("enc_g_zero");
      in_align[int'(jobs[n].in_addr[4:0])]++;
      out_align[int'(jobs[n].out_addr[4:0])]++;
      for (int r = 0; r < s.num_cb; r++) begin
        int e = enc_e(s, r);
        bit filler, wraps;
        if (e == 0) begin
          zero_block = 1'b1;
          continue;
        end
        if (r == 0 || r == s.e_switch) begin
          enc_window(s, e, filler, wraps);
          if (filler) enc_hit("enc_filler_in_window");
          if (s.rv == 3 && e < (s.bg == 1 ? 20 : 8) * s.z) enc_hit("enc_rv3_short_e");
          if (e > (s.ncb != 0 ? s.ncb : n_full) - (s.bg == 1 ? 22 : 10) * s.z + s.kprime) enc_hit("enc_repetition");
          if (e % 8 != 0) enc_hit("enc_e_not_byte");
        end
      end
      if (zero_block && enc_bits(s) > 0) enc_hit("enc_e_zero_block");
    end
    foreach (in_align[a]) begin
      if (in_align[a] != 0) in_kinds++;
      if (out_align[a] != 0) out_kinds++;
    end
    foreach (enc_hits[name]) $display("cover %s %0d", name, enc_hits[name]);
    $display("cover enc_in_addr_alignments %0d", in_kinds);
    $display("cover enc_out_addr_alignments %0d", out_kinds);
  endtask

  // ENCODE JOBS BEHIND ENCODE JOBS
  // The case file holds pairs, a job A and a job B to run behind it. Each pair runs alone, on two
  // rings whose doorbells are written back to back, on one ring with one doorbell, or with B's
  // doorbell after A's entry, and both jobs must complete OK within PairCycles. A pair that hangs
  // is recorded, and the engine is then reset and set up again, so that every later pair still runs.
  // The longest pair that completed took 7,531 cycles.
  localparam longint PairCycles = 30_000;

  typedef enum int {
    PairTwoRings,
    PairOneRing,
    PairAfter
  } pair_mode_e;

  typedef struct {
    int ready;
    int lat_min;
    int lat_max;
  } enc_timing_t;

  enc_timing_t behind_timings[4] = '{'{100, 1, 4}, '{100, 10, 40}, '{70, 1, 20}, '{100, 100, 100}};
  int          behind_timing = -1;
  int          behind_hung = 0;
  int          behind_pairs = 0;

  task automatic enc_pair(enc_case_t a, enc_case_t b, pair_mode_e mode, int timing, int timeout, string tag);
    enc_timing_t t = behind_timings[timing];
    int ring_b = mode == PairTwoRings ? 1 : 0;
    string missing = "";
    string how = mode == PairTwoRings ? "two rings" : mode == PairOneRing ? "one ring" : "B after A's entry";
    longint t0;
    logic [31:0] status;
    if (timing != behind_timing) mem_timing(t.ready, t.lat_min, t.lat_max, 0);
    behind_timing = timing;
    if (timeout > 0) reg_write(RegJobTimeout, timeout);
    submit_enc(0, a, {tag, "_a"});
    t0 = cycle;
    if (mode == PairAfter) begin
      job_doorbell(0);
      wait_idle(PairCycles);
    end
    submit_enc(ring_b, b, {tag, "_b"});
    job_doorbell(0);
    if (ring_b != 0) job_doorbell(ring_b);
    while (outstanding() != 0 && cycle - t0 < PairCycles) wait_cycles(0, 16);
    reg_read(RegStatus, status);
    behind_pairs++;
    enc_hit(mode == PairTwoRings ? "enc_pair_two_rings" : mode == PairOneRing ? "enc_pair_one_ring" :
            "enc_pair_after_entry");
    enc_hit($sformatf("enc_pair_timing%0d", timing));
    if (timeout > 0) enc_hit("enc_pair_job_timeout");
    if (outstanding() != 0) begin
      for (int q = 0; q < 4; q++) foreach (pending[q][k]) missing = {missing, " ", jobs[pending[q][k]].label};
      fail($sformatf("%s: no entry for%s after %0d cycles, STATUS 0x%08h (B %s behind A %s, %s, memory ready %0d %%, latency %0d to %0d, JOB_TIMEOUT %0d)",
                     tag, missing, PairCycles, status, enc_shape(b), enc_shape(a), how, t.ready, t.lat_min,
                     t.lat_max, timeout));
      behind_hung++;
      start(t.ready, t.lat_min, t.lat_max, 0);
    end else begin
      check(!status[5], $sformatf("%s: STATUS 0x%08h, BUSY set with every entry written", tag, status));
      $display("[%0d] %s: both entries within %0d cycles (%s)", cycle, tag, cycle - t0, how);
    end
    if (timeout > 0) reg_write(RegJobTimeout, 0);
  endtask

  // Every pair of the directed folder with B after A's entry, on two rings and on one, at short
  // latency with the memory always ready, and then at three more timings with the rings alternating.
  // +behind_part=1 runs only the first part and +behind_part=2 only the other timings.
  task automatic test_enc_behind();
    int pairs = enc_cases.size() / 2;
    int part = 0;
    void'($value$plusargs("behind_part=%d", part));
    start(100, 1, 4, 0);
    for (int p = 0; p < pairs && part != 2; p++)
      for (int mode = PairAfter; mode >= PairTwoRings; mode--)
        enc_pair(enc_cases[2*p], enc_cases[2*p+1], pair_mode_e'(mode), 0, 0,
                 $sformatf("%s_mode%0d", group_of(enc_cases[2*p].label), mode));
    for (int timing = 1; timing < 4 && part != 1; timing++)
      for (int p = 0; p < pairs; p++)
        enc_pair(enc_cases[2*p], enc_cases[2*p+1], (p + timing) % 2 == 1 ? PairOneRing : PairTwoRings, timing, 0,
                 $sformatf("%s_timing%0d", group_of(enc_cases[2*p].label), timing));
    $display("encode pairs: %0d of %0d hung", behind_hung, behind_pairs);
  endtask

  // Random pairs of one seed: ring layout and memory timing drawn per pair, and every third pair
  // runs under a JOB_TIMEOUT of 20,000 cycles, which no job of the folder comes near.
  task automatic test_enc_behind_random();
    int pairs = enc_cases.size() / 2;
    start(100, 1, 4, 0);
    for (int p = 0; p < pairs; p++)
      enc_pair(enc_cases[2*p], enc_cases[2*p+1], draw(0, 1) == 1 ? PairOneRing : PairTwoRings, draw(0, 3),
               p % 3 == 2 ? 20_000 : 0, group_of(enc_cases[2*p].label));
    $display("encode pairs: %0d of %0d hung", behind_hung, behind_pairs);
  endtask

  // MAIN
  task automatic run_enc_test();
    read_enc_cases();
    case (test_name)
      "enc_directed": test_enc_directed();
      "enc_desc": test_enc_desc();
      "enc_loopback": test_enc_loopback();
      "enc_long_decode": test_enc_long_decode();
      "enc_start_order": test_enc_start_order();
      "enc_code_load": test_enc_code_load();
      "enc_stop": test_enc_stop();
      "enc_faults": test_enc_faults();
      "enc_reset_mid": test_enc_reset_mid();
      "enc_backpressure": test_enc_backpressure();
      "enc_throughput": test_enc_throughput();
      "enc_behind": test_enc_behind();
      "enc_behind_random": test_enc_behind_random();
      default: $fatal(1, "FAIL: unknown test %s", test_name);
    endcase
    enc_cover();
    $display("encoder: %0d encode jobs OK and compared, %0d model codewords equal to the reference encoder", enc_ok,
             enc_reference);
  endtask
