// Field checks of a fetched descriptor, two pipeline stages.
module abj_desc_check
  import abj_pkg::*;
#(
    parameter int unsigned TagBits = 4
) (
    input  logic                    clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    valid_i,
    input  logic      [TagBits-1:0] tag_i,
    input  desc_raw_t               desc_i,
    output logic                    valid_o,
    output logic      [TagBits-1:0] tag_o,
    output status_e                 verdict_o,
    output job_kind_t               kind_o
);

  localparam int unsigned ZBits = 9;
  localparam int unsigned KBits = 15;
  localparam int unsigned NBits = 16;

  // LIFTING SIZES
  function automatic logic lifting_size_ok(logic [ZBits-1:0] z);
    unique case (z)
      9'd2, 9'd4, 9'd8, 9'd16, 9'd32, 9'd64, 9'd128, 9'd256,
      9'd3, 9'd6, 9'd12, 9'd24, 9'd48, 9'd96, 9'd192, 9'd384,
      9'd5, 9'd10, 9'd20, 9'd40, 9'd80, 9'd160, 9'd320,
      9'd7, 9'd14, 9'd28, 9'd56, 9'd112, 9'd224,
      9'd9, 9'd18, 9'd36, 9'd72, 9'd144, 9'd288,
      9'd11, 9'd22, 9'd44, 9'd88, 9'd176, 9'd352,
      9'd13, 9'd26, 9'd52, 9'd104, 9'd208,
      9'd15, 9'd30, 9'd60, 9'd120, 9'd240:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // TURBO BLOCK SIZES
  function automatic logic turbo_size_ok(logic [12:0] k);
    if (k >= 13'd40 && k <= 13'd512) begin
      return k[2:0] == 3'd0;
    end else if (k > 13'd512 && k <= 13'd1024) begin
      return k[3:0] == 4'd0;
    end else if (k > 13'd1024 && k <= 13'd2048) begin
      return k[4:0] == 5'd0;
    end else if (k > 13'd2048 && k <= 13'd6144) begin
      return k[5:0] == 6'd0;
    end
    return 1'b0;
  endfunction

  // RESIDUE MODULO 3
  // Digits of base 4 are summed, because 4 is 1 modulo 3. The sum of twelve digits is at most
  // 36, and folding it twice leaves 0 to 4.
  function automatic logic [5:0] digit_sum(logic [23:0] value);
    logic [5:0] sum;
    sum = '0;
    for (int i = 0; i < 12; i++) begin
      sum = sum + 6'(value[2*i+:2]);
    end
    return sum;
  endfunction

  function automatic logic multiple_of_3(logic [5:0] sum);
    logic [3:0] fold;
    logic [2:0] rest;
    fold = 4'(sum[1:0]) + 4'(sum[3:2]) + 4'(sum[5:4]);
    rest = 3'(fold[1:0]) + 3'(fold[3:2]);
    return rest == 3'd0 || rest == 3'd3;
  endfunction

  // QM 6 also needs the residue modulo 3, which stage 2 adds.
  function automatic logic qm_low_bits_ok(logic [3:0] qm, logic [2:0] e);
    unique case (qm)
      4'd2, 4'd6: return e[0] == 1'b0;
      4'd4:       return e[1:0] == 2'd0;
      4'd8:       return e[2:0] == 3'd0;
      default:    return 1'b1;
    endcase
  endfunction

  // STAGE 1: FIELD DECODE
  // Each view reads only the fields that are checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  ldpc_desc_t      ldpc;
  enc_desc_t       enc;
  turbo_desc_t     turbo;
  code_load_desc_t code_load;
  desc_ctrl_t      ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ldpc      = ldpc_desc_t'(desc_i);
  assign enc       = enc_desc_t'(desc_i);
  assign turbo     = turbo_desc_t'(desc_i);
  assign code_load = code_load_desc_t'(desc_i);
  assign ctrl      = ldpc.ctrl;

  logic             is_ldpc;
  logic             is_enc;
  logic             is_turbo;
  logic             is_code_load;
  logic             ldpc_addr_ok;
  logic             enc_addr_ok;
  logic             turbo_addr_ok;
  logic             code_load_addr_ok;
  logic             code_fields_ok;
  logic             ldpc_fields_ok;
  logic             enc_fields_ok;
  logic             turbo_fields_ok;
  logic [     13:0] enc_bits;
  logic             enc_payload_short;
  logic             use_e0;
  logic             use_e1;
  logic [      7:0] rows;
  logic [ZBits-1:0] z;
  logic [KBits-1:0] k_bits;
  logic [KBits-1:0] kprime_min;
  logic [NBits-1:0] n_bits;
  logic [NBits-1:0] ncb_min;
  logic [      2:0] byte_residue;

  assign is_ldpc = ctrl.opcode == 8'(OpLdpc);
  assign is_enc = ctrl.opcode == 8'(OpLdpcEnc);
  assign is_turbo = ctrl.opcode == 8'(OpTurbo);
  assign is_code_load = ctrl.opcode == 8'(OpCodeLoad);

  assign ldpc_addr_ok = ldpc.in_addr[63:48] == '0 && ldpc.out_addr[63:48] == '0
                        && ldpc.harq_rd_addr[63:48] == '0 && ldpc.harq_wr_addr[63:48] == '0
                        && ldpc.cb_addr[63:48] == '0 && ldpc.order_addr[63:48] == '0;
  assign enc_addr_ok = enc.in_addr[63:48] == '0 && enc.out_addr[63:48] == '0;
  assign turbo_addr_ok = turbo.in_addr[63:48] == '0 && turbo.out_addr[63:48] == '0;
  assign code_load_addr_ok = code_load.table_addr[63:48] == '0;

  assign z = ldpc.z;
  assign rows = ctrl.bg2 ? 8'(Bg2Rows) : 8'(Bg1Rows);

  // K = 22Z or 10Z, N = 66Z or 50Z, K - 2Z = 20Z or 8Z
  assign k_bits     = ctrl.bg2 ? (KBits'(z) << 3) + (KBits'(z) << 1)
                               : (KBits'(z) << 4) + (KBits'(z) << 2) + (KBits'(z) << 1);
  assign n_bits     = ctrl.bg2 ? (NBits'(z) << 5) + (NBits'(z) << 4) + (NBits'(z) << 1)
                               : (NBits'(z) << 6) + (NBits'(z) << 1);
  assign ncb_min = ctrl.bg2 ? NBits'(z) << 3 : (NBits'(z) << 4) + (NBits'(z) << 2);
  // With more than one code block K' must also exceed L_CB = 24. Below Z = 12 that bound is
  // the larger one and replaces 2Z + 1, which keeps stage 2 at one compare.
  assign kprime_min = (ldpc.num_cb > 8'd1 && z < 9'd12) ? KBits'(25)
                                                        : (KBits'(z) << 1) + KBits'(1);

  // L_CB is 0 or 24, so C * (K' - L_CB) is a whole number of bytes exactly when
  // the low three bits of C * K' are zero.
  assign byte_residue = 3'(ldpc.num_cb[2:0] * ldpc.kprime[2:0]);

  // Z, QM, NUM_CB and the byte rule are shared by decoding and encoding.
  assign code_fields_ok = lifting_size_ok(z) && ctrl.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8}
                          && ldpc.num_cb != '0 && byte_residue == '0;

  assign ldpc_fields_ok = code_fields_ok && ctrl.maxit != '0 && ctrl.harq != 2'd3
                          && (ldpc.layers == '0 || (ldpc.layers >= 8'd4 && ldpc.layers <= rows));

  // The payload A = B - L_TB must be at least 8 bits. B = C * (K' - L_CB) passes the byte rule,
  // so A falls short only when B is 8, 16 or 24, which needs C and K' - L_CB both below 32.
  // A K' at or below L_CB fails the range check of stage 2 whatever this gives.
  assign enc_bits = enc.kprime - ((enc.num_cb > 8'd1) ? 14'd24 : 14'd0);
  assign enc_payload_short = enc_bits < 14'd32 && enc.num_cb < 8'd32
                             && 10'(enc_bits[4:0]) * 10'(enc.num_cb[4:0])
                                <= (ctrl.tb_crc16 ? 10'd16 : 10'd24);

  assign use_e0 = enc.e_switch != '0;
  assign use_e1 = enc.e_switch != enc.num_cb;

  assign enc_fields_ok = code_fields_ok && !enc_payload_short && enc.e_switch <= enc.num_cb
                         && (!use_e0 || qm_low_bits_ok(ctrl.qm, enc.e0[2:0]))
                         && (!use_e1 || qm_low_bits_ok(ctrl.qm, enc.e1[2:0]));

  assign turbo_fields_ok = turbo_size_ok(turbo.k) && turbo.maxit != '0 && turbo.crc_sel != 2'd3;

  logic               s1_valid_q;
  logic [TagBits-1:0] s1_tag_q;
  job_kind_t          s1_kind_q;
  logic               s1_ldpc_q;  // LDPC or LDPC_ENC
  logic               s1_ok_q;
  logic               s1_e0_q;  // E0 must be a multiple of 3
  logic               s1_e1_q;
  logic [        5:0] s1_e0_sum_q;
  logic [        5:0] s1_e1_sum_q;
  logic [  KBits-1:0] s1_k_q;
  logic [  KBits-1:0] s1_kprime_min_q;
  logic [  KBits-1:0] s1_kprime_q;
  logic [  NBits-1:0] s1_n_q;
  logic [  NBits-1:0] s1_ncb_min_q;
  logic [  NBits-1:0] s1_ncb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_tag_q <= tag_i;
      s1_kind_q <= '{code_load: is_code_load, encode: is_enc, table_job: is_ldpc || is_enc};
      s1_ldpc_q <= is_ldpc || is_enc;
      s1_ok_q         <= (is_ldpc && ldpc_addr_ok && ldpc_fields_ok)
                         || (is_enc && enc_addr_ok && enc_fields_ok)
                         || (is_turbo && turbo_addr_ok && turbo_fields_ok)
                         || (is_code_load && code_load_addr_ok);
      s1_e0_q <= is_enc && ctrl.qm == 4'd6 && use_e0;
      s1_e1_q <= is_enc && ctrl.qm == 4'd6 && use_e1;
      s1_e0_sum_q <= digit_sum(enc.e0);
      s1_e1_sum_q <= digit_sum(enc.e1);
      s1_k_q <= k_bits;
      s1_kprime_min_q <= kprime_min;
      s1_kprime_q <= KBits'(ldpc.kprime);
      s1_n_q <= n_bits;
      s1_ncb_min_q <= ncb_min;
      s1_ncb_q <= ldpc.ncb;
    end
  end

  // STAGE 2: RANGE CHECKS AND VERDICT
  logic    ldpc_range_ok;
  status_e verdict;

  assign ldpc_range_ok = s1_kprime_q >= s1_kprime_min_q && s1_kprime_q <= s1_k_q
                         && (s1_ncb_q == '0 || (s1_ncb_q >= s1_ncb_min_q && s1_ncb_q <= s1_n_q));

  assign verdict = (s1_ok_q && (!s1_ldpc_q || ldpc_range_ok)
                    && (!s1_e0_q || multiple_of_3(s1_e0_sum_q))
                    && (!s1_e1_q || multiple_of_3(s1_e1_sum_q))) ? StOk : StDescError;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      tag_o     <= s1_tag_q;
      verdict_o <= verdict;
      kind_o    <= s1_kind_q;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  verdict_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(verdict_o))
  else $error("abj_desc_check: unknown verdict");
`endif

endmodule
