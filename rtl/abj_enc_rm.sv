// Bit selection and bit interleaving of one LDPC code block into the beat stream of its job.
module abj_enc_rm (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i, // drop the block and the partial beat

    input  logic                    start_i,
    input  abj_enc_pkg::enc_block_t block_i,  // holds until done_o
    output logic                    done_o,

    // STORE READS, DATA ONE CYCLE AFTER THE READ
    output logic                     rd_en_o,
    output abj_enc_pkg::store_addr_t rd_addr_o,
    input  abj_enc_pkg::store_row_t  rd_data_i,

    // CODEWORD BITS IN MEMORY BYTE ORDER
    output logic               beat_valid_o,
    input  logic               beat_ready_i,
    output abj_pkg::axi_data_t beat_o
);

  import abj_enc_pkg::*;

  localparam int unsigned Streams = 8;  // largest Qm
  localparam int unsigned WordBits = 64;  // bits of one stream per round
  localparam int unsigned BeatBits = abj_pkg::AxiDataBits;
  localparam int unsigned Bg1Sys = 22;
  localparam int unsigned Bg2Sys = 10;
  localparam int unsigned CoreShift = 2;  // the circular buffer starts at column 2
  localparam int unsigned StreamBits = $clog2(Streams);
  localparam int unsigned LenBits = $clog2(WordBits) + 1;
  localparam int unsigned BitBits = $clog2(StoreBits);
  localparam int unsigned RoundBits = $clog2(Streams * WordBits) + 1;
  localparam int unsigned FillBits = $clog2(BeatBits);
  localparam int unsigned PackBits = BeatBits + WordBits;  // a beat and the carry past it
  localparam int unsigned CarryBits = $clog2(WordBits);
  localparam int unsigned OddBits = 4;  // Z = odd << pow, odd at most 15
  localparam int unsigned PowBits = 4;
  localparam int unsigned QuotBits = 10;  // P >> pow stays below 66 odd
  localparam int unsigned DivHalf = QuotBits / 2;
  localparam int unsigned Options = 21;  // (Qm, chunk) pairs: 1 + 2 + 4 + 6 + 8

  typedef logic [ColBits-1:0] col_t;
  typedef logic [BitBits-1:0] bit_t;
  typedef logic [LenBits-1:0] len_t;
  typedef logic [StreamBits-1:0] stream_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [OddBits-1:0] odd_t;
  typedef logic [QuotBits-1:0] quot_t;

  typedef enum logic [2:0] {
    StIdle,
    StGeom,
    StPrep,
    StMod,
    StStreams,
    StRun,
    StFinish
  } state_e;

  state_e            state_q;

  // BLOCK CONSTANTS
  // Copies of the block fields that the issue stage and the drain use, so that their paths
  // start at registers.
  pos_t              zpos;
  pos_t              ncb;
  col_t              sys_cols;
  store_addr_t       sys_base;
  logic        [3:0] qm;
  stream_t           last_stream;

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      zpos        <= pos_t'(block_i.z);
      ncb         <= block_i.ncb;
      sys_cols    <= block_i.bg2 ? col_t'(Bg2Sys) : col_t'(Bg1Sys);
      sys_base    <= block_i.sys_bank ? store_addr_t'(SysBase1) : store_addr_t'(SysBase0);
      qm          <= block_i.qm;
      last_stream <= stream_t'(block_i.qm - 4'd1);
    end
  end

  // GEOMETRY
  // The window holds lap_q non-filler positions. Positions from fill_lo_q to fill_hi_q are
  // filler, and fill_hi_q is the start of column Kb unless the window ends there.
  pos_t    fill_lo_q;
  pos_t    fill_hi_q;
  pos_t    gap_q;
  pos_t    lap_q;
  pos_t    cursor_q;  // non-filler index of the next stream start
  odd_t    odd_q;
  logic [PowBits-1:0] pow_q;
  pos_t    fill_lo;
  pos_t    fill_hi;
  pos_t    first_index;

  assign fill_lo = (block_i.fill_start < block_i.ncb) ? block_i.fill_start : block_i.ncb;
  assign fill_hi = (block_i.fill_end < block_i.ncb) ? block_i.fill_end : block_i.ncb;

  // Index of k0 among the non-filler positions, or of the first one after it
  always_comb begin
    if (block_i.k0 < fill_lo_q) first_index = block_i.k0;
    else if (block_i.k0 < fill_hi_q) first_index = fill_lo_q;
    else first_index = block_i.k0 - gap_q;
    if (first_index == lap_q) first_index = '0;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StGeom) begin
      gap_q <= fill_hi_q - fill_lo_q;
      lap_q <= ncb - (fill_hi_q - fill_lo_q);
    end
    if (state_q == StIdle && start_i) begin
      fill_lo_q <= fill_lo;
      fill_hi_q <= fill_hi;
      odd_q     <= '0;
      pow_q     <= '0;
      for (int p = 0; p < ShiftBits; p++) begin
        if (block_i.z[p] && (block_i.z & ((ShiftBits'(1) << p) - ShiftBits'(1))) == '0) begin
          odd_q <= odd_t'(block_i.z >> p);
          pow_q <= PowBits'(p);
        end
      end
    end
  end

  // E / Qm MODULO THE LAP
  function automatic logic [4:0] bit_length(input logic [EBits-1:0] value);
    logic [4:0] length;
    length = '0;
    for (int k = 0; k < EBits; k++) if (value[k]) length = 5'(k + 1);
    return length;
  endfunction

  logic             div_start;
  logic             div_done;
  logic [      4:0] div_steps;
  logic [      4:0] num_length;
  logic [      4:0] den_length;
  pos_t             step_q;  // E / Qm modulo the lap
  // The quotient is not needed, and the remainder is below the lap.
  // verilator lint_off UNUSEDSIGNAL
  logic [EBits-1:0] div_quot;
  logic [EBits-1:0] div_rem;
  // verilator lint_on UNUSEDSIGNAL
  logic             need_mod;

  assign num_length = bit_length(block_i.e_per_qm);
  assign den_length = bit_length(EBits'(lap_q));
  assign div_steps  = (num_length >= den_length) ? num_length - den_length + 5'd1 : '0;
  assign need_mod   = (qm != 4'd1) && (block_i.e_per_qm >= EBits'(lap_q));
  assign div_start  = (state_q == StPrep) && need_mod;

  abj_rr_div #(
      .NumBits(EBits),
      .DenBits(PosBits)
  ) u_mod (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(div_start),
      .clear_i(clear_i),
      .num_i  (block_i.e_per_qm),
      .den_i  (lap_q),
      .steps_i(div_steps),
      .done_o (div_done),
      .quot_o (div_quot),
      .rem_o  (div_rem)
  );

  always_ff @(posedge clk_i) begin
    if (div_done) step_q <= pos_t'(div_rem);
    else if (state_q == StPrep) step_q <= pos_t'(block_i.e_per_qm);
  end

  // STREAM STARTS
  // Stage A turns the start index into a position, and stages B and C divide it by Z as
  // (P >> pow) / odd, five quotient bits each.
  logic                          a_valid_q;
  stream_t                       a_stream_q;
  pos_t                          a_pos_q;
  logic                          a_before_q;  // start ahead of the filler
  logic                          b_valid_q;
  stream_t                       b_stream_q;
  pos_t                          b_pos_q;
  logic                          b_before_q;
  odd_t                          b_rem_q;
  logic    [ColBits-DivHalf-1:0] b_quot_q;  // quotient bits 6 and 5, the higher ones are 0
  logic    [        DivHalf-1:0] b_low_q;  // low bits of P >> pow
  bit_t                          b_below_q;  // P mod 2^pow
  logic                          c_valid_q;
  stream_t                       c_stream_q;
  pos_t                          c_pos_q;
  logic                          c_before_q;
  col_t                          c_col_q;
  odd_t                          c_rem_q;
  bit_t                          c_below_q;
  logic                          start_write;
  stream_t                       start_stream;
  pos_t                          start_pos;
  logic                          start_before;
  col_t                          start_col;
  bit_t                          start_bit;
  logic    [                3:0] a_next_q;  // next stream for stage A
  logic                          a_take;
  pos_t                          cursor_sum;
  pos_t                          a_pos;

  assign a_take     = (state_q == StStreams || state_q == StRun) && (a_next_q < qm);
  assign a_pos      = (cursor_q < fill_lo_q) ? cursor_q : cursor_q + gap_q;
  assign cursor_sum = cursor_q + step_q;

  // One step of the long division by odd: bring down a bit, subtract where it fits.
  function automatic logic [OddBits:0] divide_step(input odd_t rem, input logic bit_in,
                                                   input odd_t odd);
    logic [OddBits:0] partial;
    logic             fits;
    partial = {rem, bit_in};
    fits    = (partial >= {1'b0, odd});
    return {fits, fits ? odd_t'(partial - {1'b0, odd}) : odd_t'(partial)};
  endfunction

  always_ff @(posedge clk_i) begin
    odd_t             rem;
    col_t             quot;
    logic [OddBits:0] step;
    if (b_valid_q) begin
      rem  = b_rem_q;
      quot = col_t'(b_quot_q);
      for (int k = DivHalf - 1; k >= 0; k--) begin
        step = divide_step(rem, b_low_q[k], odd_q);
        quot = {quot[ColBits-2:0], step[OddBits]};
        rem  = step[OddBits-1:0];
      end
      c_stream_q <= b_stream_q;
      c_pos_q    <= b_pos_q;
      c_before_q <= b_before_q;
      c_col_q    <= quot + col_t'(CoreShift);
      c_rem_q    <= rem;
      c_below_q  <= b_below_q;
    end
  end

  assign start_write  = c_valid_q;
  assign start_stream = c_stream_q;
  assign start_pos    = c_pos_q;
  assign start_before = c_before_q;
  assign start_col    = c_col_q;
  assign start_bit    = (bit_t'(c_rem_q) << pow_q) | c_below_q;

  always_ff @(posedge clk_i) begin
    odd_t                        rem;
    logic  [ColBits-DivHalf-1:0] quot;
    quot_t                       shifted;
    logic  [          OddBits:0] step;
    if (state_q == StPrep) begin
      cursor_q <= first_index;
    end else if (a_take) begin
      a_pos_q    <= a_pos;
      a_before_q <= (gap_q != '0) && (cursor_q < fill_lo_q);
      a_stream_q <= stream_t'(a_next_q);
      cursor_q   <= (cursor_sum >= lap_q) ? cursor_sum - lap_q : cursor_sum;
    end
    if (a_valid_q) begin
      shifted = quot_t'(a_pos_q >> pow_q);
      rem     = '0;
      quot    = '0;
      for (int k = QuotBits - 1; k >= DivHalf; k--) begin
        step = divide_step(rem, shifted[k], odd_q);
        quot = {quot[ColBits-DivHalf-2:0], step[OddBits]};
        rem  = step[OddBits-1:0];
      end
      b_stream_q <= a_stream_q;
      b_pos_q    <= a_pos_q;
      b_before_q <= a_before_q;
      b_rem_q    <= rem;
      b_quot_q   <= quot;
      b_low_q    <= shifted[DivHalf-1:0];
      b_below_q  <= bit_t'(a_pos_q & ((pos_t'(1) << pow_q) - pos_t'(1)));
    end
  end

  // STREAM POSITIONS
  pos_t pos_q[Streams];
  logic before_q[Streams];  // ahead of the filler, so the next break is the filler start
  col_t col_q[Streams];
  bit_t bit_q[Streams];

  // ISSUE
  // Round r fills word r of every stream into buffer r mod 2, stream by stream. A word takes
  // pieces up to its end, a column end, the filler start or the window end.
  logic run_q;
  stream_t stream_q;
  pos_t cur_pos_q;
  logic cur_before_q;
  col_t cur_col_q;
  bit_t cur_bit_q;
  len_t fill_q;  // bits of the current word already issued
  logic round_buf_q;
  logic [EBits-1:0] left_q;  // bits of every stream from the current round on
  len_t word_len;
  pos_t brk;
  len_t len;
  pos_t next_pos;
  logic next_before;
  col_t next_col;
  bit_t next_bit;
  logic word_end;
  logic round_end;
  logic issue;
  logic credit;

  assign word_len = (left_q >= EBits'(WordBits)) ? len_t'(WordBits) : len_t'(left_q);
  assign brk      = cur_before_q ? fill_lo_q : ncb;

  // The limit that ends the piece steers the next position, so that the selects do not wait
  // for the sum.
  always_comb begin
    pos_t to_col;
    pos_t to_brk;
    pos_t to_word;
    logic col_hit;
    logic brk_hit;
    logic filler_next;
    to_col      = zpos - pos_t'(cur_bit_q);
    to_brk      = brk - cur_pos_q;
    to_word     = pos_t'(word_len) - pos_t'(fill_q);
    brk_hit     = (to_brk <= to_word) && (to_brk <= to_col);
    col_hit     = (to_col <= to_word) && (to_col <= to_brk);
    word_end    = (to_word <= to_col) && (to_word <= to_brk);
    filler_next = cur_before_q && (fill_hi_q != ncb);
    if (brk_hit) len = len_t'(to_brk);
    else if (col_hit) len = len_t'(to_col);
    else len = len_t'(to_word);

    next_pos    = cur_pos_q + pos_t'(len);
    next_col    = cur_col_q;
    next_bit    = cur_bit_q + bit_t'(len);
    next_before = cur_before_q;
    if (brk_hit && filler_next) begin
      next_pos    = fill_hi_q;
      next_col    = sys_cols;
      next_bit    = '0;
      next_before = 1'b0;
    end else if (brk_hit) begin
      next_pos    = '0;
      next_col    = col_t'(CoreShift);
      next_bit    = '0;
      next_before = (gap_q != '0);
    end else if (col_hit) begin
      next_col = cur_col_q + col_t'(1);
      next_bit = '0;
    end
    round_end = word_end && (stream_q == last_stream);
  end

  store_addr_t parity_addr;

  assign issue       = run_q && credit;
  assign rd_en_o     = issue;
  assign parity_addr = store_addr_t'(ParityBase) + store_addr_t'(cur_col_q - sys_cols);
  assign rd_addr_o   = (cur_col_q < sys_cols) ? sys_base + store_addr_t'(cur_col_q) : parity_addr;

  // READ STAGE
  logic    rs_valid_q;
  logic    rs_buf_q;
  stream_t rs_slot_q;
  len_t    rs_fill_q;
  len_t    rs_len_q;
  bit_t    rs_bit_q;
  logic    rs_last_q;  // last piece of the round
  len_t    rs_word_len_q;
  word_t   piece;
  word_t   piece_mask;

  assign piece_mask = (rs_len_q == len_t'(WordBits)) ? '1 : (word_t'(1) << rs_len_q) - word_t'(1);
  assign piece      = (word_t'(rd_data_i >> rs_bit_q) & piece_mask) << rs_fill_q;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      rs_buf_q      <= round_buf_q;
      rs_slot_q     <= stream_q;
      rs_fill_q     <= fill_q;
      rs_len_q      <= len;
      rs_bit_q      <= cur_bit_q;
      rs_last_q     <= round_end;
      rs_word_len_q <= word_len;
    end
  end

  // SKID BUFFER
  // Two pieces wait here while the round buffer they go to is still drained. A read is
  // issued only when its piece will find a place.
  typedef struct packed {
    word_t   data;
    logic    buf_sel;
    stream_t slot;
    logic    first;
    logic    last;
    len_t    word_len;
  } piece_t;

  piece_t       skid_q       [2];
  logic   [1:0] skid_count_q;
  piece_t       incoming;
  logic         land;
  logic   [1:0] full_q;

  assign incoming = '{
          data: piece,
          buf_sel: rs_buf_q,
          slot: rs_slot_q,
          first: (rs_fill_q == '0),
          last: rs_last_q,
          word_len: rs_word_len_q
      };
  assign land = (skid_count_q != '0) && !full_q[skid_q[0].buf_sel];
  assign credit = (3'(skid_count_q) + 3'(rs_valid_q) + 3'd1 <= 3'd2 + 3'(land));

  always_ff @(posedge clk_i) begin
    if (land) skid_q[0] <= skid_q[1];
    if (rs_valid_q) begin
      if (skid_count_q == 2'd0 || (skid_count_q == 2'd1 && land)) skid_q[0] <= incoming;
      else skid_q[1] <= incoming;
    end
  end

  // ROUND BUFFERS
  word_t                  rbuf_q          [2] [Streams];
  logic   [RoundBits-1:0] round_bits_q    [2];

  piece_t                 head;
  logic   [RoundBits-1:0] head_round_bits;

  assign head = skid_q[0];

  always_comb begin
    case (qm)
      4'd2: head_round_bits = RoundBits'(head.word_len) << 1;
      4'd4: head_round_bits = RoundBits'(head.word_len) << 2;
      4'd6: head_round_bits = (RoundBits'(head.word_len) << 2) + (RoundBits'(head.word_len) << 1);
      4'd8: head_round_bits = RoundBits'(head.word_len) << 3;
      default: head_round_bits = RoundBits'(head.word_len);
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (land) begin
      if (head.first) rbuf_q[head.buf_sel][head.slot] <= head.data;
      else rbuf_q[head.buf_sel][head.slot] <= rbuf_q[head.buf_sel][head.slot] | head.data;
      if (head.last) round_bits_q[head.buf_sel] <= head_round_bits;
    end
  end

  // DRAIN
  // Chunk k of a round holds f bits 64k to 64k + 63 of the round, bit g from word g div Qm of
  // stream g mod Qm.

  function automatic int unsigned option_qm(input int unsigned option);
    return (option < 1) ? 1 : (option < 3) ? 2 : (option < 7) ? 4 : (option < 13) ? 6 : 8;
  endfunction

  function automatic int unsigned option_chunk(input int unsigned option);
    int unsigned base;
    base = (option < 1) ? 0 : (option < 3) ? 1 : (option < 7) ? 3 : (option < 13) ? 7 : 13;
    return option - base;
  endfunction

  logic                                 drain_buf_q;
  logic  [StreamBits-1:0]               chunk_q;
  logic  [   Streams-1:0][WordBits-1:0] drain_words;
  logic  [   Options-1:0]               option_sel;
  word_t                                chunk;
  len_t                                 chunk_len;
  logic                                 chunk_valid;
  logic                                 chunk_last;
  logic                                 chunk_take;
  logic  [ RoundBits-1:0]               chunk_rest;

  for (genvar s = 0; s < Streams; s++) begin : gen_drain_words
    assign drain_words[s] = rbuf_q[drain_buf_q][s];
  end

  for (genvar o = 0; o < Options; o++) begin : gen_option
    assign option_sel[o] = (32'(qm) == option_qm(o)) && (32'(chunk_q) == option_chunk(o));
  end

  for (genvar t = 0; t < WordBits; t++) begin : gen_chunk_bit
    logic [Options-1:0] sources;
    for (genvar o = 0; o < Options; o++) begin : gen_source
      localparam int unsigned G = WordBits * option_chunk(o) + t;
      assign sources[o] = drain_words[G%option_qm(o)][G/option_qm(o)];
    end
    assign chunk[t] = |(sources & option_sel);
  end

  assign chunk_rest  = round_bits_q[drain_buf_q] - (RoundBits'(chunk_q) << CarryBits);
  assign chunk_len   = (chunk_rest >= RoundBits'(WordBits)) ? len_t'(WordBits) : len_t'(chunk_rest);
  assign chunk_last  = (chunk_rest <= RoundBits'(WordBits));
  assign chunk_valid = full_q[drain_buf_q];

  // PACKER
  // The partial beat is kept in stream order and leaves with the bits of each byte reversed.
  // While a beat waits, the bits past it are kept in the carry.
  logic  [ BeatBits-1:0] part_q;
  logic  [ FillBits-1:0] part_fill_q;
  logic                  beat_valid_q;
  word_t                 carry_q;
  logic  [CarryBits-1:0] carry_fill_q;
  logic                  pack_ready;
  logic  [ PackBits-1:0] pack_base;
  logic  [ PackBits-1:0] merged;
  logic  [   FillBits:0] pack_end;
  logic  [ FillBits-1:0] pack_pos;

  assign pack_ready = !beat_valid_q || beat_ready_i;
  assign chunk_take = chunk_valid && pack_ready && (state_q == StRun);
  assign pack_pos = beat_valid_q ? FillBits'(carry_fill_q) : part_fill_q;
  assign pack_base = beat_valid_q ? PackBits'(carry_q) : PackBits'(part_q);
  assign merged = pack_base | (PackBits'(chunk) << pack_pos);
  assign pack_end = (FillBits + 1)'(pack_pos) + (FillBits + 1)'(chunk_len);

  for (genvar b = 0; b < BeatBits; b++) begin : gen_beat_bit
    assign beat_o[b] = part_q[(b/8)*8+7-(b%8)];
  end

  assign beat_valid_o = beat_valid_q;

  // SEQUENCE
  logic block_drained;
  logic flush;

  assign block_drained = !run_q && !rs_valid_q && skid_count_q == '0 && full_q == '0;
  assign flush = (state_q == StFinish) && block_i.last && !beat_valid_q && part_fill_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      done_o       <= 1'b0;
      a_valid_q    <= 1'b0;
      a_next_q     <= '0;
      b_valid_q    <= 1'b0;
      c_valid_q    <= 1'b0;
      run_q        <= 1'b0;
      stream_q     <= '0;
      fill_q       <= '0;
      round_buf_q  <= 1'b0;
      left_q       <= '0;
      rs_valid_q   <= 1'b0;
      skid_count_q <= '0;
      full_q       <= '0;
      drain_buf_q  <= 1'b0;
      chunk_q      <= '0;
      part_fill_q  <= '0;
      beat_valid_q <= 1'b0;
      carry_fill_q <= '0;
    end else if (clear_i) begin
      state_q      <= StIdle;
      done_o       <= 1'b0;
      a_valid_q    <= 1'b0;
      b_valid_q    <= 1'b0;
      c_valid_q    <= 1'b0;
      run_q        <= 1'b0;
      rs_valid_q   <= 1'b0;
      skid_count_q <= '0;
      full_q       <= '0;
      part_fill_q  <= '0;
      beat_valid_q <= 1'b0;
      carry_fill_q <= '0;
    end else begin
      done_o     <= 1'b0;
      rs_valid_q <= issue;
      a_valid_q  <= a_take;
      b_valid_q  <= a_valid_q;
      c_valid_q  <= b_valid_q;
      if (a_take) a_next_q <= a_next_q + 4'd1;

      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= (block_i.e == '0) ? StFinish : StGeom;
            if (block_i.first) begin
              part_fill_q  <= '0;
              carry_fill_q <= '0;
            end
          end
        end
        StGeom:  state_q <= StPrep;
        StPrep: begin
          state_q  <= need_mod ? StMod : StStreams;
          a_next_q <= '0;
        end
        StMod: begin
          if (div_done) state_q <= StStreams;
        end
        StStreams: begin
          if (start_write && start_stream == '0) begin
            state_q     <= StRun;
            run_q       <= 1'b1;
            stream_q    <= '0;
            fill_q      <= '0;
            round_buf_q <= 1'b0;
            left_q      <= block_i.e_per_qm;
            drain_buf_q <= 1'b0;
            chunk_q     <= '0;
          end
        end
        StRun: begin
          if (block_drained) state_q <= StFinish;
        end
        StFinish: begin
          if (!block_i.last) begin
            state_q <= StIdle;
            done_o  <= 1'b1;
          end else if (!beat_valid_q && part_fill_q == '0) begin
            state_q <= StIdle;
            done_o  <= 1'b1;
          end
        end
        default: state_q <= StIdle;
      endcase

      // Issue
      if (issue) begin
        fill_q <= word_end ? '0 : fill_q + len;
        if (round_end) begin
          stream_q    <= '0;
          round_buf_q <= !round_buf_q;
          left_q      <= left_q - EBits'(WordBits);
          if (left_q <= EBits'(WordBits)) run_q <= 1'b0;
        end else if (word_end) begin
          stream_q <= stream_q + stream_t'(1);
        end
      end

      // Skid buffer and round buffers
      case ({
        rs_valid_q, land
      })
        2'b10:   skid_count_q <= skid_count_q + 2'd1;
        2'b01:   skid_count_q <= skid_count_q - 2'd1;
        default: ;
      endcase
      if (land && skid_q[0].last) full_q[skid_q[0].buf_sel] <= 1'b1;
      if (chunk_take) begin
        if (chunk_last) begin
          full_q[drain_buf_q] <= 1'b0;
          drain_buf_q         <= !drain_buf_q;
          chunk_q             <= '0;
        end else begin
          chunk_q <= chunk_q + StreamBits'(1);
        end
      end

      // Packer
      if (chunk_take) begin
        if (pack_end >= (FillBits + 1)'(BeatBits)) begin
          beat_valid_q <= 1'b1;
          carry_fill_q <= CarryBits'(pack_end - (FillBits + 1)'(BeatBits));
        end else begin
          beat_valid_q <= 1'b0;
          part_fill_q  <= FillBits'(pack_end);
        end
      end else if (beat_valid_q && beat_ready_i) begin
        beat_valid_q <= 1'b0;
        part_fill_q  <= FillBits'(carry_fill_q);
      end else if (flush) begin
        beat_valid_q <= 1'b1;
        carry_fill_q <= '0;
      end
    end
  end

  // Beat data
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i && block_i.first) begin
      part_q  <= '0;
      carry_q <= '0;
    end else if (chunk_take) begin
      part_q <= merged[BeatBits-1:0];
      if (pack_end >= (FillBits + 1)'(BeatBits)) carry_q <= merged[BeatBits+:WordBits];
    end else if (beat_valid_q && beat_ready_i) begin
      part_q <= BeatBits'(carry_q);
    end else if (flush) begin
      carry_q <= '0;
    end
  end

  // Stream positions and the working copy of the current stream
  // The run starts once stream 0 is set, and the starts of the other streams arrive one per
  // cycle ahead of their first word, so the load of the next stream takes a start of this
  // cycle from the divider.
  stream_t next_stream;

  assign next_stream = round_end ? '0 : stream_q + stream_t'(1);

  always_ff @(posedge clk_i) begin
    if (start_write) begin
      before_q[start_stream] <= start_before;
      pos_q[start_stream] <= start_pos;
      col_q[start_stream] <= start_col;
      bit_q[start_stream] <= start_bit;
    end
    if (issue && word_end) begin
      before_q[stream_q] <= next_before;
      pos_q[stream_q] <= next_pos;
      col_q[stream_q] <= next_col;
      bit_q[stream_q] <= next_bit;
    end
    if (start_write && start_stream == '0 && !run_q) begin
      cur_before_q <= start_before;
      cur_pos_q <= start_pos;
      cur_col_q <= start_col;
      cur_bit_q <= start_bit;
    end else if (issue) begin
      if (!word_end || last_stream == '0) begin
        cur_before_q <= next_before;
        cur_pos_q <= next_pos;
        cur_col_q <= next_col;
        cur_bit_q <= next_bit;
      end else if (start_write && start_stream == next_stream) begin
        cur_before_q <= start_before;
        cur_pos_q <= start_pos;
        cur_col_q <= start_col;
        cur_bit_q <= start_bit;
      end else begin
        cur_before_q <= before_q[next_stream];
        cur_pos_q <= pos_q[next_stream];
        cur_col_q <= col_q[next_stream];
        cur_bit_q <= bit_q[next_stream];
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle)
  else $error("abj_enc_rm: start while busy");

  qm_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != StIdle |-> block_i.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8})
  else $error("abj_enc_rm: modulation order %0d", block_i.qm);

  e_per_qm_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StPrep |-> 32'(block_i.e_per_qm) * 32'(block_i.qm) == 32'(block_i.e))
  else
    $error(
        "abj_enc_rm: E / Qm = %0d for E = %0d, Qm = %0d", block_i.e_per_qm, block_i.e, block_i.qm
    );

  window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StPrep |-> block_i.k0 < block_i.ncb && block_i.fill_start <= block_i.fill_end
      && block_i.fill_start <= block_i.ncb)
  else
    $error(
        "abj_enc_rm: k0 %0d, filler %0d to %0d, Ncb %0d",
        block_i.k0,
        block_i.fill_start,
        block_i.fill_end,
        block_i.ncb
    );

  filler_ends_at_column_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StPrep |-> 32'(block_i.fill_end) == (32'(sys_cols) - CoreShift) * 32'(block_i.z))
  else $error("abj_enc_rm: filler ends at %0d, not at column %0d", block_i.fill_end, sys_cols);

  window_in_columns_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StPrep |-> 32'(block_i.ncb) < 128 * 32'(block_i.z) - CoreShift * 32'(block_i.z))
  else $error("abj_enc_rm: Ncb %0d too large for Z %0d", block_i.ncb, block_i.z);

  start_quotient_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_q |-> (32'(a_pos_q) >> pow_q) < (32'(odd_q) << (ColBits)))
  else $error("abj_enc_rm: start position %0d past the divider", a_pos_q);

  start_position_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_write |-> 32'(start_col) * 32'(block_i.z) + 32'(start_bit)
      == 32'(start_pos) + CoreShift * 32'(block_i.z))
  else $error("abj_enc_rm: position %0d gave column %0d bit %0d", start_pos, start_col, start_bit);

  piece_inside_column_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> len != '0 && 32'(cur_bit_q) + 32'(len) <= 32'(block_i.z))
  else $error("abj_enc_rm: piece of %0d bits at bit %0d", len, cur_bit_q);

  read_up_to_last_col_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> cur_col_q <= block_i.last_col && cur_col_q >= col_t'(CoreShift))
  else $error("abj_enc_rm: read of column %0d past last column %0d", cur_col_q, block_i.last_col);

  before_filler_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> cur_before_q == (gap_q != '0 && cur_pos_q < fill_lo_q))
  else $error("abj_enc_rm: filler flag %0d at position %0d", cur_before_q, cur_pos_q);

  not_in_filler_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> cur_pos_q < fill_lo_q || cur_pos_q >= fill_hi_q)
  else $error("abj_enc_rm: read of filler position %0d", cur_pos_q);

  skid_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rs_valid_q |-> skid_count_q != 2'd2 || land)
  else $error("abj_enc_rm: skid buffer overrun");

  block_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StIdle && !clear_i |-> $stable(
      block_i
  ))
  else $error("abj_enc_rm: block parameters changed while running");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
