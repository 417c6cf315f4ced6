// SISO array against the reference model's half-iterations, with behavioural memories around it.
module abj_turbo_siso_tb #(
    parameter int unsigned FetchLatency = 3
);

  // REFERENCE MODEL
  import "DPI-C" function int abj_model_turbo_size(input int index);
  import "DPI-C" function int abj_model_turbo_qpp_dpi(
    input  int k,
    output int f1,
    output int f2
  );
  import "DPI-C" function int abj_model_turbo_pi_dpi(
    input int k,
    input int f1,
    input int f2,
    input int i
  );
  import "DPI-C" function int abj_model_turbo_encode_dpi(
    input  int  k,
    input  int  f1,
    input  int  f2,
    input  byte bits   [ 6144],
    output byte streams[18444]
  );
  import "DPI-C" function chandle abj_model_turbo_dpi_new();
  import "DPI-C" function void abj_model_turbo_dpi_free(input chandle h);
  import "DPI-C" function int abj_model_turbo_dpi_init(
    input chandle h,
    input int     k,
    input int     f1,
    input int     f2,
    input int     ext_scale,
    input byte    in_bytes [18444]
  );
  import "DPI-C" function int abj_model_turbo_dpi_half(input chandle h);
  import "DPI-C" function int abj_model_turbo_spread(
    input  chandle h,
    output longint metric_spread,
    output longint beta_rel
  );
  import "DPI-C" function int abj_model_turbo_dpi_step(
    input  chandle h,
    input  int     siso,
    input  int     t,
    output int     position,
    output int     row,
    output int     lane,
    output int     ls,
    output int     lp,
    output int     la,
    output int     e,
    output int     le,
    output int     hard
  );
  import "DPI-C" function int abj_model_turbo_dpi_tail(
    input  chandle h,
    input  int     decoder,
    input  int     i,
    output int     sys,
    output int     par
  );

  localparam int Sisos = 8;
  localparam int unsigned MaxK = 6144;
  localparam int unsigned MaxM = MaxK / Sisos;
  localparam int unsigned Stream = MaxK + 4;
  localparam int Window = 32;
  localparam int Budget = 80;
  localparam int unsigned InBits = 20;
  localparam int unsigned NiiBits = 704;
  localparam int unsigned WbBits = abj_pkg::QFifoBits;
  localparam int unsigned Sizes = 188;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  logic                                start = 1'b0;
  logic [        9:0]                  m = '0;
  logic [        3:0]                  ext_scale = '0;
  logic                                decoder = 1'b0;
  logic                                first_run = 1'b0;
  logic [        2:0][       1:0][5:0] tail = '0;
  logic                                fetch_valid;
  logic [        9:0]                  fetch_step;
  logic                                fetch_first;
  logic                                in_valid;
  logic [  Sisos-1:0][InBits-1:0]      in_data;
  logic                                out_valid;
  logic [        9:0]                  out_step;
  logic [  Sisos-1:0][       7:0]      out_le;
  logic [  Sisos-1:0]                  out_hard;
  logic                                done;
  logic                                wb_re;
  logic [        4:0]                  wb_raddr;
  logic [ WbBits-1:0]                  wb_rdata;
  logic                                wb_we;
  logic [        4:0]                  wb_waddr;
  logic [ WbBits-1:0]                  wb_wdata;
  logic                                nii_re;
  logic [        5:0]                  nii_raddr;
  logic [NiiBits-1:0]                  nii_rdata;
  logic                                nii_we;
  logic [        5:0]                  nii_waddr;
  logic [NiiBits-1:0]                  nii_wdata;

  abj_turbo_siso #(
      .FetchLatency(FetchLatency)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .m_i          (m),
      .ext_scale_i  (ext_scale),
      .decoder_i    (decoder),
      .first_run_i  (first_run),
      .tail_i       (tail),
      .fetch_valid_o(fetch_valid),
      .fetch_step_o (fetch_step),
      .fetch_first_o(fetch_first),
      .in_valid_i   (in_valid),
      .in_i         (in_data),
      .out_valid_o  (out_valid),
      .out_step_o   (out_step),
      .out_le_o     (out_le),
      .out_hard_o   (out_hard),
      .done_o       (done),
      .wb_re_o      (wb_re),
      .wb_raddr_o   (wb_raddr),
      .wb_rdata_i   (wb_rdata),
      .wb_we_o      (wb_we),
      .wb_waddr_o   (wb_waddr),
      .wb_wdata_o   (wb_wdata),
      .nii_re_o     (nii_re),
      .nii_raddr_o  (nii_raddr),
      .nii_rdata_i  (nii_rdata),
      .nii_we_o     (nii_we),
      .nii_waddr_o  (nii_waddr),
      .nii_wdata_o  (nii_wdata)
  );

  // CHECK COUNTS
  int errors = 0;
  int steps_checked = 0;
  int halves_run = 0;
  longint cycle = 0;
  int max_write_age = 0;  // cycles from a step's fetch to its output
  int min_margin = 1 << 30;  // cycles left under the limit

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $error("FAIL %s", message);
    if (errors >= 20) begin
      $display("FAIL too many mismatches, stopping");
      $finish;
    end
  endfunction

  // WINDOW BUFFER, one read and one write port
  logic [WbBits-1:0] wb_mem[32];

  always @(posedge clk) begin
    if (wb_re) wb_rdata <= wb_mem[wb_raddr];
    if (wb_we) wb_mem[wb_waddr] <= wb_wdata;
  end

  // NII MEMORY, single port
  logic [NiiBits-1:0] nii_mem[64];

  always @(posedge clk) begin
    if (rst_n && nii_re && nii_we) fail("NII read and write in one cycle");
    if (nii_re) nii_rdata <= nii_mem[nii_raddr];
    if (nii_we) nii_mem[nii_waddr] <= nii_wdata;
  end

  // BLOCK STATE
  // Channel values and both stored extrinsic arrays by natural position.
  chandle model;
  int k_cur;
  int m_cur;
  int f1_cur;
  int f2_cur;
  int half_cur;
  int dec_cur;
  byte in_bytes[3*Stream];
  int ls_nat[MaxK];
  int lp_dec[2][MaxK];
  int le_nat[2][MaxK];
  int position[Sisos][MaxM];
  int fetch_seq[MaxM];
  int fetch_idx;
  int out_idx;
  longint fetch_cycle[MaxM];
  longint first_fetch_cycle;
  longint last_out_cycle;

  function automatic int sat(input int x, input int limit);
    return (x > limit) ? limit : (x < -limit) ? -limit : x;
  endfunction

  // FETCH RESPONDER
  // Data for a request arrives exactly FetchLatency cycles later, in SISO order.
  logic [FetchLatency-1:0] pipe_valid;
  logic [Sisos-1:0][InBits-1:0] pipe_data[FetchLatency];

  function automatic logic [Sisos-1:0][InBits-1:0] step_data(input int t);
    logic [Sisos-1:0][InBits-1:0] data;
    for (int j = 0; j < Sisos; j++) begin
      int k;
      int pos;
      int ls;
      int lp;
      int la;
      k = j * m_cur + t;
      pos = position[j][t];
      ls = ls_nat[pos];
      lp = lp_dec[dec_cur][k];
      la = le_nat[1-dec_cur][pos];
      data[j] = {6'(ls), 6'(lp), 8'(la)};
    end
    return data;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      for (int i = FetchLatency - 1; i > 0; i--) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_data[i]  <= pipe_data[i-1];
      end
      pipe_valid[0] <= fetch_valid;
      if (fetch_valid) pipe_data[0] <= step_data(int'(fetch_step));
    end
  end

  assign in_valid = pipe_valid[FetchLatency-1];
  assign in_data  = pipe_data[FetchLatency-1];

  // FETCH ORDER AND INPUT CHECK
  always @(posedge clk) begin
    if (rst_n && fetch_valid) begin
      int t;
      t = int'(fetch_step);
      if (fetch_idx >= m_cur) begin
        fail($sformatf(
             "K=%0d half %0d: fetch of step %0d after all %0d steps", k_cur, half_cur, t, m_cur));
      end else begin
        if (t != fetch_seq[fetch_idx])
          fail($sformatf(
               "K=%0d half %0d: fetch %0d is step %0d, expected %0d",
               k_cur,
               half_cur,
               fetch_idx,
               t,
               fetch_seq[fetch_idx]
               ));
        if (fetch_first != (fetch_idx == 0 || fetch_seq[fetch_idx] / Window !=
                            fetch_seq[fetch_idx-1] / Window))
          fail($sformatf(
               "K=%0d half %0d: fetch_first_o %0d at step %0d", k_cur, half_cur, fetch_first, t));
        if (fetch_idx == 0) first_fetch_cycle = cycle;
        fetch_cycle[t] = cycle;
        for (int j = 0; j < Sisos; j++) begin
          int position_m, row_m, lane_m, ls_m, lp_m, la_m, e_m, le_m, hard_m;
          void'(abj_model_turbo_dpi_step(
              model, j, t, position_m, row_m, lane_m, ls_m, lp_m, la_m, e_m, le_m, hard_m
          ));
          if (position_m != position[j][t] || ls_m != ls_nat[position_m] ||
              lp_m != lp_dec[dec_cur][j*m_cur+t] || la_m != le_nat[1-dec_cur][position_m])
            fail($sformatf(
                 "K=%0d half %0d SISO %0d step %0d: testbench inputs (%0d %0d %0d) at %0d, model (%0d %0d %0d) at %0d",
                 k_cur,
                 half_cur,
                 j,
                 t,
                 ls_nat[position[j][t]],
                 lp_dec[dec_cur][j*m_cur+t],
                 le_nat[1-dec_cur][position[j][t]],
                 position[j][t],
                 ls_m,
                 lp_m,
                 la_m,
                 position_m
                 ));
        end
      end
      fetch_idx++;
    end
  end

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      int t;
      t = int'(out_step);
      if (t != out_idx) begin
        fail($sformatf("K=%0d half %0d: output %0d is step %0d", k_cur, half_cur, out_idx, t));
      end else begin
        if (int'(cycle - fetch_cycle[t]) > max_write_age)
          max_write_age = int'(cycle - fetch_cycle[t]);
        for (int j = 0; j < Sisos; j++) begin
          int position_m, row_m, lane_m, ls_m, lp_m, la_m, e_m, le_m, hard_m;
          void'(abj_model_turbo_dpi_step(
              model, j, t, position_m, row_m, lane_m, ls_m, lp_m, la_m, e_m, le_m, hard_m
          ));
          if (int'($signed(out_le[j])) != le_m || out_hard[j] != hard_m[0])
            fail($sformatf(
                 "K=%0d f1=%0d f2=%0d half %0d SISO %0d step %0d: Le %0d hard %0d, model Le %0d hard %0d (e %0d)",
                 k_cur,
                 f1_cur,
                 f2_cur,
                 half_cur,
                 j,
                 t,
                 int'($signed(
                     out_le[j]
                 )),
                 int'(out_hard[j]),
                 le_m,
                 hard_m,
                 e_m
                 ));
          le_nat[dec_cur][position[j][t]] = int'($signed(out_le[j]));
          steps_checked++;
        end
      end
      out_idx++;
      last_out_cycle = cycle;
    end
  end

  // BLOCK AND HALF-ITERATION TASKS
  // Amplitude and noise in byte units; noise 0 with amplitude 0 gives uniform random bytes.
  task automatic new_block(input int k, input int scale, input int amplitude, input int noise);
    byte bits[6144];
    byte streams[18444];
    k_cur = k;
    m_cur = k / Sisos;
    half_cur = 0;
    if (abj_model_turbo_qpp_dpi(k, f1_cur, f2_cur) != 0) fail($sformatf("K=%0d is no LTE size", k));
    for (int i = 0; i < 6144; i++) bits[i] = byte'($urandom_range(1));
    void'(abj_model_turbo_encode_dpi(k, f1_cur, f2_cur, bits, streams));
    for (int i = 0; i < 3 * (k + 4); i++) begin
      int value;
      if (amplitude == 0) begin
        value = int'($urandom_range(255)) - 128;
      end else begin
        int sum;
        sum = 0;
        for (int n = 0; n < 4; n++) sum += int'($urandom_range(2 * noise)) - noise;
        value = (streams[i] != 0 ? -amplitude : amplitude) + sum / 2;
      end
      in_bytes[i] = byte'((value > 127) ? 127 : (value < -128) ? -128 : value);
    end
    for (int i = 3 * (k + 4); i < 3 * Stream; i++) in_bytes[i] = 0;
    if (abj_model_turbo_dpi_init(model, k, f1_cur, f2_cur, scale, in_bytes) != 0)
      fail($sformatf("model init failed for K=%0d", k));
    for (int i = 0; i < k; i++) begin
      ls_nat[i] = sat(int'(in_bytes[i]), 31);
      lp_dec[0][i] = sat(int'(in_bytes[(k+4)+i]), 31);
      lp_dec[1][i] = sat(int'(in_bytes[2*(k+4)+i]), 31);
      le_nat[0][i] = 0;
      le_nat[1][i] = 0;
    end
    ext_scale = 4'(scale);
  endtask

  // Tail pairs as 36.212 section 5.1.3.2.2 places them, checked against the model.
  function automatic logic [2:0][1:0][5:0] tail_pairs(input int dec);
    logic [2:0][1:0][5:0] pairs;
    int d[3][4];
    for (int s = 0; s < 3; s++) begin
      for (int i = 0; i < 4; i++) d[s][i] = sat(int'(in_bytes[s*(k_cur+4)+k_cur+i]), 31);
    end
    if (dec == 0) begin
      pairs[0] = {6'(d[0][0]), 6'(d[1][0])};
      pairs[1] = {6'(d[2][0]), 6'(d[0][1])};
      pairs[2] = {6'(d[1][1]), 6'(d[2][1])};
    end else begin
      pairs[0] = {6'(d[0][2]), 6'(d[1][2])};
      pairs[1] = {6'(d[2][2]), 6'(d[0][3])};
      pairs[2] = {6'(d[1][3]), 6'(d[2][3])};
    end
    for (int i = 0; i < 3; i++) begin
      int sys_m, par_m;
      void'(abj_model_turbo_dpi_tail(model, dec + 1, i, sys_m, par_m));
      if (sys_m != int'($signed(pairs[i][1])) || par_m != int'($signed(pairs[i][0])))
        fail($sformatf(
             "K=%0d decoder %0d tail %0d: testbench (%0d, %0d), model (%0d, %0d)",
             k_cur,
             dec + 1,
             i,
             int'($signed(
                 pairs[i][1]
             )),
             int'($signed(
                 pairs[i][0]
             )),
             sys_m,
             par_m
             ));
    end
    return pairs;
  endfunction

  // Runs the next half-iteration on the model and starts it on the DUT.
  task automatic begin_half(input int gap);
    int windows;
    int n;
    int got;
    half_cur++;
    dec_cur = (half_cur - 1) % 2;
    got = abj_model_turbo_dpi_half(model);
    if (got != dec_cur + 1)
      fail($sformatf("model ran decoder %0d, expected %0d", got, dec_cur + 1));

    // positions and the expected fetch order
    for (int j = 0; j < Sisos; j++) begin
      for (int t = 0; t < m_cur; t++) begin
        int k;
        k = j * m_cur + t;
        position[j][t] = (dec_cur == 0) ? k : abj_model_turbo_pi_dpi(k_cur, f1_cur, f2_cur, k);
      end
    end
    windows = (m_cur + Window - 1) / Window;
    n = 0;
    for (int w = 0; w < windows; w++) begin
      int top;
      top = (w * Window + Window - 1 < m_cur) ? w * Window + Window - 1 : m_cur - 1;
      for (int t = top; t >= w * Window; t--) fetch_seq[n++] = t;
    end
    fetch_idx = 0;
    out_idx   = 0;

    repeat (gap) @(posedge clk);
    start <= 1'b1;
    m <= 10'(m_cur);
    decoder <= dec_cur[0];
    first_run <= (half_cur <= 2);
    tail <= tail_pairs(dec_cur);
    @(posedge clk);
    start <= 1'b0;
  endtask

  // Waits for done_o and checks the counts and the cycle budget.
  task automatic finish_half();
    longint limit;
    limit = cycle + 2 * m_cur + 4 * Budget;
    while (!done) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf(
             "watchdog: K=%0d half %0d has no done_o after %0d cycles",
             k_cur,
             half_cur,
             2 * m_cur + 4 * Budget
             ));
        $finish;
      end
    end
    // The output monitor runs at the same edge as done_o.
    #0;
    if (out_idx != m_cur)
      fail($sformatf("K=%0d half %0d: %0d outputs, expected %0d", k_cur, half_cur, out_idx, m_cur));
    if (fetch_idx != m_cur)
      fail($sformatf("K=%0d half %0d: %0d fetches, expected %0d", k_cur, half_cur, fetch_idx, m_cur
           ));
    begin
      int cycles;
      cycles = int'(last_out_cycle - first_fetch_cycle) + 1;
      $display("K=%0d M=%0d half-iteration %0d (decoder %0d): %0d cycles, limit K/8 + %0d = %0d",
               k_cur, m_cur, half_cur, dec_cur + 1, cycles, Budget, m_cur + Budget);
      if (m_cur + Budget - cycles < min_margin) min_margin = m_cur + Budget - cycles;
      if (cycles > m_cur + Budget)
        fail(
            $sformatf(
            "K=%0d half %0d: %0d cycles over the limit %0d", k_cur, half_cur, cycles, m_cur + Budget
            ));
    end
    halves_run++;
  endtask

  task automatic run_half(input int gap);
    begin_half(gap);
    finish_half();
  endtask

  // Metric ranges the model reached, against the bounds of the metric widths.
  longint max_spread = 0;
  longint max_beta_rel = 0;

  task automatic run_block(input int k, input int scale, input int amplitude, input int noise,
                           input int halves, input int gap);
    longint spread;
    longint beta_rel;
    new_block(k, scale, amplitude, noise);
    for (int h = 0; h < halves; h++) run_half(gap);
    void'(abj_model_turbo_spread(model, spread, beta_rel));
    $display("K=%0d: largest metric spread %0d, largest stored beta relative to state 0 %0d", k,
             spread, beta_rel);
    if (spread > max_spread) max_spread = spread;
    if (beta_rel > max_beta_rel) max_beta_rel = beta_rel;
  endtask

  // Resets the DUT with the start state of the memories left random.
  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // COVER POINTS
  // K classes by M = K/8: 40, each step size of the LTE size table, and 6144. Inside a
  // covergroup the name start is its own method, so the port is sampled through a wire.
  wire half_start = rst_n && start;

  covergroup cg_size @(posedge clk iff half_start);
    cp_m: coverpoint m {
      bins k_40 = {5};
      bins step_8 = {[6 : 64]};
      bins step_16 = {[66 : 128]};
      bins step_32 = {[132 : 256]};
      bins step_64 = {[264 : 760]};
      bins k_6144 = {768};
    }
  endgroup

  // A metric wraps when its top two bits pass between 11 and 00 in one step.
  localparam int unsigned MetricBits = abj_pkg::TurboMetricBits;

  function automatic bit wraps(input logic [MetricBits-1:0] old_value,
                               input logic [MetricBits-1:0] new_value);
    return old_value[MetricBits-1-:2] == 2'b11 && new_value[MetricBits-1-:2] == 2'b00 ||
        old_value[MetricBits-1-:2] == 2'b00 && new_value[MetricBits-1-:2] == 2'b11;
  endfunction

  logic [Sisos-1:0] beta_wrap;
  logic [Sisos-1:0] alpha_wrap;

  for (genvar j = 0; j < Sisos; j++) begin : g_wrap
    assign beta_wrap[j] = u_dut.gen_siso[j].u_lane.beta_step_i &&
        !u_dut.gen_siso[j].u_lane.beta_load_i &&
        wraps(
        u_dut.gen_siso[j].u_lane.beta_q[0], u_dut.gen_siso[j].u_lane.beta_next[0]
    );
    assign alpha_wrap[j] = u_dut.gen_siso[j].u_lane.alpha_step_i &&
        !u_dut.gen_siso[j].u_lane.alpha_load_i &&
        wraps(
        u_dut.gen_siso[j].u_lane.alpha_q[0], u_dut.gen_siso[j].u_lane.alpha_next[0]
    );
  end

  // Widest metric vector in the DUT's recursions and largest stored beta field, against the top
  // bits of the modular compare (2^10) and of the NII field (2^9).
  localparam int unsigned NiiFieldBits = 11;

  function automatic int vector_spread(input logic [7:0][MetricBits-1:0] vector);
    int low;
    int high;
    low  = 0;
    high = 0;
    for (int s = 1; s < 8; s++) begin
      int relative;
      relative = int'($signed(MetricBits'(vector[s] - vector[0])));
      if (relative < low) low = relative;
      if (relative > high) high = relative;
    end
    return high - low;
  endfunction

  int lane_spread[Sisos];

  for (genvar j = 0; j < Sisos; j++) begin : g_spread
    always @(posedge clk) begin
      lane_spread[j] = 0;
      if (u_dut.gen_siso[j].u_lane.beta_step_i)
        lane_spread[j] = vector_spread(u_dut.gen_siso[j].u_lane.beta_q);
      if (u_dut.gen_siso[j].u_lane.alpha_step_i && vector_spread(
              u_dut.gen_siso[j].u_lane.alpha_q
          ) > lane_spread[j])
        lane_spread[j] = vector_spread(u_dut.gen_siso[j].u_lane.alpha_q);
    end
  end

  int dut_spread = 0;
  int dut_nii = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      foreach (lane_spread[j]) if (lane_spread[j] > dut_spread) dut_spread = lane_spread[j];
      if (nii_we) begin
        for (int f = 0; f < NiiBits / NiiFieldBits; f++) begin
          int value;
          value = int'($signed(nii_wdata[f*NiiFieldBits+:NiiFieldBits]));
          if (value < 0) value = -value;
          if (value > dut_nii) dut_nii = value;
        end
      end
    end
  end

  covergroup cg_wrap @(posedge clk iff rst_n);
    cp_beta: coverpoint beta_wrap != '0 {bins seen = {1};}
    cp_alpha: coverpoint alpha_wrap != '0 {bins seen = {1};}
  endgroup

  cg_size cov_size = new();
  cg_wrap cov_wrap = new();

  // TESTS
  initial begin
    string test;
    model = abj_model_turbo_dpi_new();
    if (!$value$plusargs("test=%s", test)) test = "sizes";
    for (int a = 0; a < 32; a++) begin
      for (int b = 0; b < WbBits / 32; b++) wb_mem[a][b*32+:32] = $urandom;
    end
    for (int a = 0; a < 64; a++) begin
      for (int b = 0; b < NiiBits / 32; b++) nii_mem[a][b*32+:32] = $urandom;
    end
    reset_dut();

    case (test)
      // sizes of one window (40, 48), M mod 32 = 31, 1, 2 and 30, and the largest
      "sizes": begin
        static int sizes[10] = '{40, 48, 248, 264, 272, 504, 528, 784, 1008, 6144};
        foreach (sizes[i]) run_block(sizes[i], 11, 24, 40, 6, 0);
      end
      // every M from 5 to 64, one block each
      "short": begin
        for (int k = 40; k <= 512; k += 8) run_block(k, 11, 24, 40, 4, 0);
      end
      // random sizes, scales, noise and gaps
      "random": begin
        for (int b = 0; b < 12; b++) begin
          int k;
          k = abj_model_turbo_size(int'($urandom_range(Sizes - 1)));
          run_block(k, int'($urandom_range(15)), int'($urandom_range(60)), int'($urandom_range(80)),
                    int'($urandom_range(2, 8)), int'($urandom_range(3)));
        end
      end
      // strong inputs at every scale, so the stored extrinsic saturates
      "scale": begin
        for (int s = 0; s < 16; s++) run_block(320 + 64 * s, s, 90, 8, 6, 1);
        run_block(6144, 0, 127, 0, 6, 0);
        run_block(40, 15, 127, 0, 8, 0);
      end
      // uniform random bytes, the widest metric spreads
      "noise": begin
        run_block(6144, 0, 0, 0, 6, 0);
        run_block(264, 15, 0, 0, 8, 0);
        run_block(40, 0, 0, 0, 8, 0);
      end
      // every input at +-31 and scaling off: signs of the codeword drive La to +-127, random
      // signs give the widest metric vectors
      "saturated": begin
        run_block(6144, 0, 127, 0, 8, 0);
        run_block(40, 0, 127, 0, 8, 0);
        run_block(6144, 0, 127, 255, 8, 0);
        run_block(4160, 0, 127, 255, 8, 0);
        run_block(2048, 0, 127, 255, 8, 0);
        run_block(264, 0, 127, 255, 8, 0);
      end
      // reset in the middle of a half-iteration, then a new block from random start state
      "reset": begin
        new_block(1008, 11, 24, 40);
        run_half(0);
        begin_half(0);
        repeat (60 + $urandom_range(40)) @(posedge clk);
        rst_n <= 1'b0;
        start <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
        for (int a = 0; a < 32; a++) begin
          for (int b = 0; b < WbBits / 32; b++) wb_mem[a][b*32+:32] = $urandom;
        end
        repeat (2) @(posedge clk);
        run_block(1008, 11, 24, 40, 4, 0);
        run_block(40, 7, 24, 40, 4, 0);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    abj_model_turbo_dpi_free(model);
    $display(
        "fetch latency %0d: %0d half-iterations, %0d SISO steps checked, smallest margin to K/8 + %0d of %0d cycles, largest fetch-to-output distance %0d cycles",
        FetchLatency, halves_run, steps_checked, Budget, min_margin, max_write_age);
    $display("largest metric spread %0d, largest stored beta relative to state 0 %0d", max_spread,
             max_beta_rel);
    $display("in the DUT: largest metric spread %0d, largest stored beta field %0d", dut_spread,
             dut_nii);
    if (errors == 0 && steps_checked > 0 && halves_run > 0)
      $display("PASS abj_turbo_siso_tb %s", test);
    else $display("FAIL abj_turbo_siso_tb %s: %0d errors", test, errors);
    $finish;
  end

endmodule
