// One max-log-MAP SISO: branch inputs, backward and forward recursions and the extrinsic pipeline.
module abj_turbo_siso_lane #(
    parameter int unsigned MetricBits = abj_pkg::TurboMetricBits,
    parameter int unsigned InBits = abj_pkg::TurboInBits,
    parameter int unsigned ExtBits = abj_pkg::TurboExtBits,
    localparam int unsigned States = abj_pkg::TurboStates,
    localparam int unsigned SumBits = ExtBits + 1,  // Ls + La
    localparam int unsigned BothBits = ExtBits + 2,  // Ls + La + Lp
    localparam int unsigned StepBits = 2 * InBits + ExtBits,
    localparam int unsigned WordBits = States * MetricBits + BothBits + SumBits + InBits
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // FETCHED STEP {ls, lp, la}
    input logic                in_valid_i,
    input logic [StepBits-1:0] in_i,

    // BACKWARD RECURSION
    input  logic                                beta_step_i,
    input  logic                                beta_load_i,
    input  logic [  States-1:0][MetricBits-1:0] beta_end_i,
    input  logic                                beta_capture_i,
    output logic [  States-1:0][MetricBits-1:0] beta_start_o,
    output logic [WordBits-1:0]                 wb_wdata_o,

    // FORWARD RECURSION
    input  logic                                alpha_load_i,
    input  logic [  States-1:0][MetricBits-1:0] alpha_init_i,
    input  logic                                rd_valid_i,
    input  logic [WordBits-1:0]                 wb_rdata_i,
    input  logic                                alpha_step_i,
    output logic [  States-1:0][MetricBits-1:0] alpha_o,

    // OUTPUTS
    input  logic [        4:0] scale_i,
    output logic [ExtBits-1:0] le_o,
    output logic               hard_o
);

  typedef logic [States-1:0][MetricBits-1:0] vector_t;

  typedef struct packed {
    vector_t                    beta;  // beta_(k+1)
    logic signed [BothBits-1:0] both;  // Ls + La + Lp
    logic signed [SumBits-1:0]  sa;    // Ls + La
    logic signed [InBits-1:0]   lp;
  } word_t;

  function automatic logic [1:0][1:0][MetricBits-1:0] gammas(input logic signed [BothBits-1:0] both,
                                                             input logic signed [SumBits-1:0] sa,
                                                             input logic signed [InBits-1:0] lp);
    gammas[0][0] = MetricBits'(both);
    gammas[0][1] = MetricBits'(sa);
    gammas[1][0] = MetricBits'(lp);
    gammas[1][1] = '0;
  endfunction

  // BRANCH INPUTS
  logic signed [  InBits-1:0] ls;
  logic signed [  InBits-1:0] lp;
  logic signed [ ExtBits-1:0] la;
  logic signed [ SumBits-1:0] sa;
  logic signed [BothBits-1:0] both_q;
  logic signed [ SumBits-1:0] sa_q;
  logic signed [  InBits-1:0] lp_q;

  assign {ls, lp, la} = in_i;
  assign sa = SumBits'(ls) + SumBits'(la);

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      both_q <= BothBits'(sa) + BothBits'(lp);
      sa_q   <= sa;
      lp_q   <= lp;
    end
  end

  // BACKWARD RECURSION
  // The end vector of the next window is loaded while the last step of the current one is
  // computed, so the recursion runs without a gap between windows.
  vector_t beta_q;
  vector_t beta_next;

  abj_turbo_acs #(
      .Backward  (1'b1),
      .MetricBits(MetricBits)
  ) u_beta_acs (
      .metric_i(beta_q),
      .gamma_i (gammas(both_q, sa_q, lp_q)),
      .metric_o(beta_next)
  );

  always_ff @(posedge clk_i) begin
    if (beta_load_i) begin
      beta_q <= beta_end_i;
    end else if (beta_step_i) begin
      beta_q <= beta_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beta_capture_i) begin
      beta_start_o <= beta_next;
    end
  end

  assign wb_wdata_o = {beta_q, both_q, sa_q, lp_q};

  // FORWARD RECURSION
  word_t   read_q;
  vector_t alpha_q;
  vector_t alpha_next;

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      read_q <= wb_rdata_i;
    end
  end

  abj_turbo_acs #(
      .Backward  (1'b0),
      .MetricBits(MetricBits)
  ) u_alpha_acs (
      .metric_i(alpha_q),
      .gamma_i (gammas(read_q.both, read_q.sa, read_q.lp)),
      .metric_o(alpha_next)
  );

  always_ff @(posedge clk_i) begin
    if (alpha_load_i) begin
      alpha_q <= alpha_init_i;
    end else if (alpha_step_i) begin
      alpha_q <= alpha_next;
    end
  end

  assign alpha_o = alpha_q;

  // EXTRINSIC AND HARD DECISION
  abj_turbo_siso_ext #(
      .MetricBits(MetricBits),
      .InBits    (InBits),
      .ExtBits   (ExtBits)
  ) u_ext (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(alpha_step_i),
      .alpha_i(alpha_q),
      .beta_i (read_q.beta),
      .sa_i   (read_q.sa),
      .lp_i   (read_q.lp),
      .scale_i(scale_i),
      .le_o   (le_o),
      .hard_o (hard_o)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // Modular compares are exact only while every vector fits in half the modulus.
  function automatic int spread(input vector_t vector);
    int lo;
    int hi;
    lo = 0;
    hi = 0;
    for (int s = 1; s < States; s++) begin
      int rel;
      rel = int'($signed(MetricBits'(vector[s] - vector[0])));
      if (rel < lo) lo = rel;
      if (rel > hi) hi = rel;
    end
    return hi - lo;
  endfunction

  beta_spread_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beta_step_i |-> spread(
      beta_q
  ) < (1 << (MetricBits - 1)))
  else $error("abj_turbo_siso_lane: beta spread %0d", spread(beta_q));

  alpha_spread_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alpha_step_i |-> spread(
      alpha_q
  ) < (1 << (MetricBits - 1)))
  else $error("abj_turbo_siso_lane: alpha spread %0d", spread(alpha_q));

  load_or_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alpha_load_i && alpha_step_i))
  else $error("abj_turbo_siso_lane: alpha load during a step");
`endif

endmodule
