// Random sub-layers through the check-node array against a lane-by-lane reference.
module abj_cn_array_tb;

  import abj_pkg::cn_rec_t;

  localparam int unsigned Lanes = 128;
  localparam int unsigned TagBits = 16;
  localparam int unsigned GapUnit = 8;
  localparam int signed PostMax = 127;
  localparam int signed LlrMax = 31;
  localparam int unsigned MagMax = 31;
  localparam int unsigned EdgeSlots = 32;
  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned StallLimit = 2_000;
  localparam int unsigned MaxLatency = 5;
  localparam int unsigned Phases = 24;
  localparam int unsigned SublayersPerPhase = 60;
  localparam int unsigned ResetPhase = 9;
  localparam int unsigned SpeedPhase = 0;
  localparam int unsigned LiftBases[8] = '{2, 3, 5, 7, 9, 11, 13, 15};

  typedef logic [Lanes-1:0][7:0] row_t;
  typedef cn_rec_t [Lanes-1:0] rec_row_t;

  typedef struct packed {
    logic               first;
    logic               last;
    logic               deg1;
    logic [4:0]         edge_pos;
    row_t               post;
    logic [Lanes-1:0]   sign;
    rec_row_t           rec;
    logic [TagBits-1:0] tag;
  } rd_item_t;

  typedef struct packed {
    logic               first;
    logic               last;
    logic               deg1;
    row_t               post;
    logic [Lanes-1:0]   sign;
    logic               changed;
    logic [TagBits-1:0] tag;
  } wr_item_t;

  // DUT
  logic                                         clk = 1'b0;
  logic                                         rst_n = 1'b1;
  logic                [                   1:0] offset = '0;
  logic                [                   6:0] lanes = '0;
  logic                                         rd_valid = 1'b0;
  logic                                         rd_ready;
  rd_item_t                                     rd_item;
  logic                                         wr_valid;
  logic                                         wr_ready = 1'b0;
  logic                                         wr_first;
  logic                                         wr_last;
  logic                                         wr_deg1;
  row_t                                         wr_post;
  logic                [             Lanes-1:0] wr_sign;
  logic                                         wr_changed;
  logic                [           TagBits-1:0] wr_tag;
  logic                                         rec_valid;
  rec_row_t                                     rec;
  logic                                         syn_valid;
  logic                [                   7:0] syn_unsat;

  // The override request stays active with the FIFO owned by the array, which must ignore it.
  abj_pkg::qfifo_req_t                          turbo_qf_req = '{1'b1, 5'd0, 1'b1, 5'd0, '1};
  logic                [abj_pkg::QFifoBits-1:0] unused_turbo_qf_rdata;

  abj_cn_array #(
      .TagBits(TagBits)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .offset_i        (offset),
      .lanes_i         (lanes),
      .rd_valid_i      (rd_valid),
      .rd_ready_o      (rd_ready),
      .rd_first_i      (rd_item.first),
      .rd_last_i       (rd_item.last),
      .rd_deg1_i       (rd_item.deg1),
      .rd_edge_i       (rd_item.edge_pos),
      .rd_post_i       (rd_item.post),
      .rd_sign_i       (rd_item.sign),
      .rd_rec_i        (rd_item.rec),
      .rd_tag_i        (rd_item.tag),
      .wr_valid_o      (wr_valid),
      .wr_ready_i      (wr_ready),
      .wr_first_o      (wr_first),
      .wr_last_o       (wr_last),
      .wr_deg1_o       (wr_deg1),
      .wr_post_o       (wr_post),
      .wr_sign_o       (wr_sign),
      .wr_changed_o    (wr_changed),
      .wr_tag_o        (wr_tag),
      .rec_valid_o     (rec_valid),
      .rec_o           (rec),
      .syn_valid_o     (syn_valid),
      .syn_unsat_o     (syn_unsat),
      .turbo_sel_i     (1'b0),
      .turbo_qf_req_i  (turbo_qf_req),
      .turbo_qf_rdata_o(unused_turbo_qf_rdata)
  );

  always #5 clk = ~clk;

  // The reset falls after time 0, so flops that start from random values see its edge.
  initial #1 rst_n = 1'b0;

  // STATE
  rd_item_t    drive_q            [$];
  wr_item_t    wr_exp_q           [$];
  rec_row_t    rec_exp_q          [$];
  int unsigned syn_exp_q          [$];
  int unsigned periods            [$];

  int unsigned cycles = 0;
  int unsigned idle_cycles = 0;
  int unsigned errors = 0;
  int unsigned edges_in = 0;
  int unsigned edges_out = 0;
  int unsigned recs_out = 0;
  int unsigned syns_out = 0;
  int unsigned changed_seen = 0;
  int unsigned sat_seen = 0;
  int unsigned rd_stalls = 0;
  int unsigned resets = 0;
  int unsigned last_read_q        [$];  // clock edge of the last read handshake of each sub-layer
  int unsigned worst_latency = 0;
  int unsigned rd_idle_pct = 0;
  int unsigned wr_ready_pct = 100;
  bit          in_reset = 1'b1;
  int unsigned reset_hold = 3;
  bit          rd_fire = 1'b0;
  int unsigned period = 1;
  int unsigned active = Lanes;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: test still running after %0d cycles", MaxCycles);
    if (idle_cycles > StallLimit) $fatal(1, "watchdog: no write for %0d cycles", StallLimit);
  end

  // NR LANE COUNTS
  function automatic int unsigned gcd(int unsigned a, int unsigned b);
    while (b != 0) begin
      int unsigned t;
      t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function automatic int unsigned active_of(int unsigned l);
    int unsigned step;
    step = l * GapUnit / gcd(l, GapUnit);
    return (Lanes / step) * step;
  endfunction

  task automatic collect_periods();
    foreach (LiftBases[b]) begin
      for (int unsigned z = LiftBases[b]; z <= 384; z *= 2) begin
        int unsigned c;
        int unsigned l;
        c = (z == 320 || z == 352) ? 4 : (z + Lanes - 1) / Lanes;
        l = z / c;
        if (!(l inside {periods})) periods.push_back(l);
      end
    end
  endtask

  // REFERENCE ARITHMETIC
  function automatic int sat_post(int value);
    if (value > PostMax) return PostMax;
    if (value < -PostMax) return -PostMax;
    return value;
  endfunction

  function automatic int magnitude(int value);
    int absolute;
    absolute = (value < 0) ? -value : value;
    return (absolute > MagMax) ? MagMax : absolute;
  endfunction

  function automatic int offset_mag(int unsigned mag, int unsigned off);
    return (mag > off) ? mag - off : 0;
  endfunction

  task automatic model_sublayer(ref rd_item_t items[$], input rec_row_t old_rec);
    int unsigned deg;
    int          q       [EdgeSlots];
    bit          hard    [EdgeSlots];
    bit          changed [EdgeSlots];
    rec_row_t    new_rec;
    int unsigned unsat;
    wr_item_t    out     [EdgeSlots];

    deg   = items.size();
    unsat = 0;
    for (int unsigned e = 0; e < deg; e++) begin
      out[e] = '0;
      out[e].first = items[e].first;
      out[e].last = items[e].last;
      out[e].deg1 = items[e].deg1;
      out[e].tag = items[e].tag;
      changed[e] = 1'b0;
    end

    for (int unsigned i = 0; i < Lanes; i++) begin
      int unsigned min1;
      int unsigned min2;
      int unsigned idx;
      bit          sprod;
      bit          parity;

      // Step 1 to 3: Q, minima, hard decisions
      for (int unsigned e = 0; e < deg; e++) begin
        int          p;
        int unsigned old_m;
        int          r_old;
        p = int'($signed(items[e].post[i]));
        old_m = (items[e].edge_pos == old_rec[i].idx) ? int'(old_rec[i].min2) : int'(old_rec[i].min1);
        r_old = offset_mag(old_m, int'(offset));
        if (items[e].deg1) begin
          if (old_rec[i].sign ^ (p < 0)) r_old = -r_old;
          q[e] = p;
          hard[e] = (p + r_old) < 0;
        end else begin
          if (items[e].sign[i]) r_old = -r_old;
          q[e] = sat_post(p - r_old);
          hard[e] = p < 0;
          if (p - r_old != q[e]) sat_seen++;
        end
      end

      min1 = MagMax;
      idx  = 0;
      for (int unsigned e = 0; e < deg; e++) begin
        if (magnitude(q[e]) < min1 || e == 0) begin
          min1 = magnitude(q[e]);
          idx  = int'(items[e].edge_pos);
        end
      end
      min2   = MagMax;
      sprod  = 1'b0;
      parity = 1'b0;
      for (int unsigned e = 0; e < deg; e++) begin
        if (int'(items[e].edge_pos) != idx && magnitude(q[e]) < min2) min2 = magnitude(q[e]);
        sprod ^= (q[e] < 0);
        parity ^= hard[e];
      end
      new_rec[i] = '{min1: 5'(min1), min2: 5'(min2), idx: 5'(idx), sign: sprod};
      if (parity && i < period) unsat++;

      // Step 4 and 5: new messages and posteriors
      for (int unsigned e = 0; e < deg; e++) begin
        int r_new;
        int p_new;
        bit neg;
        neg   = sprod ^ (q[e] < 0);
        r_new = offset_mag((int'(items[e].edge_pos) == idx) ? min2 : min1, int'(offset));
        if (neg) r_new = -r_new;
        p_new = sat_post(q[e] + r_new);
        out[e].post[i] = 8'(p_new);
        out[e].sign[i] = neg;
        if (!items[e].deg1 && i < active && ((p_new < 0) != hard[e])) changed[e] = 1'b1;
      end
    end

    for (int unsigned e = 0; e < deg; e++) begin
      out[e].changed = changed[e];
      wr_exp_q.push_back(out[e]);
    end
    rec_exp_q.push_back(new_rec);
    syn_exp_q.push_back(unsat);
  endtask

  // STIMULUS
  function automatic int random_post();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick == 0) return ($urandom_range(0, 1) != 0) ? PostMax : -PostMax;
    if (pick < 3) return int'($urandom_range(0, 2 * PostMax)) - PostMax;
    if (pick < 5) return int'($urandom_range(0, 20)) - 10;
    return int'($urandom_range(0, 80)) - 40;
  endfunction

  task automatic make_sublayer(int unsigned deg, int unsigned deg1_pct, bit zero_rec);
    rd_item_t    items[$];
    rec_row_t    old_rec;
    int unsigned slots[EdgeSlots];

    foreach (slots[k]) slots[k] = k;
    slots.shuffle();

    for (int unsigned i = 0; i < Lanes; i++) begin
      int unsigned m1;
      int unsigned m2;
      m1 = $urandom_range(0, MagMax);
      m2 = $urandom_range(m1, MagMax);
      old_rec[i] = zero_rec ? '0 : '{
          min1: 5'(m1),
          min2: 5'(m2),
          idx: ($urandom_range(0, 3) == 0) ? 5'($urandom()) : 5'(slots[$urandom_range(0, deg-1)]),
          sign: 1'($urandom())
      };
    end

    for (int unsigned e = 0; e < deg; e++) begin
      rd_item_t item;
      item.first = (e == 0);
      item.last = (e == deg - 1);
      item.deg1 = ($urandom_range(1, 100) <= deg1_pct);
      item.edge_pos = 5'(slots[e]);
      // The record is sampled with the first edge only, so later edges carry noise there.
      for (int unsigned i = 0; i < Lanes; i++)
      item.rec[i] = (e == 0) ? old_rec[i] : 16'($urandom());
      item.tag = TagBits'($urandom());
      for (int unsigned i = 0; i < Lanes; i++) begin
        item.post[i] = item.deg1 ? 8'(int'($urandom_range(0, 2 * LlrMax)) - LlrMax) :
            8'(random_post());
        item.sign[i] = 1'($urandom());
      end
      items.push_back(item);
    end

    model_sublayer(items, old_rec);
    foreach (items[e]) drive_q.push_back(items[e]);
  endtask

  // READ DRIVER AND OUTPUT CHECKS
  // Inputs change on the falling edge. A handshake seen here completes on the next rising edge.
  always @(negedge clk) begin
    if (reset_hold != 0) begin
      rst_n <= 1'b0;
      in_reset = 1'b1;
      reset_hold--;
      rd_fire = 1'b0;
      rd_valid <= 1'b0;
      wr_ready <= 1'b0;
    end else begin
      if (in_reset) begin
        rst_n <= 1'b1;
        in_reset = 1'b0;
        resets++;
      end

      if (rd_fire) begin
        void'(drive_q.pop_front());
        edges_in++;
      end
      if (rd_valid && !rd_fire) begin
        rd_stalls++;
      end else if (drive_q.size() != 0 && $urandom_range(1, 100) > rd_idle_pct) begin
        rd_valid <= 1'b1;
        rd_item  <= drive_q[0];
      end else begin
        rd_valid <= 1'b0;
        rd_item  <= rd_item_t'({$urandom(), $urandom(), $urandom()});
      end
      wr_ready <= $urandom_range(1, 100) <= wr_ready_pct;
    end

    #1;
    if (in_reset) begin
      if (rd_ready || wr_valid || rec_valid || syn_valid) begin
        errors++;
        $error("handshake or result active in reset");
      end
    end else begin
      rd_fire = rd_valid && rd_ready;
      if (rd_fire && rd_item.last) last_read_q.push_back(cycles);
      check_outputs();
    end
  end

  task automatic check_outputs();
    if (wr_valid && wr_ready) begin
      wr_item_t got;
      wr_item_t exp;
      got = '{
          first: wr_first,
          last: wr_last,
          deg1: wr_deg1,
          post: wr_post,
          sign: wr_sign,
          changed: wr_changed,
          tag: wr_tag
      };
      idle_cycles = 0;
      if (wr_exp_q.size() == 0) begin
        errors++;
        $error("write with nothing expected");
      end else begin
        exp = wr_exp_q.pop_front();
        if (exp.first && last_read_q.size() != 0) begin
          int unsigned latency;
          latency = cycles - last_read_q.pop_front();
          if (latency > worst_latency) worst_latency = latency;
        end
        // A degree-1 column is never written, so only its R signs are compared.
        if (exp.deg1) begin
          got.post = '0;
          exp.post = '0;
        end
        if (got !== exp) begin
          errors++;
          report_write(got, exp);
        end
        if (exp.changed) changed_seen++;
        edges_out++;
      end
    end else if (wr_exp_q.size() != 0) begin
      idle_cycles++;
    end

    if (rec_valid) begin
      if (rec_exp_q.size() == 0) begin
        errors++;
        $error("record with nothing expected");
      end else begin
        rec_row_t exp;
        exp = rec_exp_q.pop_front();
        for (int unsigned i = 0; i < Lanes; i++) begin
          if (rec[i] !== exp[i]) begin
            errors++;
            $error("record %0d lane %0d: got %p, expected %p", recs_out, i, rec[i], exp[i]);
            break;
          end
        end
        recs_out++;
      end
    end

    if (syn_valid) begin
      if (syn_exp_q.size() == 0) begin
        errors++;
        $error("syndrome with nothing expected");
      end else begin
        int unsigned exp;
        exp = syn_exp_q.pop_front();
        if (syn_unsat !== 8'(exp)) begin
          errors++;
          $error("syndrome %0d: got %0d, expected %0d", syns_out, syn_unsat, exp);
        end
        syns_out++;
      end
    end
  endtask

  task automatic report_write(wr_item_t got, wr_item_t exp);
    $error("write %0d: flags %b%b%b tag %h changed %b, expected %b%b%b tag %h changed %b",
           edges_out, got.first, got.last, got.deg1, got.tag, got.changed, exp.first, exp.last,
           exp.deg1, exp.tag, exp.changed);
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (got.post[i] !== exp.post[i] || got.sign[i] !== exp.sign[i]) begin
        $display("  lane %0d: P %0d sign %b, expected P %0d sign %b", i, $signed(got.post[i]),
                 got.sign[i], $signed(exp.post[i]), exp.sign[i]);
        break;
      end
    end
  endtask

  // PHASES
  task automatic wait_drained();
    while (drive_q.size() != 0 || wr_exp_q.size() != 0 || rec_exp_q.size() != 0 ||
           syn_exp_q.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // The driver raises the reset on its next falling edge and drops every request in flight.
  task automatic request_reset(int unsigned hold);
    reset_hold = hold;
    drive_q.delete();
    wr_exp_q.delete();
    last_read_q.delete();
    rec_exp_q.delete();
    syn_exp_q.delete();
    idle_cycles = 0;
  endtask

  task automatic run_speed_check();
    int unsigned start_cycle;
    int unsigned start_edges;
    int unsigned spent;
    int unsigned moved;
    rd_idle_pct   = 0;
    wr_ready_pct  = 100;
    worst_latency = 0;
    for (int unsigned s = 0; s < SublayersPerPhase; s++) make_sublayer(7, 0, 1'b0);
    start_cycle = cycles;
    start_edges = edges_out;
    wait_drained();
    spent = cycles - start_cycle - 4;
    $display("longest wait from the last read to the first write of a sub-layer: %0d cycles",
             worst_latency);
    if (worst_latency > MaxLatency) begin
      errors++;
      $error("first write more than %0d cycles after the last read", MaxLatency);
    end
    moved = edges_out - start_edges;
    $display("free-running degree 7: %0d edges in %0d cycles", moved, spent);
    if (moved * 100 < spent * 95) begin
      errors++;
      $error("below 0.95 edges per cycle without backpressure");
    end
  endtask

  initial begin
    rd_item = '0;
    collect_periods();
    while (in_reset) @(posedge clk);

    for (int unsigned phase = 0; phase < Phases; phase++) begin
      int unsigned deg1_pct;
      bit          zero_rec;
      period = periods[$urandom_range(0, periods.size()-1)];
      active = active_of(period);
      offset = 2'(phase);
      lanes = 7'(period);
      deg1_pct = (phase % 3 == 0) ? 0 : 15;
      zero_rec = (phase % 5 == 1);

      if (phase == SpeedPhase) begin
        run_speed_check();
        continue;
      end

      rd_idle_pct  = (phase % 2 == 0) ? 0 : 25;
      wr_ready_pct = (phase % 4 == 3) ? 30 : ((phase % 4 == 2) ? 70 : 100);
      for (int unsigned s = 0; s < SublayersPerPhase; s++) begin
        make_sublayer($urandom_range(3, 19), deg1_pct, zero_rec);
      end
      if (phase % 7 == 6) make_sublayer(EdgeSlots, deg1_pct, zero_rec);

      // The new requests wait through the reset, so one is offered in its first free cycle.
      if (phase == ResetPhase) begin
        repeat ($urandom_range(100, 300)) @(posedge clk);
        request_reset(2);
        for (int unsigned s = 0; s < SublayersPerPhase; s++) make_sublayer(1 + s % 19, 0, 1'b0);
      end
      wait_drained();
    end

    $display("%0d edges in, %0d written, %0d records, %0d syndromes, %0d changed, %0d saturated",
             edges_in, edges_out, recs_out, syns_out, changed_seen, sat_seen);
    $display("%0d read stalls, %0d resets, %0d cycles", rd_stalls, resets, cycles);
    if (edges_out == 0 || recs_out == 0 || syns_out == 0) $fatal(1, "nothing was checked");
    if (changed_seen == 0 || sat_seen == 0) $fatal(1, "no hard-decision change or saturation seen");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS cn_array_random");
    $finish;
  end

endmodule
