// Top-level cover points of one engine, gathered from its ports alone.
module abj_top_cover #(
    parameter type axi_req_t  = abj_pkg::axi_req_t,
    parameter type axi_rsp_t  = abj_pkg::axi_rsp_t,
    parameter type axil_req_t = abj_pkg::axil_req_t,
    parameter type axil_rsp_t = abj_pkg::axil_rsp_t
) (
    input logic      clk_i,
    input logic      rst_ni,
    input axil_req_t axil_req_i,
    input axil_rsp_t axil_rsp_i,
    input axi_req_t  axi_req_i,
    input axi_rsp_t  axi_rsp_i,
    input logic      irq_i
);

  // REGISTERS AND CODES
  localparam int RegIrqEnable = 'h018, RegIrqThreshold = 'h024, RegIrqTimer = 'h028;
  localparam int RegCplBaseLo = 'h040, RegCplBaseHi = 'h044, RegCplSize = 'h048;
  localparam int RegCplCons = 'h050, RegCplCtrl = 'h054;
  localparam int QBaseLo = 'h00, QBaseHi = 'h04, QSize = 'h08, QHead = 'h0C, QCtrl = 'h14;

  localparam int OpLdpc = 1, OpTurbo = 2, OpCodeLoad = 3;
  localparam int StOk = 0, StAborted = 3;
  localparam int IdFetch = 0, IdTable = 1, IdLlr = 2, IdHarqRd = 3, IdHarqWr = 4, IdOut = 5;
  localparam int IdResult = 6, IdCpl = 7, IdTurboIn = 8, IdTurboOut = 9, IdEncIn = 10, IdEncOut = 11;
  localparam int Clients = 12;
  localparam int RespSlvErr = 2, RespDecErr = 3;

  localparam int ZBelow128 = 0, ZMultiple128 = 1, ZWide = 2, ZOther = 3;
  localparam int ShiftZero = 0, ShiftLast = 1, ShiftOther = 2;
  localparam int StopSyndrome = 0, StopCrc = 1, StopMaxit = 2, StopOther = 3;
  localparam int WindowFiller = 0, WindowRepetition = 1, WindowHarqEmpty = 2;
  localparam int PhaseFetch = 0, PhaseLoad = 1, PhaseDecode = 2, PhaseOutput = 3, PhaseHarqWb = 4;
  localparam int K40 = 0, KStep8 = 1, KStep16 = 2, KStep32 = 3, KStep64 = 4, K6144 = 5;
  localparam int MixLdpcTurbo = 0, MixTurboLdpc = 1;
  localparam int StallHazard = 0, StallBank = 1;

  localparam int SlotsPerRing = 4096;

  // JOBS AND BURSTS
  class job_c;
    int           ring;
    logic [511:0] desc;
    int           reads_open;
    bit           reads_done;
    bit           out_written;
    bit           harq_written;
    int           abort_phase = -1;
    byte          table_byte[int];   // code-block table words 0, by offset
    byte          result_byte[int];  // code-block result bytes, by offset
  endclass

  class burst_c;
    int             id;
    longint         addr;
    int             owner = -1;
    logic [255:0]   data[$];
    logic [31:0]    strb[$];
  endclass

  job_c   live[int];        // fetched descriptors without a completion, by serial
  int     slot_owner[int][$];  // serials by ring and slot, oldest first
  int     next_serial = 0;
  burst_c read_q[16][$];    // reads by ID, in issue order
  burst_c write_q[$];       // writes in AW order, for the W beats
  burst_c cpl_q[$];         // completion writes, for their B responses
  logic [255:0] fetch_half[int];
  int     read_beat[16];

  // Shadow of the registers the cover points need
  longint q_base[4];
  int     q_size[4];
  bit     q_enable[4];
  int     q_prio[4];
  int     q_tail[4];
  bit     index_top[4];
  longint cpl_base;
  int     cpl_size;
  bit     cpl_enable;
  int     cpl_prod;
  int     cpl_cons;
  int     irq_threshold;
  int     irq_timer;
  logic [1:0] irq_enable;
  logic [31:0] reg_value[int];
  longint table_base[2];
  bit     table_valid[2];
  int     last_decode_op;
  logic   irq_q;

  // One-cycle flags for the cover properties
  logic   ring_full;
  logic   cpl_ring_full;
  logic   ring_index_wrap;
  logic   index_wrap_16;
  logic   cpl_prod_wrap;
  logic   irq_by_count;
  logic   irq_by_timer;

  // Hits by bin name, printed at the end so that both simulators report the same bins
  int     hits[string];

  // COVERGROUPS
  covergroup cg_ldpc_job with function sample (int bg, int z_class, int qm, int rv, int harq, int limited);
    option.per_instance = 1;
    cp_bg: coverpoint bg {bins bg1 = {1}; bins bg2 = {2};}
    cp_z: coverpoint z_class {
      bins below_128 = {ZBelow128};
      bins multiple_of_128 = {ZMultiple128};
      bins z320_or_352 = {ZWide};
      bins other = {ZOther};
    }
    x_bg_z: cross cp_bg, cp_z;
    cp_qm: coverpoint qm {bins qm1 = {1}; bins qm2 = {2}; bins qm4 = {4}; bins qm6 = {6}; bins qm8 = {8};}
    cp_rv: coverpoint rv {bins rv0 = {0}; bins rv1 = {1}; bins rv2 = {2}; bins rv3 = {3};}
    cp_harq: coverpoint harq {bins off = {0}; bins first = {1}; bins combine = {2};}
    cp_ncb: coverpoint limited {bins full = {0}; bins limited = {1};}
  endgroup

  covergroup cg_ldpc_block with function sample (int reason);
    option.per_instance = 1;
    cp_stop: coverpoint reason {bins syndrome = {StopSyndrome}; bins crc = {StopCrc}; bins maxit = {StopMaxit};}
  endgroup

  covergroup cg_ldpc_window with function sample (int window);
    option.per_instance = 1;
    cp_window: coverpoint window {
      bins filler_short_e = {WindowFiller};
      bins repetition = {WindowRepetition};
      bins harq_e0 = {WindowHarqEmpty};
    }
  endgroup

  covergroup cg_shift with function sample (int bg, int shift);
    option.per_instance = 1;
    cp_bg: coverpoint bg {bins bg1 = {1}; bins bg2 = {2};}
    cp_shift: coverpoint shift {bins zero = {ShiftZero}; bins z_minus_1 = {ShiftLast};}
    x_bg_shift: cross cp_bg, cp_shift;
  endgroup

  covergroup cg_stall with function sample (int stall);
    option.per_instance = 1;
    cp_stall: coverpoint stall {bins hazard = {StallHazard}; bins bank = {StallBank};}
  endgroup

  covergroup cg_turbo with function sample (int size_class, int reason);
    option.per_instance = 1;
    cp_k: coverpoint size_class {
      bins k40 = {K40};
      bins step8 = {KStep8};
      bins step16 = {KStep16};
      bins step32 = {KStep32};
      bins step64 = {KStep64};
      bins k6144 = {K6144};
    }
    cp_stop: coverpoint reason {bins crc = {StopCrc}; bins maxit = {StopMaxit};}
    x_k_stop: cross cp_k, cp_stop;
  endgroup

  covergroup cg_abort with function sample (int phase);
    option.per_instance = 1;
    cp_phase: coverpoint phase {
      bins fetch = {PhaseFetch};
      bins load = {PhaseLoad};
      bins decode = {PhaseDecode};
      bins output_write = {PhaseOutput};
      bins harq_write_back = {PhaseHarqWb};
    }
  endgroup

  covergroup cg_dma_error with function sample (int client, int resp);
    option.per_instance = 1;
    cp_client: coverpoint client {
      bins fetch = {IdFetch};
      bins tables = {IdTable};
      bins llr = {IdLlr};
      bins harq_read = {IdHarqRd};
      bins harq_write = {IdHarqWr};
      bins output_write = {IdOut};
      bins result = {IdResult};
      bins completion = {IdCpl};
      bins turbo_input = {IdTurboIn};
      bins turbo_output = {IdTurboOut};
      bins encoder_input = {IdEncIn};
      bins encoder_output = {IdEncOut};
    }
    cp_resp: coverpoint resp {bins slverr = {RespSlvErr}; bins decerr = {RespDecErr};}
    x_client_resp: cross cp_client, cp_resp;
  endgroup

  covergroup cg_queue with function sample (int ring, int level);
    option.per_instance = 1;
    cp_queue: coverpoint ring {bins q0 = {0}; bins q1 = {1}; bins q2 = {2}; bins q3 = {3};}
    cp_priority: coverpoint level {bins p0 = {0}; bins p1 = {1}; bins p2 = {2}; bins p3 = {3};}
    x_queue_priority: cross cp_queue, cp_priority;
  endgroup

  covergroup cg_job_mix with function sample (int change);
    option.per_instance = 1;
    cp_change: coverpoint change {bins ldpc_then_turbo = {MixLdpcTurbo}; bins turbo_then_ldpc = {MixTurboLdpc};}
  endgroup

  cg_ldpc_job    cov_ldpc_job = new();
  cg_ldpc_block  cov_ldpc_block = new();
  cg_ldpc_window cov_ldpc_window = new();
  cg_shift       cov_shift = new();
  cg_stall       cov_stall = new();
  cg_turbo       cov_turbo = new();
  cg_abort       cov_abort = new();
  cg_dma_error   cov_dma_error = new();
  cg_queue       cov_queue = new();
  cg_job_mix     cov_job_mix = new();

  // BIN NAMES
  string z_names[4] = '{"z_below_128", "z_multiple_of_128", "z320_or_352", "z_other"};
  string stop_names[3] = '{"syndrome", "crc", "maxit"};
  string window_names[3] = '{"filler_short_e", "repetition", "harq_e0"};
  string phase_names[5] = '{"fetch", "load", "decode", "output", "harq_write_back"};
  string k_names[6] = '{"k40", "step8", "step16", "step32", "step64", "k6144"};
  string client_names[Clients] = '{"fetch", "tables", "llr", "harq_read", "harq_write", "output", "result",
                                   "completion", "turbo_input", "turbo_output", "encoder_input", "encoder_output"};
  string event_names[7] = '{"ring_full", "cpl_ring_full", "ring_index_wrap", "index_wrap_16", "cpl_prod_wrap",
                            "irq_by_count", "irq_by_timer"};

  function automatic void hit(string name);
    if (!hits.exists(name)) hits[name] = 0;
    hits[name]++;
  endfunction

  initial begin
    for (int bg = 1; bg <= 2; bg++) begin
      foreach (z_names[z]) hits[$sformatf("ldpc_bg%0d_%s", bg, z_names[z])] = 0;
      hits[$sformatf("shift_bg%0d_zero", bg)] = 0;
      hits[$sformatf("shift_bg%0d_z_minus_1", bg)] = 0;
    end
    foreach (z_names[z]) hits[$sformatf("ldpc_%s", z_names[z])] = 0;
    hits["ldpc_qm1"] = 0;
    hits["ldpc_qm2"] = 0;
    hits["ldpc_qm4"] = 0;
    hits["ldpc_qm6"] = 0;
    hits["ldpc_qm8"] = 0;
    for (int rv = 0; rv < 4; rv++) hits[$sformatf("ldpc_rv%0d", rv)] = 0;
    hits["ldpc_harq_off"] = 0;
    hits["ldpc_harq_first"] = 0;
    hits["ldpc_harq_combine"] = 0;
    hits["ldpc_ncb_full"] = 0;
    hits["ldpc_ncb_limited"] = 0;
    foreach (stop_names[s]) hits[{"ldpc_stop_", stop_names[s]}] = 0;
    foreach (window_names[w]) hits[{"ldpc_", window_names[w]}] = 0;
    hits["stall_hazard"] = 0;
    hits["stall_bank"] = 0;
    foreach (k_names[k]) begin
      hits[{"turbo_", k_names[k], "_crc"}] = 0;
      hits[{"turbo_", k_names[k], "_maxit"}] = 0;
    end
    foreach (phase_names[p]) hits[{"abort_", phase_names[p]}] = 0;
    foreach (client_names[c]) begin
      hits[{"error_", client_names[c], "_slverr"}] = 0;
      hits[{"error_", client_names[c], "_decerr"}] = 0;
    end
    for (int q = 0; q < 4; q++) for (int p = 0; p < 4; p++) hits[$sformatf("queue%0d_priority%0d", q, p)] = 0;
    hits["ldpc_then_turbo"] = 0;
    hits["turbo_then_ldpc"] = 0;
    foreach (event_names[e]) hits[event_names[e]] = 0;
  end

  // Every handle is read here too. Verilator otherwise makes a handle that only sample calls read
  // into a local of its constructor, and the bins then count in freed memory.
  final begin
    if (cov_ldpc_job == null || cov_ldpc_block == null || cov_ldpc_window == null || cov_shift == null ||
        cov_stall == null || cov_turbo == null || cov_abort == null || cov_dma_error == null ||
        cov_queue == null || cov_job_mix == null)
      $error("abj_top_cover: a covergroup was not constructed");
    foreach (hits[name]) $display("cover top.%s %0d", name, hits[name]);
  end

  // SAMPLING
  function automatic void sample_ldpc_job(int bg, int z_class, int qm, int rv, int harq, int limited);
    string harq_names[3] = '{"off", "first", "combine"};
    cov_ldpc_job.sample(bg, z_class, qm, rv, harq, limited);
    hit($sformatf("ldpc_bg%0d_%s", bg, z_names[z_class]));
    hit($sformatf("ldpc_%s", z_names[z_class]));
    hit($sformatf("ldpc_qm%0d", qm));
    hit($sformatf("ldpc_rv%0d", rv));
    hit({"ldpc_harq_", harq_names[harq]});
    hit(limited != 0 ? "ldpc_ncb_limited" : "ldpc_ncb_full");
  endfunction

  function automatic void sample_stop(int reason);
    cov_ldpc_block.sample(reason);
    hit({"ldpc_stop_", stop_names[reason]});
  endfunction

  function automatic void sample_window(int window);
    cov_ldpc_window.sample(window);
    hit({"ldpc_", window_names[window]});
  endfunction

  function automatic void sample_shift(int bg, int shift);
    cov_shift.sample(bg, shift);
    if (shift == ShiftZero) hit($sformatf("shift_bg%0d_zero", bg));
    else hit($sformatf("shift_bg%0d_z_minus_1", bg));
  endfunction

  function automatic void sample_stall(int stall);
    cov_stall.sample(stall);
    hit(stall == StallHazard ? "stall_hazard" : "stall_bank");
  endfunction

  function automatic void sample_turbo(int size_class, int reason);
    cov_turbo.sample(size_class, reason);
    hit({"turbo_", k_names[size_class], reason == StopCrc ? "_crc" : "_maxit"});
  endfunction

  function automatic void sample_abort(int phase);
    cov_abort.sample(phase);
    hit({"abort_", phase_names[phase]});
  endfunction

  function automatic void sample_error(int client, int resp);
    if (client >= Clients || resp < RespSlvErr) return;
    cov_dma_error.sample(client, resp);
    hit({"error_", client_names[client], resp == RespSlvErr ? "_slverr" : "_decerr"});
  endfunction

  function automatic void sample_queue(int queue, int level);
    cov_queue.sample(queue, level);
    hit($sformatf("queue%0d_priority%0d", queue, level));
  endfunction

  function automatic void sample_mix(int change);
    cov_job_mix.sample(change);
    hit(change == MixLdpcTurbo ? "ldpc_then_turbo" : "turbo_then_ldpc");
  endfunction

  // RING GEOMETRY
  function automatic int ring_log2(int size);
    if (size == 0) return 1;
    if (size > 12) return 12;
    return size;
  endfunction

  function automatic int ring_of(longint addr);
    for (int q = 0; q < 4; q++)
      if (addr >= q_base[q] && addr < q_base[q] + (longint'(64) << ring_log2(q_size[q]))) return q;
    return -1;
  endfunction

  // LDPC FIELDS
  function automatic int lifting_class(int z);
    if (z < 128) return ZBelow128;
    if (z % 128 == 0) return ZMultiple128;
    if (z == 320 || z == 352) return ZWide;
    return ZOther;
  endfunction

  // Set index of 38.212 Table 5.3.2-1 from the odd part of Z
  function automatic int set_index(int z);
    int odd = z;
    while (odd % 2 == 0 && odd > 1) odd /= 2;
    case (odd)
      1: return 0;
      3: return 1;
      5: return 2;
      7: return 3;
      9: return 4;
      11: return 5;
      13: return 6;
      default: return 7;
    endcase
  endfunction

  function automatic longint field64(logic [511:0] desc, int byte_offset);
    return longint'(desc[8*byte_offset+:64]);
  endfunction

  function automatic int k_class(int k);
    if (k == 40) return K40;
    if (k <= 512) return KStep8;
    if (k <= 1024) return KStep16;
    if (k <= 2048) return KStep32;
    if (k < 6144) return KStep64;
    return K6144;
  endfunction

  // Owner of a data transfer: the running job whose area for that ID starts closest below it
  function automatic int owner_of(int id, longint addr);
    longint best = -1;
    int owner = -1;
    longint last = addr | 31;
    foreach (live[s]) begin
      int op = int'(live[s].desc[7:0]);
      longint base = 0;
      if (op == OpLdpc) begin
        case (id)
          IdLlr: base = field64(live[s].desc, 'h10);
          IdOut: base = field64(live[s].desc, 'h18);
          IdHarqRd: base = field64(live[s].desc, 'h20);
          IdHarqWr: base = field64(live[s].desc, 'h28);
          IdResult: base = field64(live[s].desc, 'h30);
          default: base = 0;
        endcase
      end else if (op == OpTurbo) begin
        if (id == IdTurboIn) base = field64(live[s].desc, 'h10);
        if (id == IdTurboOut) base = field64(live[s].desc, 'h18);
      end
      if (base != 0 && base <= last && base > best) begin
        best = base;
        owner = s;
      end
    end
    return owner;
  endfunction

  function automatic int phase_of(job_c job);
    if (job.harq_written) return PhaseHarqWb;
    if (job.out_written) return PhaseOutput;
    if (job.reads_open > 0) return PhaseLoad;
    if (job.reads_done) return PhaseDecode;
    return PhaseFetch;
  endfunction

  // DESCRIPTOR FETCH
  function automatic void fetch_beat(longint beat_addr, logic [255:0] data);
    int q = ring_of(beat_addr);
    longint offset;
    int key;
    job_c job;
    if (q < 0) return;
    offset = beat_addr - q_base[q];
    key = q * SlotsPerRing + int'(offset >> 6);
    if (offset[5] == 1'b0) begin
      fetch_half[key] = data;
      return;
    end
    if (!fetch_half.exists(key)) return;
    job = new();
    job.ring = q;
    job.desc = {data, fetch_half[key]};
    fetch_half.delete(key);
    live[next_serial] = job;
    slot_owner[key].push_back(next_serial);
    next_serial++;
    q_tail[q] = (q_tail[q] + 1) & 'hFFFF;
    sample_queue(q, q_prio[q]);
  endfunction

  // CODE TABLE AND CODE-BLOCK TABLE READS
  function automatic void table_beat(longint beat_addr, logic [255:0] data);
    foreach (live[s]) begin
      logic [511:0] d = live[s].desc;
      if (int'(d[7:0]) == OpLdpc) begin
        longint cb_addr = field64(d, 'h30);
        longint cb_bytes = 16 * longint'(d[119:112]);
        for (int k = 0; k < 32; k++) begin
          longint offset = beat_addr + longint'(k) - cb_addr;
          if (offset >= 0 && offset < cb_bytes && offset % 16 < 4) live[s].table_byte[int'(offset)] = byte'(data[8*k+:8]);
        end
      end
    end
    for (int g = 0; g < 2; g++) begin
      int edges = g == 0 ? 316 : 197;
      longint first = table_base[g] + 32;
      if (table_valid[g] && beat_addr + 32 > first && beat_addr < first + longint'(32 * edges)) begin
        for (int w = 0; w < 8; w++) begin
          longint word_addr = beat_addr + longint'(4 * w);
          int set;
          int value = int'(data[32*w+:9]);
          if (word_addr < first || word_addr >= first + longint'(32 * edges) || (word_addr - first) % 4 != 0)
            continue;
          set = int'((word_addr - first) / longint'(4 * edges));
          foreach (live[s]) begin
            logic [511:0] d = live[s].desc;
            int z = int'(d[72:64]);
            if (int'(d[7:0]) == OpLdpc && int'(d[8]) == g && z > 0 && set_index(z) == set) begin
              if (value % z == 0) sample_shift(g + 1, ShiftZero);
              else if (value % z == z - 1) sample_shift(g + 1, ShiftLast);
            end
          end
        end
      end
    end
  endfunction

  // COMPLETIONS
  function automatic int table_word(job_c job, int offset, output bit known);
    int value = 0;
    known = 1'b1;
    for (int b = 0; b < 4; b++) begin
      if (!job.table_byte.exists(offset + b)) known = 1'b0;
      else value |= int'(job.table_byte[offset+b]) << (8 * b) & (255 << (8 * b));
    end
    return value;
  endfunction

  function automatic int result_word(job_c job, int offset, output bit known);
    int value = 0;
    known = 1'b1;
    for (int b = 0; b < 4; b++) begin
      if (!job.result_byte.exists(offset + b)) known = 1'b0;
      else value |= int'(job.result_byte[offset+b]) << (8 * b) & (255 << (8 * b));
    end
    return value;
  endfunction

  function automatic void ldpc_done(job_c job, logic [255:0] entry);
    logic [511:0] d = job.desc;
    int bg = d[8] ? 2 : 1;
    int rv = int'(d[10:9]);
    int qm = int'(d[14:11]);
    int harq = int'(d[16:15]);
    int stop_syn = int'(d[19]);
    int stop_crc = int'(d[20]);
    int maxit = int'(d[25:21]);
    int z = int'(d[72:64]);
    int kprime = int'(d[93:80]);
    int ncb_field = int'(d[111:96]);
    int num_cb = int'(d[119:112]);
    int k = (bg == 1 ? 22 : 10) * z;
    int n = (bg == 1 ? 66 : 50) * z;
    int ncb = ncb_field != 0 ? ncb_field : n;
    int filler = k - kprime;
    int k0 = 0;
    if (harq > 2 || !(qm inside {1, 2, 4, 6, 8})) return;
    sample_ldpc_job(bg, lifting_class(z), qm, rv, harq, ncb < n ? 1 : 0);
    if (entry[223:192] != 0) sample_stall(StallHazard);
    if (entry[255:224] != 0) sample_stall(StallBank);

    // k0 of 38.212 Table 5.4.2.1-2
    if (rv != 0) begin
      int numerator[2][4] = '{'{0, 17, 33, 56}, '{0, 13, 25, 43}};
      k0 = int'(longint'(numerator[bg-1][rv]) * longint'(ncb) / longint'((bg == 1 ? 66 : 50) * z)) * z;
    end

    for (int r = 0; r < num_cb; r++) begin
      bit e_known, word_known;
      int e = table_word(job, 16 * r, e_known);
      int word1 = result_word(job, 16 * r + 4, word_known);
      if (word_known && word1[31]) begin
        int iterations = word1 & 'h1F;
        if (iterations >= maxit) sample_stop(StopMaxit);
        else if (stop_syn != 0 && word1[6]) sample_stop(StopSyndrome);
        else if (stop_crc != 0 && word1[5]) sample_stop(StopCrc);
      end
      if (!e_known) continue;
      if (harq != 0 && e == 0) sample_window(WindowHarqEmpty);
      if (e > 0) begin
        int fill_lo = kprime - 2 * z;
        int fill_hi = k - 2 * z;
        int distinct = ncb - filler;
        int distance = k0 <= fill_lo ? fill_lo - k0 : ncb - k0 + fill_lo;
        bit crosses = filler > 0 && (e >= distinct || k0 >= fill_lo && k0 < fill_hi || e > distance);
        if (crosses && e < k - 2 * z) sample_window(WindowFiller);
        if (e > distinct) sample_window(WindowRepetition);
      end
    end
  endfunction

  function automatic void turbo_done(job_c job, logic [255:0] entry);
    logic [511:0] d = job.desc;
    int k = int'(d[76:64]);
    int stop_crc = int'(d[20]);
    int maxit = int'(d[25:21]);
    int crc_sel = int'(d[27:26]);
    int iterations = int'(entry[111:96]);
    if (k < 40 || k > 6144) return;
    if (iterations >= maxit) sample_turbo(k_class(k), StopMaxit);
    else if (stop_crc != 0 && crc_sel != 0 && entry[56]) sample_turbo(k_class(k), StopCrc);
  endfunction

  function automatic void completion(longint addr, logic [255:0] entry);
    int size = 1 << ring_log2(cpl_size);
    int slot = int'((addr - cpl_base) >> 5) % size;
    int status = int'(entry[39:32]);
    int queue = int'(entry[41:40]);
    int opcode = int'(entry[55:48]);
    int index = int'(entry[79:64]);
    int ring_size = 1 << ring_log2(q_size[queue]);
    int key = queue * SlotsPerRing + index % ring_size;
    job_c job;
    int match = -1;

    if (slot == cpl_prod % size) begin
      cpl_prod = (cpl_prod + 1) & 'hFFFF;
      if (cpl_prod == 0) cpl_prod_wrap = 1'b1;
      if (((cpl_prod - cpl_cons) & 'hFFFF) == size) cpl_ring_full = 1'b1;
    end

    if (index >= ring_size) ring_index_wrap = 1'b1;
    if (index == 'hFFFF) index_top[queue] = 1'b1;
    else if (index == 0 && index_top[queue]) begin
      index_wrap_16 = 1'b1;
      index_top[queue] = 1'b0;
    end

    // Descriptors of the slot fetched before the one that completes were dropped after a fetch error
    if (!slot_owner.exists(key)) return;
    for (int i = 0; i < slot_owner[key].size(); i++) begin
      int serial = slot_owner[key][i];
      if (match < 0 && live.exists(serial) && live[serial].desc[63:32] == entry[31:0] &&
          int'(live[serial].desc[7:0]) == opcode)
        match = i;
    end
    if (match < 0) return;
    job = live[slot_owner[key][match]];
    for (int i = 0; i <= match; i++) live.delete(slot_owner[key].pop_front());
    if (slot_owner[key].size() == 0) slot_owner.delete(key);

    if (status == StAborted && job.abort_phase >= 0) sample_abort(job.abort_phase);
    if (status != StOk) return;
    if (opcode == OpCodeLoad) begin
      table_base[job.desc[8]] = field64(job.desc, 'h10);
      table_valid[job.desc[8]] = 1'b1;
    end
    if (opcode == OpLdpc) ldpc_done(job, entry);
    if (opcode == OpTurbo) turbo_done(job, entry);
    if (opcode == OpLdpc || opcode == OpTurbo) begin
      if (last_decode_op == OpLdpc && opcode == OpTurbo) sample_mix(MixLdpcTurbo);
      if (last_decode_op == OpTurbo && opcode == OpLdpc) sample_mix(MixTurboLdpc);
      last_decode_op = opcode;
    end
  endfunction

  // REGISTER WRITES
  function automatic void abort_ring(int q);
    bit fetching = 1'b0;
    for (int i = 0; i < read_q[IdFetch].size(); i++) if (ring_of(read_q[IdFetch][i].addr) == q) fetching = 1'b1;
    if (fetching) sample_abort(PhaseFetch);
    foreach (live[s]) if (live[s].ring == q && live[s].abort_phase < 0) live[s].abort_phase = phase_of(live[s]);
  endfunction

  function automatic void reg_write(int addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value = reg_value.exists(addr) ? reg_value[addr] : 32'(0);
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    reg_value[addr] = value;
    case (addr)
      RegIrqEnable: irq_enable = value[1:0];
      RegIrqThreshold: irq_threshold = int'(value[15:0]);
      RegIrqTimer: irq_timer = int'(value);
      RegCplBaseLo: if (!cpl_enable) cpl_base[31:5] = value[31:5];
      RegCplBaseHi: if (!cpl_enable) cpl_base[47:32] = value[15:0];
      RegCplSize: if (!cpl_enable) cpl_size = int'(value[3:0]);
      RegCplCons:
      if (((cpl_prod - int'(value[15:0])) & 'hFFFF) <= (1 << ring_log2(cpl_size))) cpl_cons = int'(value[15:0]);
      RegCplCtrl: cpl_enable = value[0];
      default: begin
        if (addr >= 'h100 && addr < 'h180) begin
          int q = (addr - 'h100) / 'h20;
          case ((addr - 'h100) % 'h20)
            QBaseLo: if (!q_enable[q]) q_base[q][31:6] = value[31:6];
            QBaseHi: if (!q_enable[q]) q_base[q][47:32] = value[15:0];
            QSize: if (!q_enable[q]) q_size[q] = int'(value[3:0]);
            QHead: if (((int'(value[15:0]) - q_tail[q]) & 'hFFFF) == (1 << ring_log2(q_size[q]))) ring_full = 1'b1;
            QCtrl: begin
              if (strb[0]) q_prio[q] = int'(value[5:4]);
              if (strb[1] && data[8]) begin
                q_enable[q] = 1'b0;
                abort_ring(q);
              end else if (strb[0]) begin
                q_enable[q] = value[0];
              end
            end
            default: ;
          endcase
        end
      end
    endcase
  endfunction

  // PORT MONITOR
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live.delete();
      slot_owner.delete();
      for (int id = 0; id < 16; id++) begin
        read_q[id].delete();
        read_beat[id] = 0;
      end
      write_q.delete();
      cpl_q.delete();
      fetch_half.delete();
      reg_value.delete();
      for (int q = 0; q < 4; q++) begin
        q_base[q] = 0;
        q_size[q] = 1;
        q_enable[q] = 1'b0;
        q_prio[q] = 0;
        q_tail[q] = 0;
        index_top[q] = 1'b0;
      end
      reg_value[RegIrqThreshold] = 32'd1;
      reg_value[RegCplSize] = 32'd1;
      for (int q = 0; q < 4; q++) reg_value['h108+'h20*q] = 32'd1;
      cpl_base = 0;
      cpl_size = 1;
      cpl_enable = 1'b0;
      cpl_prod = 0;
      cpl_cons = 0;
      irq_threshold = 1;
      irq_timer = 0;
      irq_enable = 2'b00;
      table_valid = '{1'b0, 1'b0};
      last_decode_op = 0;
      irq_q = 1'b0;
      ring_full = 1'b0;
      cpl_ring_full = 1'b0;
      ring_index_wrap = 1'b0;
      index_wrap_16 = 1'b0;
      cpl_prod_wrap = 1'b0;
      irq_by_count = 1'b0;
      irq_by_timer = 1'b0;
    end else begin
      ring_full = 1'b0;
      cpl_ring_full = 1'b0;
      ring_index_wrap = 1'b0;
      index_wrap_16 = 1'b0;
      cpl_prod_wrap = 1'b0;
      irq_by_count = 1'b0;
      irq_by_timer = 1'b0;

      // AXI4-Lite writes, AW and W accepted together
      if (axil_req_i.aw_valid && axil_rsp_i.aw_ready && axil_req_i.w_valid && axil_rsp_i.w_ready)
        reg_write(int'(axil_req_i.aw.addr[11:0]) & ~3, axil_req_i.w.data, axil_req_i.w.strb);

      // AR
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) begin
        automatic burst_c b = new();
        b.id = int'(axi_req_i.ar.id);
        b.addr = longint'(axi_req_i.ar.addr);
        if (b.id == IdLlr || b.id == IdHarqRd || b.id == IdTurboIn) begin
          b.owner = owner_of(b.id, b.addr);
          if (b.owner >= 0) live[b.owner].reads_open++;
        end
        read_q[b.id].push_back(b);
      end

      // R
      if (axi_rsp_i.r_valid && axi_req_i.r_ready && read_q[axi_rsp_i.r.id].size() != 0) begin
        automatic int id = int'(axi_rsp_i.r.id);
        automatic burst_c b = read_q[id][0];
        automatic longint beat_addr = (b.addr & ~longint'(31)) + longint'(32 * read_beat[id]);
        automatic int resp = int'(axi_rsp_i.r.resp);
        if (resp >= RespSlvErr) sample_error(id, resp);
        else if (id == IdFetch) fetch_beat(beat_addr, axi_rsp_i.r.data);
        else if (id == IdTable) table_beat(beat_addr, axi_rsp_i.r.data);
        read_beat[id]++;
        if (axi_rsp_i.r.last) begin
          if (b.owner >= 0 && live.exists(b.owner)) begin
            live[b.owner].reads_open--;
            live[b.owner].reads_done = 1'b1;
          end
          void'(read_q[id].pop_front());
          read_beat[id] = 0;
        end
      end

      // AW
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) begin
        automatic burst_c b = new();
        b.id = int'(axi_req_i.aw.id);
        b.addr = longint'(axi_req_i.aw.addr);
        if (b.id inside {IdHarqWr, IdOut, IdResult, IdTurboOut}) begin
          b.owner = owner_of(b.id, b.addr);
          if (b.owner >= 0) begin
            if (b.id == IdHarqWr) live[b.owner].harq_written = 1'b1;
            else live[b.owner].out_written = 1'b1;
          end
        end
        write_q.push_back(b);
        if (b.id == IdCpl) cpl_q.push_back(b);
      end

      // W
      if (axi_req_i.w_valid && axi_rsp_i.w_ready && write_q.size() != 0) begin
        automatic burst_c b = write_q[0];
        automatic longint beat_addr = (b.addr & ~longint'(31)) + longint'(32 * b.data.size());
        if (b.id == IdResult && b.owner >= 0 && live.exists(b.owner)) begin
          automatic longint cb_addr = field64(live[b.owner].desc, 'h30);
          automatic longint cb_bytes = 16 * longint'(live[b.owner].desc[119:112]);
          for (int k = 0; k < 32; k++) begin
            automatic longint offset = beat_addr + longint'(k) - cb_addr;
            if (axi_req_i.w.strb[k] && offset >= 0 && offset < cb_bytes)
              live[b.owner].result_byte[int'(offset)] = byte'(axi_req_i.w.data[8*k+:8]);
          end
        end
        b.data.push_back(axi_req_i.w.data);
        b.strb.push_back(axi_req_i.w.strb);
        if (axi_req_i.w.last) void'(write_q.pop_front());
      end

      // B
      if (axi_rsp_i.b_valid && axi_req_i.b_ready) begin
        automatic int id = int'(axi_rsp_i.b.id);
        automatic int resp = int'(axi_rsp_i.b.resp);
        if (resp >= RespSlvErr) sample_error(id, resp);
        if (id == IdCpl && cpl_q.size() != 0) begin
          automatic burst_c b = cpl_q.pop_front();
          if (resp < RespSlvErr)
            foreach (b.data[i])
              if (b.strb[i] == '1) completion((b.addr & ~longint'(31)) + longint'(32 * i), b.data[i]);
        end
      end

      // Interrupt cause, judged where irq_o rises
      if (irq_i && !irq_q && irq_enable[0]) begin
        automatic int unacknowledged = (cpl_prod - cpl_cons) & 'hFFFF;
        if (irq_threshold != 0 && unacknowledged >= irq_threshold) irq_by_count = 1'b1;
        else if (irq_timer != 0 && unacknowledged != 0) irq_by_timer = 1'b1;
      end
      irq_q = irq_i;

      if (ring_full) hit("ring_full");
      if (cpl_ring_full) hit("cpl_ring_full");
      if (ring_index_wrap) hit("ring_index_wrap");
      if (index_wrap_16) hit("index_wrap_16");
      if (cpl_prod_wrap) hit("cpl_prod_wrap");
      if (irq_by_count) hit("irq_by_count");
      if (irq_by_timer) hit("irq_by_timer");
    end
  end

  // COVER PROPERTIES
  c_ring_full: cover property (@(posedge clk_i) disable iff (!rst_ni) ring_full);
  c_cpl_ring_full: cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_ring_full);
  c_ring_index_wrap: cover property (@(posedge clk_i) disable iff (!rst_ni) ring_index_wrap);
  c_index_wrap_16: cover property (@(posedge clk_i) disable iff (!rst_ni) index_wrap_16);
  c_cpl_prod_wrap: cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_prod_wrap);
  c_irq_by_count: cover property (@(posedge clk_i) disable iff (!rst_ni) irq_by_count);
  c_irq_by_timer: cover property (@(posedge clk_i) disable iff (!rst_ni) irq_by_timer);

endmodule
