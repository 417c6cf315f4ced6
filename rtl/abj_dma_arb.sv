// Round-robin arbiter that moves past the winner when the grant is taken.
module abj_dma_arb #(
    parameter int unsigned Ports = 8,
    localparam int unsigned IndexBits = (Ports > 1) ? $clog2(Ports) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [    Ports-1:0] request_i,
    input  logic                 take_i,     // the granted request is consumed
    output logic                 valid_o,
    output logic [IndexBits-1:0] index_o,
    output logic [    Ports-1:0] grant_o     // one-hot form of index_o, zero when idle
);

  logic [IndexBits-1:0] last_q;  // most recent winner

  // SEARCH FROM THE PORT AFTER THE LAST WINNER
  logic [Ports-1:0] after_last;
  logic [Ports-1:0] masked;

  assign after_last[0] = 1'b0;

  for (genvar port = 1; port < Ports; port++) begin : g_mask
    assign after_last[port] = (IndexBits'(port) > last_q);
  end

  assign masked = request_i & after_last;

  always_comb begin
    valid_o = 1'b0;
    index_o = '0;
    for (int unsigned port = Ports; port > 0; port--) begin
      if (request_i[port-1]) begin
        valid_o = 1'b1;
        index_o = IndexBits'(port - 1);
      end
    end
    for (int unsigned port = Ports; port > 0; port--) begin
      if (masked[port-1]) begin
        index_o = IndexBits'(port - 1);
      end
    end
  end

  // ONE-HOT GRANT
  // The one-hot grant is the lowest set bit of the masked requests followed by all requests,
  // so that wide selects need no index decode. Each bit looks at the bits below it in
  // parallel rather than through a carry chain.
  logic [2*Ports-1:0] both;
  logic [2*Ports-1:0] first;

  assign both = {request_i, masked};

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < 2 * Ports; bit_index++) begin
      logic [2*Ports-1:0] below;
      below = ((2 * Ports)'(1) << bit_index) - 1'b1;
      first[bit_index] = both[bit_index] && ((both & below) == '0);
    end
  end

  assign grant_o = first[Ports-1:0] | first[2*Ports-1:Ports];

  // LAST WINNER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IndexBits'(Ports - 1);
    end else if (take_i && valid_o) begin
      last_q <= index_o;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  grant_is_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> request_i[index_o])
  else $error("abj_dma_arb: grant to an idle port");
  take_needs_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_o)
  else $error("abj_dma_arb: take without a grant");
  idle_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o |-> index_o == '0)
  else $error("abj_dma_arb: index moves while nothing is granted");
  grant_matches_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_o == (valid_o ? Ports'(1) << index_o : '0))
  else $error("abj_dma_arb: one-hot grant differs from the index");

  // A waiting port sees at most Ports - 1 grants to other ports before its own
  logic [Ports-1:0][IndexBits:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        if (!request_i[port] || (take_i && valid_o && index_o == IndexBits'(port))) begin
          passed_q[port] <= '0;
        end else if (take_i && valid_o) begin
          passed_q[port] <= passed_q[port] + 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_fair
    round_robin_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(passed_q[port]) < Ports)
    else $error("abj_dma_arb: port %0d passed over %0d times", port, passed_q[port]);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
