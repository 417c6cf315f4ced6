// Extrinsic value and hard decision of one SISO step, six register stages after the metrics.
module abj_turbo_siso_ext #(
    parameter  int unsigned MetricBits = abj_pkg::TurboMetricBits,
    parameter  int unsigned InBits     = abj_pkg::TurboInBits,
    parameter  int unsigned ExtBits    = abj_pkg::TurboExtBits,
    localparam int unsigned States     = abj_pkg::TurboStates,
    localparam int unsigned SumBits    = ExtBits + 1,               // Ls + La
    localparam int unsigned LambdaBits = MetricBits + 2,            // alpha + beta + Lp, relative
    localparam int unsigned DiffBits   = LambdaBits + 1,
    localparam int unsigned ScaleBits  = 5,
    localparam int unsigned ProdBits   = DiffBits + ScaleBits - 1,
    localparam int unsigned ShiftBits  = ProdBits - 4
) (
    input  logic                                        clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input  logic                                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                        valid_i,
    input  logic        [   States-1:0][MetricBits-1:0] alpha_i,  // alpha_k, modulo
    input  logic        [   States-1:0][MetricBits-1:0] beta_i,   // beta_(k+1), modulo
    input  logic signed [  SumBits-1:0]                 sa_i,
    input  logic signed [   InBits-1:0]                 lp_i,
    input  logic        [ScaleBits-1:0]                 scale_i,  // S, 1 to 16
    output logic signed [  ExtBits-1:0]                 le_o,
    output logic                                        hard_o
);

  typedef logic signed [MetricBits-1:0] metric_t;
  typedef logic signed [LambdaBits-1:0] lambda_t;

  // Saturation is symmetric.
  localparam logic signed [ShiftBits-1:0] ExtMax = ShiftBits'((1 << (ExtBits - 1)) - 1);
  localparam logic signed [ShiftBits-1:0] ExtMin = -ExtMax;

  function automatic lambda_t lambda_max(input lambda_t a, input lambda_t b);
    return (a < b) ? b : a;
  endfunction

  // STAGE VALIDS
  logic [6:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[5:1], valid_i};
    end
  end

  // RELATIVE METRICS
  // Differences to state 0 are exact while the spread stays below 2^(MetricBits-1).
  metric_t [States-1:0] alpha_rel_q;
  metric_t [States-1:0] beta_rel_q;
  logic signed [SumBits-1:0] sa1_q;
  logic signed [InBits-1:0] lp1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int s = 0; s < States; s++) begin
        alpha_rel_q[s] <= alpha_i[s] - alpha_i[0];
        beta_rel_q[s]  <= beta_i[s] - beta_i[0];
      end
      sa1_q <= sa_i;
      lp1_q <= lp_i;
    end
  end

  // BRANCH SUMS AND FIRST MAXIMUM
  lambda_t [1:0][States-1:0] branch;
  lambda_t [1:0][States/2-1:0] pair_q;
  logic signed [SumBits-1:0] sa2_q;

  always_comb begin
    for (int s = 0; s < States; s++) begin
      for (int u = 0; u < 2; u++) begin
        logic       s1;
        logic       s2;
        logic       s3;
        logic       a;
        logic       p;
        logic [2:0] next;
        s1 = s[0];
        s2 = s[1];
        s3 = s[2];
        a = u[0] ^ s2 ^ s3;
        p = a ^ s1 ^ s3;
        next = {s2, s1, a};
        branch[u][s] = LambdaBits'(alpha_rel_q[s]) + LambdaBits'(beta_rel_q[next]) +
            (p ? lambda_t'(0) : LambdaBits'(lp1_q));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int u = 0; u < 2; u++) begin
        for (int i = 0; i < States / 2; i++) begin
          pair_q[u][i] <= lambda_max(branch[u][2*i], branch[u][2*i+1]);
        end
      end
      sa2_q <= sa1_q;
    end
  end

  // LAMBDA0 AND LAMBDA1
  lambda_t [1:0] lambda_q;
  logic signed [SumBits-1:0] sa3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int u = 0; u < 2; u++) begin
        lambda_q[u] <= lambda_max(lambda_max(pair_q[u][0], pair_q[u][1]),
                                  lambda_max(pair_q[u][2], pair_q[u][3]));
      end
      sa3_q <= sa2_q;
    end
  end

  // RAW EXTRINSIC AND A-POSTERIORI SIGN
  logic signed [DiffBits-1:0] ext_raw;
  logic signed [DiffBits:0] app;
  logic signed [DiffBits-1:0] ext_q;
  logic hard4_q;

  assign ext_raw = DiffBits'(lambda_q[0]) - DiffBits'(lambda_q[1]);
  assign app = (DiffBits + 1)'(sa3_q) + (DiffBits + 1)'(ext_raw);

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      ext_q   <= ext_raw;
      hard4_q <= app < 0;
    end
  end

  // SCALE
  logic signed [ProdBits-1:0] prod_q;
  logic hard5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      prod_q  <= ext_q * $signed({1'b0, scale_i});
      hard5_q <= hard4_q;
    end
  end

  // FLOOR AND SATURATE
  logic signed [ShiftBits-1:0] scaled;

  assign scaled = ShiftBits'(prod_q >>> 4);

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      if (scaled > ExtMax) begin
        le_o <= ExtBits'(ExtMax);
      end else if (scaled < ExtMin) begin
        le_o <= ExtBits'(ExtMin);
      end else begin
        le_o <= ExtBits'(scaled);
      end
      hard_o <= hard5_q;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The stored value keeps the sign of the scaled one and never exceeds it in magnitude.
  logic signed [ShiftBits-1:0] scaled_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) scaled_q <= scaled;
  end

  ext_no_wrap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[6] |->
                   ((scaled_q >= 0) == (le_o >= 0)) &&
                   ((scaled_q >= 0) ? (ShiftBits'(le_o) <= scaled_q) :
                                      (ShiftBits'(le_o) >= scaled_q)))
  else $error("abj_turbo_siso_ext: stored extrinsic %0d from %0d", le_o, scaled_q);
`endif

endmodule
