// Radix-2 add-compare-select over the eight-state LTE trellis on metrics held modulo 2^12.
module abj_turbo_acs #(
    parameter  bit          Backward   = 1'b0,
    parameter  int unsigned MetricBits = abj_pkg::TurboMetricBits,
    localparam int unsigned States     = abj_pkg::TurboStates
) (
    input  logic [States-1:0][MetricBits-1:0]                 metric_i,
    input  logic [       1:0][           1:0][MetricBits-1:0] gamma_i,   // [u][p]
    output logic [States-1:0][MetricBits-1:0]                 metric_o
);

  // State s holds s1 in bit 0, s2 in bit 1 and s3 in bit 2. Input u moves s to
  // (a, s1, s2) with a = u ^ s2 ^ s3 and parity p = a ^ s1 ^ s3.

  // The modular difference decides while the spread stays below 2^(MetricBits-1).
  function automatic logic [MetricBits-1:0] mod_max(input logic [MetricBits-1:0] a,
                                                    input logic [MetricBits-1:0] b);
    logic [MetricBits-1:0] diff;
    diff = a - b;
    return diff[MetricBits-1] ? b : a;
  endfunction

  always_comb begin
    for (int s = 0; s < States; s++) begin
      logic [1:0][MetricBits-1:0] cand;
      for (int c = 0; c < 2; c++) begin
        logic       s1;
        logic       s2;
        logic       s3;
        logic       a;
        logic       u;
        logic       p;
        logic [2:0] other;
        if (Backward) begin
          // s is the state before the step, c the input bit
          s1 = s[0];
          s2 = s[1];
          s3 = s[2];
          u = c[0];
          a = u ^ s2 ^ s3;
          p = a ^ s1 ^ s3;
          other = {s2, s1, a};
        end else begin
          // s is the state after the step, c its s3 before the step
          a = s[0];
          s1 = s[1];
          s2 = s[2];
          s3 = c[0];
          u = a ^ s2 ^ s3;
          p = a ^ s1 ^ s3;
          other = {s3, s2, s1};
        end
        cand[c] = metric_i[other] + gamma_i[u][p];
      end
      metric_o[s] = mod_max(cand[0], cand[1]);
    end
  end

endmodule
