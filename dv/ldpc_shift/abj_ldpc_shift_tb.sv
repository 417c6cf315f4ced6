// Exhaustive check of the row rotator over every M, q and NR lane count.
module abj_ldpc_shift_tb;

  localparam int unsigned Lanes = 128;
  localparam int unsigned Bits = 8;
  localparam int unsigned GapUnit = 8;
  localparam int unsigned MaxCycles = 100_000;
  localparam int unsigned LiftBases[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
  localparam int unsigned MaxLift = 384;

  typedef logic [Lanes-1:0][Bits-1:0] row_t;

  logic              clk = 1'b0;
  row_t              data;
  row_t              result;
  logic        [6:0] q;
  logic        [2:0] m;

  int unsigned       cycles = 0;
  int unsigned       checks = 0;
  int unsigned       errors = 0;
  int unsigned       lanes_of_m [int unsigned][$];  // NR lane counts L per M

  abj_ldpc_shift dut (
      .data_i(data),
      .q_i   (q),
      .m_i   (m),
      .data_o(result)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: no result after %0d cycles", MaxCycles);
  end

  // LANE LAYOUT FROM THE LIFTING SIZE
  function automatic int unsigned gcd(int unsigned a, int unsigned b);
    while (b != 0) begin
      int unsigned t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function automatic int unsigned chunks_of(int unsigned z);
    if (z == 320 || z == 352) return 4;
    return (z + Lanes - 1) / Lanes;
  endfunction

  function automatic int unsigned active_of(int unsigned l);
    int unsigned period = l * GapUnit / gcd(l, GapUnit);
    return (Lanes / period) * period;
  endfunction

  task automatic collect_sizes();
    int unsigned sizes = 0;
    foreach (LiftBases[b]) begin
      for (int unsigned z = LiftBases[b]; z <= MaxLift; z *= 2) begin
        int unsigned c = chunks_of(z);
        int unsigned l = z / c;
        int unsigned mm = active_of(l);
        int unsigned known[$];
        if (z % c != 0) $error("Z = %0d is not a multiple of C = %0d", z, c);
        if (mm < 72 || mm > Lanes || mm % GapUnit != 0) $error("Z = %0d gives M = %0d", z, mm);
        if (lanes_of_m.exists(mm)) known = lanes_of_m[mm];
        if (!(l inside {known})) begin
          known.push_back(l);
          lanes_of_m[mm] = known;
        end
        sizes++;
      end
    end
    if (sizes != 51) $error("%0d lifting sizes instead of 51", sizes);
  endtask

  // ONE ROTATION
  task automatic check(int unsigned mm, int unsigned shift, int unsigned period);
    q = 7'(shift);
    @(posedge clk);
    for (int unsigned i = 0; i < mm; i++) begin
      logic [Bits-1:0] expected;
      expected = data[(i+shift)%mm];
      checks++;
      if (result[i] !== expected) begin
        errors++;
        $error("M = %0d L = %0d q = %0d lane %0d: got %02h, expected %02h", mm, period, shift, i,
               result[i], expected);
      end
      if (period != 0 && result[i] !== result[i%period]) begin
        errors++;
        $error("M = %0d L = %0d q = %0d lane %0d: row lost its period", mm, period, shift, i);
      end
    end
  endtask

  task automatic fill_random();
    for (int unsigned i = 0; i < Lanes; i++) data[i] = Bits'($urandom());
  endtask

  // Lanes at and above M carry random values, which must never reach a lane below M.
  task automatic fill_periodic(int unsigned mm, int unsigned period);
    fill_random();
    for (int unsigned i = period; i < mm; i++) data[i] = data[i%period];
  endtask

  // SWEEP
  initial begin
    int unsigned rows;
    rows = 0;
    data = '0;
    q = '0;
    m = '0;
    collect_sizes();

    for (int unsigned code = 0; code < 8; code++) begin
      int unsigned mm;
      int unsigned periods[$];
      mm = Lanes - GapUnit * code;
      m  = 3'(code);
      if (lanes_of_m.exists(mm)) periods = lanes_of_m[mm];
      else $error("no NR lifting size has M = %0d", mm);

      fill_random();
      rows++;
      for (int unsigned shift = 0; shift < mm; shift++) check(mm, shift, 0);

      foreach (periods[k]) begin
        fill_periodic(mm, periods[k]);
        rows++;
        for (int unsigned shift = 0; shift < mm; shift++) check(mm, shift, periods[k]);
      end
    end

    if (checks == 0) $fatal(1, "no lane was checked");
    if (errors != 0) $fatal(1, "%0d mismatches in %0d lane checks", errors, checks);
    $display("%0d rows, %0d lane checks", rows, checks);
    $display("PASS ldpc_shift_all");
    $finish;
  end

endmodule
