// CRC24A, CRC24B and CRC16 of NR, 64 message bits per cycle, first bit in bit 63.
module abj_crc (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic        first_i,  // first word of a message, clears the remainder
    input  logic        last_i,
    input  logic [ 1:0] sel_i,    // CrcSel*, sampled with first_i
    input  logic [63:0] data_i,   // message bit a_k of this word in bit 63 - k
    input  logic [ 6:0] bits_i,   // message bits in a last word, 1 to 64
    output logic        valid_o,  // remainder of the message that ended 7 cycles earlier
    output logic [23:0] crc_o,    // parity p_0 in the top bit, CRC16 in [15:0]
    output logic        zero_o
);

  localparam int unsigned WordBits = 64;
  localparam int unsigned CrcBits = 24;
  localparam int unsigned TailSteps = 6;

  localparam logic [1:0] CrcSel24A = 2'd0;
  localparam logic [1:0] CrcSel24B = 2'd1;
  localparam logic [1:0] CrcSel16 = 2'd2;

  localparam logic [CrcBits-1:0] Poly24A = 24'h864CFB;
  localparam logic [CrcBits-1:0] Poly24B = 24'h800063;
  localparam logic [CrcBits-1:0] Poly16 = 24'h001021;

  typedef logic [CrcBits-1:0] crc_t;
  typedef logic [WordBits-1:0] word_t;

  // BITWISE STEPS, UNROLLED INTO XOR TREES
  function automatic crc_t step(input crc_t state, input word_t data, input int unsigned count,
                                input crc_t poly, input int unsigned width);
    crc_t next = state;
    crc_t mask = crc_t'((32'd1 << width) - 32'd1);
    for (int unsigned k = 0; k < WordBits; k++) begin
      if (k < count) begin
        logic feedback = next[width-1] ^ data[WordBits-1-k];
        next = (next << 1) & mask;
        if (feedback) next = next ^ poly;
      end
    end
    return next;
  endfunction

  function automatic crc_t step_sel(input crc_t state, input word_t data, input int unsigned count,
                                    input logic [1:0] sel);
    case (sel)
      CrcSel24B: return step(state, data, count, Poly24B, 24);
      CrcSel16:  return step(state, data, count, Poly16, 16);
      default:   return step(state, data, count, Poly24A, 24);
    endcase
  endfunction

  function automatic crc_t step_poly(input crc_t state, input word_t data, input int unsigned count,
                                     input int unsigned poly);
    case (poly)
      1:       return step(state, data, count, Poly24B, 24);
      2:       return step(state, data, count, Poly16, 16);
      default: return step(state, data, count, Poly24A, 24);
    endcase
  endfunction

  // FULL WORDS
  // Each polynomial keeps its own remainder, so that the select stays out of the word loop.
  // Only the tail picks the remainder of the selected polynomial.
  localparam int unsigned Polys = 3;

  crc_t       state_q   [Polys];
  crc_t       state_in  [Polys];
  logic [1:0] sel_q;
  logic [1:0] sel_in;
  logic       full_last;

  assign sel_in    = first_i ? sel_i : sel_q;
  assign full_last = bits_i[6];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= CrcSel24A;
    end else if (valid_i && first_i) begin
      sel_q <= sel_i;
    end
  end

  for (genvar p = 0; p < Polys; p++) begin : g_poly
    assign state_in[p] = first_i ? '0 : state_q[p];

    always_ff @(posedge clk_i) begin
      if (valid_i && !last_i) begin
        state_q[p] <= step_poly(state_in[p], data_i, WordBits, p);
      end
    end
  end

  // TAIL PIPELINE
  // A last word leaves its bits in halving steps (32, 16, ..., 1), one register each, so that
  // a new message can start in the next cycle while this one finishes. The first register holds
  // the remainders of all three polynomials, and the next step picks one.
  logic        tail_valid_q[TailSteps+1];
  crc_t        tail_state_q[TailSteps+1];
  crc_t        tail_poly_q [      Polys];
  word_t       tail_data_q [TailSteps+1];
  logic  [5:0] tail_bits_q [TailSteps+1];
  logic  [1:0] tail_sel_q  [TailSteps+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s <= TailSteps; s++) begin
        tail_valid_q[s] <= 1'b0;
      end
    end else begin
      tail_valid_q[0] <= valid_i && last_i;
      for (int unsigned s = 1; s <= TailSteps; s++) begin
        tail_valid_q[s] <= tail_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i && last_i) begin
      for (int unsigned p = 0; p < Polys; p++) begin
        tail_poly_q[p] <= full_last ? step_poly(state_in[p], data_i, WordBits, p) : state_in[p];
      end
      tail_data_q[0] <= data_i;
      tail_bits_q[0] <= full_last ? '0 : bits_i[5:0];
      tail_sel_q[0]  <= sel_in;
    end
  end

  always_comb begin
    case (tail_sel_q[0])
      CrcSel24B: tail_state_q[0] = tail_poly_q[1];
      CrcSel16:  tail_state_q[0] = tail_poly_q[2];
      default:   tail_state_q[0] = tail_poly_q[0];
    endcase
  end

  for (genvar s = 1; s <= TailSteps; s++) begin : g_tail
    localparam int unsigned Width = WordBits >> s;
    logic take;

    assign take = tail_bits_q[s-1][TailSteps-s];

    always_ff @(posedge clk_i) begin
      if (tail_valid_q[s-1]) begin
        tail_state_q[s] <= take ? step_sel(
            tail_state_q[s-1], tail_data_q[s-1], Width, tail_sel_q[s-1]
        ) : tail_state_q[s-1];
        tail_data_q[s] <= take ? tail_data_q[s-1] << Width : tail_data_q[s-1];
        tail_bits_q[s] <= tail_bits_q[s-1];
        tail_sel_q[s] <= tail_sel_q[s-1];
      end
    end
  end

  assign valid_o = tail_valid_q[TailSteps];
  assign crc_o   = tail_state_q[TailSteps];
  assign zero_o  = (tail_state_q[TailSteps] == '0);

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  sel_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> sel_i != 2'd3)
  else $error("abj_crc: reserved polynomial select");
  last_bits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && last_i |-> bits_i != '0 && bits_i <= 7'(WordBits))
  else $error("abj_crc: last word with %0d bits", bits_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
