module abj_model_ldpc_tb;

  localparam int unsigned MaxEdges   = 316;
  localparam int unsigned MaxBits    = 26112;
  localparam int unsigned MaxIn      = 131072;
  localparam int unsigned MaxLanding = 33792;
  localparam int unsigned MaxCrc     = 8448;
  localparam int unsigned Watchdog   = 1000;

  // DPI IMPORTS
  import "DPI-C" function int abj_model_ldpc_decode_dpi(
    input int bg,
    input int z,
    input int kprime,
    input int layers,
    input int offset,
    input int maxit,
    input int stop_syn,
    input int stop_crc,
    input int crc_type,
    input int unsigned edges[MaxEdges],
    input int num_edges,
    input shortint unsigned order[MaxEdges],
    input int order_len,
    input byte llr[MaxBits],
    output byte hard[MaxBits],
    output byte post[MaxBits],
    output int iterations,
    output int syndrome_weight,
    output int crc_ok
  );

  import "DPI-C" function int abj_model_ldpc_rate_recover_dpi(
    input int bg,
    input int z,
    input int kprime,
    input int ncb,
    input int rv,
    input int qm,
    input int e,
    input byte in_llr[MaxIn],
    output byte llr[MaxBits]
  );

  import "DPI-C" function int abj_model_ldpc_landing_dpi(
    input int bg,
    input int z,
    input byte llr[MaxBits],
    output byte rows[MaxLanding]
  );

  import "DPI-C" function int abj_model_ldpc_chunks_dpi(
    input int z,
    output int chunks,
    output int lanes,
    output int m
  );

  import "DPI-C" function int unsigned abj_model_crc_dpi(
    input int crc_type,
    input byte bits[MaxCrc],
    input int len
  );

  localparam int CrcType24B = 2;
  localparam int Sizes[14] = '{2, 7, 15, 36, 60, 104, 128, 144, 208, 240, 288, 320, 352, 384};

  // CLOCK AND WATCHDOG
  logic clk;
  int unsigned cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) $fatal(1, "watchdog expired after %0d cycles", cycles);
  end

  // VECTORS
  string case_name;
  string folder;
  string prefix;
  int bg, z, kprime, ncb, rv, qm, e, layers, offset, maxit, stop_syn, stop_crc, num_edges;
  int exp_iterations, exp_weight, exp_crc_ok;
  int errors = 0;

  int unsigned edges[MaxEdges];
  shortint unsigned order[MaxEdges];
  byte in_llr[MaxIn];
  byte exp_llr[MaxBits];
  byte exp_hard[MaxBits];
  byte exp_post[MaxBits];
  byte exp_landing[MaxLanding];
  byte llr[MaxBits];
  byte hard[MaxBits];
  byte post[MaxBits];
  byte landing[MaxLanding];
  byte crc_bits[MaxCrc];

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic void read_result(input string path);
    int fd;
    int count;
    string key[3];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    count = $fscanf(fd, "%s %d\n", key[0], exp_iterations);
    count += $fscanf(fd, "%s %d\n", key[1], exp_weight);
    count += $fscanf(fd, "%s %d\n", key[2], exp_crc_ok);
    if (count != 6 || key[0] != "iterations" || key[1] != "syndrome_weight" || key[2] != "crc_ok")
      $fatal(1, "cannot parse %s", path);
    $fclose(fd);
  endfunction

  function automatic void read_params(input string path);
    int fd;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    count = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d", bg, z, kprime, ncb, rv, qm,
                    e, layers, offset, maxit, stop_syn, stop_crc, num_edges);
    if (count != 13) $fatal(1, "cannot parse %s", path);
    $fclose(fd);
  endfunction

  // Lane layout rule, derived apart from the model
  function automatic void expected_chunks(input int size, output int chunks, output int lanes,
                                          output int m);
    int step;
    chunks = (size + 127) / 128;
    if (size == 320 || size == 352) chunks = 4;
    lanes = size / chunks;
    step  = lanes;
    while (step % 8 != 0) step += lanes;
    m = (128 / step) * step;
  endfunction

  // TEST
  initial begin
    int bits;
    int status;
    int iterations, weight, crc_ok;
    int rows;
    int chunks, lanes, m, exp_chunks, exp_lanes, exp_m;
    int unsigned remainder;

    foreach (order[i]) order[i] = '0;
    if (!$value$plusargs("case=%s", case_name)) case_name = "cb_bg2_z120_ncb";
    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "no +vectors= folder for %s", case_name);
    prefix = {folder, "/", case_name};
    read_params({prefix, ".params"});
    read_result({prefix, ".result"});
    bits = (bg == 1 ? 68 : 52) * z;
    $readmemh({prefix, ".edges"}, edges, 0, num_edges - 1);
    $readmemh({prefix, ".in"}, in_llr, 0, e - 1);
    $readmemh({prefix, ".llr"}, exp_llr, 0, bits - 1);
    $readmemh({prefix, ".hard"}, exp_hard, 0, bits - 1);
    $readmemh({prefix, ".post"}, exp_post, 0, bits - 1);

    // Lane layout
    foreach (Sizes[i]) begin
      status = abj_model_ldpc_chunks_dpi(Sizes[i], chunks, lanes, m);
      expected_chunks(Sizes[i], exp_chunks, exp_lanes, exp_m);
      check(status == 0 && chunks == exp_chunks && lanes == exp_lanes && m == exp_m,
            $sformatf("Z %0d: C %0d L %0d M %0d, expected %0d %0d %0d", Sizes[i], chunks, lanes,
                      m, exp_chunks, exp_lanes, exp_m));
    end

    // Rate recovery
    status = abj_model_ldpc_rate_recover_dpi(bg, z, kprime, ncb, rv, qm, e, in_llr, llr);
    check(status == 0, $sformatf("rate recovery status %0d", status));
    for (int n = 0; n < bits; n++) begin
      check(llr[n] == exp_llr[n], $sformatf("LLR %0d: %0d, expected %0d", n, llr[n], exp_llr[n]));
    end

    // Landing image
    rows = abj_model_ldpc_landing_dpi(bg, z, llr, landing);
    check(rows > 0, $sformatf("landing image status %0d", rows));
    $readmemh({prefix, ".landing"}, exp_landing, 0, rows * 128 - 1);
    for (int i = 0; i < rows * 128; i++) begin
      check(landing[i] == exp_landing[i], $sformatf("landing row %0d lane %0d", i / 128, i % 128));
    end

    // Decode
    status = abj_model_ldpc_decode_dpi(bg, z, kprime, layers, offset, maxit, stop_syn, stop_crc,
                                       CrcType24B, edges, num_edges, order, 0, llr, hard, post,
                                       iterations, weight, crc_ok);
    check(status == 0, $sformatf("decode status %0d", status));
    check(iterations == exp_iterations && weight == exp_weight && crc_ok == exp_crc_ok,
          $sformatf("decode: iterations %0d weight %0d crc %0d, expected %0d %0d %0d", iterations,
                    weight, crc_ok, exp_iterations, exp_weight, exp_crc_ok));
    for (int n = 0; n < bits; n++) begin
      check(hard[n] == exp_hard[n] && post[n] == exp_post[n], $sformatf("decoded bit %0d", n));
    end

    // CRC of the decoded block
    for (int n = 0; n < kprime; n++) crc_bits[n] = hard[n];
    remainder = abj_model_crc_dpi(CrcType24B, crc_bits, kprime);
    check((remainder == 0) == (exp_crc_ok != 0), $sformatf("CRC remainder %06h", remainder));

    repeat (2) @(posedge clk);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS model_ldpc_dpi %s", case_name);
    $finish;
  end

endmodule
