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

  // BITWISE STEPS
  // Used at elaboration only, to build the matrices below.
  function automatic crc_t serial(input crc_t state, input word_t data, input int unsigned count,
                                  input crc_t poly, input int unsigned width);
    crc_t next = state;
    crc_t mask = crc_t'((32'd1 << width) - 32'd1);
    for (int unsigned k = 0; k < WordBits; k++) begin
      if (k < count) begin
        logic feedback = next[width-1] ^ data[WordBits-1-k];
        next = ((next << 1) & mask) ^ (poly & {CrcBits{feedback}});
      end
    end
    return next;
  endfunction

  // LINEAR FORM
  // A step is linear in the remainder and the data, so each remainder bit is the parity of a
  // fixed set of both. The parities become balanced XOR trees, where the unrolled bit loop gave
  // a chain 64 levels deep.
  typedef struct packed {
    crc_t  state;
    word_t data;
  } row_t;

  typedef row_t [CrcBits-1:0] matrix_t;

  function automatic matrix_t matrix(input int unsigned count, input crc_t poly,
                                     input int unsigned width);
    matrix_t result;
    crc_t    column;
    for (int unsigned j = 0; j < CrcBits; j++) begin
      column = serial(crc_t'(1) << j, '0, count, poly, width);
      for (int unsigned i = 0; i < CrcBits; i++) result[i].state[j] = column[i];
    end
    for (int unsigned j = 0; j < WordBits; j++) begin
      column = serial('0, word_t'(1) << j, count, poly, width);
      for (int unsigned i = 0; i < CrcBits; i++) result[i].data[j] = column[i];
    end
    return result;
  endfunction

  function automatic crc_t apply(input matrix_t m, input crc_t state, input word_t data);
    crc_t next;
    for (int unsigned i = 0; i < CrcBits; i++) begin
      next[i] = ^{m[i].state & state, m[i].data & data};
    end
    return next;
  endfunction

  function automatic crc_t poly_of(input int unsigned index);
    case (index)
      1:       return Poly24B;
      2:       return Poly16;
      default: return Poly24A;
    endcase
  endfunction

  function automatic int unsigned width_of(input int unsigned index);
    return (index == 2) ? 16 : 24;
  endfunction

  // FULL WORDS
  // Each polynomial keeps its own remainder, so that the select stays out of the word loop.
  // Only the tail picks the remainder of the selected polynomial.
  localparam int unsigned Polys = 3;

  crc_t       state_q    [Polys];
  crc_t       tail_poly_q[Polys];  // remainders of all three after a last word
  crc_t       state_in   [Polys];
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
    localparam matrix_t Word = matrix(WordBits, poly_of(p), width_of(p));
    crc_t word_next;

    assign state_in[p] = first_i ? '0 : state_q[p];
    assign word_next   = apply(Word, state_in[p], data_i);

    always_ff @(posedge clk_i) begin
      if (valid_i && !last_i) begin
        state_q[p] <= word_next;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_i && last_i) begin
        tail_poly_q[p] <= full_last ? word_next : state_in[p];
      end
    end
  end

  // TAIL PIPELINE
  // A last word leaves its bits in halving steps (32, 16, ..., 1), one register each, so that
  // a new message can start in the next cycle while this one finishes. The first register holds
  // the remainders of all three polynomials, and the next step picks one.
  logic        tail_valid_q[TailSteps+1];
  crc_t        tail_state_q[TailSteps+1];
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
    localparam matrix_t Step24A = matrix(Width, Poly24A, 24);
    localparam matrix_t Step24B = matrix(Width, Poly24B, 24);
    localparam matrix_t Step16 = matrix(Width, Poly16, 16);
    logic take;
    crc_t stepped;

    assign take = tail_bits_q[s-1][TailSteps-s];

    always_comb begin
      case (tail_sel_q[s-1])
        CrcSel24B: stepped = apply(Step24B, tail_state_q[s-1], tail_data_q[s-1]);
        CrcSel16:  stepped = apply(Step16, tail_state_q[s-1], tail_data_q[s-1]);
        default:   stepped = apply(Step24A, tail_state_q[s-1], tail_data_q[s-1]);
      endcase
    end

    always_ff @(posedge clk_i) begin
      if (tail_valid_q[s-1]) begin
        tail_state_q[s] <= take ? stepped : tail_state_q[s-1];
        tail_data_q[s]  <= take ? tail_data_q[s-1] << Width : tail_data_q[s-1];
        tail_bits_q[s]  <= tail_bits_q[s-1];
        tail_sel_q[s]   <= tail_sel_q[s-1];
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
