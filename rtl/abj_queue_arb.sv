// Job start arbitration, highest priority first and round-robin within a priority.
module abj_queue_arb #(
    parameter  int unsigned Queues   = 4,
    localparam int unsigned RingBits = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int unsigned Levels   = 4
) (
    input  logic                     clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [  Queues-1:0]      ready_i,
    input  logic [  Queues-1:0][1:0] priority_i,
    output logic                     valid_o,
    output logic [RingBits-1:0]      grant_o,
    input  logic                     accept_i
);

  logic [Levels-1:0][RingBits-1:0] last_q;
  logic [       1:0]               top_level;
  logic [Queues-1:0]               candidate;

  // HIGHEST PRIORITY
  always_comb begin
    top_level = '0;
    for (int level = 0; level < Levels; level++) begin
      for (int q = 0; q < Queues; q++) begin
        if (ready_i[q] && 32'(priority_i[q]) == level) begin
          top_level = 2'(level);
        end
      end
    end
  end

  for (genvar q = 0; q < Queues; q++) begin : gen_candidate
    assign candidate[q] = ready_i[q] && priority_i[q] == top_level;
  end

  // ROUND-ROBIN WITHIN THE LEVEL
  always_comb begin
    grant_o = last_q[top_level];
    for (int k = Queues; k >= 1; k--) begin
      if (candidate[RingBits'(32'(last_q[top_level])+k)]) begin
        grant_o = RingBits'(32'(last_q[top_level]) + k);
      end
    end
  end

  assign valid_o = |ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= {Levels{RingBits'(Queues - 1)}};
    end else if (accept_i) begin
      last_q[top_level] <= grant_o;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  grant_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> ready_i[grant_o])
  else $error("abj_queue_arb: grant to a ring with nothing ready");

  logic higher_ready;

  always_comb begin
    higher_ready = 1'b0;
    for (int q = 0; q < Queues; q++) begin
      higher_ready |= ready_i[q] && priority_i[q] > priority_i[grant_o];
    end
  end

  grant_highest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !higher_ready)
  else $error("abj_queue_arb: grant below the highest ready priority");

  accept_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> valid_o)
  else $error("abj_queue_arb: accept without a grant");
`endif

endmodule
