// Reset synchronizer with asynchronous assertion and two-flop release.
module abj_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The output is also sampled by assertions, which lint counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset on the clock, which builds no flop.
  /* verilator lint_off SYNCASYNCNET */
  release_after_two_edges_a :
  assert property (@(posedge clk_i) (!rst_ni ##1 rst_ni [* 3]) |-> rst_no && $past(!rst_no))
  else $error("abj_rst_sync: reset not released on the second edge");

  assert_while_low_a :
  assert property (@(posedge clk_i) !rst_ni |=> !rst_no)
  else $error("abj_rst_sync: reset output high after the input was low");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
