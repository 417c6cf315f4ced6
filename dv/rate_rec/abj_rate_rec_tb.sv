// Landing images of random code blocks against the reference model.
module abj_rate_rec_tb;

  import abj_pkg::*;

  // CONFIGURATION
  localparam int unsigned Lanes = 128;
  localparam int unsigned LlrBits = 6;
  localparam int unsigned MaxE = 131072;
  localparam int unsigned MaxRows = 264;
  localparam int unsigned Latency = 24;
  localparam int unsigned RateLatency = 200;  // hides the block setup in throughput runs
  localparam longint unsigned MaxCycles = 64'd20_000_000;
  localparam int unsigned SweepAborts = 160;  // the setup of the sweep's aborted block takes 134 cycles
  localparam axi_addr_t BlockAddr = 48'h0000_1234_5673;

  localparam int unsigned LiftSizes[51] = '{
      2,
      4,
      8,
      16,
      32,
      64,
      128,
      256,
      3,
      6,
      12,
      24,
      48,
      96,
      192,
      384,
      5,
      10,
      20,
      40,
      80,
      160,
      320,
      7,
      14,
      28,
      56,
      112,
      224,
      9,
      18,
      36,
      72,
      144,
      288,
      11,
      22,
      44,
      88,
      176,
      352,
      13,
      26,
      52,
      104,
      208,
      15,
      30,
      60,
      120,
      240
  };
  localparam int unsigned QmValues[5] = '{1, 2, 4, 6, 8};

  // The model's arrays stay on the C side and move one value per call.
  import "DPI-C" function void rate_rec_set_llr(
    input int index,
    input int value
  );
  import "DPI-C" function int rate_rec_model(
    input int bg,
    input int z,
    input int kprime,
    input int ncb,
    input int rv,
    input int qm,
    input int e
  );
  import "DPI-C" function int rate_rec_row_lane(
    input int row,
    input int lane
  );
  import "DPI-C" function int abj_model_ldpc_chunks_dpi(
    input  int z,
    output int chunks,
    output int lanes,
    output int m
  );

  typedef logic [Lanes-1:0][LlrBits-1:0] row_t;

  // DUT SIGNALS
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            cb_valid = 1'b0;
  logic            cb_ready;
  logic            cb_bg2;
  logic     [ 8:0] cb_z;
  logic     [ 2:0] cb_chunks;
  logic     [ 7:0] cb_lanes;
  logic     [ 7:0] cb_active;
  logic     [13:0] cb_kprime;
  logic     [15:0] cb_ncb;
  logic     [23:0] cb_e;
  logic     [ 3:0] cb_qm;
  logic     [ 1:0] cb_rv;
  logic            cb_done;
  logic            abort = 1'b0;
  logic            req_valid;
  logic            req_ready = 1'b0;
  dma_req_t        req;
  logic            beat_valid = 1'b0;
  logic            beat_ready;
  dma_rd_t         beat;
  logic            lb_en;
  logic            lb_we;
  logic     [ 8:0] lb_addr;
  row_t            lb_wdata;
  row_t            lb_rdata;

  abj_rate_rec dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cb_valid_i     (cb_valid),
      .cb_ready_o     (cb_ready),
      .cb_bg2_i       (cb_bg2),
      .cb_z_i         (cb_z),
      .cb_chunks_i    (cb_chunks),
      .cb_lanes_i     (cb_lanes),
      .cb_active_i    (cb_active),
      .cb_kprime_i    (cb_kprime),
      .cb_ncb_i       (cb_ncb),
      .cb_e_i         (cb_e),
      .cb_qm_i        (cb_qm),
      .cb_rv_i        (cb_rv),
      .cb_addr_i      (BlockAddr),
      .cb_job_i       (job_id_t'(1)),
      .cb_done_o      (cb_done),
      .abort_i        (abort),
      .llr_req_valid_o(req_valid),
      .llr_req_ready_i(req_ready),
      .llr_req_o      (req),
      .llr_valid_i    (beat_valid),
      .llr_ready_o    (beat_ready),
      .llr_i          (beat),
      .lb_en_o        (lb_en),
      .lb_we_o        (lb_we),
      .lb_addr_o      (lb_addr),
      .lb_wdata_o     (lb_wdata),
      .lb_rdata_i     (lb_rdata)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  longint unsigned cycles = 0;
  longint unsigned case_limit = 0;
  longint unsigned case_start = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: %0d cycles in all", cycles);
    if (case_limit != 0 && cycles - case_start > case_limit) begin
      $fatal(1, "watchdog: code block not done after %0d cycles", case_limit);
    end
  end

  // RESET
  // While in reset no port of the unit may take or start a transfer.
  always @(posedge clk) begin
    if (!rst_n && cycles > 2 && (cb_ready !== 1'b0 || beat_ready !== 1'b0 || req_valid !== 1'b0 ||
                                 lb_en !== 1'b0)) begin
      $error("port active in reset: cb_ready %b, llr_ready %b, req_valid %b, lb_en %b", cb_ready,
             beat_ready, req_valid, lb_en);
    end
  end

  // LANDING BUFFER
  row_t lb_mem    [MaxRows];
  bit   lb_touched[MaxRows];

  always @(posedge clk) begin
    if (lb_en && lb_we) begin
      lb_mem[lb_addr] <= lb_wdata;
      lb_touched[lb_addr] <= 1'b1;
    end
    if (lb_en && !lb_we) lb_rdata <= lb_mem[lb_addr];
    else lb_rdata <= {Lanes{6'bx}};
  end

  // LLR SOURCE
  byte             in_llr                                                    [MaxE];
  int unsigned     pending_len                                               [   $];
  longint unsigned pending_at                                                [   $];
  int unsigned     sent = 0;
  int unsigned     beat_rate = 90;  // percent of cycles with a beat on offer
  int unsigned     req_rate = 70;
  int unsigned     reqs_taken = 0;
  int unsigned     latency = Latency;
  int unsigned     beats_total = 0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  bit              dma_on = 1'b1;
  bit              beat_taken = 1'b0;

  always @(posedge clk) begin
    if (req_valid && req_ready) begin
      if (req.addr !== BlockAddr) $error("read address %h, expected %h", req.addr, BlockAddr);
      pending_len.push_back(int'(req.len));
      reqs_taken++;
      pending_at.push_back(cycles + 64'(latency));
    end
    beat_taken <= beat_valid && beat_ready;
    if (beat_valid && beat_ready) begin
      if (beats_total == 0) first_beat_cycle = cycles;
      last_beat_cycle = cycles;
      beats_total++;
      sent += 32;
      if (beat.last) begin
        void'(pending_len.pop_front());
        void'(pending_at.pop_front());
        sent = 0;
      end
    end
  end

  always @(negedge clk) begin
    req_ready <= ($urandom_range(99) < req_rate);
    if (!rst_n) begin
      // The read port is reset together with the unit, so nothing in flight survives.
      pending_len.delete();
      pending_at.delete();
      sent = 0;
      beat_valid = 1'b0;
    end else if (!beat_valid || beat_taken) begin
      beat_valid = 1'b0;
      if (dma_on && pending_len.size() != 0 && pending_at[0] <= cycles && $urandom_range(
              99
          ) < beat_rate) begin
        automatic int unsigned left = pending_len[0] - sent;
        beat_valid  = 1'b1;
        beat.bytes  = 6'(left >= 32 ? 32 : left);
        beat.last   = (left <= 32);
        beat.resp   = 2'b00;
        beat.killed = 1'b0;
        for (int unsigned b = 0; b < 32; b++) begin
          beat.data[8*b+:8] = (b < left) ? in_llr[sent+b] : 8'($urandom);
        end
      end
    end
  end

  // CASES
  typedef enum {
    NoAbort,
    AbortAtRandom,  // 20 to 400 cycles after the start
    AbortOnOffer,  // while the read request waits for ready
    AbortAfter,  // abort_after cycles after the start
    AbortOnTake  // in the cycle the block is taken, which the idle unit ignores
  } abort_e;

  typedef struct {
    int unsigned bg;
    int unsigned z;
    int unsigned kprime;
    int unsigned ncb;  // 0 means the full N
    int unsigned rv;
    int unsigned qm;
    int unsigned e;
    int unsigned style;  // LLR values: any byte, within 6 bits, or saturating
    abort_e abort_when;
    bit do_reset;
    int unsigned abort_after;
  } block_t;

  function automatic block_t make_block(int unsigned bg, int unsigned z, int unsigned kprime,
                                        int unsigned ncb, int unsigned rv, int unsigned qm,
                                        int unsigned e, int unsigned style,
                                        abort_e abort_when = NoAbort, bit do_reset = 1'b0,
                                        int unsigned abort_after = 0);
    return '{bg, z, kprime, ncb, rv, qm, e, style, abort_when, do_reset, abort_after};
  endfunction

  int unsigned failures = 0;
  int unsigned cases = 0;
  int unsigned repeats = 0;
  real         last_rate;

  function automatic int unsigned sys_cols(int unsigned bg);
    return bg == 1 ? 22 : 10;
  endfunction

  function automatic int unsigned all_cols(int unsigned bg);
    return bg == 1 ? 66 : 50;
  endfunction

  task automatic fill_llr(int unsigned e, int unsigned style);
    for (int unsigned t = 0; t < e; t++) begin
      case (style)
        0: in_llr[t] = byte'($urandom_range(255));
        1: in_llr[t] = byte'(int'($urandom_range(62)) - 31);
        default: in_llr[t] = ($urandom_range(1) != 0) ? 8'sd120 : -8'sd100;
      endcase
      rate_rec_set_llr(t, int'(in_llr[t]));
    end
  endtask

  // Every block goes through one call of run_case, because Verilator copies a task with timing
  // controls into each place that calls it.
  task automatic run_case(block_t block);
    int unsigned bg = block.bg;
    int unsigned z = block.z;
    int unsigned kprime = block.kprime;
    int unsigned ncb = block.ncb;
    int unsigned rv = block.rv;
    int unsigned qm = block.qm;
    int unsigned e = block.e;
    bit do_abort = block.abort_when inside {AbortAtRandom, AbortOnOffer, AbortAfter};
    bit do_reset = block.do_reset;
    int chunks, lanes, active;
    int unsigned n_full = all_cols(bg) * z;
    int unsigned ncb_eff = (ncb == 0) ? n_full : ncb;
    int unsigned cols = (ncb_eff + z - 1) / z;
    int unsigned rows;
    int unsigned bad_rows = 0;
    int status;
    longint unsigned start;
    int unsigned held_rate = req_rate;

    void'(abj_model_ldpc_chunks_dpi(z, chunks, lanes, active));
    rows = cols * chunks;
    fill_llr(e, block.style);
    for (int unsigned r = 0; r < MaxRows; r++) begin
      lb_mem[r] = {Lanes{6'($urandom)}};
      lb_touched[r] = 1'b0;
    end

    // Ready stays low until the abort, so that the request is still on offer then.
    if (block.abort_when == AbortOnOffer) req_rate = 0;
    reqs_taken = 0;

    @(negedge clk);
    cb_valid  = 1'b1;
    cb_bg2    = (bg == 2);
    cb_z      = 9'(z);
    cb_chunks = 3'(chunks);
    cb_lanes  = 8'(lanes);
    cb_active = 8'(active);
    cb_kprime = 14'(kprime);
    cb_ncb    = 16'(ncb);
    cb_e      = 24'(e);
    cb_qm     = 4'(qm);
    cb_rv     = 2'(rv);
    abort     = (block.abort_when == AbortOnTake);
    do @(posedge clk); while (!cb_ready);
    @(negedge clk);
    cb_valid = 1'b0;
    abort    = 1'b0;
    start = cycles;
    beats_total = 0;
    case_start = cycles;
    case_limit = 64'(e) * 64'(qm) + 64'd20_000;

    if (do_abort) begin
      if (block.abort_when == AbortOnOffer) begin
        while (!req_valid) @(negedge clk);
      end else if (block.abort_when == AbortAfter) begin
        repeat (block.abort_after) @(negedge clk);
      end else begin
        repeat ($urandom_range(20, 400)) @(negedge clk);
      end
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      req_rate = held_rate;
      while (!cb_ready) @(negedge clk);
      case_limit = 0;
      if (pending_len.size() != 0) $error("abort left %0d reads unfinished", pending_len.size());
      if (block.abort_when == AbortOnOffer && reqs_taken != 1) begin
        $error("read on offer at the abort was taken %0d times, expected once", reqs_taken);
      end
      $display("case %0d: aborted after %0d cycles", cases, cycles - start);
      cases++;
      return;
    end

    if (do_reset) begin
      repeat ($urandom_range(20, 600)) @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      case_limit = 0;
      $display("case %0d: reset after %0d cycles", cases, cycles - start);
      cases++;
      return;
    end

    while (!cb_done) @(posedge clk);
    case_limit = 0;

    status = rate_rec_model(bg, z, kprime, ncb, rv, qm, e);
    if (status != 0) $fatal(1, "model refused the case (status %0d)", status);

    for (int unsigned r = 0; r < MaxRows; r++) begin
      if (r < rows) begin
        for (int unsigned i = 0; i < Lanes; i++) begin
          automatic int expected = rate_rec_row_lane(r, i);
          if (expected < -32 || expected > 31 || lb_mem[r][i] !== 6'(expected) || !lb_touched[r])
          begin
            if (bad_rows < 3) begin
              $error("row %0d lane %0d: %0d, expected %0d (touched %0b)", r, i,
                     $signed(lb_mem[r][i]), expected, lb_touched[r]);
            end
            bad_rows++;
            break;
          end
        end
      end else if (lb_touched[r]) begin
        $error("row %0d past Ncb was written", r);
        bad_rows++;
      end
    end

    if (e > ncb_eff - (sys_cols(bg) * z - kprime)) repeats++;
    last_rate = real'(beats_total) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display(
        "case %0d: bg%0d z=%0d k'=%0d ncb=%0d rv=%0d qm=%0d e=%0d: %0d rows, %0d cycles, %0d beats, %0d bad rows",
        cases, bg, z, kprime, ncb_eff, rv, qm, e, rows, cycles - start, beats_total, bad_rows);
    if (bad_rows != 0) failures++;
    cases++;
  endtask

  function automatic block_t directed_block(int unsigned k);
    case (k)
      // Largest block, every position once
      0: return make_block(1, 384, 8448, 0, 0, 8, 25344 - 8, 1);
      // Smallest lifting size, one stream, repetition
      1: return make_block(2, 2, 15, 0, 1, 1, 300, 0);
      // Below 128 with lane replication, and not a multiple of 128 with two to four chunks
      2: return make_block(1, 36, 700, 0, 2, 6, 1800, 0);
      3: return make_block(2, 144, 1300, 0, 3, 4, 4000, 0);
      4: return make_block(1, 288, 6000, 0, 1, 2, 9000, 0);
      5: return make_block(1, 320, 7040, 0, 0, 6, 12000, 1);
      6: return make_block(2, 352, 3000, 0, 2, 8, 10000, 0);
      // Limited buffer
      7: return make_block(1, 104, 2000, 4000, 2, 4, 3000, 0);
      // Redundancy version 3, E shorter than the systematic part, filler inside the window
      8: return make_block(1, 128, 1500, 0, 3, 2, 1800, 0);
      9: return make_block(2, 64, 400, 0, 3, 6, 420, 0);
      // Repetition past Ncb with several streams, saturating sums
      10: return make_block(1, 16, 300, 0, 0, 6, 2400, 2);
      11: return make_block(2, 56, 500, 2000, 1, 2, 5000, 2);
      12: return make_block(1, 384, 8448, 0, 3, 8, 30000, 2);
      // Ncb equal to K - 2Z, so the buffer wraps right after the filler
      13: return make_block(1, 40, 800, 800, 2, 1, 2000, 2);
      // Aborted block, then a normal one
      14: return make_block(1, 96, 2000, 0, 0, 4, 5000, 0, AbortAtRandom);
      15: return make_block(1, 96, 2000, 0, 0, 4, 5000, 0);
      // Reset in mid-block, then a block offered in the first cycle after it
      16: return make_block(2, 176, 1500, 0, 2, 6, 6000, 1, NoAbort, 1'b1);
      17: return make_block(2, 176, 1500, 0, 2, 6, 6000, 1);
      // Abort while the read request is still on offer, so that it must be taken and drained
      18: return make_block(1, 96, 2000, 0, 0, 4, 5000, 0, AbortOnOffer);
      // Ncb = K - 2Z with K' below 3Z, so a lap holds 42 positions, the filler runs up to Ncb
      // and k0 (128) lies in it
      default: return make_block(2, 64, 170, 512, 1, 2, 600, 2);
    endcase
  endfunction

  function automatic block_t rate_directed_block(int unsigned k);
    case (k)
      0: return make_block(1, 384, 8448, 0, 0, 8, 25344, 0);
      1: return make_block(1, 384, 8448, 0, 2, 2, 25344, 0);
      2: return make_block(1, 384, 8448, 0, 1, 6, 25338, 0);
      3: return make_block(2, 208, 2080, 0, 0, 4, 10400, 0);
      4: return make_block(1, 128, 2816, 0, 0, 8, 8448, 0);
      5: return make_block(1, 64, 1408, 0, 3, 2, 4224, 0);
      // One stream at 32 values per cycle, and four chunks per column
      6: return make_block(1, 384, 8448, 0, 2, 1, 25344, 0);
      7: return make_block(1, 320, 7040, 0, 1, 4, 21120, 0);
      // Every stream ends its columns in the same cycle, because E / Qm is a multiple of Z
      8: return make_block(1, 352, 7744, 0, 0, 8, 8 * 352 * 8, 0);
      9: return make_block(2, 352, 3520, 0, 3, 6, 6 * 352 * 7, 0);
      // One stream meets the first filler position and then Ncb within a beat
      10: return make_block(1, 192, 3854, 3856, 2, 1, 2491, 0);
      // Two streams, one of them meets the first filler position 14 values into a column
      default: return make_block(1, 80, 254, 1800, 0, 2, 280, 0);
    endcase
  endfunction

  function automatic block_t random_block(bit do_abort);
    int unsigned bg = $urandom_range(1, 2);
    int unsigned z = LiftSizes[$urandom_range(50)];
    int unsigned k = sys_cols(bg) * z;
    int unsigned n = all_cols(bg) * z;
    int unsigned kprime = ($urandom_range(1) != 0) ? k - $urandom_range(k - 2 * z - 1) : k;
    int unsigned ncb = $urandom_range(2) == 0 ? $urandom_range(k - 2 * z, n) : 0;
    int unsigned qm = QmValues[$urandom_range(4)];
    int unsigned rv = $urandom_range(3);
    int unsigned ncb_eff = (ncb == 0) ? n : ncb;
    int unsigned e;
    case ($urandom_range(
        3
    ))
      0: e = $urandom_range(1, ncb_eff / 4 + 1);
      1: e = $urandom_range(ncb_eff / 2, ncb_eff);
      2: e = $urandom_range(ncb_eff, 2 * ncb_eff);
      default: e = $urandom_range(1, 40);
    endcase
    e = (e + qm - 1) / qm * qm;
    if (e > MaxE) e = MaxE / qm * qm;
    return make_block(bg, z, kprime, ncb, rv, qm, e, $urandom_range(2),
                      do_abort ? AbortAtRandom : NoAbort);
  endfunction

  // Aborts at every cycle of the setup, each followed at once by a block that must land whole,
  // and last an abort in the cycle a block is taken.
  function automatic block_t abort_sweep_block(int unsigned k);
    if (k == 2 * SweepAborts) return make_block(2, 64, 400, 0, 1, 2, 1200, 1, AbortOnTake);
    if (k % 2 == 0) return make_block(1, 384, 8448, 0, 3, 8, 2000, 0, AbortAfter, 1'b0, k / 2 + 1);
    return make_block(2, 64, 400, 0, 1, 2, 1200, 1);
  endfunction

  // A block that takes every position at most once.
  function automatic block_t rate_random_block(bit small_z);
    int unsigned bg = $urandom_range(1, 2);
    int unsigned z;
    int unsigned k;
    int unsigned n;
    int unsigned kprime;
    int unsigned ncb;
    int unsigned qm = QmValues[$urandom_range(4)];
    int unsigned lap;
    int unsigned e;
    do z = LiftSizes[$urandom_range(50)]; while (small_z ? z >= 64 : z < 64);
    k = sys_cols(bg) * z;
    n = all_cols(bg) * z;
    kprime = ($urandom_range(1) != 0) ? k - $urandom_range(k - 2 * z - 1) : k;
    ncb = ($urandom_range(1) != 0) ? $urandom_range(k - 2 * z, n) : 0;
    lap = ((ncb == 0) ? n : ncb) - (k - kprime);
    e = $urandom_range(lap / 2, lap) / qm * qm;
    if (e == 0) begin
      qm = 1;
      e  = lap;
    end
    return make_block(bg, z, kprime, ncb, $urandom_range(3), qm, e, 0);
  endfunction

  initial begin
    static int unsigned random_cases = 100;
    static bit rate = $test$plusargs("rate");
    static bit small_z = $test$plusargs("small");
    static bit sweep = $test$plusargs("abort_sweep");
    static int unsigned directed = sweep ? 2 * SweepAborts + 1 : rate ? (small_z ? 0 : 12) : 20;
    static int unsigned total;
    static int unsigned slow = 0;
    static real worst = 1.0;
    if (sweep) random_cases = 0;
    void'($value$plusargs("cases=%d", random_cases));
    total = directed + random_cases;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // With the source never idle, every beat of a block without repetition should be taken in
    // its own cycle. The random blocks of a throughput run cover every Qm, rv, filler and
    // limited Ncb, with lifting sizes of 64 and up, or below 64 with +small.
    if (rate) begin
      beat_rate = 100;
      req_rate  = 100;
      latency   = RateLatency;
    end

    for (int unsigned k = 0; k < total; k++) begin
      block_t block;
      if (rate) block = (k < directed) ? rate_directed_block(k) : rate_random_block(small_z);
      else if (sweep) block = abort_sweep_block(k);
      else if (k < directed) block = directed_block(k);
      else block = random_block(k - directed == random_cases / 2);

      run_case(block);

      if (rate) begin
        $display("case %0d: %0d beats at %0.3f beats per cycle", cases - 1, beats_total, last_rate);
        if (last_rate < 1.0) slow++;
        if (last_rate < worst) worst = last_rate;
      end else if (k >= directed && (k - directed) % 10 == 9) begin
        beat_rate = $urandom_range(30, 100);
        req_rate  = $urandom_range(10, 100);
      end
    end

    $display("%0d code blocks, %0d with repetition, %0d failed", cases, repeats, failures);
    if (failures != 0) $error("%0d code blocks differ from the model", failures);
    if (rate) begin
      $display("%0d blocks below one beat per cycle, lowest %0.3f", slow, worst);
      if (slow != 0) $error("%0d of %0d blocks took less than one beat per cycle", slow, total);
      if (slow == 0 && failures == 0) $display("PASS rate_rec_rate");
    end else if (failures == 0) begin
      $display("PASS %s", sweep ? "rate_rec_abort_sweep" : "rate_rec_all");
    end
    $finish;
  end

  // COVER POINTS
  // Line coverage leaves an arm that returns from a function at 0, so these points show that the
  // returning arms of the pass loop and the row engine are taken.
  function automatic bit ends_full(int lo, int ncb, int z);
    return ((lo > 0) ? lo : ncb) > z;
  endfunction

  function automatic bit in_filler(int base);
    return base >= int'(dut.fill_lo_q) && base < int'(dut.fill_hi_q);
  endfunction

  function automatic bit filler_inside(int base);
    return base < int'(dut.fill_lo_q) && int'(dut.fill_lo_q) < base + int'(dut.z_q);
  endfunction

  bit [3:0] need_arm;  // {advance, done}, one bit per value
  bit       after_next_short;
  bit       after_next_full;
  bit       after_full;
  bit       sum_high;
  bit       sum_low;
  bit       load_in_filler;
  bit       load_filler_inside;
  bit       abort_on_offer;

  always_comb begin
    int z;
    z = int'(dut.z_q);
    need_arm = '0;
    after_next_short = 1'b0;
    after_next_full = 1'b0;
    after_full = 1'b0;
    for (int s = 0; s < 8; s++) begin
      int lo, ncb, ahead_lo, ahead_ncb;
      lo = int'($signed(dut.u_pass.segment_q[s].lo));
      ncb = int'($signed(dut.u_pass.segment_q[s].ncb));
      ahead_lo = int'($signed(dut.u_pass.segment_q[s].ahead_lo));
      ahead_ncb = int'($signed(dut.u_pass.segment_q[s].ahead_ncb));
      if (dut.u_pass.pass_fire && dut.u_pass.active[s]) begin
        need_arm[{dut.u_pass.advance[s], dut.u_pass.beat_done}] = 1'b1;
      end
      if ((dut.u_pass.run_i || dut.u_pass.flush_i) && dut.u_pass.active[s]) begin
        if (dut.u_pass.step_q[s] && !ends_full(lo, ncb, z)) after_next_short = 1'b1;
        if (dut.u_pass.step_q[s] && ends_full(lo, ncb, z) && ends_full(ahead_lo, ahead_ncb, z)) begin
          after_next_full = 1'b1;
        end
        if (!dut.u_pass.step_q[s] && ends_full(lo, ncb, z)) after_full = 1'b1;
      end
    end
  end

  always_comb begin
    int sum;
    sum_high = 1'b0;
    sum_low  = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      sum = int'($signed(dut.u_rows.row_q[i])) + int'($signed(lb_rdata[i]));
      if (dut.u_rows.out_valid_q && dut.u_rows.out_rmw_q && 2'(dut.u_rows.rmw_q) == 2'd1) begin
        if (sum > 31) sum_high = 1'b1;
        if (sum < -31) sum_low = 1'b1;
      end
    end
  end

  assign load_in_filler = (dut.u_rows.load_slot && in_filler(int'(dut.u_rows.oldest_base))) ||
      (dut.u_rows.load_default && in_filler(int'(dut.default_base_q)));
  assign load_filler_inside = (dut.u_rows.load_slot && filler_inside(int'(dut.u_rows.oldest_base))) ||
      (dut.u_rows.load_default && filler_inside(int'(dut.default_base_q)));
  assign abort_on_offer = abort && !cb_ready && req_valid && !req_ready;

  c_need_kept: cover property (@(posedge clk) disable iff (!rst_n) need_arm[0]);
  c_need_done: cover property (@(posedge clk) disable iff (!rst_n) need_arm[1]);
  c_need_next: cover property (@(posedge clk) disable iff (!rst_n) need_arm[2]);
  c_need_next_done: cover property (@(posedge clk) disable iff (!rst_n) need_arm[3]);
  c_after_next_short: cover property (@(posedge clk) disable iff (!rst_n) after_next_short);
  c_after_next_full: cover property (@(posedge clk) disable iff (!rst_n) after_next_full);
  c_after_full: cover property (@(posedge clk) disable iff (!rst_n) after_full);
  c_sum_high: cover property (@(posedge clk) disable iff (!rst_n) sum_high);
  c_sum_low: cover property (@(posedge clk) disable iff (!rst_n) sum_low);
  c_load_in_filler: cover property (@(posedge clk) disable iff (!rst_n) load_in_filler);
  c_load_filler_inside: cover property (@(posedge clk) disable iff (!rst_n) load_filler_inside);
  c_load_chunks1: cover property (@(posedge clk) disable iff (!rst_n) dut.u_rows.load_slot && dut.chunks_q == 3'd1);
  c_load_chunks2: cover property (@(posedge clk) disable iff (!rst_n) dut.u_rows.load_slot && dut.chunks_q == 3'd2);
  c_load_chunks3: cover property (@(posedge clk) disable iff (!rst_n) dut.u_rows.load_slot && dut.chunks_q == 3'd3);
  c_load_chunks4: cover property (@(posedge clk) disable iff (!rst_n) dut.u_rows.load_slot && dut.chunks_q == 3'd4);
  c_abort_on_offer: cover property (@(posedge clk) disable iff (!rst_n) abort_on_offer);

endmodule
