// Descriptor checks against the reference model on random descriptors near the limits of each field.
module abj_desc_check_tb;

  import abj_pkg::*;
  import abj_dpi_pkg::*;

  localparam int unsigned Count = 200_000;
  localparam int unsigned TagBits = 20;
  localparam longint Scratch = 64'h0000_0042_0000_0000;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               valid;
  logic [TagBits-1:0] tag;
  desc_raw_t          desc;
  logic               out_valid;
  logic [TagBits-1:0] out_tag;
  status_e            verdict;
  job_kind_t          kind;

  abj_desc_check #(
      .TagBits(TagBits)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (valid),
      .tag_i    (tag),
      .desc_i   (desc),
      .valid_o  (out_valid),
      .tag_o    (out_tag),
      .verdict_o(verdict),
      .kind_o   (kind)
  );

  always #5 clk = ~clk;

  // RANDOM FIELDS
  int unsigned lifting[51] = '{2, 4, 8, 16, 32, 64, 128, 256, 3, 6, 12, 24, 48, 96, 192, 384, 5, 10, 20, 40,
                               80, 160, 320, 7, 14, 28, 56, 112, 224, 9, 18, 36, 72, 144, 288, 11, 22, 44,
                               88, 176, 352, 13, 26, 52, 104, 208, 15, 30, 60, 120, 240};

  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    return lo + abj_rand(1) % (hi - lo + 1);
  endfunction

  function automatic bit chance(int unsigned pct);
    return abj_rand(2) % 100 < pct;
  endfunction

  // E near a multiple of QM, or anything
  function automatic int unsigned e_value(int unsigned qm);
    int unsigned base = chance(20) ? pick(0, 40) : pick(0, 'hFFFFFF / 8);
    if (qm == 0 || chance(25)) return chance(50) ? pick(0, 'hFFFFFF) : base;
    return (base * qm + (chance(70) ? 0 : pick(1, 7))) & 'hFFFFFF;
  endfunction

  // A legal descriptor, then often one field moved to an edge of its range or anywhere.
  function automatic desc_raw_t random_enc();
    desc_raw_t d = '0;
    int unsigned z = lifting[pick(0, 50)];
    bit bg2 = 1'(pick(0, 1));
    int unsigned k = (bg2 ? 10 : 22) * z;
    int unsigned n = (bg2 ? 50 : 66) * z;
    int unsigned qm_set[5] = '{1, 2, 4, 6, 8};
    int unsigned qm = qm_set[pick(0, 4)];
    int unsigned num_cb = chance(40) ? 1 : (chance(50) ? pick(2, 12) : pick(2, 255));
    int unsigned l_cb = num_cb > 1 ? 24 : 0;
    int unsigned low = 2 * z + 1 > l_cb + 1 ? 2 * z + 1 : l_cb + 1;
    int unsigned kprime = pick(low, k);
    int unsigned ncb = chance(50) ? 0 : pick(k - 2 * z, n);
    int unsigned e_switch = pick(0, num_cb);
    int unsigned e0 = qm * pick(0, chance(20) ? 10 : 'hFFFFFF / 8);
    int unsigned e1 = qm * pick(0, chance(20) ? 10 : 'hFFFFFF / 8);
    bit crc16 = 1'(pick(0, 1));
    while (kprime < k && ((num_cb * (kprime - l_cb)) & 7) != 0) kprime++;
    if (chance(15)) begin
      // payload near its 8-bit floor
      num_cb = chance(50) ? 1 : pick(2, 8);
      l_cb = num_cb > 1 ? 24 : 0;
      kprime = l_cb + pick(1, 40);
      z = 2;
      k = bg2 ? 20 : 44;
      n = bg2 ? 100 : 132;
      ncb = 0;
      e_switch = pick(0, num_cb);
    end
    case (chance(50) ? pick(0, 11) : 99)
      0: z = pick(0, 511);
      1: qm = pick(0, 15);
      2: num_cb = chance(50) ? 0 : pick(0, 255);
      3: kprime = chance(50) ? 2 * z + pick(0, 1) : k + pick(0, 1);
      4: kprime = chance(50) ? l_cb + pick(0, 1) : pick(0, 'h3FFF);
      5: ncb = chance(50) ? k - 2 * z - pick(0, 1) : n + pick(0, 1);
      6: e_switch = num_cb + pick(0, 2);
      7: e0 = (e0 + pick(1, 5)) & 'hFFFFFF;
      8: e1 = (e1 + pick(1, 5)) & 'hFFFFFF;
      9: kprime = kprime + 1;
      10: d[128 + 64 * pick(0, 1) + 48 + pick(0, 15)] = 1'b1;
      11: begin
        e0 = e0 + (chance(50) ? 2 : 4);
        e1 = e1 + (chance(50) ? 0 : 2);
      end
      default: ;
    endcase
    d[7:0]   = 8'(OpLdpcEnc);
    d[8]     = bg2;
    d[10:9]  = 2'(pick(0, 3));
    d[14:11] = 4'(qm);
    d[26]    = crc16;
    d[25:15] = chance(50) ? 11'(abj_rand(3)) : '0;
    d[31:27] = 5'(pick(0, 31));
    d[63:32] = abj_rand(3);
    d[64+:9] = 9'(z);
    d[80+:14] = 14'(kprime & 'h3FFF);
    d[96+:16] = 16'(ncb & 'hFFFF);
    d[112+:8] = 8'(num_cb);
    d[120+:8] = 8'(abj_rand(3));
    d[128+:48] = 48'({abj_rand(3), abj_rand(3)});
    d[192+:48] = 48'({abj_rand(3), abj_rand(3)});
    d[256+:24] = 24'(e0);
    d[288+:24] = 24'(e1);
    d[320+:8]  = 8'(e_switch);
    if (chance(10)) d[280+:8] = 8'(abj_rand(3));
    if (chance(10)) d[312+:8] = 8'(abj_rand(3));
    if (chance(10)) d[511:328] = 184'({6{abj_rand(3)}});
    return d;
  endfunction

  function automatic desc_raw_t random_other();
    desc_raw_t d;
    for (int w = 0; w < 16; w++) d[32*w+:32] = abj_rand(3);
    d[7:0] = chance(85) ? 8'(pick(1, 3)) : 8'(abj_rand(3));
    if (chance(80)) begin
      d[64+:9] = 9'(lifting[pick(0, 50)]);
      d[80+:14] = 14'(pick(0, 9000));
      d[14:11] = 4'(pick(0, 8));
      d[64+:13] = d[7:0] == 8'(OpTurbo) ? 13'(8 * pick(5, 768)) : d[64+:13];
    end
    for (int a = 2; a < 8; a++) if (chance(80)) d[64*a+48+:16] = '0;
    return d;
  endfunction

  // RUN
  int expected[int];
  job_kind_t expected_kind[int];
  int checked = 0;
  int errors = 0;
  int enc_ok = 0;
  int enc_bad = 0;
  int enc_qm6_ok = 0;
  int enc_residue_bad = 0;  // QM 6, even E, failing on its residue modulo 3 alone
  int other_ok = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (!expected.exists(int'(out_tag))) begin
        errors++;
        $error("verdict for tag %0d, which was not sent", out_tag);
      end else begin
        if (int'(verdict) != expected[int'(out_tag)]) begin
          errors++;
          if (errors <= 10) $error("tag %0d: verdict %0d, model %0d", out_tag, verdict, expected[int'(out_tag)]);
        end
        if (kind != expected_kind[int'(out_tag)]) begin
          errors++;
          if (errors <= 10) $error("tag %0d: opcode class %b, expected %b", out_tag, kind, expected_kind[int'(out_tag)]);
        end
        expected.delete(int'(out_tag));
        expected_kind.delete(int'(out_tag));
        checked++;
      end
    end
  end

  function automatic bit residue_only(desc_raw_t d);
    desc_raw_t copy = d;
    int unsigned e0 = 32'(d[256+:24]);
    int unsigned e1 = 32'(d[288+:24]);
    if (d[7:0] != 8'(OpLdpcEnc) || d[14:11] != 4'd6) return 0;
    copy[14:11] = 4'd2;
    for (int b = 0; b < 64; b++) abj_mem_write8(Scratch + 64 + longint'(b), int'(copy[8*b+:8]));
    return abj_model_desc_check(Scratch + 64) == 0 && ((e0 % 3) != 0 || (e1 % 3) != 0);
  endfunction

  initial begin
    automatic int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom);
    abj_mem_init(seed);
    valid = 1'b0;
    tag = '0;
    desc = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned i = 0; i < Count; i++) begin
      automatic desc_raw_t d = chance(75) ? random_enc() : random_other();
      automatic int status;
      @(negedge clk);
      for (int b = 0; b < 64; b++) abj_mem_write8(Scratch + longint'(b), int'(d[8*b+:8]));
      status = abj_model_desc_check(Scratch);
      expected[int'(i % (1 << TagBits))] = status;
      expected_kind[int'(i % (1 << TagBits))] = '{code_load: d[7:0] == 8'(OpCodeLoad), encode: d[7:0] == 8'(OpLdpcEnc),
                                                  table_job: d[7:0] inside {8'(OpLdpc), 8'(OpLdpcEnc)}};
      if (d[7:0] == 8'(OpLdpcEnc)) begin
        if (status == 0) enc_ok++;
        else enc_bad++;
        if (status == 0 && d[14:11] == 4'd6) enc_qm6_ok++;
        if (status != 0 && residue_only(d)) enc_residue_bad++;
      end else if (status == 0) begin
        other_ok++;
      end
      valid = 1'b1;
      tag = TagBits'(i);
      desc = d;
    end
    @(negedge clk);
    valid = 1'b0;
    repeat (5) @(negedge clk);
    $display("%0d verdicts checked: LDPC_ENC %0d OK and %0d DESC_ERROR (%0d OK at QM 6, %0d failing on E modulo 3 alone), %0d other OK",
             checked, enc_ok, enc_bad, enc_qm6_ok, enc_residue_bad, other_ok);
    if (checked != Count) begin
      errors++;
      $error("%0d of %0d verdicts seen", checked, Count);
    end
    if (enc_ok < 1000 || enc_bad < 1000 || enc_qm6_ok < 100 || enc_residue_bad < 100 || other_ok < 1000) begin
      errors++;
      $error("the random descriptors reached too few of the cases counted above");
    end
    if (errors != 0) $fatal(1, "FAIL desc_check_random: %0d errors", errors);
    $display("PASS desc_check_random");
    $finish;
  end

endmodule
