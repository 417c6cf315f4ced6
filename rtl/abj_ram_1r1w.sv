// Simple dual-port synchronous RAM wrapper, one read and one write port.
module abj_ram_1r1w #(
  parameter int unsigned Words = 32,
  parameter int unsigned Bits  = 46,
  localparam int unsigned AddrBits = (Words > 1) ? $clog2(Words) : 1
) (
  input  logic                clk_i,
  input  logic                re_i,
  input  logic [AddrBits-1:0] raddr_i,
  output logic [Bits-1:0]     rdata_o,
  input  logic                we_i,
  input  logic [AddrBits-1:0] waddr_i,
  input  logic [Bits-1:0]     wdata_i
);

  // BEHAVIOURAL MODEL
  logic [Bits-1:0] mem_q [Words];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // A read of the address written in the same cycle returns the old word.
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  raddr_in_range_a : assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Words))
    else $error("abj_ram_1r1w: read address %0d out of range", raddr_i);
  waddr_in_range_a : assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Words))
    else $error("abj_ram_1r1w: write address %0d out of range", waddr_i);
`endif

endmodule
