// Core-level testbench of the LDPC decoder against the C reference model.
module abj_ldpc_core_tb;

  import "DPI-C" function void ldpc_core_set_edge(
    input int index,
    input int word
  );
  import "DPI-C" function void ldpc_core_set_order(
    input int index,
    input int edge_index
  );
  import "DPI-C" function void ldpc_core_set_llr(
    input int bit_index,
    input int value
  );
  import "DPI-C" function int ldpc_core_decode(
    input  int bg,
    input  int z,
    input  int kprime,
    input  int layers,
    input  int offset,
    input  int maxit,
    input  int stop_syn,
    input  int stop_crc,
    input  int crc_type,
    input  int num_edges,
    input  int order_len,
    output int iterations,
    output int syndrome_weight,
    output int crc_ok
  );
  import "DPI-C" function int ldpc_core_hard(input int bit_index);
  import "DPI-C" function void ldpc_core_set_crc_bit(
    input int index,
    input int value
  );
  import "DPI-C" function int ldpc_core_crc(
    input int crc_type,
    input int len
  );

  localparam int unsigned Lanes = 128;
  localparam int unsigned MaxBits = 26112;
  localparam int unsigned MaxBlocks = 8;
  localparam int unsigned BlockWatchdog = 200000;
  localparam int ModelOrderError = -2;
  localparam int Crc24B = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // Reset falls at time 0, so the asynchronous resets act before the first clock edge.
  initial rst_n = 1'b0;

  // DUT
  logic             job_start = 1'b0;
  logic             bg2 = 1'b0;
  logic [      8:0] z = '0;
  logic [      7:0] layers = '0;
  logic             order_en = 1'b0;
  logic             tbl_valid = 1'b0;
  logic             tbl_ready;
  logic [     31:0] tbl_data = '0;
  logic             tbl_last = 1'b0;
  logic             job_busy;
  logic             job_done;
  logic             job_error;
  logic [      2:0] chunks;
  logic [      6:0] lanes;
  logic             land_empty;
  logic             land_we = 1'b0;
  logic [      8:0] land_addr = '0;
  logic [    767:0] land_wdata = '0;
  logic             land_commit = 1'b0;
  logic             cb_start = 1'b0;
  logic [      6:0] cb_landed = '0;
  logic [      1:0] cb_offset = '0;
  logic [      4:0] cb_maxit = '0;
  logic             cb_stop_syn = 1'b0;
  logic             cb_stop_crc = 1'b0;
  logic             cb_busy;
  logic             cb_done;
  logic [      4:0] cb_iterations;
  logic [     15:0] cb_weight;
  logic [     31:0] decode_cycles;
  logic [     31:0] edge_cycles;
  logic [     31:0] hazard_stalls;
  logic [     31:0] bank_stalls;
  logic             crc_req;
  logic             crc_done = 1'b0;
  logic             crc_pass = 1'b0;
  logic             out_ready;
  logic             out_valid = 1'b0;
  logic [      6:0] out_col = '0;
  logic [      1:0] out_chunk = '0;
  logic             out_hard_valid;
  logic [Lanes-1:0] out_hard;
  logic             land_re = 1'b0;
  logic             land_four = 1'b0;
  logic [      8:0] land_raddr = '0;
  logic [    767:0] land_rdata;

  localparam int unsigned PoolMacros = abj_pkg::PoolMacros;
  localparam int unsigned LandMacros = abj_pkg::LandMacros;
  localparam int unsigned PoolWords = 128;
  localparam int unsigned LandWords = 256;
  localparam int unsigned QfWords = abj_pkg::QFifoWords;
  localparam int unsigned QfBits = abj_pkg::QFifoBits;

  logic                                       turbo_sel = 1'b0;
  abj_pkg::macro_req_t [PoolMacros-1:0]       turbo_pool_req = '0;
  logic                [PoolMacros-1:0][63:0] turbo_pool_rdata;
  abj_pkg::macro_req_t [LandMacros-1:0]       turbo_land_req = '0;
  logic                [LandMacros-1:0][63:0] turbo_land_rdata;
  abj_pkg::qfifo_req_t                        turbo_qf_req = '0;
  logic                [    QfBits-1:0]       turbo_qf_rdata;

  abj_ldpc_core u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_start_i       (job_start),
      .bg2_i             (bg2),
      .z_i               (z),
      .layers_i          (layers),
      .order_i           (order_en),
      .tbl_valid_i       (tbl_valid),
      .tbl_ready_o       (tbl_ready),
      .tbl_data_i        (tbl_data),
      .tbl_last_i        (tbl_last),
      .job_busy_o        (job_busy),
      .job_done_o        (job_done),
      .job_error_o       (job_error),
      .chunks_o          (chunks),
      .lanes_o           (lanes),
      .land_empty_o      (land_empty),
      .land_we_i         (land_we),
      .land_addr_i       (land_addr),
      .land_wdata_i      (land_wdata),
      .land_commit_i     (land_commit),
      .land_re_i         (land_re),
      .land_raddr_i      (land_raddr),
      .land_rdata_o      (land_rdata),
      .land_four_i       (land_four),
      .cb_start_i        (cb_start),
      .cb_landed_i       (cb_landed),
      .cb_offset_i       (cb_offset),
      .cb_maxit_i        (cb_maxit),
      .cb_stop_syn_i     (cb_stop_syn),
      .cb_stop_crc_i     (cb_stop_crc),
      .cb_flush_i        (1'b0),
      .cb_busy_o         (cb_busy),
      .cb_done_o         (cb_done),
      .cb_iterations_o   (cb_iterations),
      .cb_weight_o       (cb_weight),
      .cb_decode_cycles_o(decode_cycles),
      .cb_edge_cycles_o  (edge_cycles),
      .cb_hazard_stalls_o(hazard_stalls),
      .cb_bank_stalls_o  (bank_stalls),
      .crc_req_o         (crc_req),
      .crc_done_i        (crc_done),
      .crc_pass_i        (crc_pass),
      .out_ready_o       (out_ready),
      .out_valid_i       (out_valid),
      .out_col_i         (out_col),
      .out_chunk_i       (out_chunk),
      .out_valid_o       (out_hard_valid),
      .out_hard_o        (out_hard),
      .turbo_sel_i       (turbo_sel),
      .turbo_pool_req_i  (turbo_pool_req),
      .turbo_pool_rdata_o(turbo_pool_rdata),
      .turbo_land_req_i  (turbo_land_req),
      .turbo_land_rdata_o(turbo_land_rdata),
      .turbo_qf_req_i    (turbo_qf_req),
      .turbo_qf_rdata_o  (turbo_qf_rdata)
  );

  // WATCHDOG
  int unsigned block_cycles = 0;

  always @(posedge clk) begin
    block_cycles <= block_cycles + 1;
    if (block_cycles > BlockWatchdog) begin
      $fatal(1, "watchdog: code block not finished after %0d cycles", BlockWatchdog);
    end
  end

  int errors = 0;

  // CASE DATA
  typedef struct {
    int bg;
    int z;
    int layers;
    int maxit;
    int stop_syn;
    int stop_crc;
    int offset;
    int num_edges;
    int order_len;
    int kprime;
    int new_job;
    int error;
    int reset_after;
    int reset_word;
    int overlap;
    int override;
    int landed;
  } block_t;

  string                   test_name;
  string                   dir;
  int                      num_blocks;
  block_t                  blocks     [MaxBlocks];
  int unsigned             edges      [MaxBlocks] [    316];
  shortint unsigned        order      [MaxBlocks] [    316];
  byte                     llr        [MaxBlocks] [MaxBits];
  logic             [ 7:0] llr_mem    [  MaxBits];
  logic             [31:0] edge_mem   [      316];
  logic             [15:0] order_mem  [      316];

  function automatic int columns_of(input int bg);
    return (bg == 1) ? 68 : 52;
  endfunction

  task automatic load_case();
    int fd;
    int rc;
    fd = $fopen({dir, "/params.txt"}, "r");
    if (fd == 0) $fatal(1, "no params.txt in %s", dir);
    if ($fscanf(fd, "%d", num_blocks) != 1 || num_blocks < 1 || num_blocks > MaxBlocks) begin
      $fatal(1, "params.txt of %s has no valid block count", test_name);
    end
    for (int b = 0; b < num_blocks; b++) begin
      block_t p;
      rc = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          p.bg,
          p.z,
          p.layers,
          p.maxit,
          p.stop_syn,
          p.stop_crc,
          p.offset,
          p.num_edges,
          p.order_len,
          p.kprime,
          p.new_job,
          p.error,
          p.reset_after,
          p.reset_word,
          p.overlap,
          p.override,
          p.landed
      );
      if (rc != 17) $fatal(1, "params.txt of %s is malformed at block %0d", test_name, b);
      blocks[b] = p;
      $readmemh($sformatf("%s/edges%0d.hex", dir, b), edge_mem, 0, p.num_edges - 1);
      $readmemh($sformatf("%s/order%0d.hex", dir, b), order_mem, 0,
                (p.order_len == 0) ? 0 : p.order_len - 1);
      $readmemh($sformatf("%s/llr%0d.hex", dir, b), llr_mem, 0, columns_of(p.bg) * p.z - 1);
      for (int i = 0; i < 316; i++) begin
        edges[b][i] = (i < p.num_edges) ? edge_mem[i] : 0;
        order[b][i] = (i < p.order_len) ? order_mem[i] : 0;
      end
      for (int i = 0; i < MaxBits; i++) begin
        llr[b][i] = (i < columns_of(p.bg) * p.z) ? llr_mem[i] : 0;
      end
    end
    $fclose(fd);
  endtask

  // LANE LAYOUT
  function automatic void layout(input int z_value, output int c, output int l, output int m);
    int period;
    c = (z_value == 320 || z_value == 352) ? 4 : (z_value + 127) / 128;
    l = z_value / c;
    period = l;
    while (period % 8 != 0) period += l;
    m = (128 / period) * period;
  endfunction

  // STIMULUS
  // Stimulus changes and samples at the falling edge, away from the DUT's rising edge.
  task automatic send_word(input logic [31:0] word, input logic last);
    logic taken;
    tbl_valid = 1'b1;
    tbl_data  = word;
    tbl_last  = last;
    do begin
      taken = tbl_ready;
      @(negedge clk);
    end while (!taken);
    tbl_valid = 1'b0;
    tbl_last  = 1'b0;
  endtask

  task automatic setup_job(input int b, output logic error);
    job_start = 1'b1;
    bg2       = blocks[b].bg == 2;
    z         = 9'(blocks[b].z);
    layers    = 8'(blocks[b].layers);
    order_en  = blocks[b].order_len != 0;
    @(negedge clk);
    job_start = 1'b0;
    while (!tbl_ready) @(negedge clk);
    for (int i = 0; i < blocks[b].order_len; i++) begin
      send_word(32'(order[b][i]), i == blocks[b].order_len - 1);
    end
    for (int i = 0; i < blocks[b].num_edges; i++) send_word(edges[b][i], 1'b0);
    while (!job_done) @(negedge clk);
    error = job_error;
  endtask

  // Landing rows follow the lane layout: lane i < M holds element (i mod L) * C + chunk.
  // A block with the override flag lands every row as the loader's read-modify-write does,
  // low half first, and reads all rows back before the commit.
  function automatic int core_columns_of(input int bg);
    return (bg == 1) ? 26 : 14;
  endfunction

  function automatic int landed_end(input int b);
    return (blocks[b].landed != 0) ? blocks[b].landed + 2 : columns_of(blocks[b].bg);
  endfunction

  task automatic fill_landing(input int b);
    int c, l, m;
    int rows;
    logic [767:0] expected[272];
    logic [8:0] exp_addr[272];
    layout(blocks[b].z, c, l, m);
    rows = 0;
    while (!land_empty) @(negedge clk);
    for (int col = 2; col < landed_end(b); col++) begin
      for (int chunk = 0; chunk < c; chunk++) begin
        logic [767:0] row;
        row = '0;
        for (int i = 0; i < m; i++) row[6*i+:6] = 6'(llr[b][col*blocks[b].z+(i%l)*c+chunk]);
        land_four = c == 4;
        land_addr = 9'((col - 2) * c + chunk);
        expected[rows] = row;
        exp_addr[rows] = land_addr;
        rows++;
        if (blocks[b].override != 0) begin
          land_we    = 1'b1;
          land_wdata = {384'(0), row[383:0]};
          @(negedge clk);
          land_we    = 1'b0;
          land_re    = 1'b1;
          land_raddr = land_addr;
          @(negedge clk);
          land_re = 1'b0;
          if (land_rdata !== {384'(0), row[383:0]}) begin
            $error("landing row %0d: read-back of the low half differs", land_addr);
            errors++;
          end
          row[383:0] = land_rdata[383:0];
        end
        land_we    = 1'b1;
        land_wdata = row;
        @(negedge clk);
      end
    end
    land_we = 1'b0;
    if (blocks[b].override != 0) begin
      for (int r = 0; r < rows; r++) begin
        land_re    = 1'b1;
        land_raddr = exp_addr[r];
        @(negedge clk);
        if (land_rdata !== expected[r]) begin
          $error("landing row %0d: read-back differs", exp_addr[r]);
          errors++;
        end
      end
      land_re = 1'b0;
      $display("%s block %0d: %0d landing rows read back", test_name, b, rows);
    end
    land_four   = 1'b0;
    land_commit = 1'b1;
    @(negedge clk);
    land_commit = 1'b0;
  endtask

  // TURBO OVERRIDE
  // Fills every pool and landing macro and the Q FIFO through the override ports, then mixes
  // random reads and writes and checks each read one cycle later against a copy.
  localparam int unsigned TurboMixCycles = 600;

  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [QfBits-1:0] random_entry();
    logic [QfBits-1:0] entry;
    for (int i = 0; i < QfBits / 32; i++) entry[32*i+:32] = $urandom();
    return entry;
  endfunction

  logic [63:0] pool_copy[PoolMacros][PoolWords];
  logic [63:0] land_copy[LandMacros][LandWords];
  logic [QfBits-1:0] qf_copy[QfWords];

  task automatic turbo_exercise(input int b);
    int reads = 0;
    int fill = LandWords;
    turbo_sel = 1'b1;
    for (int cycle = 0; cycle < fill + TurboMixCycles; cycle++) begin
      for (int k = 0; k < PoolMacros; k++) begin
        abj_pkg::macro_req_t request;
        request.wdata = random_word();
        if (cycle < fill) begin
          request.en   = cycle < PoolWords;
          request.we   = 1'b1;
          request.addr = 8'(cycle % PoolWords);
        end else begin
          request.en   = $urandom_range(3) != 0;
          request.we   = $urandom_range(1) != 0;
          request.addr = 8'($urandom_range(PoolWords - 1));
        end
        turbo_pool_req[k] = request;
      end
      for (int k = 0; k < LandMacros; k++) begin
        abj_pkg::macro_req_t request;
        request.wdata = random_word();
        if (cycle < fill) begin
          request.en   = 1'b1;
          request.we   = 1'b1;
          request.addr = 8'(cycle);
        end else begin
          request.en   = $urandom_range(3) != 0;
          request.we   = $urandom_range(1) != 0;
          request.addr = 8'($urandom_range(LandWords - 1));
        end
        turbo_land_req[k] = request;
      end
      turbo_qf_req.wdata = random_entry();
      if (cycle < fill) begin
        turbo_qf_req.re    = 1'b0;
        turbo_qf_req.we    = cycle < QfWords;
        turbo_qf_req.waddr = 5'(cycle % QfWords);
      end else begin
        // The register file returns X for a read of the word written in the same cycle.
        turbo_qf_req.re    = $urandom_range(3) != 0;
        turbo_qf_req.raddr = 5'($urandom_range(QfWords - 1));
        turbo_qf_req.we    = $urandom_range(1) != 0;
        turbo_qf_req.waddr = turbo_qf_req.raddr + 5'($urandom_range(1, QfWords - 1));
      end

      @(negedge clk);

      for (int k = 0; k < PoolMacros; k++) begin
        abj_pkg::macro_req_t request = turbo_pool_req[k];
        if (request.en && !request.we) begin
          reads++;
          if (turbo_pool_rdata[k] !== pool_copy[k][request.addr[6:0]]) begin
            $error("pool macro %0d word %0d: read %h, written %h", k, request.addr,
                   turbo_pool_rdata[k], pool_copy[k][request.addr[6:0]]);
            errors++;
          end
        end
        if (request.en && request.we) pool_copy[k][request.addr[6:0]] = request.wdata;
      end
      for (int k = 0; k < LandMacros; k++) begin
        abj_pkg::macro_req_t request = turbo_land_req[k];
        if (request.en && !request.we) begin
          reads++;
          if (turbo_land_rdata[k] !== land_copy[k][request.addr]) begin
            $error("landing macro %0d word %0d: read %h, written %h", k, request.addr,
                   turbo_land_rdata[k], land_copy[k][request.addr]);
            errors++;
          end
        end
        if (request.en && request.we) land_copy[k][request.addr] = request.wdata;
      end
      if (turbo_qf_req.re) begin
        reads++;
        if (turbo_qf_rdata !== qf_copy[turbo_qf_req.raddr]) begin
          $error("Q FIFO word %0d: read differs from the word written", turbo_qf_req.raddr);
          errors++;
        end
      end
      if (turbo_qf_req.we) qf_copy[turbo_qf_req.waddr] = turbo_qf_req.wdata;
    end

    // The LDPC side must ignore the override requests once it owns the macros again, so they
    // stay active with random writes through the next decode.
    turbo_sel = 1'b0;
    for (int k = 0; k < PoolMacros; k++)
      turbo_pool_req[k] = '{1'b1, 1'b1, 8'($urandom()), random_word()};
    for (int k = 0; k < LandMacros; k++)
      turbo_land_req[k] = '{1'b1, 1'b1, 8'($urandom()), random_word()};
    turbo_qf_req = '{1'b1, 5'd3, 1'b1, 5'd3, random_entry()};
    $display("%s block %0d: %0d override reads checked", test_name, b, reads);
    if (reads < PoolMacros * TurboMixCycles / 3) begin
      $error("block %0d: only %0d override reads", b, reads);
      errors++;
    end
  endtask

  // An overlapped block must finish its job setup and landing while the block before it still
  // decodes, or the test would not show the overlap.
  task automatic prepare(input int b);
    logic error;
    if (blocks[b].override != 0) turbo_exercise(b);
    if (blocks[b].new_job != 0) begin
      setup_job(b, error);
      if (error) $fatal(1, "block %0d: edge list rejected", b);
    end
    fill_landing(b);
    if (blocks[b].overlap != 0) begin
      $display("%s block %0d: setup and landing done with the decoder busy %0b", test_name, b,
               cb_busy);
      if (!cb_busy) begin
        $error("block %0d: setup and landing did not overlap the previous decode", b);
        errors++;
      end
    end
  endtask

  // OUTPUT PASS
  // Reads the hard decisions of columns [0, cols) into hard, bit n of the code block at n.
  task automatic read_hard(input int b, input int cols, output byte hard[MaxBits]);
    int c, l, m;
    layout(blocks[b].z, c, l, m);
    for (int col = 0; col < cols; col++) begin
      for (int chunk = 0; chunk < c; chunk++) begin
        while (!out_ready) @(negedge clk);
        out_valid = 1'b1;
        out_col   = 7'(col);
        out_chunk = 2'(chunk);
        @(negedge clk);
        out_valid = 1'b0;
        while (!out_hard_valid) @(negedge clk);
        for (int i = 0; i < l; i++) hard[col*blocks[b].z+i*c+chunk] = byte'(out_hard[i]);
      end
    end
  endtask

  // CRC RESPONDER
  // Answers each CRC request with CRC24B over the first K' hard decisions, after a full
  // output pass, as the code-block control does.
  int current_block = 0;
  int crc_requests = 0;
  int last_crc_pass = 0;

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && crc_req && !crc_done) begin
        byte hard[MaxBits];
        int  b;
        b = current_block;
        read_hard(b, blocks[b].kprime / blocks[b].z, hard);
        for (int i = 0; i < blocks[b].kprime; i++) ldpc_core_set_crc_bit(i, 32'(hard[i]));
        last_crc_pass = 32'(ldpc_core_crc(Crc24B, blocks[b].kprime) == 0);
        crc_requests++;
        crc_done = 1'b1;
        crc_pass = last_crc_pass != 0;
        @(negedge clk);
        crc_done = 1'b0;
        crc_pass = 1'b0;
      end
    end
  end

  // CHECKS

  task automatic check_block(input int b, input int model_iterations, input int model_weight,
                             input int model_crc, input byte exp_hard[MaxBits]);
    byte hard[MaxBits];
    int cols;
    int mismatches;
    real utilization;

    $display("%s block %0d: iterations %0d (model %0d), syndrome weight %0d (model %0d)",
             test_name, b, cb_iterations, model_iterations, cb_weight, model_weight);
    if (32'(cb_iterations) != model_iterations) begin
      $error("block %0d: iterations %0d, model %0d", b, cb_iterations, model_iterations);
      errors++;
    end
    if (32'(cb_weight) != model_weight) begin
      $error("block %0d: syndrome weight %0d, model %0d", b, cb_weight, model_weight);
      errors++;
    end

    if (blocks[b].stop_crc != 0) begin
      $display("%s block %0d: %0d CRC requests, last CRC %0d (model %0d)", test_name, b,
               crc_requests, last_crc_pass, model_crc);
      if (last_crc_pass != model_crc) begin
        $error("block %0d: last CRC answer %0d, model CRC %0d", b, last_crc_pass, model_crc);
        errors++;
      end
      // A syndrome stop ends the decode without asking for the CRC of that iteration.
      if (!(crc_requests == model_iterations ||
            (crc_requests == model_iterations - 1 && blocks[b].stop_syn != 0 &&
             model_weight == 0))) begin
        $error("block %0d: %0d CRC requests in %0d iterations", b, crc_requests, model_iterations);
        errors++;
      end
    end

    cols = columns_of(blocks[b].bg);
    read_hard(b, cols, hard);
    mismatches = 0;
    for (int n = 0; n < cols * blocks[b].z; n++) begin
      if (hard[n] !== exp_hard[n]) begin
        if (mismatches < 10) begin
          $error("block %0d: hard decision of bit %0d (column %0d): %0d, model %0d", b, n,
                 n / blocks[b].z, hard[n], exp_hard[n]);
        end
        mismatches++;
      end
    end
    errors += mismatches;

    utilization = 100.0 * edge_cycles / decode_cycles;
    $display("%s block %0d: decode %0d cycles, edge %0d, hazard stalls %0d, bank stalls %0d",
             test_name, b, decode_cycles, edge_cycles, hazard_stalls, bank_stalls);
    $display("%s block %0d: utilization %0.1f%% of decode cycles (target 85%%)", test_name, b,
             utilization);
  endtask

  task automatic pulse_reset();
    rst_n       = 1'b0;
    job_start   = 1'b0;
    tbl_valid   = 1'b0;
    land_we     = 1'b0;
    land_re     = 1'b0;
    land_four   = 1'b0;
    land_commit = 1'b0;
    cb_start    = 1'b0;
    turbo_sel   = 1'b0;
    out_valid   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (cb_busy || job_busy || !land_empty) begin
      $error("state left over after reset: busy %0b, job busy %0b, landing empty %0b", cb_busy,
             job_busy, land_empty);
      errors++;
    end
  endtask

  // Resets the core while it takes a code-table word, with the landing buffer full.
  task automatic interrupted_setup(input int b);
    fill_landing(b);
    job_start = 1'b1;
    bg2       = blocks[b].bg == 2;
    z         = 9'(blocks[b].z);
    layers    = 8'(blocks[b].layers);
    order_en  = 1'b0;
    @(negedge clk);
    job_start = 1'b0;
    for (int i = 0; i < blocks[b].reset_word; i++) send_word(edges[b][i], 1'b0);
    tbl_valid = 1'b1;
    tbl_data  = edges[b][blocks[b].reset_word];
    $display("%s block %0d: reset at code-table word %0d", test_name, b, blocks[b].reset_word);
    pulse_reset();
  endtask

  // COVER POINTS
  typedef enum int {
    ZBelow128,
    ZOther,
    ZMultiple128,
    ZFourChunks
  } z_class_e;

  typedef enum int {
    StopSyndrome,
    StopCrc,
    StopMaxit
  } stop_e;

  function automatic z_class_e z_class(input int z_value);
    if (z_value == 320 || z_value == 352) return ZFourChunks;
    if (z_value % 128 == 0) return ZMultiple128;
    if (z_value < 128) return ZBelow128;
    return ZOther;
  endfunction

  covergroup cg_shift with function sample (int shift, int z_value);
    cp_zero: coverpoint shift == 0 {bins hit = {1};}
    cp_last: coverpoint shift == z_value - 1 {bins hit = {1};}
  endgroup

  covergroup cg_block with function sample (
      int bg, z_class_e size, stop_e reason, bit hazard, bit bank
  );
    cp_bg: coverpoint bg {bins bg1 = {1}; bins bg2 = {2};}
    cp_size: coverpoint size {
      bins below_128 = {ZBelow128};
      bins other = {ZOther};
      bins multiple_128 = {ZMultiple128};
      bins four_chunks = {ZFourChunks};
    }
    cp_stop: coverpoint reason {
      bins syndrome = {StopSyndrome}; bins crc = {StopCrc}; bins maxit = {StopMaxit};
    }
    cp_hazard_stall: coverpoint hazard {bins seen = {1};}
    cp_bank_stall: coverpoint bank {bins seen = {1};}
    x_bg_size: cross cp_bg, cp_size;
  endgroup

  cg_shift cov_shift = new();
  cg_block cov_block = new();

  // The intake reduces each code-table shift V to V mod Z.
  always @(posedge clk) begin
    if (u_dut.u_intake.take) cov_shift.sample(int'(tbl_data[15:0]) % int'(z), int'(z));
  end

  always @(negedge clk) begin
    if (rst_n && cb_done) begin
      block_t p;
      stop_e  reason;
      p = blocks[current_block];
      if (p.stop_syn != 0 && cb_weight == 0) reason = StopSyndrome;
      else if (p.stop_crc != 0 && last_crc_pass != 0) reason = StopCrc;
      else reason = StopMaxit;
      cov_block.sample(p.bg, z_class(p.z), reason, hazard_stalls != 0, bank_stalls != 0);
    end
  end

  initial begin
    int rc;
    int model_iterations;
    int model_weight;
    int model_crc;
    byte exp_hard[MaxBits];

    if (!$value$plusargs("test=%s", test_name)) test_name = "bg1";
    if (!$value$plusargs("cases=%s", dir)) $fatal(1, "no +cases= folder for %s", test_name);
    load_case();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int b = 0; b < num_blocks; b++) begin
      for (int i = 0; i < blocks[b].num_edges; i++) ldpc_core_set_edge(i, edges[b][i]);
      for (int i = 0; i < blocks[b].order_len; i++) ldpc_core_set_order(i, 32'(order[b][i]));
      for (int i = 0; i < columns_of(blocks[b].bg) * blocks[b].z; i++) begin
        ldpc_core_set_llr(i, 32'(llr[b][i]));
      end
      rc = ldpc_core_decode(
          blocks[b].bg,
          blocks[b].z,
          blocks[b].kprime,
          blocks[b].layers,
          blocks[b].offset,
          blocks[b].maxit,
          blocks[b].stop_syn,
          blocks[b].stop_crc,
          (blocks[b].stop_crc != 0) ? Crc24B : 0,
          blocks[b].num_edges,
          blocks[b].order_len,
          model_iterations,
          model_weight,
          model_crc
      );
      for (int i = 0; i < columns_of(blocks[b].bg) * blocks[b].z; i++) begin
        exp_hard[i] = byte'(ldpc_core_hard(i));
      end
      block_cycles = 0;

      if (blocks[b].reset_word != 0) begin
        interrupted_setup(b);
        continue;
      end

      // An order table that fails its checks stops the job before any landing.
      if (blocks[b].error != 0) begin
        logic error;
        if (rc != ModelOrderError) $fatal(1, "block %0d: model accepted the order table", b);
        setup_job(b, error);
        $display("%s block %0d: order table rejected %0b (model rejected it)", test_name, b, error);
        if (!error) begin
          $error("block %0d: order table accepted", b);
          errors++;
        end
        continue;
      end
      if (rc != 0) $fatal(1, "block %0d: model decode returned %0d", b, rc);

      if (b == 0 || blocks[b].overlap == 0) begin
        while (cb_busy) @(negedge clk);
        prepare(b);
      end

      current_block = b;
      crc_requests  = 0;
      cb_start      = 1'b1;
      cb_landed     = 7'(landed_end(b) - 2);
      cb_offset     = 2'(blocks[b].offset);
      cb_maxit      = 5'(blocks[b].maxit);
      cb_stop_syn   = blocks[b].stop_syn != 0;
      cb_stop_crc   = blocks[b].stop_crc != 0;
      @(negedge clk);
      // The core samples the code-block inputs with the start.
      cb_start    = 1'b0;
      cb_landed   = '0;
      cb_offset   = ~cb_offset;
      cb_maxit    = ~cb_maxit;
      cb_stop_syn = !cb_stop_syn;
      cb_stop_crc = !cb_stop_crc;

      if (blocks[b].reset_after != 0) begin
        repeat (blocks[b].reset_after) @(negedge clk);
        if (!cb_busy || cb_done) $fatal(1, "block %0d finished before its reset", b);
        $display("%s block %0d: reset %0d cycles into the decode", test_name, b,
                 blocks[b].reset_after);
        pulse_reset();
        continue;
      end

      // The next block's job and landing run while this one decodes.
      fork
        if (b + 1 < num_blocks && blocks[b+1].overlap != 0) prepare(b + 1);
        while (!cb_done) @(negedge clk);
      join
      check_block(b, model_iterations, model_weight, model_crc, exp_hard);
    end

    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS ldpc_core_%s", test_name);
    $finish;
  end

endmodule
