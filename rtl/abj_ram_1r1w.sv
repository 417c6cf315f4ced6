// Simple dual-port synchronous RAM wrapper, one read and one write port.
module abj_ram_1r1w #(
    parameter int unsigned Words = 32,
    parameter int unsigned Bits = 46,
    localparam int unsigned AddrBits = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                clk_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [    Bits-1:0] rdata_o,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [    Bits-1:0] wdata_i
);

  localparam int unsigned FlopLimit = 4096;  // bits kept in flops
  localparam bit UseFlops = Words * Bits <= FlopLimit;
  localparam int unsigned MacroWords = (Words <= 32) ? 32 : 128;
  localparam int unsigned MacroBits = (MacroWords == 32) ? 46 : 64;
  localparam int unsigned MacroAddrBits = $clog2(MacroWords);
  localparam int unsigned Columns = (Bits + MacroBits - 1) / MacroBits;
  localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned Slots = (Rows > 1) ? (1 << RowBits) : 1;

  if (UseFlops) begin : gen_flops

    // FLOP ARRAY
    logic [Bits-1:0] mem_q[Words];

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

  end else begin : gen_macros

    // ADDRESS SPLIT
    logic [    MacroAddrBits-1:0]                        rword;
    logic [    MacroAddrBits-1:0]                        wword;
    logic [          RowBits-1:0]                        rrow;
    logic [          RowBits-1:0]                        wrow;
    logic [Columns*MacroBits-1:0]                        wdata;
    logic [            Slots-1:0][Columns*MacroBits-1:0] rdata;

    assign rword = MacroAddrBits'(raddr_i);
    assign wword = MacroAddrBits'(waddr_i);
    assign rrow  = (Rows > 1) ? RowBits'(raddr_i >> MacroAddrBits) : '0;
    assign wrow  = (Rows > 1) ? RowBits'(waddr_i >> MacroAddrBits) : '0;
    assign wdata = (Columns * MacroBits)'(wdata_i);

    // MACRO TILES
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic ren;
      logic wen;

      assign ren = re_i && (rrow == RowBits'(r));
      assign wen = we_i && (wrow == RowBits'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (MacroWords == 32) begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (rword),
              .rdata_out(rdata[r][c*MacroBits+:MacroBits]),
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (wword),
              .wdata_in (wdata[c*MacroBits+:MacroBits]),
              .wmask_in ('1)
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (rword),
              .rdata_out(rdata[r][c*MacroBits+:MacroBits]),
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (wword),
              .wdata_in (wdata[c*MacroBits+:MacroBits]),
              .wmask_in ('1)
          );
        end
      end
    end

    // OUTPUT SELECT
    if (Rows == 1) begin : gen_one_row
      assign rdata_o = Bits'(rdata[0]);
    end else begin : gen_row_select
      logic [RowBits-1:0] rrow_q;

      always_ff @(posedge clk_i) begin
        if (re_i) rrow_q <= rrow;
      end

      for (genvar r = Rows; r < Slots; r++) begin : gen_pad
        assign rdata[r] = '0;
      end

      assign rdata_o = Bits'(rdata[rrow_q]);
    end

  end

`ifndef SYNTHESIS
  // ASSERTIONS
  raddr_in_range_a :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Words))
  else $error("abj_ram_1r1w: read address %0d out of range", raddr_i);

  waddr_in_range_a :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Words))
  else $error("abj_ram_1r1w: write address %0d out of range", waddr_i);

  // The register file macro returns X for a read of the word written in the same cycle.
  if (!UseFlops) begin : gen_macro_checks
    read_write_apart_a :
    assert property (@(posedge clk_i) re_i && we_i |-> raddr_i != waddr_i)
    else $error("abj_ram_1r1w: read and write of address %0d in one cycle", raddr_i);
  end
`endif

endmodule
