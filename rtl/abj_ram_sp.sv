// Single-port synchronous RAM wrapper with one-cycle read latency.
module abj_ram_sp #(
  parameter int unsigned Words = 128,
  parameter int unsigned Bits  = 64,
  localparam int unsigned AddrBits = (Words > 1) ? $clog2(Words) : 1
) (
  input  logic                clk_i,
  input  logic                en_i,
  input  logic                we_i,
  input  logic [AddrBits-1:0] addr_i,
  input  logic [Bits-1:0]     wdata_i,
  output logic [Bits-1:0]     rdata_o
);

  // BEHAVIOURAL MODEL
  logic [Bits-1:0] mem_q [Words];

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  addr_in_range_a : assert property (@(posedge clk_i) en_i |-> (32'(addr_i) < Words))
    else $error("abj_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
