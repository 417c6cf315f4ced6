// Payload intake of the LDPC encoder, from the read beats to the systematic rows of each code block.
module abj_enc_intake
  import abj_pkg::*;
  import abj_enc_pkg::*;
#(
    parameter int unsigned PayloadBits = 22  // A below 255 x 8,448
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // JOB (fields held from start to done)
    input  logic                        start_i,
    input  job_id_t                     job_i,
    input  axi_addr_t                   in_addr_i,
    input  logic                        bg2_i,
    input  logic      [            8:0] z_i,
    input  logic      [           13:0] kprime_i,
    input  logic      [            7:0] num_cb_i,
    input  logic                        crc16_i,
    input  logic      [PayloadBits-1:0] payload_bits_i,  // A
    input  logic                        stop_i,          // job killed or failed
    output logic                        busy_o,
    output logic                        done_o,          // the job needs the intake no more
    output logic                        err_valid_o,     // SLVERR or DECERR on a read beat
    output logic      [            1:0] err_resp_o,

    // SYSTEMATIC BANKS
    input  logic [1:0] bank_free_i,
    output logic       block_done_o,  // every row of a code block written
    output logic       block_bank_o,

    // DMA READ
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output dma_req_t req_o,
    input  logic     rd_valid_i,
    output logic     rd_ready_o,
    input  dma_rd_t  rd_i,

    // STORE WRITE
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output store_addr_t wr_addr_o,
    output store_row_t  wr_data_o
);

  localparam int unsigned WordBits = 64;
  localparam int unsigned CountBits = $clog2(WordBits + 1);
  localparam int unsigned AccBits = 2 * WordBits;
  localparam int unsigned FillBits = $clog2(AccBits + 1);
  localparam int unsigned BeatWords = AxiDataBits / WordBits;
  localparam int unsigned ByteBits = PayloadBits - 3;
  localparam int unsigned WordIdxBits = PayloadBits - 6;
  localparam int unsigned ColIdxBits = $clog2(SysRows);
  localparam int unsigned CbCrcBits = 24;

  localparam logic [1:0] CrcSel24A = 2'd0;
  localparam logic [1:0] CrcSel24B = 2'd1;
  localparam logic [1:0] CrcSel16 = 2'd2;

  typedef logic [WordBits-1:0] word_t;
  typedef logic [CountBits-1:0] count_t;

  typedef enum logic [2:0] {
    StIdle,
    StBlockWait,
    StBlockCalc,
    StBlockReq,
    StBlockRun,
    StJobEnd,
    StDrain,
    StDone
  } state_e;

  typedef enum logic [1:0] {
    RaData,
    RaCrc,
    RaFill
  } ra_phase_e;

  // JOB FIELDS
  state_e                      state_q;
  job_id_t                     job_q;
  axi_addr_t                   in_addr_q;
  logic                        bg2_q;
  logic      [            8:0] z_q;
  logic      [           13:0] kr_q;  // K' - L_CB
  logic      [            7:0] num_cb_q;
  logic                        crc16_q;
  logic                        cb_on_q;  // C above 1
  logic      [PayloadBits-1:0] a_bits_q;
  logic      [   ByteBits-1:0] a_bytes;
  count_t                      last_word_bits;
  logic      [ ColIdxBits-1:0] last_col;

  assign a_bytes        = a_bits_q[PayloadBits-1:3];
  assign last_word_bits = (a_bits_q[5:0] == '0) ? count_t'(WordBits) : count_t'(a_bits_q[5:0]);
  assign last_col       = bg2_q ? ColIdxBits'(10 - 1) : ColIdxBits'(22 - 1);

  // BLOCK AND REQUEST STATE
  logic                        stopping_q;
  logic                        bank_q;
  logic      [            7:0] block_q;
  logic      [PayloadBits-1:0] block_end_q;  // (r + 1)(K' - L_CB)
  logic      [   ByteBits-1:0] req_bytes_q;  // payload bytes requested so far
  logic      [   ByteBits-1:0] req_end_q;
  logic                        req_raised_q;
  logic      [            1:0] reqs_open_q;
  axi_addr_t                   req_addr_q;
  logic                        block_last;
  logic      [PayloadBits-1:0] need_bits;
  logic      [   ByteBits-1:0] need_end;
  logic                        run;

  assign block_last = block_q == num_cb_q - 8'd1;
  assign need_bits = (block_end_q < a_bits_q) ? block_end_q : a_bits_q;
  assign run = !stopping_q && state_q inside {StBlockWait, StBlockCalc, StBlockReq, StBlockRun};

  // Requests end on a beat boundary of the payload, or at its end, so that every beat but the
  // last one is full and the payload words need no realignment.
  always_comb begin
    need_end = ByteBits'(((PayloadBits + 1)'(need_bits) + (PayloadBits + 1)'(255)) >> 8) << 5;
    if (need_end > a_bytes) need_end = a_bytes;
  end

  assign req_valid_o = state_q == StBlockReq && req_end_q > req_bytes_q &&
      (req_raised_q || !stopping_q);
  assign req_o = '{addr: req_addr_q, len: DmaLenWidth'(req_end_q - req_bytes_q), job: job_q};

  // PAYLOAD WORDS
  // Payload bit a_n is bit 7 - (n mod 8) of byte n / 8, so the first byte of a word goes on top.
  logic   [WordIdxBits-1:0] words_left_q;
  logic   [            1:0] word_idx_q;
  logic                     tb_first_q;
  word_t                    beat_word;
  word_t                    pay_word;
  count_t                   pay_bits;
  logic                     pay_valid;
  logic                     pay_take;
  logic                     beat_end;
  logic                     rd_good;
  logic                     rd_error;
  logic                     rd_fire;

  // The beat that ends a code block can also hold the start of the next one. While the intake
  // waits for a bank or for its request, the rest of that beat is parked in the upper half of a
  // beat register and the beat is released, because reads queued behind it on the shared client
  // (the edge list of the job) can be what frees the bank. The gearbox has taken words 0 and 1
  // of such a beat by then, so words 2 and 3 are all that need a place.
  logic                     park_q;
  logic   [ 2*WordBits-1:0] park_data_q;
  logic                     park;

  assign rd_good   = rd_valid_i && !rd_i.killed && !rd_i.resp[1];
  assign beat_word = park_q ? park_data_q[WordBits*word_idx_q[0]+:WordBits] :
      rd_i.data[WordBits*word_idx_q+:WordBits];

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      pay_word[WordBits-1-8*k-:8] = beat_word[8*k+:8];
      if (words_left_q == WordIdxBits'(1) && 32'(k) >= 32'(last_word_bits) / 8) begin
        pay_word[WordBits-1-8*k-:8] = '0;
      end
    end
  end

  assign pay_bits   = (words_left_q == WordIdxBits'(1)) ? last_word_bits : count_t'(WordBits);
  assign pay_valid  = run && (park_q || rd_good) && words_left_q != '0;
  assign beat_end   = word_idx_q == 2'(BeatWords - 1) || words_left_q == WordIdxBits'(1);
  assign park = run && state_q != StBlockRun && rd_good && !park_q && word_idx_q[1] &&
      !(pay_take && beat_end);
  assign rd_ready_o = (pay_take && beat_end && !park_q) || park || (state_q == StDrain);
  assign rd_fire    = rd_valid_i && rd_ready_o;

  // The data of a failing beat is never taken. The error stops the intake, and the drain
  // releases the beat.
  assign rd_error    = state_q != StIdle && rd_valid_i && !rd_i.killed && rd_i.resp[1];
  assign err_valid_o = rd_error && !stopping_q;
  assign err_resp_o  = rd_i.resp;

  // TRANSPORT-BLOCK CRC
  logic        tb_valid;
  logic [23:0] tb_crc;
  logic        tb_pending_q;  // last payload word in the CRC, remainder not back
  logic        tb_ready_q;  // remainder waiting for the gearbox
  logic [23:0] tb_crc_q;
  logic        unused_tb_zero;

  abj_crc u_tb_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pay_take),
      .first_i(tb_first_q),
      .last_i (words_left_q == WordIdxBits'(1)),
      .sel_i  (crc16_q ? CrcSel16 : CrcSel24A),
      .data_i (pay_word),
      .bits_i (pay_bits),
      .valid_o(tb_valid),
      .crc_o  (tb_crc),
      .zero_o (unused_tb_zero)
  );

  // GEARBOX
  // The accumulator holds the transport-block stream from its top bit down, and gives the
  // code-block stream in words that start at the code-block boundaries. A word leaves from the
  // top and a word enters below the bits kept, both in one cycle.
  logic      [ AccBits-1:0] acc_q;
  logic      [FillBits-1:0] acc_bits_q;
  logic      [        13:0] block_left_q;  // code-block bits still to leave the gearbox
  logic                     block_first_q;
  count_t                   out_bits;
  logic                     out_valid;
  logic                     out_fire;
  logic                     out_last;
  logic      [FillBits-1:0] kept_bits;
  word_t                    in_word;
  count_t                   in_bits;
  logic                     in_valid;
  logic                     in_ready;
  logic                     in_fire;
  logic                     tb_take;
  logic                     ra_ready;
  ra_phase_e                ra_phase_q;

  assign out_bits = (block_left_q >= 14'(WordBits)) ? count_t'(WordBits) : count_t'(block_left_q);
  assign out_valid = state_q == StBlockRun && !stopping_q && ra_phase_q == RaData &&
      block_left_q != '0 && acc_bits_q >= FillBits'(out_bits);
  assign out_fire = out_valid && ra_ready;
  assign out_last = block_left_q <= 14'(WordBits);
  assign kept_bits = acc_bits_q - (out_fire ? FillBits'(out_bits) : '0);

  assign tb_take = run && words_left_q == '0 && tb_ready_q;
  assign in_valid = pay_valid || tb_take;
  assign in_word = pay_valid ? pay_word : (crc16_q ? {tb_crc_q[15:0], 48'd0} : {tb_crc_q, 40'd0});
  assign in_bits = pay_valid ? pay_bits : (crc16_q ? count_t'(16) : count_t'(24));
  assign in_ready = kept_bits <= FillBits'(WordBits);
  assign in_fire = in_valid && in_ready;
  assign pay_take = pay_valid && in_ready;

  // CODE-BLOCK CRC
  logic        cb_valid;
  logic [23:0] cb_crc;
  logic        cb_pending_q;
  logic        cb_ready_q;
  logic [23:0] cb_crc_q;
  logic        unused_cb_zero;

  abj_crc u_cb_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(out_fire && cb_on_q),
      .first_i(block_first_q),
      .last_i (out_last),
      .sel_i  (CrcSel24B),
      .data_i (acc_q[AccBits-1-:WordBits]),
      .bits_i (out_bits),
      .valid_o(cb_valid),
      .crc_o  (cb_crc),
      .zero_o (unused_cb_zero)
  );

  // ROW ASSEMBLY
  // A chunk of up to 64 bits, first bit at bit 0, is placed at the fill point of the row, as
  // much of it as the row has room for. The rest stays for the next row.
  logic       [  WordBits-1:0] chunk_q;
  count_t                      chunk_bits_q;
  store_row_t                  row_q;
  logic       [           8:0] fill_q;
  logic       [ColIdxBits-1:0] col_q;
  logic                        row_full_q;
  logic       [           8:0] room;
  count_t                      step_bits;
  logic                        step;
  logic                        chunk_free;
  logic       [  WordBits-1:0] step_mask;
  word_t                       step_word;
  store_row_t                  placed;
  logic                        load_data;
  logic                        load_crc;
  logic                        fill_row;
  logic                        row_write;
  logic                        block_end;
  word_t                       data_chunk;
  word_t                       crc_chunk;

  assign room = z_q - fill_q;
  assign step = state_q == StBlockRun && !stopping_q && chunk_bits_q != '0 && !row_full_q;
  assign step_bits = (9'(chunk_bits_q) < room) ? chunk_bits_q : count_t'(room);
  assign chunk_free = chunk_bits_q == '0 || (step && 9'(chunk_bits_q) <= room);
  assign ra_ready = ra_phase_q == RaData && chunk_free;

  always_comb begin
    for (int i = 0; i < WordBits; i++) begin
      step_mask[i]  = 32'(i) < 32'(step_bits);
      data_chunk[i] = acc_q[AccBits-1-i];
      crc_chunk[i]  = (i < CbCrcBits) ? cb_crc_q[CbCrcBits-1-i] : 1'b0;
    end
  end

  assign step_word = chunk_q & step_mask;
  assign placed = store_row_t'(step_word) << fill_q;
  assign load_data = out_fire;
  assign load_crc = state_q == StBlockRun && !stopping_q && ra_phase_q == RaCrc && cb_ready_q &&
      chunk_free;
  assign fill_row = state_q == StBlockRun && !stopping_q && ra_phase_q == RaFill &&
      chunk_bits_q == '0 && !row_full_q;
  assign wr_valid_o = row_full_q && !stopping_q;
  assign wr_addr_o = store_addr_t'(bank_q ? SysBase1 : SysBase0) + store_addr_t'(col_q);
  assign wr_data_o = row_q;
  assign row_write = wr_valid_o && wr_ready_i;
  assign block_end = row_write && col_q == last_col;

  assign block_done_o = block_end;
  assign block_bank_o = bank_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      stopping_q   <= 1'b0;
      req_raised_q <= 1'b0;
      reqs_open_q  <= '0;
      park_q       <= 1'b0;
      bank_q       <= 1'b0;
      tb_pending_q <= 1'b0;
      tb_ready_q   <= 1'b0;
      cb_pending_q <= 1'b0;
      cb_ready_q   <= 1'b0;
      acc_bits_q   <= '0;
      chunk_bits_q <= '0;
      row_full_q   <= 1'b0;
      ra_phase_q   <= RaData;
    end else begin
      req_raised_q <= req_valid_o && !req_ready_i;
      reqs_open_q  <= reqs_open_q + 2'(req_valid_o && req_ready_i) - 2'(rd_fire && rd_i.last);
      if (state_q != StIdle && (stop_i || rd_error || (rd_valid_i && rd_i.killed))) begin
        stopping_q <= 1'b1;
      end
      if (park) park_q <= 1'b1;
      else if ((park_q && pay_take && beat_end) || !run) park_q <= 1'b0;

      // CRC remainders
      if (pay_take && words_left_q == WordIdxBits'(1)) tb_pending_q <= 1'b1;
      if (tb_valid && tb_pending_q) begin
        tb_pending_q <= 1'b0;
        tb_ready_q   <= 1'b1;
      end
      if (tb_take && in_ready) tb_ready_q <= 1'b0;
      if (out_fire && cb_on_q && out_last) cb_pending_q <= 1'b1;
      if (cb_valid && cb_pending_q) begin
        cb_pending_q <= 1'b0;
        cb_ready_q   <= 1'b1;
      end
      if (load_crc) cb_ready_q <= 1'b0;

      // Gearbox and row assembly
      acc_bits_q <= kept_bits + (in_fire ? FillBits'(in_bits) : '0);
      if (load_data || load_crc) begin
        chunk_bits_q <= load_data ? out_bits : count_t'(CbCrcBits);
      end else if (step) begin
        chunk_bits_q <= chunk_bits_q - step_bits;
      end
      if (step && fill_q + 9'(step_bits) == z_q) row_full_q <= 1'b1;
      if (fill_row) row_full_q <= 1'b1;
      if (row_write) row_full_q <= 1'b0;
      if (out_fire && out_last) ra_phase_q <= cb_on_q ? RaCrc : RaFill;
      if (load_crc) ra_phase_q <= RaFill;
      if (block_end) begin
        ra_phase_q <= RaData;
        bank_q     <= !bank_q;
      end

      unique case (state_q)
        StIdle: begin
          stopping_q   <= 1'b0;
          tb_ready_q   <= 1'b0;
          cb_ready_q   <= 1'b0;
          acc_bits_q   <= '0;
          chunk_bits_q <= '0;
          row_full_q   <= 1'b0;
          ra_phase_q   <= RaData;
          if (start_i) state_q <= stop_i ? StDone : StBlockWait;
        end

        StBlockWait: begin
          if (stopping_q) state_q <= StDrain;
          else if (bank_free_i[bank_q]) state_q <= StBlockCalc;
        end

        StBlockCalc: state_q <= stopping_q ? StDrain : StBlockReq;

        StBlockReq: begin
          if (req_valid_o && req_ready_i) begin
            state_q <= stopping_q ? StDrain : StBlockRun;
          end else if (!req_valid_o) begin
            state_q <= stopping_q ? StDrain : StBlockRun;
          end
        end

        StBlockRun: begin
          if (stopping_q) begin
            state_q <= StDrain;
          end else if (block_end) begin
            state_q <= block_last ? StJobEnd : StBlockWait;
          end
        end

        StJobEnd: state_q <= StDone;

        StDrain: begin
          if (reqs_open_q == '0 && !req_raised_q && !tb_pending_q && !cb_pending_q) begin
            state_q <= StDone;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign busy_o = state_q != StIdle;
  assign done_o = state_q == StDone;

  // DATAPATH
  logic [AccBits-1:0] acc_next;

  always_comb begin
    acc_next = out_fire ? acc_q << out_bits : acc_q;
    if (in_fire) acc_next = acc_next | ({in_word, {WordBits{1'b0}}} >> kept_bits);
  end

  logic [13:0] start_kr;

  assign start_kr = (num_cb_i > 8'd1) ? kprime_i - 14'd24 : kprime_i;

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      job_q        <= job_i;
      in_addr_q    <= in_addr_i;
      bg2_q        <= bg2_i;
      z_q          <= z_i;
      kr_q         <= start_kr;
      num_cb_q     <= num_cb_i;
      crc16_q      <= crc16_i;
      cb_on_q      <= num_cb_i > 8'd1;
      a_bits_q     <= payload_bits_i;
      block_q      <= '0;
      block_end_q  <= PayloadBits'(start_kr);
      req_bytes_q  <= '0;
      words_left_q <= WordIdxBits'((payload_bits_i + PayloadBits'(WordBits - 1)) >> 6);
      word_idx_q   <= '0;
      tb_first_q   <= 1'b1;
      row_q        <= '0;
      fill_q       <= '0;
      col_q        <= '0;
    end

    if (state_q == StBlockCalc) begin
      req_end_q    <= need_end;
      req_addr_q   <= in_addr_q + axi_addr_t'(req_bytes_q);
      block_left_q <= kr_q;
      block_first_q <= 1'b1;
    end
    if (req_valid_o && req_ready_i) req_bytes_q <= req_end_q;

    if (park) park_data_q <= rd_i.data[AxiDataBits-1-:2*WordBits];
    if (pay_take) begin
      words_left_q <= words_left_q - WordIdxBits'(1);
      word_idx_q   <= beat_end ? '0 : word_idx_q + 2'd1;
      tb_first_q   <= 1'b0;
    end
    if (tb_valid && tb_pending_q) tb_crc_q <= tb_crc;
    if (cb_valid && cb_pending_q) cb_crc_q <= cb_crc;

    acc_q <= (state_q == StIdle) ? '0 : acc_next;
    if (out_fire) begin
      block_left_q  <= block_left_q - 14'(out_bits);
      block_first_q <= 1'b0;
    end

    if (load_data || load_crc) begin
      chunk_q <= load_data ? data_chunk : crc_chunk;
    end else if (step) begin
      chunk_q <= chunk_q >> step_bits;
    end
    if (step) begin
      row_q  <= row_q | placed;
      fill_q <= fill_q + 9'(step_bits);
    end
    if (row_write) begin
      row_q  <= '0;
      fill_q <= '0;
      col_q  <= (col_q == last_col) ? '0 : col_q + ColIdxBits'(1);
    end

    if (block_end) begin
      block_q     <= block_q + 8'd1;
      block_end_q <= block_end_q + PayloadBits'(kr_q);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("abj_enc_intake: request withdrawn or changed");

  write_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_o && !wr_ready_i |=> stopping_q || (wr_valid_o && $stable(
      wr_addr_o
  ) && $stable(
      wr_data_o
  )))
  else $error("abj_enc_intake: store write changed");

  gearbox_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire |-> 32'(kept_bits) + 32'(in_bits) <= AccBits)
  else $error("abj_enc_intake: gearbox overflow");

  full_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pay_take && word_idx_q == '0 && words_left_q > WordIdxBits'(BeatWords)
                   |-> 32'(rd_i.bytes) == AxiDataBits / 8)
  else $error("abj_enc_intake: short beat inside the payload");

  // A good beat of the intake never waits at the head of the client outside a block run.
  no_wait_on_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run && state_q != StBlockRun && rd_good |-> pay_take || rd_ready_o)
  else $error("abj_enc_intake: read beat held while the intake waits");

  park_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run && state_q != StBlockRun && park_q |-> !rd_good)
  else $error("abj_enc_intake: read beat behind a parked beat while the intake waits");

  reads_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && req_ready_i |-> reqs_open_q < 2'd3)
  else $error("abj_enc_intake: more than three payload reads open");

  rows_in_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> 32'(col_q) < SysRows)
  else $error("abj_enc_intake: row %0d past its bank", col_q);

  bank_free_on_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> bank_free_i[bank_q])
  else $error("abj_enc_intake: write into a bank that holds a code block");

  block_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   block_end |-> ra_phase_q == RaFill && chunk_bits_q == '0 && block_left_q == '0)
  else $error("abj_enc_intake: code block closed before all its bits were placed");

  stream_consumed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StJobEnd |-> acc_bits_q == '0 && words_left_q == '0 && !tb_ready_q)
  else $error("abj_enc_intake: job ended with stream bits left");

  rows_sized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step |-> fill_q < z_q && step_bits != '0)
  else $error("abj_enc_intake: placement past the column");
`endif

endmodule
