  // AXI ERROR TESTS
  // The fault rules of the memory model put SLVERR or DECERR on a chosen burst of a job, or hold
  // bursts back. The monitor below logs on a cycle count of its own the AR and AW handshakes, the
  // error responses taken, the beats the rules marked, the ABORT writes and the register reads.
  localparam int AeRules = 4;

  typedef struct {
    longint cycle;
    bit     write;
    int     id;
    longint addr;
    int     len;
  } ae_ax_t;

  typedef struct {
    longint cycle;
    bit     write;
    int     id;
    int     resp;
    bit     marked;
  } ae_resp_t;

  typedef struct {
    longint ar;
    longint r;
    int     addr;
    logic [31:0] data;
  } ae_sample_t;

  bit         ae_on = 1'b0;
  longint     ae_cycle = 0;
  ae_ax_t     ae_ax[$];
  ae_resp_t   ae_errors[$];
  longint     ae_mark = -1;     // first marked beat or B response taken
  longint     ae_abort = -1;    // first ABORT write accepted
  ae_sample_t ae_samples[$];
  longint     ae_lite_ar = -1;
  int         ae_lite_addr = 0;
  longint     ae_lo[$];         // areas of the job under test
  int         ae_last_set[2] = '{-1, -1};  // set index of the last job of the decoder and of the encoder
  longint     ae_hi[$];

  always @(posedge clk) begin
    ae_cycle++;
    if (ae_on && rst_n[0]) begin
      if (axi_req[0].ar_valid && axi_rsp[0].ar_ready)
        ae_ax.push_back('{ae_cycle, 1'b0, int'(axi_req[0].ar.id), longint'(axi_req[0].ar.addr), int'(axi_req[0].ar.len)});
      if (axi_req[0].aw_valid && axi_rsp[0].aw_ready)
        ae_ax.push_back('{ae_cycle, 1'b1, int'(axi_req[0].aw.id), longint'(axi_req[0].aw.addr), int'(axi_req[0].aw.len)});
      if (axi_rsp[0].r_valid && axi_req[0].r_ready) begin
        if (axi_rsp[0].r.resp[1])
          ae_errors.push_back('{ae_cycle, 1'b0, int'(axi_rsp[0].r.id), int'(axi_rsp[0].r.resp), u_mem.g_port[0].r_mark});
        if (u_mem.g_port[0].r_mark && ae_mark < 0) ae_mark = ae_cycle;
      end
      if (axi_rsp[0].b_valid && axi_req[0].b_ready) begin
        if (axi_rsp[0].b.resp[1])
          ae_errors.push_back('{ae_cycle, 1'b1, int'(axi_rsp[0].b.id), int'(axi_rsp[0].b.resp), u_mem.g_port[0].b_mark});
        if (u_mem.g_port[0].b_mark && ae_mark < 0) ae_mark = ae_cycle;
      end
      if (axil_req[0].aw_valid && axil_req[0].w_valid && axil_rsp[0].aw_ready && axil_rsp[0].w_ready &&
          int'(axil_req[0].aw.addr) >= 'h100 && int'(axil_req[0].aw.addr) < 'h180 &&
          (int'(axil_req[0].aw.addr) & 'h1F) == QCtrl && axil_req[0].w.data[8] && ae_abort < 0)
        ae_abort = ae_cycle;
      if (axil_req[0].ar_valid && axil_rsp[0].ar_ready) begin
        ae_lite_ar = ae_cycle;
        ae_lite_addr = int'(axil_req[0].ar.addr);
      end
      if (axil_rsp[0].r_valid && axil_req[0].r_ready)
        ae_samples.push_back('{ae_lite_ar, ae_cycle, ae_lite_addr, axil_rsp[0].r.data});
    end
  end

  function automatic void ae_arm();
    ae_ax.delete();
    ae_errors.delete();
    ae_samples.delete();
    ae_mark = -1;
    ae_abort = -1;
    ae_on = 1'b1;
  endfunction

  // RULES
  function automatic void ae_rule(int k, bit write, int id, longint lo, longint hi, int first, int count, int beat,
                                  int resp, bit random = 1'b0, bit hold = 1'b0);
    u_mem.rules[0][k].write  = write;
    u_mem.rules[0][k].id     = id;
    u_mem.rules[0][k].lo     = lo;
    u_mem.rules[0][k].hi     = hi;
    u_mem.rules[0][k].first  = first;
    u_mem.rules[0][k].count  = count;
    u_mem.rules[0][k].beat   = beat;
    u_mem.rules[0][k].resp   = resp;
    u_mem.rules[0][k].random = random;
    u_mem.rules[0][k].hold   = hold;
    u_mem.rules[0][k].seen   = 0;
    u_mem.rules[0][k].hits   = 0;
    u_mem.rules[0][k].on     = 1'b1;
  endfunction

  function automatic void ae_rules_off();
    for (int k = 0; k < AeRules; k++) u_mem.rules[0][k].on = 1'b0;
  endfunction

  function automatic int ae_hits(int k);
    return u_mem.rules[0][k].hits;
  endfunction

  // JOB AREAS
  function automatic longint ae_table_bytes(int bg);
    return bg == 1 ? 32 + 8 * 4 * 316 : 32 + 8 * 4 * 197;
  endfunction

  function automatic longint ae_edges(int bg, int z);
    int edges = bg == 1 ? 316 : 197;
    return code_table[bg-1] + 32 + 4 * longint'(edges) * longint'(abj_model_ldpc_set_index(z));
  endfunction

  function automatic void ae_add_area(longint lo, longint bytes);
    if (bytes <= 0) return;
    ae_lo.push_back(lo);
    ae_hi.push_back(lo + bytes);
  endfunction

  // Areas of a job, with the whole code table of its graph. The job placed next to it uses the
  // other graph, so that its table reads are told apart.
  function automatic void ae_areas(int number, int bg);
    job_t j = jobs[number];
    ae_lo.delete();
    ae_hi.delete();
    ae_add_area(j.in_addr, j.in_bytes);
    ae_add_area(j.out_addr, j.out_bytes);
    ae_add_area(j.cb_addr, 16 * longint'(j.num_cb));
    if (j.harq == 2) ae_add_area(j.harq_rd_addr, j.harq_bytes);
    ae_add_area(j.harq_wr_addr, j.harq_bytes);
    if (j.opcode != OpTurbo) ae_add_area(code_table[bg-1], ae_table_bytes(bg));
  endfunction

  function automatic bit ae_owned(ae_ax_t a);
    longint first = a.addr & ~longint'(31);
    longint last = first + 32 * (longint'(a.len) + 1);
    if (a.id == IdDesc || a.id == IdCpl) return 1'b0;
    foreach (ae_lo[k])
      if (a.addr < ae_hi[k] && last > ae_lo[k]) return 1'b1;
    return 1'b0;
  endfunction

  // Largest distance of an AR or AW of the job after cycle t, -1 when none, and how many pass bound
  function automatic longint ae_last_after(longint t, int bound, output int late, output string first_late);
    longint worst = -1;
    late = 0;
    first_late = "";
    foreach (ae_ax[i]) begin
      if (ae_ax[i].cycle <= t || !ae_owned(ae_ax[i])) continue;
      if (ae_ax[i].cycle - t > worst) worst = ae_ax[i].cycle - t;
      if (ae_ax[i].cycle - t > longint'(bound)) begin
        if (late == 0)
          first_late = $sformatf("%s ID %0d at 0x%h, %0d beats, %0d cycles after", ae_ax[i].write ? "AW" : "AR",
                                 ae_ax[i].id, ae_ax[i].addr, ae_ax[i].len + 1, ae_ax[i].cycle - t);
        late++;
      end
    end
    return worst;
  endfunction

  // First error response taken with one of the given IDs, -1 when none
  function automatic int ae_first_error(int id_a, int id_b, output longint at, output bit marked);
    at = -1;
    marked = 1'b0;
    foreach (ae_errors[i])
      if (ae_errors[i].id == id_a || ae_errors[i].id == id_b) begin
        at = ae_errors[i].cycle;
        marked = ae_errors[i].marked;
        return ae_errors[i].resp;
      end
    return -1;
  endfunction

  int ae_cover[string];

  function automatic void cover_count(string name);
    if (ae_cover.exists(name)) ae_cover[name]++;
    else ae_cover[name] = 1;
  endfunction

  function automatic string shape_of(int number);
    job_t j = jobs[number];
    if (j.opcode == OpTurbo) return $sformatf("TURBO K %0d", j.k);
    if (j.opcode == OpLdpcEnc && enc_shapes.exists(number)) return enc_shape(enc_shapes[number]);
    return $sformatf("LDPC %0d code blocks, %0d LLRs, HARQ %0d", j.num_cb, j.in_bytes, j.harq);
  endfunction

  function automatic string resp_name(int resp);
    return resp == RespSlvErr ? "SLVERR" : (resp == RespDecErr ? "DECERR" : $sformatf("resp %0d", resp));
  endfunction

  function automatic int resp_status(int resp);
    return resp == RespSlvErr ? StSlvErr : StDecErr;
  endfunction

  // JOB SHAPES
  // K' is the largest legal value at or below 22Z (BG1) or 10Z (BG2) less a few bytes, so that
  // the output is whole bytes.
  function automatic int ae_kprime(int bg, int z, int num_cb);
    int k = (bg == 1 ? 22 : 10) * z;
    int l_cb = num_cb > 1 ? 24 : 0;
    int step = num_cb % 8 == 0 ? 1 : (num_cb % 4 == 0 ? 2 : (num_cb % 2 == 0 ? 4 : 8));
    int kprime = l_cb + (k - l_cb) / step * step;
    return kprime - step * draw(0, 4);
  endfunction

  localparam int AeSmallZ[17] = '{16, 18, 20, 22, 24, 26, 28, 30, 32, 36, 40, 44, 48, 52, 56, 60, 64};

  // A lifting size between 16 and 64 whose set index differs from avoid
  function automatic int ae_small_z(int avoid);
    int z;
    do z = AeSmallZ[draw(0, 16)]; while (abj_model_ldpc_set_index(z) == avoid);
    return z;
  endfunction

  function automatic ldpc_case_t ae_ldpc_case(int bg, int z, int num_cb, int qm, int maxit, int harq, int e_lo,
                                              int e_hi);
    ldpc_case_t s;
    s.label = "";
    s.llr_file = "";
    s.order_file = "-";
    s.bg = bg;
    s.z = z;
    s.kprime = ae_kprime(bg, z, num_cb);
    s.num_cb = num_cb;
    s.rv = draw(0, 3);
    s.qm = qm;
    s.ncb = 0;
    s.offset = 1;
    s.stop_syn = 0;
    s.stop_crc = 0;
    s.maxit = maxit;
    s.tb_crc16 = draw(0, 1);
    s.layers = 0;
    s.harq = harq;
    s.rd_buf = harq == 2 ? 0 : -1;
    s.wr_buf = harq != 0 ? 1 : -1;
    s.action = "none";
    for (int r = 0; r < MaxCb; r++) s.e[r] = r < num_cb ? qm * (draw(e_lo, e_hi) / qm) : 0;
    return s;
  endfunction

  function automatic enc_case_t ae_enc_case(int bg, int z, int num_cb, int e0, int e_switch);
    enc_case_t s;
    s.label = "";
    s.pay_file = "";
    s.cw_file = "";
    s.noise_file = "";
    s.tb_file = "";
    s.bg = bg;
    s.z = z;
    s.kprime = ae_kprime(bg, z, num_cb);
    s.num_cb = num_cb;
    s.rv = draw(0, 3);
    s.qm = 2;
    s.ncb = 0;
    s.tb_crc16 = 0;
    s.e0 = e0;
    s.e1 = e0;
    s.e_switch = e_switch;
    s.in_off = draw(0, 31);
    s.out_off = draw(0, 31);
    s.maxit = 0;
    s.action = "none";
    return s;
  endfunction

  // PLACEMENT
  // One process places the jobs of these tests, for the reason given under REGISTER ACCESS.
  // in_addr of an LDPC request, when not 0, is where its LLRs go. An order table is written when
  // with_order is set, listing the edges of every row in row order.
  typedef enum int {
    AeLdpc,
    AeEnc,
    AeFetch
  } ae_kind_e;

  typedef struct {
    ae_kind_e   kind;
    int         ring;
    ldpc_case_t ldpc;
    enc_case_t  enc;
    longint     in_addr;
    bit         with_order;
    int         status;  // status of a fetch error
    string      label;
  } ae_request_t;

  ae_request_t ae_requests[$];
  int          ae_issued = 0;
  int          ae_served = 0;
  int          ae_placed = -1;

  task automatic ae_submit(ae_request_t request, output int number);
    int ticket = ae_issued;
    ae_requests.push_back(request);
    ae_issued++;
    wait (ae_served > ticket);
    number = ae_placed;
  endtask

  task automatic ae_ldpc(int ring, ldpc_case_t s, string label, output int number, input longint in_addr = 0,
                         input bit with_order = 1'b0);
    ae_request_t request;
    request.kind = AeLdpc;
    request.ring = ring;
    request.ldpc = s;
    request.in_addr = in_addr;
    request.with_order = with_order;
    request.label = label;
    ae_submit(request, number);
  endtask

  task automatic ae_enc(int ring, enc_case_t s, string label, output int number);
    ae_request_t request;
    request.kind = AeEnc;
    request.ring = ring;
    request.enc = s;
    request.label = label;
    ae_submit(request, number);
  endtask

  task automatic ae_fetch_error(int ring, int status, string label, output int number);
    ae_request_t request;
    request.kind = AeFetch;
    request.ring = ring;
    request.status = status;
    request.label = label;
    ae_submit(request, number);
  endtask

  task automatic ae_turbo(int ring, int k, int maxit, string label, output int number);
    submit_turbo(ring, turbo_spec(k, maxit, NoiseOnly, 0, 0), label);
    number = jobs.size() - 1;
  endtask

  initial begin
    ae_request_t request;
    forever begin
      wait (ae_issued > ae_served);
      request = ae_requests.pop_front();
      case (request.kind)
        AeLdpc: ae_place_ldpc(request.ring, request.ldpc, request.label, request.in_addr, request.with_order);
        AeEnc: ae_place_enc(request.ring, request.enc, request.label);
        default: ae_place_fetch_error(request.ring, request.status, request.label);
      endcase
      ae_placed = jobs.size() - 1;
      ae_served++;
    end
  end

  // Random LLRs, and random soft values in the HARQ buffer that a combine reads
  task automatic ae_place_ldpc(int ring, ldpc_case_t s, string label, longint in_addr, bit with_order);
    longint out_addr, cb_addr, order_addr = 0;
    longint harq_rd_addr = 0, harq_wr_addr = 0, ncb, stride;
    longint total_e = 0;
    longint l_cb = s.num_cb > 1 ? 24 : 0;
    longint out_bytes = longint'(s.num_cb) * (longint'(s.kprime) - l_cb) / 8;
    int chunks, lanes, m;
    int edges = s.bg == 1 ? 316 : 197;
    for (int r = 0; r < s.num_cb; r++) total_e += longint'(s.e[r]);
    if (in_addr == 0) in_addr = alloc(total_e);
    for (longint i = 0; i < total_e; i++) abj_mem_write8(in_addr + i, draw(-128, 127));
    if (with_order) begin
      order_addr = alloc(2 * 316, 2);
      for (int e = 0; e < edges; e++) begin
        abj_mem_write8(order_addr + 2 * e, e & 'hFF);
        abj_mem_write8(order_addr + 2 * e + 1, e >> 8);
      end
    end
    cb_addr = alloc(16 * s.num_cb);
    for (int r = 0; r < s.num_cb; r++) abj_mem_write32(cb_addr + 16 * r, s.e[r]);
    out_addr = alloc(out_bytes);
    void'(abj_model_ldpc_chunks_dpi(s.z, chunks, lanes, m));
    ncb = longint'(s.bg == 1 ? 66 : 50) * longint'(s.z);
    stride = ((6 * ncb + 7) / 8 + 31) / 32 * 32;
    if (s.harq == 2) begin
      harq_rd_addr = alloc(stride * s.num_cb, 32);
      for (longint i = 0; i < stride * s.num_cb; i++) abj_mem_write8(harq_rd_addr + i, draw(0, 255));
    end
    if (s.harq != 0) harq_wr_addr = alloc(stride * s.num_cb, 32);
    submit(ring, ldpc_desc(s, 32'h1A00_0000 | jobs.size(), in_addr, out_addr, cb_addr, order_addr, harq_rd_addr,
                           harq_wr_addr),
           label, out_addr, out_bytes, longint'(s.kprime) - l_cb, cb_addr, s.num_cb,
           decoded_edges(s.bg, s.z, s.layers) * chunks, harq_wr_addr, s.harq != 0 ? stride : 0, ncb);
    jobs[jobs.size()-1].in_addr = in_addr;
    jobs[jobs.size()-1].in_bytes = total_e;
    ae_last_set[0] = abj_model_ldpc_set_index(s.z);
    $display("[%0d] posted %s on ring %0d: BG%0d Z %0d K' %0d C %0d Qm %0d HARQ %0d MAXIT %0d, %0d LLRs at 0x%h", cycle,
             label, ring, s.bg, s.z, s.kprime, s.num_cb, s.qm, s.harq, s.maxit, total_e, in_addr);
  endtask

  task automatic ae_place_enc(int ring, enc_case_t s, string label);
    job_t j;
    logic [511:0] desc;
    int number = jobs.size();
    int status;
    byte codeword[$];
    longint in_bytes = enc_payload_bytes(s);
    longint out_bytes = (enc_bits(s) + 7) / 8;
    longint in_addr = alloc(in_bytes + 32, 32) + longint'(s.in_off);
    longint out_addr = alloc(out_bytes + 32, 32) + longint'(s.out_off);
    job_ring_space(ring);
    for (longint b = 0; b < in_bytes; b++) abj_mem_write8(in_addr + b, draw(0, 255));
    desc = enc_desc(s, 32'h1B00_0000 | number, in_addr, out_addr);
    j = new_job(ring, desc, label);
    status = enc_model_run(desc, enc_registered[s.bg-1], codeword);
    j.entry = enc_entry(desc, status, ring, j.index);
    j.out_addr = out_addr;
    j.out_bytes = out_bytes;
    j.in_addr = in_addr;
    j.in_bytes = in_bytes;
    j.in_id = IdEncIn;
    check(status == StOk && longint'(codeword.size()) == out_bytes,
          $sformatf("%s: the model gives %s and %0d codeword bytes for a legal encode job (%s)", label,
                    status_name(status), codeword.size(), enc_shape(s)));
    foreach (codeword[i]) begin
      expect_byte[out_addr+longint'(i)] = codeword[i];
      allow_job[out_addr+longint'(i)] = number;
      allow_id[out_addr+longint'(i)] = IdEncOut;
    end
    for (longint a = out_addr - Guard; a < out_addr + out_bytes + Guard; a++) protect(a);
    enc_shapes[number] = s;
    ae_last_set[1] = abj_model_ldpc_set_index(s.z);
    place(ring, desc, j);
    $display("[%0d] posted %s on ring %0d: %s, payload at 0x%h, codeword at 0x%h", cycle, label, ring, enc_shape(s),
             in_addr, out_addr);
  endtask

  // A descriptor whose fetch fails completes with TAG 0 and OPCODE 0.
  task automatic ae_place_fetch_error(int ring, int status, string label);
    job_t j;
    logic [511:0] desc = d_turbo(0, 40, 1, 0);
    job_ring_space(ring);
    desc[63:32] = 32'h1C00_0000 | jobs.size();
    j = new_job(ring, desc, label);
    j.entry = '0;
    j.entry[39:32] = 8'(status);
    j.entry[41:40] = 2'(ring);
    j.entry[79:64] = 16'(j.index);
    j.expect_status = status;
    place(ring, desc, j);
  endtask

  // SET-UP
  // Memory always ready with 4 to 12 cycles of latency, and both code tables registered
  task automatic ae_start(bit tables = 1'b1);
    mem_timing(100, 4, 12, 50);
    reset_engine(5);
    setup_rings();
    ae_rules_off();
    if (tables) ae_tables();
  endtask

  task automatic ae_tables();
    if (!$value$plusargs("tables=%s", case_dir)) $fatal(1, "FAIL %s: no +tables= folder given", test_name);
    load_tables();
    code_load();
  endtask

  task automatic ae_abort_done(int ring);
    logic [31:0] data;
    longint t0 = cycle;
    do begin
      reg_read(qreg(ring, QStatus), data);
      if (cycle - t0 > 50_000) $fatal(1, "FAIL watchdog: Q_STATUS.ABORTING of ring %0d did not clear", ring);
    end while (data[1]);
    reg_write(qreg(ring, QCtrl), ring_prio[ring] << 4 | 1);
  endtask

  task automatic ae_clear_errors(string what, logic [31:0] expect_bits);
    logic [31:0] data;
    reg_read(RegStatus, data);
    check(!data[1], $sformatf("%s: STATUS 0x%08h, FATAL set", what, data));
    reg_read(RegErrStatus, data);
    check(data == expect_bits, $sformatf("%s: ERR_STATUS 0x%08h, expected 0x%08h", what, data, expect_bits));
    if (data != 0) reg_write(RegErrStatus, data);
  endtask

  task automatic ae_wait_mark(longint limit, string what);
    longint t0 = cycle;
    while (ae_mark < 0 && outstanding() != 0) begin
      if (cycle - t0 > limit) $fatal(1, "FAIL watchdog: %s not seen within %0d cycles", what, limit);
      wait_cycles(0, 1);
    end
  endtask

  // STOP AFTER AN ERROR RESPONSE
  // Each case runs a job whose burst of one client fails, with a job of another shape behind it on
  // the same ring, and then the same job shape with an ABORT written once the beat that failed
  // before has been taken. No AR or AW of the stopped job may follow the failing response, or
  // the ABORT write, by more than +stop_bound cycles.
  localparam int AeStopKinds = 6;

  function automatic string ae_stop_kind(int kind);
    string names[AeStopKinds] = '{"turbo_input", "ldpc_llr", "enc_payload", "enc_table", "harq_read", "harq_write"};
    return names[kind];
  endfunction

  longint ae_worst[string];

  function automatic void ae_note_worst(string key, longint lag);
    if (!ae_worst.exists(key) || lag > ae_worst[key]) ae_worst[key] = lag;
  endfunction

  task automatic ae_stop_case(int kind, bit by_abort, int bound, int round);
    string name = ae_stop_kind(kind);
    string label = $sformatf("%s_%s_%0d", name, by_abort ? "abort" : "error", round);
    int victim, next, bg = 1, id, ordinal;
    int resp = draw(RespSlvErr, RespDecErr);
    int beat_choice[3] = '{-1, 0, -2};
    int beat = by_abort ? 0 : beat_choice[draw(0, 2)];
    bit write = 1'b0;
    longint lo, hi, t, lag;
    int late, code;
    bit marked;
    string first_late;
    ldpc_case_t s;
    enc_case_t es;

    case (kind)
      0: begin
        ae_turbo(0, lte_size(draw(150, 187)), 1, label, victim);
        id = IdTurboIn;
        ordinal = draw(0, 3);
      end
      1: begin
        s = ae_ldpc_case(1, 64 + 8 * draw(0, 8), 3, 2, 1, 0, 8000, 20000);
        ae_ldpc(0, s, label, victim);
        id = IdLlr;
        ordinal = draw(0, 7);
      end
      2, 3: begin
        es = ae_enc_case(1, 128, 4, 2 * draw(1000, 3000), 4);
        ae_enc(0, es, label, victim);
        id = IdEncIn;
        ordinal = draw(0, 2);
      end
      default: begin
        s = ae_ldpc_case(1, 64 + 8 * draw(0, 8), draw(2, 3), 2, 1, 2, 1500, 4000);
        ae_ldpc(0, s, label, victim);
        id = kind == 4 ? IdHarqRd : IdHarqWr;
        write = kind == 5;
        ordinal = draw(0, 3);
      end
    endcase
    case (kind)
      0, 1, 2: begin
        lo = jobs[victim].in_addr;
        hi = jobs[victim].in_addr + jobs[victim].in_bytes;
      end
      3: begin
        lo = code_table[0];
        hi = code_table[0] + ae_table_bytes(1);
      end
      4: begin
        lo = jobs[victim].harq_rd_addr;
        hi = jobs[victim].harq_rd_addr + jobs[victim].harq_bytes;
      end
      default: begin
        lo = jobs[victim].harq_wr_addr;
        hi = jobs[victim].harq_wr_addr + jobs[victim].harq_bytes;
      end
    endcase

    // The job behind uses other areas and the other code table
    if (!by_abort) begin
      case (kind)
        0: ae_turbo(0, lte_size(draw(60, 120)), 2, {label, "_next"}, next);
        2, 3: ae_enc(0, ae_enc_case(2, 32 + 8 * draw(0, 4), 2, 2 * draw(500, 1500), 1), {label, "_next"}, next);
        default: ae_ldpc(0, ae_ldpc_case(2, 32 + 8 * draw(0, 4), 2, 4, 2, 0, 800, 2000), {label, "_next"}, next);
      endcase
    end

    if (by_abort) begin
      expect_stopped(victim, StAborted);
      ae_rule(0, write, id, lo, hi, ordinal, 1, beat, 0);
    end else begin
      expect_stopped(victim, resp_status(resp));
      ae_rule(0, write, id, lo, hi, ordinal, 1, beat, resp);
    end
    if (jobs[victim].opcode == OpLdpc) jobs[victim].entry[58] = jobs[victim].harq != 0;
    if (jobs[victim].opcode == OpLdpcEnc) jobs[victim].entry[58] = 1'b0;
    ae_areas(victim, bg);
    ae_arm();
    job_doorbell(0);

    if (by_abort) begin
      ae_wait_mark(400_000, {label, ": the marked beat"});
      if (ae_mark >= 0) reg_write(qreg(0, QCtrl), 32'h100);
      else fail($sformatf("%s: the job ended before burst %0d with ID %0d was answered", label, ordinal, id));
    end
    wait_idle(watchdog_limit);
    if (by_abort) ae_abort_done(0);
    ae_on = 1'b0;
    ae_rules_off();

    if (by_abort) begin
      t = ae_abort;
      lag = ae_last_after(t, bound, late, first_late);
      $display("%s: %s, ABORT written at %0d, last AR or AW of the job %0d cycles after it", label, shape_of(victim),
               t, lag);
      ae_note_worst({name, " abort"}, lag);
      ae_clear_errors(label, 32'h0);
    end else begin
      code = ae_first_error(id, id, t, marked);
      check(ae_hits(0) > 0 && code == resp && marked,
            $sformatf("%s: the %s on burst %0d with ID %0d was not taken first (first error %0d, %0d marked beats)",
                      label, resp_name(resp), ordinal, id, code, ae_hits(0)));
      lag = ae_last_after(t, bound, late, first_late);
      $display("%s: %s, %s on burst %0d beat %0d with ID %0d taken at %0d, last AR or AW of the job %0d cycles after it",
               label, shape_of(victim), resp_name(resp), ordinal, beat, id, t, lag);
      check(late == 0, $sformatf("%s: %0d AR or AW of the job more than %0d cycles after the failing response, first %s",
                                 label, late, bound, first_late));
      ae_note_worst({name, " error"}, lag);
      ae_clear_errors(label, 32'h100);
    end
  endtask

  task automatic test_axierr_stop();
    int bound = 2;
    int rounds = 1;
    void'($value$plusargs("stop_bound=%d", bound));
    void'($value$plusargs("rounds=%d", rounds));
    ae_start();
    for (int round = 0; round < rounds; round++)
      for (int kind = 0; kind < AeStopKinds; kind++) begin
        ae_stop_case(kind, 1'b0, bound, round);
        ae_stop_case(kind, 1'b1, bound, round);
      end
    foreach (ae_worst[key])
      $display("stop: %s, last AR or AW of the job at most %0d cycles after the stop (bound %0d)", key, ae_worst[key],
               bound);
  endtask

  // DRAIN TIMEOUT AFTER AN ERROR RESPONSE
  // The first LLR burst of the job fails on its last beat, or is the point of an ABORT write, and
  // every later LLR burst of the job is held. STATUS.FATAL is set DRAIN_TIMEOUT + 4 cycles after
  // the cycle in which the failing response is taken (+drain_error), or DRAIN_TIMEOUT + 6 after the
  // accepted ABORT write (+drain_abort). A register read returns the value of the cycle after its
  // AR handshake, so the last read without FATAL and the first with it must straddle that cycle.
  task automatic ae_drain_case(bit by_abort, int offset, int round);
    string label = $sformatf("drain_%s_%0d", by_abort ? "abort" : "error", round);
    int victim;
    int limit = draw(150, 550);
    ldpc_case_t s = ae_ldpc_case(1, 32, 2, 2, 4, 0, 1100, 2400);
    longint lo, hi, t, rise_lo = -1, rise_hi = -1, due;
    logic [31:0] data;
    bit seen = 1'b0;
    reg_write(RegDrainTimeout, limit);
    ae_ldpc(0, s, label, victim);
    lo = jobs[victim].in_addr;
    hi = lo + jobs[victim].in_bytes;
    expect_stopped(victim, by_abort ? StAborted : StSlvErr);
    jobs[victim].entry[58] = 1'b0;
    ae_rule(0, 1'b0, IdLlr, lo, hi, 0, 1, -2, by_abort ? 0 : RespSlvErr);
    ae_rule(1, 1'b0, IdLlr, lo, hi, 1, -1, 0, 0, 1'b0, 1'b1);
    ae_arm();
    job_doorbell(0);
    ae_wait_mark(200_000, {label, ": last beat of the first LLR burst"});
    if (by_abort) begin
      reg_write(qreg(0, QCtrl), 32'h100);
      t = ae_abort;
    end else begin
      t = ae_mark;
    end
    due = t + longint'(limit);

    // Reads start 40 cycles before the due cycle and go on back to back.
    while (ae_cycle < due - 40) wait_cycles(0, 1);
    while (!seen && ae_cycle < due + 3000) begin
      reg_read(RegStatus, data);
      if (data[1]) seen = 1'b1;
    end
    foreach (ae_samples[i]) begin
      if (ae_samples[i].addr != RegStatus) continue;
      if (!ae_samples[i].data[1]) rise_lo = ae_samples[i].ar + 1;
      else if (rise_hi < 0) rise_hi = ae_samples[i].ar + 1;
    end
    if (rise_lo < 0) rise_lo = t;
    if (seen)
      $display("%s: DRAIN_TIMEOUT %0d, stop at %0d, STATUS.FATAL set between %0d and %0d cycles after the stop", label,
               limit, t, rise_lo - t + 1, rise_hi - t);
    else
      $display("%s: DRAIN_TIMEOUT %0d, stop at %0d, STATUS.FATAL still 0 %0d cycles after the stop", label, limit, t,
               ae_cycle - t);
    check(seen && rise_lo < due + longint'(offset) && rise_hi >= due + longint'(offset),
          $sformatf("%s: STATUS.FATAL %s, expected set %0d cycles after the %s", label,
                    seen ? $sformatf("set between %0d and %0d cycles after the stop", rise_lo - t + 1, rise_hi - t) :
                    "not set", limit + offset, by_abort ? "ABORT write" : "failing response"));
    reg_read(RegErrStatus, data);
    check(data[1] == seen, $sformatf("%s: ERR_STATUS 0x%08h with STATUS.FATAL %0d", label, data, seen));

    // The held bursts go, and a reset recovers the engine.
    ae_on = 1'b0;
    ae_rules_off();
    if (!seen) wait_idle(watchdog_limit);
    ae_start();
    ae_clean(0, {label, "_after_reset"});
  endtask

  task automatic ae_clean(int ring, string label);
    int number;
    ae_ldpc(ring, ae_ldpc_case(draw(1, 2), 32 + 8 * draw(0, 4), 2, 4, 2, 0, 800, 2000), label, number);
    job_doorbell(ring);
    wait_idle(watchdog_limit);
  endtask

  task automatic test_axierr_drain();
    int error_offset = 4;
    int abort_offset = 6;
    int rounds = 2;
    void'($value$plusargs("drain_error=%d", error_offset));
    void'($value$plusargs("drain_abort=%d", abort_offset));
    void'($value$plusargs("rounds=%d", rounds));
    ae_start();
    ae_clean(0, "drain_first_clean");
    for (int round = 0; round < rounds; round++) begin
      ae_drain_case(1'b0, error_offset, round);
      ae_drain_case(1'b1, abort_offset, round);
    end
  endtask

  // FIRST ERROR, NOT WORST
  // A one-beat LLR burst ahead of a 4 KB boundary answers SLVERR and the next LLR burst DECERR, the
  // first and second codeword bursts of an encode job answer SLVERR and DECERR, and the two beats
  // of a descriptor answer two different codes. Each job must complete with the code taken first,
  // and the job behind it must complete right.
  task automatic test_axierr_first();
    int rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    ae_start();
    for (int round = 0; round < rounds; round++) begin
      int victim, next, code, seconds;
      longint at, base, in_addr, lo, hi, slot;
      bit marked;
      ldpc_case_t s;
      enc_case_t es;
      string label;
      int first_resp, second_resp, region_a, region_b, slot_index;

      // LLR read
      label = $sformatf("first_llr_%0d", round);
      s = ae_ldpc_case(1, 64, 2, 2, 1, 0, 1500, 3000);
      base = alloc(longint'(s.e[0]) + longint'(s.e[1]) + 8192, 4096);
      in_addr = base + 4096 - longint'(draw(1, 31));
      ae_ldpc(0, s, label, victim, in_addr);
      ae_ldpc(0, ae_ldpc_case(2, 32, 2, 4, 2, 0, 800, 1600), {label, "_next"}, next);
      expect_stopped(victim, StSlvErr);
      jobs[victim].entry[58] = 1'b0;
      lo = in_addr;
      hi = in_addr + jobs[victim].in_bytes;
      ae_rule(0, 1'b0, IdLlr, lo, hi, 0, 1, -1, RespSlvErr);
      ae_rule(1, 1'b0, IdLlr, lo, hi, 1, 1, -1, RespDecErr);
      ae_arm();
      job_doorbell(0);
      wait_idle(watchdog_limit);
      code = ae_first_error(IdLlr, IdLlr, at, marked);
      seconds = ae_hits(1);
      $display("%s: LLRs at 0x%h, %0d bytes below 4 KB, first error %s, %0d DECERR beats taken after it", label,
               in_addr, base + 4096 - in_addr, resp_name(code), seconds);
      check(ae_hits(0) == 1 && code == RespSlvErr,
            $sformatf("%s: the one-beat burst was not the first LLR burst answered (%0d SLVERR beats, first %s)",
                      label, ae_hits(0), resp_name(code)));
      if (seconds > 0) cover_count("first_error_slverr_then_decerr_read");
      ae_on = 1'b0;
      ae_rules_off();
      ae_clear_errors(label, 32'h100);

      // Codeword write
      label = $sformatf("first_codeword_%0d", round);
      es = ae_enc_case(1, 64 + 8 * draw(0, 8), 2, 12_000, 2);
      if (es.out_off == 0) es.out_off = 1;
      ae_enc(0, es, label, victim);
      ae_enc(0, ae_enc_case(2, 32, 1, 2000, 1), {label, "_next"}, next);
      enc_expect_stopped(victim, StSlvErr);
      lo = jobs[victim].out_addr;
      hi = lo + jobs[victim].out_bytes;
      ae_rule(0, 1'b1, IdEncOut, lo, hi, 0, 1, -1, RespSlvErr);
      ae_rule(1, 1'b1, IdEncOut, lo, hi, 1, 1, -1, RespDecErr);
      ae_arm();
      job_doorbell(0);
      wait_idle(watchdog_limit);
      code = ae_first_error(IdEncOut, IdEncOut, at, marked);
      seconds = ae_hits(1);
      $display("%s: codeword at 0x%h, first B %s, %0d DECERR B responses after it", label, lo, resp_name(code),
               seconds);
      check(ae_hits(0) == 1 && code == RespSlvErr,
            $sformatf("%s: the first codeword burst was not the first answered (%0d SLVERR, first %s)", label,
                      ae_hits(0), resp_name(code)));
      if (seconds > 0) cover_count("first_error_slverr_then_decerr_write");
      ae_on = 1'b0;
      ae_rules_off();
      ae_clear_errors(label, 32'h100);

      // Descriptor fetch, on ring 1
      label = $sformatf("first_fetch_%0d", round);
      first_resp = round % 2 == 0 ? RespSlvErr : RespDecErr;
      second_resp = first_resp == RespSlvErr ? RespDecErr : RespSlvErr;
      slot_index = job_head[1] % (1 << RingLog2);
      slot = RingBase + 'h1000 + 64 * longint'(slot_index);
      ae_fetch_error(1, resp_status(first_resp), label, victim);
      ae_ldpc(1, ae_ldpc_case(2, 32, 2, 4, 2, 0, 800, 1600), {label, "_next"}, next);
      region_a = abj_mem_add_region(0, slot, slot + 32, RegionReadResp, first_resp);
      region_b = abj_mem_add_region(0, slot + 32, slot + 64, RegionReadResp, second_resp);
      ae_arm();
      job_doorbell(1);
      while (pending[1].size() > 1) wait_cycles(0, 16);
      code = ae_first_error(IdDesc, IdDesc, at, marked);
      $display("%s: descriptor beats answered %s and %s, first taken %s", label, resp_name(first_resp),
               resp_name(second_resp), resp_name(code));
      check(code == first_resp, $sformatf("%s: first error taken %s, the setup expects %s on the first beat", label,
                                          resp_name(code), resp_name(first_resp)));
      abj_mem_remove_region(region_a);
      abj_mem_remove_region(region_b);
      ae_on = 1'b0;
      ae_clear_errors(label, 32'h20);

      // The job behind the failed fetch runs once the ring is enabled again.
      reg_write(qreg(1, QCtrl), ring_prio[1] << 4 | 1);
      wait_idle(watchdog_limit);
    end
  endtask

  // NO CHECK ON THE DATA OF A FAILING READ
  // Every beat of one code-table, payload, LLR or turbo input burst answers SLVERR or DECERR with
  // random data. The job must complete with that code, and a job of the same shape behind it,
  // which reads the same table, must complete right. The set index changes from job to job of an
  // engine, so that each table read reaches memory.
  task automatic ae_data_case(int kind, int round);
    string names[5] = '{"enc_table", "enc_payload", "ldpc_table", "ldpc_llr", "turbo_input"};
    string label = $sformatf("data_%s_%0d", names[kind], round);
    int resp = draw(RespSlvErr, RespDecErr);
    int victim, next, id, bg = draw(1, 2), z, code;
    longint lo, hi, at;
    bit marked;
    enc_case_t es;
    ldpc_case_t s;
    case (kind)
      0, 1: begin
        z = ae_small_z(ae_last_set[1]);
        ae_last_set[1] = abj_model_ldpc_set_index(z);
        es = ae_enc_case(bg, z, draw(1, 2), 1000, 0);
        ae_enc(0, es, label, victim);
        es.in_off = draw(0, 31);
        es.out_off = draw(0, 31);
        ae_enc(0, es, {label, "_next"}, next);
        enc_expect_stopped(victim, resp_status(resp));
        id = IdEncIn;
      end
      2, 3: begin
        z = ae_small_z(ae_last_set[0]);
        ae_last_set[0] = abj_model_ldpc_set_index(z);
        s = ae_ldpc_case(bg, z, draw(1, 2), 2, 2, 0, 600, 1500);
        ae_ldpc(0, s, label, victim);
        ae_ldpc(0, s, {label, "_next"}, next);
        expect_stopped(victim, resp_status(resp));
        jobs[victim].entry[58] = 1'b0;
        id = kind == 2 ? IdTable : IdLlr;
      end
      default: begin
        ae_turbo(0, lte_size(draw(40, 187)), 1, label, victim);
        ae_turbo(0, lte_size(draw(40, 120)), 2, {label, "_next"}, next);
        expect_stopped(victim, resp_status(resp));
        id = IdTurboIn;
      end
    endcase
    if (kind == 0 || kind == 2) begin
      lo = ae_edges(bg, z);
      hi = lo + 4 * (bg == 1 ? 316 : 197);
    end else begin
      lo = jobs[victim].in_addr;
      hi = lo + jobs[victim].in_bytes;
    end
    // A small payload is one burst, so only LLR and turbo input bursts are drawn past the first.
    ae_rule(0, 1'b0, id, lo, hi, kind <= 2 ? 0 : draw(0, 1), 1, -1, resp, 1'b1);
    ae_arm();
    job_doorbell(0);
    wait_idle(watchdog_limit);
    code = ae_first_error(id, id, at, marked);
    $display("%s: %s, every beat of one burst with ID %0d answered %s with random data, %0d beats taken", label,
             shape_of(victim), id, resp_name(resp), ae_hits(0));
    check(ae_hits(0) > 0 && code == resp && marked,
          $sformatf("%s: the failing burst was not taken (%0d beats, first error %0d)", label, ae_hits(0), code));
    ae_on = 1'b0;
    ae_rules_off();
    ae_clear_errors(label, 32'h100);
  endtask

  task automatic test_axierr_data();
    int rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    ae_start();
    for (int round = 0; round < rounds; round++)
      for (int kind = 0; kind < 5; kind++) ae_data_case(kind, round);
  endtask

  // HARQ_INCOMPLETE
  // A job with HARQ on reports HARQ_INCOMPLETE 0 only when every HARQ write returned OKAY, or when
  // it completed with DESC_ERROR or NO_CODE_TABLE. Every stopped job below stops before its whole
  // buffer was written with OKAY, so it must report 1.
  task automatic ae_harq_stop(string label, int harq, string how, int resp = RespSlvErr);
    int victim, long_job = -1;
    logic [31:0] expect_err = 32'h0;
    int region = -1;
    int rule_id = -1;
    longint lo, hi;
    bit order = how == "order";
    int turbo_reads = u_mem.ar_count[0][IdTurboIn];
    ldpc_case_t s = ae_ldpc_case(draw(1, 2), 0, 2, 2, 2, harq, 800, 2000);
    s.z = how == "edges" ? ae_small_z(ae_last_set[0]) : 32 + 8 * draw(0, 4);
    if (how == "edges") ae_last_set[0] = abj_model_ldpc_set_index(s.z);
    s.kprime = ae_kprime(s.bg, s.z, s.num_cb);

    // A TURBO job ahead keeps the decoder busy, so the job behind it is caught before it runs.
    if (how == "behind") ae_turbo(0, 6144, 8, {label, "_ahead"}, long_job);
    ae_ldpc(0, s, label, victim, 0, order);
    if (how == "behind") expect_stopped(long_job, StAborted);
    expect_stopped(victim, how == "behind" || how == "at_once" ? StAborted :
                           (how == "timeout" ? StTimeout : resp_status(resp)));
    jobs[victim].entry[58] = 1'b1;

    case (how)
      "timeout": begin
        region = abj_mem_add_region(0, jobs[victim].in_addr, jobs[victim].in_addr + jobs[victim].in_bytes,
                                    RegionReadDelay, 3000);
        reg_write(RegJobTimeout, 1500);
      end
      "order": rule_id = IdTable;
      "edges": begin
        lo = ae_edges(s.bg, s.z);
        hi = lo + 4 * (s.bg == 1 ? 316 : 197);
        rule_id = IdTable;
      end
      "llr": begin
        lo = jobs[victim].in_addr;
        hi = lo + jobs[victim].in_bytes;
        rule_id = IdLlr;
      end
      "harq_read": begin
        lo = jobs[victim].harq_rd_addr;
        hi = lo + jobs[victim].harq_bytes;
        rule_id = IdHarqRd;
      end
      "harq_write": begin
        lo = jobs[victim].harq_wr_addr;
        hi = lo + jobs[victim].harq_bytes;
        rule_id = IdHarqWr;
      end
      default: ;
    endcase
    if (how == "order") begin
      // The order table is the area the descriptor names at 0x38.
      lo = ae_order_addr(victim);
      hi = lo + 2 * (s.bg == 1 ? 316 : 197);
    end
    if (rule_id >= 0) begin
      ae_rule(0, how == "harq_write", rule_id, lo, hi, 0, 1, -1, resp);
      expect_err = 32'h100;
    end
    ae_arm();
    job_doorbell(0);
    if (how == "at_once") reg_write(qreg(0, QCtrl), 32'h100);
    if (how == "behind") begin
      wait_input_read(IdTurboIn, turbo_reads, 0, 100_000);
      reg_write(qreg(0, QCtrl), 32'h100);
    end
    wait_idle(watchdog_limit);
    if (how == "behind" || how == "at_once") ae_abort_done(0);
    if (how == "timeout") begin
      reg_write(RegJobTimeout, 0);
      abj_mem_remove_region(region);
    end
    if (rule_id >= 0) begin
      check(ae_hits(0) > 0, $sformatf("%s: the failing burst with ID %0d was never answered", label, rule_id));
      $display("%s: %0d beats or responses answered %s", label, ae_hits(0), resp_name(resp));
    end
    if (how == "order" || how == "edges") begin
      bit after = ae_read_before(IdTable, jobs[victim].cb_addr, jobs[victim].cb_addr + 16 * jobs[victim].num_cb);
      $display("%s: code-block table read %s the failing table read", label, after ? "before" : "not before");
      if (after) cover_count("harq_table_error_after_cb_table");
    end
    ae_on = 1'b0;
    ae_rules_off();
    ae_clear_errors(label, expect_err);
  endtask

  // Whether a read of an ID touched [lo, hi) before the first marked beat
  function automatic bit ae_read_before(int id, longint lo, longint hi);
    foreach (ae_ax[i]) begin
      if (ae_mark >= 0 && ae_ax[i].cycle >= ae_mark) break;
      if (!ae_ax[i].write && ae_ax[i].id == id && ae_ax[i].addr < hi &&
          (ae_ax[i].addr & ~longint'(31)) + 32 * (longint'(ae_ax[i].len) + 1) > lo)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint ae_order_addr(int number);
    int slot = jobs[number].index % (1 << RingLog2);
    longint desc = RingBase + 'h1000 * longint'(jobs[number].ring) + 64 * longint'(slot);
    longint low = longint'(abj_mem_read32(desc + 56)) & 64'hFFFF_FFFF;
    longint high = longint'(abj_mem_read32(desc + 60)) & 64'hFFFF_FFFF;
    return high << 32 | low;
  endfunction

  task automatic test_axierr_harq_incomplete();
    int number;
    ldpc_case_t s;
    logic [511:0] d;
    ae_start(1'b0);

    // NO_CODE_TABLE before any CODE_LOAD, then DESC_ERROR and OK jobs, from the model
    for (int harq = 1; harq <= 2; harq++) begin
      ae_ldpc(0, ae_ldpc_case(harq, 32, 2, 2, 2, harq, 800, 1600), $sformatf("no_table_harq%0d", harq), number);
      s = ae_ldpc_case(1, 32, 2, 2, 2, harq, 800, 1600);
      s.qm = 3;
      ae_ldpc(0, s, $sformatf("desc_error_harq%0d", harq), number);
    end
    job_doorbell(0);
    wait_idle(watchdog_limit);
    check(status_seen[StNoCodeTable] == 2 && status_seen[StDescError] == 2,
          $sformatf("%0d NO_CODE_TABLE and %0d DESC_ERROR entries, expected 2 each", status_seen[StNoCodeTable],
                    status_seen[StDescError]));
    ae_tables();
    for (int harq = 1; harq <= 2; harq++) begin
      ae_ldpc(0, ae_ldpc_case(draw(1, 2), 32 + 8 * draw(0, 4), 2, 2, 2, harq, 800, 2000), $sformatf("ok_harq%0d", harq),
              number);
      job_doorbell(0);
      wait_idle(watchdog_limit);
    end

    // Stopped jobs
    for (int harq = 1; harq <= 2; harq++) begin
      ae_harq_stop($sformatf("behind_harq%0d", harq), harq, "behind");
      ae_harq_stop($sformatf("at_once_harq%0d", harq), harq, "at_once");
      ae_harq_stop($sformatf("timeout_harq%0d", harq), harq, "timeout");
      ae_harq_stop($sformatf("order_harq%0d", harq), harq, "order", draw(RespSlvErr, RespDecErr));
      ae_harq_stop($sformatf("edges_harq%0d", harq), harq, "edges", draw(RespSlvErr, RespDecErr));
      ae_harq_stop($sformatf("llr_harq%0d", harq), harq, "llr", draw(RespSlvErr, RespDecErr));
      ae_harq_stop($sformatf("harq_write_harq%0d", harq), harq, "harq_write", draw(RespSlvErr, RespDecErr));
    end
    ae_harq_stop("harq_read_harq2", 2, "harq_read", draw(RespSlvErr, RespDecErr));
  endtask

  // MAIN
  task automatic run_axierr_test();
    case (test_name)
      "axierr_stop": test_axierr_stop();
      "axierr_drain": test_axierr_drain();
      "axierr_first": test_axierr_first();
      "axierr_data": test_axierr_data();
      "axierr_harq_incomplete": test_axierr_harq_incomplete();
      default: $fatal(1, "FAIL: unknown test %s", test_name);
    endcase
    foreach (ae_cover[name]) $display("cover %s %0d", name, ae_cover[name]);
  endtask
