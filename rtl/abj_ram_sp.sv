// Single-port synchronous RAM wrapper with one-cycle read latency.
module abj_ram_sp #(
    parameter int unsigned Words = 128,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddrBits = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                clk_i,
    input  logic                en_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [    Bits-1:0] wdata_i,
    output logic [    Bits-1:0] rdata_o
);

  localparam int unsigned FlopLimit = 4096;  // bits kept in flops
  localparam int unsigned MacroBits = 64;
  localparam int unsigned MacroWords = (Words <= 128) ? 128 : 256;
  localparam int unsigned MacroAddrBits = $clog2(MacroWords);
  localparam int unsigned Columns = (Bits + MacroBits - 1) / MacroBits;
  localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned Slots = (Rows > 1) ? (1 << RowBits) : 1;

  if (Words * Bits <= FlopLimit) begin : gen_flops

    // FLOP ARRAY
    logic [Bits-1:0] mem_q[Words];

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

  end else begin : gen_macros

    // ADDRESS SPLIT
    logic [    MacroAddrBits-1:0]                        word;
    logic [          RowBits-1:0]                        row;
    logic [Columns*MacroBits-1:0]                        wdata;
    logic [            Slots-1:0][Columns*MacroBits-1:0] rdata;

    assign word  = MacroAddrBits'(addr_i);
    assign row   = (Rows > 1) ? RowBits'(addr_i >> MacroAddrBits) : '0;
    assign wdata = (Columns * MacroBits)'(wdata_i);

    // MACRO TILES
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic ce;

      assign ce = en_i && (row == RowBits'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (MacroWords == 128) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (wdata[c*MacroBits+:MacroBits]),
              .rd_out (rdata[r][c*MacroBits+:MacroBits])
          );
        end else begin : gen_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (wdata[c*MacroBits+:MacroBits]),
              .rd_out (rdata[r][c*MacroBits+:MacroBits])
          );
        end
      end
    end

    // OUTPUT SELECT
    if (Rows == 1) begin : gen_one_row
      assign rdata_o = Bits'(rdata[0]);
    end else begin : gen_row_select
      logic [RowBits-1:0] row_q;

      always_ff @(posedge clk_i) begin
        if (en_i) row_q <= row;
      end

      for (genvar r = Rows; r < Slots; r++) begin : gen_pad
        assign rdata[r] = '0;
      end

      assign rdata_o = Bits'(rdata[row_q]);
    end

  end

`ifndef SYNTHESIS
  // ASSERTIONS
  addr_in_range_a :
  assert property (@(posedge clk_i) en_i |-> (32'(addr_i) < Words))
  else $error("abj_ram_sp: address %0d out of range", addr_i);

  // The macro overwrites its whole array when write enable or address is unknown in an access.
  control_known_a :
  assert property (@(posedge clk_i) en_i |-> !$isunknown({we_i, addr_i}))
  else $error("abj_ram_sp: unknown write enable or address in an access");
`endif

endmodule
