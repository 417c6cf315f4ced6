module abj_top_tb;
  import abj_pkg::*;
  import abj_dpi_pkg::*;
  import abj_tb_pkg::*;

  localparam int Instances = 2;

  // These shadow the enumerations of abj_pkg, so that expected values come from the testbench.
  localparam int StOk = 0, StDescError = 1, StUnsupported = 2, StAborted = 3, StTimeout = 4;
  localparam int StSlvErr = 5, StDecErr = 6, StNoCodeTable = 7, StTableError = 8;
  localparam int OpLdpc = 1, OpTurbo = 2, OpCodeLoad = 3, OpLdpcEnc = 4;

  typedef logic [511:0] desc_t;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic second_enable = 1'b0;  // instance 1 is clocked only where a test uses it
  logic clk_inst[Instances];
  logic rst_n[Instances];
  logic mem_rst_n[Instances];

  always #5ns clk = ~clk;
  assign clk_inst[0] = clk;
  assign clk_inst[1] = clk & second_enable;

  // DESIGN, BUS MODELS AND MEMORY
  axil_req_t axil_req[Instances];
  axil_rsp_t axil_rsp[Instances];
  axi_req_t  axi_req [Instances];
  axi_rsp_t  axi_rsp [Instances];
  logic      irq     [Instances];

  for (genvar i = 0; i < Instances; i++) begin : g_inst
    abj_top #(
      .Cfg       (AbjDefaultCfg),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
    ) u_dut (
      .clk_i       (clk_inst[i]),
      .rst_ni      (rst_n[i]),
      .s_axil_req_i(axil_req[i]),
      .s_axil_rsp_o(axil_rsp[i]),
      .m_axi_req_o (axi_req[i]),
      .m_axi_rsp_i (axi_rsp[i]),
      .irq_o       (irq[i])
    );

    abj_axil_bfm #(
      .Inst      (i),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
    ) u_bfm (
      .clk_i (clk_inst[i]),
      .rst_ni(rst_n[i]),
      .req_o (axil_req[i]),
      .rsp_i (axil_rsp[i])
    );

    // Port cover points of the first instance
    if (i == 0) begin : g_cover
      abj_top_cover #(
        .axi_req_t (axi_req_t),
        .axi_rsp_t (axi_rsp_t),
        .axil_req_t(axil_req_t),
        .axil_rsp_t(axil_rsp_t)
      ) u_cover (
        .clk_i     (clk_inst[i]),
        .rst_ni    (rst_n[i]),
        .axil_req_i(axil_req[i]),
        .axil_rsp_i(axil_rsp[i]),
        .axi_req_i (axi_req[i]),
        .axi_rsp_i (axi_rsp[i]),
        .irq_i     (irq[i])
      );
    end
  end

  abj_axi_mem #(
    .Ports    (Instances),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_mem (
    .clk_i (clk_inst),
    .rst_ni(mem_rst_n),
    .req_i (axi_req),
    .rsp_o (axi_rsp)
  );

  // JOB STARTS
  // No port shows when a job starts, so the start handshake is taken from inside the queue. The
  // front-end model checks the start order of each ring and the arbitration order on it. It is
  // sampled between the clock edges and stamped with the cycle count of the memory port at the
  // edge that takes it.
  // The netlist keeps no handshake, so its wrapper reports a start half a cycle after the edge that
  // took it, already counted in the cycle of the memory port.
  for (genvar i = 0; i < Instances; i++) begin : g_start_tap
    initial begin
      forever begin
        @(negedge clk_inst[i]);
        #2ns;
`ifdef ABJ_GATE_NETLIST
        if (rst_n[i] && u_mem.fe_model[i] && g_inst[i].u_dut.start_tap_valid)
          abj_model_job_start(i, int'(g_inst[i].u_dut.start_tap_ring), int'(g_inst[i].u_dut.start_tap_index),
                              u_mem.cycle[i]);
`else
        if (rst_n[i] && u_mem.fe_model[i] && g_inst[i].u_dut.u_queue.start_valid && g_inst[i].u_dut.u_queue.start_ready)
          abj_model_job_start(i, int'(g_inst[i].u_dut.u_queue.start_ring),
                              int'(g_inst[i].u_dut.u_queue.ring_index[g_inst[i].u_dut.u_queue.start_ring]),
                              u_mem.cycle[i] + 1);
`endif
      end
    end
  end

  // STATE
  longint cycle = 0;
  longint watchdog_limit = 600_000;
  int     errors = 0;
  string  test_name;
  int     seed;
  string  table_dir;
  string  case_dir;

  longint ring_base [Instances][4];
  int     ring_log2 [Instances][4];
  int     sw_head   [Instances][4];
  longint cpl_base  [Instances];
  int     cpl_log2  [Instances];
  int     sw_cons   [Instances];
  longint table_base[Instances];
  int     next_tag  [Instances];

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit)
      $fatal(1, "watchdog: test %s ran past %0d cycles", test_name, watchdog_limit);
  end

  // Mismatches are counted and the test fails at its end, so that one run shows them all.
  function automatic void fail(string text);
    errors++;
    $display("[%0d] MISMATCH %s", cycle, text);
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  // RESET WINDOW
  // Every port stays idle while rst_ni is low and for the two rising edges of the synchronizer.
  // The check starts at the second edge of the first reset. A register that powers up with the
  // synchronizer output already low sees no reset edge, so in simulation it takes the reset only
  // at its first clock edge, where silicon holds it from the start.
  for (genvar i = 0; i < Instances; i++) begin : g_reset_check
    int edges_since_release = 0;
    bit armed = 0;
    always @(posedge clk_inst[i]) begin
      if (!rst_n[i]) edges_since_release <= 0;
      else if (edges_since_release < 3) edges_since_release <= edges_since_release + 1;
      if (!rst_n[i]) armed <= 1;
      if (armed && (!rst_n[i] || edges_since_release < 2)) begin
        if (axil_rsp[i].aw_ready || axil_rsp[i].w_ready || axil_rsp[i].b_valid || axil_rsp[i].ar_ready ||
            axil_rsp[i].r_valid)
          fail($sformatf("instance %0d: AXI-Lite ready or valid during reset (rst_ni %0b, edge %0d, %b)", i,
                         rst_n[i], edges_since_release, {axil_rsp[i].aw_ready, axil_rsp[i].w_ready,
                         axil_rsp[i].b_valid, axil_rsp[i].ar_ready, axil_rsp[i].r_valid}));
        if (axi_req[i].aw_valid || axi_req[i].w_valid || axi_req[i].ar_valid || axi_req[i].r_ready ||
            axi_req[i].b_ready)
          fail($sformatf("instance %0d: AXI manager valid or ready during reset (rst_ni %0b, edge %0d, %b)", i,
                         rst_n[i], edges_since_release, {axi_req[i].aw_valid, axi_req[i].w_valid,
                         axi_req[i].ar_valid, axi_req[i].r_ready, axi_req[i].b_ready}));
        if (irq[i]) fail($sformatf("instance %0d: irq_o during reset", i));
      end
    end
  end

  // REGISTER ACCESS
  // Each instance has one process per direction that runs the bus model, so its tasks are
  // expanded twice per instance rather than at every call site.
  typedef struct {
    int          ticket;
    bit          compare;  // reads only, writes always compare the response
    int          addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } reg_request_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
    int          expect_resp;
    int          expect_value;
    int          expect_mask;
  } reg_result_t;

  reg_request_t write_requests[Instances][$];
  reg_request_t read_requests [Instances][$];
  reg_result_t  write_results [Instances][int];
  reg_result_t  read_results  [Instances][int];
  int           writes_issued [Instances] = '{default: 0};
  int           writes_served [Instances] = '{default: 0};
  int           reads_issued  [Instances] = '{default: 0};
  int           reads_served  [Instances] = '{default: 0};

  for (genvar i = 0; i < Instances; i++) begin : g_access
    reg_request_t write_request;
    reg_request_t read_request;
    reg_result_t  write_result;
    reg_result_t  read_result;

    initial begin
      forever begin
        wait (writes_issued[i] > writes_served[i]);
        write_request = write_requests[i].pop_front();
        write_result = '{default: 0};
        g_inst[i].u_bfm.write(12'(write_request.addr), write_request.data, write_request.strb,
                              write_result.resp, write_result.expect_resp);
        check(int'(write_result.resp) == write_result.expect_resp,
              $sformatf("instance %0d: write 0x%03h response %0d, expected %0d", i, write_request.addr,
                        write_result.resp, write_result.expect_resp));
        write_results[i][write_request.ticket] = write_result;
        writes_served[i]++;
      end
    end

    initial begin
      forever begin
        wait (reads_issued[i] > reads_served[i]);
        read_request = read_requests[i].pop_front();
        read_result = '{default: 0};
        g_inst[i].u_bfm.read(12'(read_request.addr), read_result.data, read_result.resp,
                             read_result.expect_resp, read_result.expect_value, read_result.expect_mask);
        if ((read_request.addr & 'hFFC) == RegStatus && read_result.data[0])
          check(u_mem.reads_open[i] == 0 && u_mem.writes_open[i] == 0,
                $sformatf("instance %0d: STATUS.IDLE with %0d reads and %0d writes open", i,
                          u_mem.reads_open[i], u_mem.writes_open[i]));
        if (read_request.compare) begin
          check(int'(read_result.resp) == read_result.expect_resp,
                $sformatf("instance %0d: read 0x%03h response %0d, expected %0d", i, read_request.addr,
                          read_result.resp, read_result.expect_resp));
          check(((read_result.data ^ read_result.expect_value) & read_result.expect_mask) == 0,
                $sformatf("instance %0d: read 0x%03h gave 0x%08h, expected 0x%08h under mask 0x%08h", i,
                          read_request.addr, read_result.data, read_result.expect_value,
                          read_result.expect_mask));
        end
        read_results[i][read_request.ticket] = read_result;
        reads_served[i]++;
      end
    end
  end

  task automatic wr(int inst, int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    reg_request_t request;
    reg_result_t result;
    request.ticket = writes_issued[inst];
    request.compare = 1'b1;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    write_requests[inst].push_back(request);
    writes_issued[inst]++;
    wait (writes_served[inst] > request.ticket);
    result = write_results[inst][request.ticket];
    write_results[inst].delete(request.ticket);
  endtask

  task automatic read_access(int inst, int addr, bit compare, output logic [31:0] data);
    reg_request_t request;
    reg_result_t result;
    request.ticket = reads_issued[inst];
    request.compare = compare;
    request.addr = addr;
    request.data = '0;
    request.strb = '0;
    read_requests[inst].push_back(request);
    reads_issued[inst]++;
    wait (reads_served[inst] > request.ticket);
    result = read_results[inst][request.ticket];
    read_results[inst].delete(request.ticket);
    data = result.data;
  endtask

  task automatic rd(int inst, int addr, output logic [31:0] data);
    read_access(inst, addr, 1'b1, data);
  endtask

  task automatic rd_check(int inst, int addr);
    logic [31:0] data;
    read_access(inst, addr, 1'b1, data);
  endtask

  task automatic rd_value(int inst, int addr, output logic [31:0] data);
    read_access(inst, addr, 1'b0, data);
  endtask

  task automatic poll(int inst, int addr, logic [31:0] mask, logic [31:0] value, int limit, string what);
    logic [31:0] data;
    longint start = cycle;
    forever begin
      rd_value(inst, addr, data);
      if ((data & mask) == value) break;
      if (cycle - start > longint'(limit)) begin
        fail($sformatf("instance %0d: %s not seen within %0d cycles (0x%03h = 0x%08h)", inst, what, limit, addr,
                       data));
        break;
      end
      wait_cycles(inst, 8);
    end
  endtask

  task automatic wait_cycles(int inst, int n);
    repeat (n) @(posedge clk_inst[inst]);
  endtask

  // MEMORY MODEL SETTINGS
  task automatic mem_traffic(int port, int ready_pct, int lat_min, int lat_max);
    u_mem.ar_ready_pct[port] = ready_pct;
    u_mem.aw_ready_pct[port] = ready_pct;
    u_mem.w_ready_pct[port] = ready_pct;
    u_mem.r_valid_pct[port] = ready_pct;
    u_mem.b_valid_pct[port] = ready_pct;
    u_mem.read_lat_min[port] = lat_min;
    u_mem.read_lat_max[port] = lat_max;
    u_mem.write_lat_min[port] = lat_min;
    u_mem.write_lat_max[port] = lat_max;
  endtask

  function automatic int draw(int lo, int hi);
    /*verilator no_inline_task*/
    if (hi <= lo) return lo;
    return lo + int'(abj_rand(60) % unsigned'(hi - lo + 1));
  endfunction

  // DESCRIPTORS
  // The builders touch no testbench state, so Verilator builds each once (no_inline_task) rather
  // than copying it into every caller. It refuses that for a task that reads module variables.
  function automatic desc_t d_code_load(bit bg2, int tag, longint table_addr);
    /*verilator no_inline_task*/
    desc_t d = '0;
    d[31:0] = 32'(OpCodeLoad) | 32'(bg2) << 8;
    d[63:32] = tag;
    d[128+:64] = table_addr;
    return d;
  endfunction

  // Each base graph has its own input, output, HARQ and code-block areas, and each HARQ mode its own
  // write buffer, output and code-block table, so that concurrent jobs of one kind write the same
  // bytes. A combine decodes other values than a first transmission.
  function automatic longint ldpc_area(bit bg2);
    return 64'h0000_0055_0000_0000 + (bg2 ? 64'h0100_0000 : 64'h0);
  endfunction

  function automatic desc_t d_ldpc(bit bg2, int tag, int z, int kprime, int num_cb, int qm, int maxit, int harq,
                                   int ncb, int layers, int stop = 1, int offset = 1);
    /*verilator no_inline_task*/
    desc_t d = '0;
    longint area = ldpc_area(bg2);
    d[31:0] = 32'd1 | 32'(bg2) << 8 | 32'(2) << 9 | 32'(qm) << 11 | 32'(harq) << 15 | 32'(offset) << 17 |
              32'(stop) << 19 | 32'(maxit) << 21;
    d[63:32] = tag;
    d[95:64] = 32'(z) | 32'(kprime) << 16;
    d[127:96] = 32'(ncb) | 32'(num_cb) << 16 | 32'(layers) << 24;
    d[128+:64] = area + 64'h0000_0003;
    d[192+:64] = area + 64'h0010_0001 + 64'h0000_1000 * longint'(harq);
    d[256+:64] = area + 64'h0020_0000;
    d[320+:64] = area + 64'h0030_0000 + 64'h0010_0000 * longint'(harq);
    d[384+:64] = area + 64'h0080_0004 + 64'h0000_1000 * longint'(harq);
    d[448+:64] = 64'h0;
    return d;
  endfunction

  // BG2 with two code blocks of E 600 and 604, BG1 with one of E 3000
  function automatic desc_t d_ldpc_good(bit bg2, int tag, int harq, int maxit = 8, int stop = 1, int layers = 0);
    /*verilator no_inline_task*/
    if (bg2) return d_ldpc(1'b1, tag, 32, 200, 2, 4, maxit, harq, 0, layers, stop);
    return d_ldpc(1'b0, tag, 64, 1000, 1, 2, maxit, harq, 0, layers, stop);
  endfunction

  // Channel values of the all-zero codeword with noise, and the code-block tables of both kinds
  task automatic stage_ldpc_inputs();
    int e[3] = '{3000, 600, 604};
    for (int bg2 = 0; bg2 < 2; bg2++) begin
      longint area = ldpc_area(bit'(bg2));
      int total = bg2 != 0 ? e[1] + e[2] : e[0];
      for (int i = 0; i < total; i++) abj_mem_write8(area + 3 + longint'(i), draw(-6, 30));
      for (int harq = 0; harq < 3; harq++)
        for (int r = 0; r < (bg2 != 0 ? 2 : 1); r++)
          abj_mem_write32(area + 64'h0080_0004 + 64'h0000_1000 * harq + 16 * r, e[bg2+r]);
    end
  endtask

  // One field error per kind, numbered from 0
  localparam int LdpcErrorKinds = 18;

  // Fields are chosen first and the descriptor is built once, to keep the expanded code small.
  function automatic desc_t d_ldpc_bad(int kind, int tag);
    /*verilator no_inline_task*/
    desc_t d;
    bit bg2 = 1'b0;
    int z = 64, kprime = 1000, num_cb = 1, qm = 2, maxit = 8, harq = 0, ncb = 0, layers = 0;
    case (kind)
      0: begin
        z = 17;
        kprime = 100;
      end
      1: qm = 3;
      2: maxit = 0;
      3: num_cb = 0;
      4: harq = 3;
      5: kprime = 128;
      6: kprime = 1416;
      7: ncb = 1279;
      8: begin
        bg2 = 1'b1;
        z = 32;
        kprime = 200;
        num_cb = 2;
        qm = 4;
        ncb = 1601;
      end
      9: layers = 3;
      10: layers = 47;
      11: kprime = 1001;
      default: ;
    endcase
    d = d_ldpc(bg2, tag, z, kprime, num_cb, qm, maxit, harq, ncb, layers);
    case (kind)
      12: d[128+48] = 1'b1;
      13: d[448+63] = 1'b1;
      14: d[192+49] = 1'b1;
      15: d[256+55] = 1'b1;
      16: d[320+48] = 1'b1;
      17: d[384+60] = 1'b1;
      default: ;
    endcase
    return d;
  endfunction

  import "DPI-C" function int abj_model_turbo_qpp(
    input  int k,
    output int f1,
    output int f2
  );

  // Each tag has its own input and output area, so that jobs in flight together never share one.
  // The inputs are the unwritten memory pattern, which the model decodes as any other LLRs. F1 and
  // F2 are those of the size table. K outside the table keeps the pair of K = 40, since the
  // descriptor fails its checks anyway.
  function automatic desc_t d_turbo(int tag, int k, int maxit, int crc_sel, bit stop_crc = 1'b0);
    /*verilator no_inline_task*/
    desc_t d = '0;
    int tag_inst = (tag >> 20) & 'hF;
    int tag_slot = tag & 'h3FF;
    longint inst = longint'(tag_inst);
    longint slot = longint'(tag_slot);
    int f1 = 3, f2 = 10;
    int table_f1, table_f2;
    if (abj_model_turbo_qpp(k, table_f1, table_f2) == 0) begin
      f1 = table_f1;
      f2 = table_f2;
    end
    d[31:0] = 32'd2 | 32'(8) << 16 | 32'(stop_crc) << 20 | 32'(maxit) << 21 | 32'(crc_sel) << 26;
    d[63:32] = tag;
    d[95:64] = 32'(k);
    d[127:96] = 32'(f1) | 32'(f2) << 16;
    d[128+:64] = 64'h0000_0066_0000_0000 + (inst << 28) + 'h5000 * slot + slot % 29;
    d[192+:64] = 64'h0000_0067_0000_0000 + (inst << 28) + 'h400 * slot + slot % 31;
    return d;
  endfunction

  localparam int TurboErrorKinds = 4;

  function automatic desc_t d_turbo_bad(int kind, int tag);
    /*verilator no_inline_task*/
    desc_t d;
    int k = 40, maxit = 6, crc_sel = 0;
    case (kind)
      0: k = 41;
      1: maxit = 0;
      2: crc_sel = 3;
      default: ;
    endcase
    d = d_turbo(tag, k, maxit, crc_sel);
    if (kind >= 3) d[192+50] = 1'b1;
    return d;
  endfunction

  function automatic desc_t d_opcode(int opcode, int tag);
    /*verilator no_inline_task*/
    desc_t d = d_turbo(tag, 40, 4, 1);
    d[7:0] = 8'(opcode);
    return d;
  endfunction

  function automatic int new_tag(int inst);
    next_tag[inst]++;
    return 32'h7A00_0000 | inst << 20 | next_tag[inst];
  endfunction

  // A short job: a field error, an unknown opcode or a turbo decode of a few thousand cycles at most
  function automatic desc_t d_quick(int tag, int kind);
    /*verilator no_inline_task*/
    desc_t d;
    case (kind % 6)
      0: d = d_turbo(tag, 40 + 8 * draw(0, 59), draw(1, 4), draw(0, 2), bit'(draw(0, 1)));
      4: d = d_turbo(tag, 6144, 1, draw(0, 2));
      1, 5: d = d_ldpc_bad(kind % 6 == 5 ? 11 : draw(0, LdpcErrorKinds - 1), tag);
      2: d = d_turbo_bad(draw(0, TurboErrorKinds - 1), tag);
      default: begin
        d = d_opcode(draw(0, 1) != 0 ? 0 : draw(4, 255), tag);
      end
    endcase
    return d;
  endfunction

  // A descriptor that commits at start, for checks that need it: the kinds of d_quick without a decode
  function automatic desc_t d_instant(int tag, int kind);
    /*verilator no_inline_task*/
    int kinds[4] = '{1, 2, 3, 5};
    return d_quick(tag, kinds[kind%4]);
  endfunction

  // CODE TABLES
  // Variant 0 is a good header. Variants 1 to 5 break magic, graph, edges, rows and columns.
  task automatic write_table(longint addr, bit bg2, int variant);
    int words[8];
    words[0] = 32'h4350_444C;
    words[1] = bg2 ? 2 : 1;
    words[2] = bg2 ? 197 : 316;
    words[3] = bg2 ? (52 << 16 | 42) : (68 << 16 | 46);
    for (int i = 4; i < 8; i++) words[i] = 0;
    case (variant)
      1: words[0] = 32'h4C44_5043;
      2: words[1] = bg2 ? 1 : 2;
      3: words[2] = bg2 ? 316 : 197;
      4: words[3] = bg2 ? (52 << 16 | 46) : (68 << 16 | 42);
      5: words[3] = bg2 ? (68 << 16 | 42) : (52 << 16 | 46);
      default: ;
    endcase
    if (variant == 0 && abj_mem_load($sformatf("%s/code_table_bg%0d.bin", table_dir, bg2 ? 2 : 1), addr) <= 0)
      $fatal(1, "FAIL %s: no code table in %s", test_name, table_dir);
    for (int i = 0; i < 8; i++) abj_mem_write32(addr + 4 * i, words[i]);
  endtask

  // Slots hold whole tables, 10,144 bytes for BG1
  function automatic longint table_addr(int inst, int slot);
    int offset = 'h4000 * slot + 4 * (slot % 3);
    return table_base[inst] + longint'(offset);
  endfunction

  // RINGS
  task automatic setup_ring(int inst, int q, int log2, int prio);
    wr(inst, qreg(q, QBaseLo), ring_base[inst][q][31:0]);
    wr(inst, qreg(q, QBaseHi), 32'(ring_base[inst][q] >> 32));
    wr(inst, qreg(q, QSize), log2);
    wr(inst, qreg(q, QCtrl), prio << 4);
    ring_log2[inst][q] = log2;
  endtask

  task automatic enable_ring(int inst, int q, int prio);
    wr(inst, qreg(q, QCtrl), prio << 4 | 1);
  endtask

  task automatic setup_cpl(int inst, int log2);
    wr(inst, RegCplCtrl, 0);
    wr(inst, RegCplBaseLo, cpl_base[inst][31:0]);
    wr(inst, RegCplBaseHi, 32'(cpl_base[inst] >> 32));
    wr(inst, RegCplSize, log2);
    abj_mem_fill(cpl_base[inst], 32 << 12, 'hA5);
    cpl_log2[inst] = log2;
    wr(inst, RegCplCtrl, 1);
  endtask

  function automatic int ring_entries(int log2);
    return 1 << (log2 == 0 ? 1 : (log2 > 12 ? 12 : log2));
  endfunction

  task automatic post(int inst, int q, desc_t d);
    int slot = sw_head[inst][q] % ring_entries(ring_log2[inst][q]);
    for (int w = 0; w < 16; w++) abj_mem_write32(ring_base[inst][q] + 64 * slot + 4 * w, d[32*w+:32]);
    sw_head[inst][q] = (sw_head[inst][q] + 1) & 'hFFFF;
  endtask

  task automatic doorbell(int inst, int q);
    wr(inst, qreg(q, QHead), sw_head[inst][q]);
  endtask

  // Free slots as software sees them, from Q_TAIL
  task automatic ring_space(int inst, int q, output int space);
    logic [31:0] tail;
    rd_value(inst, qreg(q, QTail), tail);
    space = ring_entries(ring_log2[inst][q]) - ((sw_head[inst][q] - int'(tail[15:0])) & 'hFFFF);
  endtask

  // COMPLETIONS
  // Consumed entries are refilled with a pattern before CPL_CONS moves, so a partial write shows up.
  task automatic ack(int inst, int count = -1);
    logic [31:0] prod;
    int n;
    int entries = ring_entries(cpl_log2[inst]);
    rd_value(inst, RegCplProd, prod);
    check(((abj_model_prod(inst) - int'(prod[15:0])) & 'hFFFF) < 'h100,
          $sformatf("instance %0d: CPL_PROD %0d ahead of the %0d entries written", inst, prod[15:0],
                    abj_model_prod(inst)));
    n = (int'(prod[15:0]) - sw_cons[inst]) & 'hFFFF;
    if (count >= 0 && count < n) n = count;
    if (n == 0) return;
    for (int i = 0; i < n; i++) begin
      int offset = 32 * ((sw_cons[inst] + i) % entries);
      abj_mem_fill(cpl_base[inst] + longint'(offset), 32, 'hA5);
    end
    sw_cons[inst] = (sw_cons[inst] + n) & 'hFFFF;
    wr(inst, RegCplCons, sw_cons[inst]);
  endtask

  // Tests wait for completions from some forty places, and Verilator copies a task into every
  // caller. Each instance therefore has one process that drains its completions, and wait_done
  // only queues the request.
  typedef struct {
    int ticket;
    int limit;
    bit acknowledge;
  } done_request_t;

  done_request_t done_requests[Instances][$];
  int            done_issued  [Instances] = '{default: 0};
  int            done_served  [Instances] = '{default: 0};

  task automatic wait_done(int inst, int limit, bit acknowledge = 1'b1);
    done_request_t request;
    request.ticket = done_issued[inst];
    request.limit = limit;
    request.acknowledge = acknowledge;
    done_requests[inst].push_back(request);
    done_issued[inst]++;
    wait (done_served[inst] > request.ticket);
  endtask

  for (genvar i = 0; i < Instances; i++) begin : g_done
    done_request_t request;

    initial begin
      forever begin
        wait (done_issued[i] > done_served[i]);
        request = done_requests[i].pop_front();
        drain_completions(i, request.limit, request.acknowledge);
        done_served[i]++;
      end
    end
  end

  task automatic drain_completions(int inst, int limit, bit acknowledge);
    longint start = cycle;
    while (abj_model_pending(inst) != 0) begin
      if (cycle - start > longint'(limit)) begin
        fail($sformatf("instance %0d: %0d completions still missing after %0d cycles", inst,
                       abj_model_pending(inst), limit));
        return;
      end
      wait_cycles(inst, 20);
      if (acknowledge && abj_model_prod(inst) != sw_cons[inst]) ack(inst);
    end
    poll(inst, RegCplProd, 32'hFFFF, 32'(abj_model_prod(inst)), 200, "CPL_PROD reaching the entries written");
    if (acknowledge) ack(inst);
  endtask

  // RESET
  // Holds a register read across the release to measure the first accepted cycle.
  task automatic reset_instance(int inst, bit with_memory, bit probe);
    longint release_cycle, accept_cycle;
    logic [31:0] data;
    @(negedge clk);
    rst_n[inst] = 1'b0;
    if (with_memory) mem_rst_n[inst] = 1'b0;
    abj_model_reset(inst);
    sw_cons[inst] = 0;
    for (int q = 0; q < 4; q++) begin
      sw_head[inst][q] = 0;
      ring_log2[inst][q] = 1;
    end
    cpl_log2[inst] = 1;
    wait_cycles(inst, 5);
    @(negedge clk);
    if (inst == 0) release_cycle = g_inst[0].u_bfm.cycle;
    else release_cycle = g_inst[1].u_bfm.cycle;
    if (!probe) begin
      rst_n[inst] = 1'b1;
      mem_rst_n[inst] = 1'b1;
      wait_cycles(inst, 2);
      return;
    end
    fork
      begin
        #1ns;
        rst_n[inst] = 1'b1;
        mem_rst_n[inst] = 1'b1;
      end
      if (inst == 0) g_inst[0].u_bfm.read_across_reset(12'(RegId), data, accept_cycle);
      else g_inst[1].u_bfm.read_across_reset(12'(RegId), data, accept_cycle);
    join
    check(accept_cycle == release_cycle + 3,
          $sformatf("instance %0d: first read accepted %0d edges after reset release, expected 3", inst,
                    accept_cycle - release_cycle));
    check(data == 32'h414A_4201, $sformatf("instance %0d: ID read 0x%08h right after reset", inst, data));
  endtask

  task automatic reset_instance_write_probe(int inst);
    longint release_cycle, accept_cycle;
    @(negedge clk);
    rst_n[inst] = 1'b0;
    abj_model_reset(inst);
    wait_cycles(inst, 5);
    @(negedge clk);
    if (inst == 0) release_cycle = g_inst[0].u_bfm.cycle;
    else release_cycle = g_inst[1].u_bfm.cycle;
    fork
      begin
        #1ns;
        rst_n[inst] = 1'b1;
      end
      if (inst == 0) g_inst[0].u_bfm.write_across_reset(12'(RegIrqTimer), 32'h0000_1234, accept_cycle);
      else g_inst[1].u_bfm.write_across_reset(12'(RegIrqTimer), 32'h0000_1234, accept_cycle);
    join
    check(accept_cycle == release_cycle + 3,
          $sformatf("instance %0d: first write accepted %0d edges after reset release, expected 3", inst,
                    accept_cycle - release_cycle));
    rd_check(inst, RegIrqTimer);
  endtask

  task automatic setup_instance(int inst, int cpl_size_log2, int ring_size_log2);
    setup_cpl(inst, cpl_size_log2);
    for (int q = 0; q < 4; q++) setup_ring(inst, q, ring_size_log2, 0);
  endtask

  // Memory traffic by ID since the last snapshot
  int ar_snapshot[Instances][16];
  int aw_snapshot[Instances][16];

  task automatic snapshot_ids(int inst);
    for (int id = 0; id < 16; id++) begin
      ar_snapshot[inst][id] = u_mem.ar_count[inst][id];
      aw_snapshot[inst][id] = u_mem.aw_count[inst][id];
    end
  endtask

  function automatic int reads_since(int inst, int id);
    return u_mem.ar_count[inst][id] - ar_snapshot[inst][id];
  endfunction

  function automatic int writes_since(int inst, int id);
    return u_mem.aw_count[inst][id] - aw_snapshot[inst][id];
  endfunction

  // END OF TEST
  // The cover lines are collected over the suite and compared with the test plan.
  task automatic print_cover(int inst);
    for (int st = 0; st < 9; st++)
      $display("cover %0d status_%s %0d", inst, status_name(st), abj_model_status_count(inst, st));
    $display("cover %0d reordered_responses %0d", inst, u_mem.reordered[inst]);
    $display("cover %0d most_reads_open %0d", inst, u_mem.most_reads[inst]);
    $display("cover %0d most_writes_open %0d", inst, u_mem.most_writes[inst]);
    $display("cover %0d stalled_cycles %0d", inst, u_mem.stalled[inst]);
    $display("cover %0d order_checked_starts %0d", inst, abj_model_order_checked(inst));
    $display("cover %0d entries_ahead_of_older_starts %0d", inst, abj_model_passed(inst));
    $display("cover %0d ldpc_decoded %0d", inst, abj_model_ldpc_decoded(inst));
    $display("cover %0d turbo_decoded %0d", inst, abj_model_turbo_decoded(inst));
  endtask

  task automatic finish_test(bit [1:0] used);
    for (int i = 0; i < Instances; i++) begin
      if (!used[i]) continue;
      $display("instance %0d: %0d completions checked against the model", i, abj_model_completed(i));
      print_cover(i);
      check(abj_model_pending(i) == 0,
            $sformatf("instance %0d: %0d descriptors have no completion", i, abj_model_pending(i)));
      for (int id = 5; id < 7; id++)
        check(abj_model_ldpc_decoded(i) != 0 || u_mem.aw_count[i][id] == 0,
              $sformatf("instance %0d: %0d data writes with ID %0d, and no job decoded", i,
                        u_mem.aw_count[i][id], id));
      check(abj_model_turbo_decoded(i) != 0 || u_mem.aw_count[i][9] == 0,
            $sformatf("instance %0d: %0d turbo output writes, and no turbo job decoded", i, u_mem.aw_count[i][9]));
      $display("instance %0d: %0d LDPC and %0d turbo jobs decoded", i, abj_model_ldpc_decoded(i),
               abj_model_turbo_decoded(i));
    end
    check(abj_model_errors() == 0, $sformatf("%0d model mismatches", abj_model_errors()));
    check(u_mem.violations == 0, $sformatf("%0d AXI manager violations", u_mem.violations));
    check(g_inst[0].u_bfm.protocol_errors + g_inst[1].u_bfm.protocol_errors == 0,
          "AXI-Lite protocol errors");
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  endtask

`include "abj_top_tests.svh"
`include "abj_top_cover_tests.svh"
`include "abj_top_check_tests.svh"
`include "abj_top_probe_tests.svh"
`include "abj_top_order_tests.svh"

  // TEST SELECTION
  // Test names that start with ldpc_ or turbo_, harq and soak run jobs against the job models on
  // instance 0. Every other name is a front-end test.
  typedef enum int {
    KindNone,
    KindFrontEnd,
    KindLdpc,
    KindTurbo
  } kind_e;

  kind_e test_kind = KindNone;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ring_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom);
    void'($value$plusargs("cases=%s", case_dir));
    if (test_name.substr(0, 4) == "ldpc_" || test_name.substr(0, 3) == "enc_" || test_name == "harq" ||
        test_name == "harq_faults" || test_name == "soak" || test_name.substr(0, 6) == "axierr_") begin
      watchdog_limit = 500_000;
      test_kind = KindLdpc;
    end else if (test_name.substr(0, 5) == "turbo_") begin
      watchdog_limit = 2_000_000;
      test_kind = KindTurbo;
    end else begin
      test_kind = KindFrontEnd;
    end
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    $display("abj_top_tb: test %s seed %0d", test_name, seed);
    abj_mem_init(seed);
    abj_model_set_verbose(int'($test$plusargs("verbose")));
  end

  initial begin
    longint base_hi;
    wait (test_kind != KindNone);
    if (test_kind == KindFrontEnd) begin
      if (!$value$plusargs("tables=%s", table_dir)) $fatal(1, "FAIL: no +tables= folder given");
      stage_ldpc_inputs();
      for (int i = 0; i < Instances; i++) begin
        base_hi = 64'h12 + 64'h22 * i;
        for (int q = 0; q < 4; q++) ring_base[i][q] = base_hi << 32 | 64'h0100_0000 + 64'h0010_0000 * q;
        cpl_base[i] = base_hi << 32 | 64'h0200_0000;
        table_base[i] = base_hi << 32 | 64'h0300_0000;
        next_tag[i] = 0;
        sw_cons[i] = 0;
        cpl_log2[i] = 1;
        for (int q = 0; q < 4; q++) begin
          sw_head[i][q] = 0;
          ring_log2[i][q] = 1;
        end
        abj_model_reset(i);
        rst_n[i] = 1'b1;
        mem_rst_n[i] = 1'b1;
      end

      // A falling edge on the reset, so that the asynchronous reset acts before the first clock edge
      #1ns;
      for (int i = 0; i < Instances; i++) begin
        rst_n[i] = 1'b0;
        mem_rst_n[i] = 1'b0;
      end
      second_enable = test_name == "two_instances" || test_name == "two_instances_enc";
      repeat (5) @(posedge clk);
      @(negedge clk);
      for (int i = 0; i < Instances; i++) begin
        rst_n[i] = 1'b1;
        mem_rst_n[i] = 1'b1;
      end
      repeat (3) @(posedge clk);
      case (test_name)
        "reg_reset": test_reg_reset();
        "ring_basic": test_ring_basic();
        "ring_wrap_full": test_ring_wrap_full();
        "arbitration": test_arbitration();
        "irq": test_irq();
        "irq_ack_race": test_irq_ack_race();
        "errors": test_errors();
        "abort_timeout": test_abort_timeout();
        "quiesce_reset": test_quiesce_reset();
        "two_instances": test_two_instances();
        "two_instances_enc": test_two_instances_enc();
        "random": test_random();
        "cpl_counts": test_cpl_counts();
        "index_wrap": test_index_wrap();
        "drain_timeout": test_drain_timeout();
        "cpl_decerr": test_cpl_decerr();
        "desc_fields": test_desc_fields();
        "desc_kprime_lcb": test_desc_kprime_lcb();
        "probe_abort_regs": test_probe_abort_regs();
        "probe_flow_control": test_probe_flow_control();
        "probe_failed_harq": test_probe_failed_harq();
        "probe_high_addr": test_probe_high_addr();
        "probe_num_cb_max": test_probe_num_cb_max();
        "probe_timeout_limits": test_probe_timeout_limits();
        "probe_abort_fetch_error": test_probe_abort_fetch_error();
        "probe_irq_limits": test_probe_irq_limits();
        "probe_ring_size_clamp": test_probe_ring_size_clamp();
        "probe_cpl_recover": test_probe_cpl_recover();
        "order_turbo_ldpc": test_order_turbo_ldpc();
        "order_code_load": test_order_code_load();
        "order_desc_error": test_order_desc_error();
        "order_abort": test_order_abort();
        default: $fatal(1, "FAIL: unknown test %s", test_name);
      endcase
    end
  end

  initial begin
    wait (test_kind != KindNone);
    if (test_kind == KindLdpc) begin
      start_jobs();
      if (test_name.substr(0, 3) == "enc_") run_enc_test();
      else if (test_name.substr(0, 6) == "axierr_") run_axierr_test();
      else run_ldpc_test();
      finish_jobs();
    end
  end

  initial begin
    wait (test_kind != KindNone);
    if (test_kind == KindTurbo) begin
      start_jobs();
      run_turbo_test();
      finish_jobs();
    end
  end

`include "abj_top_jobs.svh"
`include "abj_top_ldpc_tests.svh"
`include "abj_top_turbo_tests.svh"
`include "abj_top_fault_tests.svh"
`include "abj_top_enc_tests.svh"
`include "abj_top_soak_tests.svh"
`include "abj_top_axierr_tests.svh"

endmodule
