// Turbo interleaver against a direct computation of pi over every listed LTE size.
module abj_turbo_il_tb;

  import abj_turbo_il_pkg::*;

  localparam int unsigned KBits = abj_pkg::TurboKBits;
  localparam int unsigned StepBits = abj_pkg::TurboStepBits;
  localparam int unsigned Window = abj_pkg::TurboWindow;
  localparam int unsigned ReadWidth = abj_pkg::TurboExtBits;
  localparam int unsigned WriteWidth = abj_pkg::TurboExtBits + 1;
  localparam int unsigned SetupLimit = 40;  // cycles from start to ready in a full setup
  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned MaxLag = 24;

  typedef logic [Lanes-1:0][ReadWidth-1:0] read_word_t;
  typedef logic [Lanes-1:0][WriteWidth-1:0] write_word_t;

  typedef struct {
    int unsigned step;
    bit          second;
  } fetch_t;

  typedef struct {
    int unsigned step;
    bit          second;
    write_word_t data;
  } write_t;

  typedef struct {
    int unsigned step;
    int unsigned earliest;
  } slot_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        start = 1'b0;
  logic        [    KBits-1:0] k_in = '0;
  logic        [ StepBits-1:0] m_in = '0;
  logic        [          9:0] f1_in = '0;
  logic        [          9:0] f2_in = '0;
  logic                        interleaved = 1'b0;
  logic                        ready;
  logic                        fetch_valid = 1'b0;
  logic        [ StepBits-1:0] fetch_step = '0;
  logic                        fetch_first = 1'b0;
  logic                        mem_re;
  logic        [ StepBits-1:0] mem_raddr;
  read_word_t                  mem_rdata;
  logic                        read_valid;
  read_word_t                  read_data;
  logic                        write_valid = 1'b0;
  logic        [ StepBits-1:0] write_step = '0;
  write_word_t                 write_data = '0;
  logic                        mem_we;
  logic        [ StepBits-1:0] mem_waddr;
  write_word_t                 mem_wdata;

  int unsigned                 cycles = 0;
  int unsigned                 errors = 0;
  int unsigned                 reads_checked = 0;
  int unsigned                 writes_checked = 0;
  int unsigned                 passes = 0;
  int unsigned                 setup_worst = 0;

  // Current job, read by the monitors
  int unsigned                 k_now;
  int unsigned                 m_now;
  int unsigned                 f1_now;
  int unsigned                 f2_now;
  logic        [ReadWidth-1:0] la_mem             [];  // by natural position

  fetch_t                      fetched            [$                         ];
  fetch_t                      addressed          [$                         ];
  write_t                      written            [$                         ];

  abj_turbo_il dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .k_i          (k_in),
      .m_i          (m_in),
      .f1_i         (f1_in),
      .f2_i         (f2_in),
      .interleaved_i(interleaved),
      .ready_o      (ready),
      .fetch_valid_i(fetch_valid),
      .fetch_step_i (fetch_step),
      .fetch_first_i(fetch_first),
      .mem_re_o     (mem_re),
      .mem_raddr_o  (mem_raddr),
      .mem_rdata_i  (mem_rdata),
      .read_valid_o (read_valid),
      .read_data_o  (read_data),
      .write_valid_i(write_valid),
      .write_step_i (write_step),
      .write_data_i (write_data),
      .mem_we_o     (mem_we),
      .mem_waddr_o  (mem_waddr),
      .mem_wdata_o  (mem_wdata)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "FAIL watchdog: %0d cycles, %0d passes", cycles, passes);
  end

  // REFERENCE
  function automatic int unsigned pi(int unsigned i);
    longint x;
    x = longint'(i);
    return int'((longint'(f1_now) * x + longint'(f2_now) * x * x) % longint'(k_now));
  endfunction

  // Natural position that SISO j handles at step t
  function automatic int unsigned position(int unsigned step, bit second, int unsigned siso);
    int unsigned natural;
    natural = step + siso * m_now;
    return second ? pi(natural) : natural;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("FAIL K = %0d: %s", k_now, what);
  endtask

  task automatic check_lanes(string side, fetch_t entry, int unsigned row, lane_ctrl_t ctrl);
    logic [Lanes-1:0] seen;
    seen = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      int unsigned p;
      int unsigned bank;
      p = position(entry.step, entry.second, j);
      bank = p / m_now;
      if (p % m_now != row) begin
        fail($sformatf(
             "%s step %0d SISO %0d: row %0d, position %0d lies in row %0d",
             side,
             entry.step,
             j,
             row,
             p,
             p % m_now
             ));
      end
      if (int'(lane_of(ctrl, j)) != bank) begin
        fail($sformatf(
             "%s step %0d SISO %0d: bank %0d, position %0d lies in bank %0d",
             side,
             entry.step,
             j,
             lane_of(
                 ctrl, j
             ),
             p,
             bank
             ));
      end
      if (seen[bank])
        fail($sformatf("%s step %0d: bank %0d accessed twice", side, entry.step, bank));
      seen[bank] = 1'b1;
    end
  endtask

  // MEMORY AND MONITORS
  // The low three bits of every stored value name its lane, so any misrouted lane shows.
  always @(posedge clk) begin
    if (read_valid) begin
      if (addressed.size() == 0) begin
        fail("read data without a fetch");
      end else begin
        fetch_t entry;
        entry = addressed.pop_front();
        for (int unsigned j = 0; j < Lanes; j++) begin
          logic [ReadWidth-1:0] expected;
          expected = la_mem[position(entry.step, entry.second, j)];
          if (read_data[j] !== expected) begin
            fail(
                $sformatf(
                "read step %0d SISO %0d: got %h, expected %h", entry.step, j, read_data[j], expected
                ));
          end
        end
        reads_checked++;
      end
    end

    if (mem_re) begin
      if (fetched.size() == 0) begin
        fail("memory read without a fetch");
      end else begin
        fetch_t entry;
        entry = fetched.pop_front();
        check_lanes("read", entry, int'(mem_raddr), dut.u_qpp.rd_ctrl_o);
        addressed.push_back(entry);
        for (int unsigned b = 0; b < Lanes; b++) begin
          int unsigned p;
          p = b * m_now + int'(mem_raddr);
          mem_rdata[b] <= la_mem[p];
        end
      end
    end else begin
      mem_rdata <= 'x;
    end

    if (fetch_valid) begin
      fetched.push_back('{step: int'(fetch_step), second: interleaved});
    end

    if (mem_we) begin
      if (written.size() == 0) begin
        fail("memory write without a result");
      end else begin
        write_t entry;
        entry = written.pop_front();
        check_lanes("write", '{step: entry.step, second: entry.second}, int'(mem_waddr),
                    dut.u_qpp.wr_ctrl_o);
        for (int unsigned j = 0; j < Lanes; j++) begin
          int unsigned bank;
          bank = position(entry.step, entry.second, j) / m_now;
          if (mem_wdata[bank] !== entry.data[j]) begin
            fail($sformatf(
                 "write step %0d SISO %0d: lane %0d holds %h, expected %h",
                 entry.step,
                 j,
                 bank,
                 mem_wdata[bank],
                 entry.data[j]
                 ));
          end
        end
        writes_checked++;
      end
    end

    if (write_valid) begin
      written.push_back('{step: int'(write_step), second: interleaved, data: write_data});
    end
  end

  // STIMULUS
  task automatic start_job(bit second, int unsigned expected_latency);
    int unsigned waited;
    @(posedge clk);
    start       <= 1'b1;
    k_in        <= KBits'(k_now);
    m_in        <= StepBits'(m_now);
    f1_in       <= 10'(f1_now);
    f2_in       <= 10'(f2_now);
    interleaved <= second;
    @(posedge clk);
    start <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!ready && waited <= SetupLimit);
    if (!ready) begin
      fail($sformatf("no ready %0d cycles after start", waited));
      return;
    end
    if (expected_latency != 0 && waited != expected_latency) begin
      fail($sformatf("ready %0d cycles after start, expected %0d", waited, expected_latency));
    end
    if (waited > setup_worst) setup_worst = waited;
  endtask

  // One pass: windows in order, each from its highest step down, no gaps. The results of a
  // window follow in forward order after a lag, behind the results of the window before.
  task automatic run_pass(bit second, int unsigned stop_after);
    int unsigned order          [$];
    slot_t       slots          [$];
    int unsigned begin_cycle;
    int unsigned lag;
    int unsigned bubble_percent;
    bit          cut_short;
    int unsigned end_cycle;

    lag = 1 + $urandom_range(MaxLag - 1);
    bubble_percent = $urandom_range(1) * 3;
    cut_short = stop_after < m_now;
    for (int unsigned low = 0; low < m_now; low += Window) begin
      int unsigned high;
      high = (low + Window - 1 < m_now) ? low + Window - 1 : m_now - 1;
      for (int unsigned t = high + 1; t-- > low;) order.push_back(t);
    end

    @(posedge clk);
    begin_cycle = cycles;
    end_cycle   = begin_cycle + stop_after;
    for (int unsigned low = 0; low < m_now; low += Window) begin
      int unsigned high;
      high = (low + Window - 1 < m_now) ? low + Window - 1 : m_now - 1;
      for (int unsigned t = low; t <= high; t++) begin
        slots.push_back('{step: t, earliest: begin_cycle + high + 1 + lag});
      end
    end

    fork
      begin
        for (int unsigned i = 0; i < order.size() && i < stop_after; i++) begin
          fetch_valid <= 1'b1;
          fetch_step  <= StepBits'(order[i]);
          fetch_first <= (order[i] == m_now - 1) || (order[i] % Window == Window - 1);
          @(posedge clk);
        end
        fetch_valid <= 1'b0;
      end
      begin
        while (slots.size() != 0 && !(cut_short && cycles >= end_cycle)) begin
          if (cycles >= slots[0].earliest && $urandom_range(99) >= bubble_percent) begin
            slot_t slot;
            slot = slots.pop_front();
            write_valid <= 1'b1;
            write_step  <= StepBits'(slot.step);
            for (int unsigned j = 0; j < Lanes; j++) begin
              write_data[j] <= {6'($urandom()), 3'(j)};
            end
          end else begin
            write_valid <= 1'b0;
          end
          @(posedge clk);
        end
        write_valid <= 1'b0;
      end
    join

    repeat (4) @(posedge clk);
    if (fetched.size() + addressed.size() + written.size() != 0) begin
      fail($sformatf(
           "%0d fetches and %0d results still open after the pass",
           fetched.size() + addressed.size(),
           written.size()
           ));
      fetched.delete();
      addressed.delete();
      written.delete();
    end
    passes++;
  endtask

  // SWEEP
  initial begin
    string       sizes_path;
    int          fd;
    int          count;
    int unsigned sizes;
    int unsigned reads_expected;
    int unsigned writes_expected;

    if (!$value$plusargs("sizes=%s", sizes_path)) $fatal(1, "FAIL no +sizes= file");
    fd = $fopen(sizes_path, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s", sizes_path);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    sizes = 0;
    reads_expected = 0;
    writes_expected = 0;
    forever begin
      int unsigned stop;
      count = $fscanf(fd, "%d %d %d", k_now, f1_now, f2_now);
      if (count != 3) break;
      m_now  = k_now / Lanes;
      la_mem = new[k_now];
      for (int unsigned p = 0; p < k_now; p++) la_mem[p] = {5'($urandom()), 3'(p / m_now)};

      // full setup, a pass and its rewind
      start_job(1'b1, 0);
      run_pass(1'b1, '1);
      run_pass(1'b1, '1);
      // decoder 1
      start_job(1'b0, 1);
      run_pass(1'b0, '1);
      // a pass cut short as by a kill, then one after a start that reuses the setup
      stop = 1 + $urandom_range(m_now - 1);
      start_job(1'b1, 1);
      run_pass(1'b1, stop);
      start_job(1'b1, 1);
      run_pass(1'b1, '1);

      reads_expected += 4 * m_now + stop;
      writes_expected += 4 * m_now;
      sizes++;
    end
    $fclose(fd);

    if (sizes == 0) fail("no size in the list");
    if (reads_checked != reads_expected) begin
      fail($sformatf("%0d reads checked, %0d expected", reads_checked, reads_expected));
    end
    if (writes_checked < writes_expected) begin
      fail($sformatf("%0d writes checked, at least %0d expected", writes_checked, writes_expected));
    end
    $display("%0d sizes, %0d passes, %0d reads and %0d writes checked, longest setup %0d cycles",
             sizes, passes, reads_checked, writes_checked, setup_worst);
    if (errors == 0) $display("PASS turbo_il");
    else $display("FAIL turbo_il: %0d errors", errors);
    $finish;
  end

endmodule
