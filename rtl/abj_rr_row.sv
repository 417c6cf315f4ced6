// Landing row of one chunk of a buffered column, with filler and lane replication.
module abj_rr_row #(
    parameter int unsigned Lanes    = 128,
    parameter int unsigned Elements = 384,
    parameter int unsigned LlrBits  = 6,
    localparam int unsigned ElemBits = $clog2(Elements)
) (
    input logic [LlrBits-1:0] column_i[Elements],
    input logic zero_i,  // ignore column_i
    input logic [ElemBits:0] filler_i,  // first filler element, Z or more for none
    input logic [2:0] chunks_i,  // C
    input logic [1:0] chunk_i,
    input logic [7:0] lanes_i,  // L
    input logic [7:0] active_i,  // M
    output logic [Lanes-1:0][LlrBits-1:0] row_o
);

  localparam logic [LlrBits-1:0] FillerLlr = LlrBits'(31);

  // Lifting sizes that repeat within a row, all with a single chunk.
  localparam int unsigned RepeatSizes = 31;
  localparam int unsigned RepeatSize[RepeatSizes] = '{
      2,
      3,
      4,
      5,
      6,
      7,
      8,
      9,
      10,
      11,
      12,
      13,
      14,
      15,
      16,
      18,
      20,
      22,
      24,
      26,
      28,
      30,
      32,
      36,
      40,
      44,
      48,
      52,
      56,
      60,
      64
  };

  logic [    LlrBits-1:0] value                                       [Elements];
  logic [RepeatSizes-1:0] repeat_of;
  logic                   no_repeat;
  logic [            3:0] spread;  // one-hot (C, chunk) for C above 1

  // FILLER AND EMPTY COLUMNS
  always_comb begin
    for (int unsigned x = 0; x < Elements; x++) begin
      if ((ElemBits + 1)'(x) >= filler_i) value[x] = FillerLlr;
      else if (zero_i) value[x] = '0;
      else value[x] = column_i[x];
    end
  end

  // LANE SOURCES
  always_comb begin
    for (int unsigned k = 0; k < RepeatSizes; k++) begin
      repeat_of[k] = (chunks_i == 3'd1) && (lanes_i == 8'(RepeatSize[k]));
    end
    no_repeat = (chunks_i == 3'd1) && (repeat_of == '0);
    for (int unsigned c = 0; c < 4; c++) begin
      spread[c] = (chunks_i != 3'd1) && (chunk_i == 2'(c));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      logic [LlrBits-1:0] pick;
      pick = no_repeat ? value[i] : '0;
      for (int unsigned k = 0; k < RepeatSizes; k++) begin
        pick |= repeat_of[k] ? value[i%RepeatSize[k]] : '0;
      end
      for (int unsigned c = 0; c < 4; c++) begin
        if (2 * i + c < Elements && c < 2) begin
          pick |= (spread[c] && chunks_i == 3'd2) ? value[2*i+c] : '0;
        end
        if (3 * i + c < Elements && c < 3) begin
          pick |= (spread[c] && chunks_i == 3'd3) ? value[3*i+c] : '0;
        end
        if (4 * i + c < Elements) begin
          pick |= (spread[c] && chunks_i == 3'd4) ? value[4*i+c] : '0;
        end
      end
      row_o[i] = (8'(i) < active_i) ? pick : '0;
    end
  end

endmodule
