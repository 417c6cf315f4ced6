// Simulation model of the ASAP7 fakeram_256x64 macro, which synthesis takes from its Liberty file.
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem_q[256];

  // As in the platform's behavioural model, a write returns the old word and a cycle without
  // ce_in returns X. Readers must not rely on the output holding.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem_q[addr_in] <= wd_in;
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
