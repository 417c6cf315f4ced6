// Packs transport-block hard bits into output writes and checks the transport-block CRC.
module abj_out_pack
  import abj_pkg::*;
#(
    parameter int unsigned PosBits = 22  // output bit positions of a transport block
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // JOB
    input  logic                    start_i,
    input  job_id_t                 job_i,
    input  axi_addr_t               out_addr_i,
    input  logic      [PosBits-1:0] total_bits_i,
    input  logic                    crc16_i,
    input  logic                    stop_i,        // issue no further write
    input  logic                    finish_i,      // every bit given, taken like skip_valid_i
    output logic                    idle_o,        // nothing buffered and every write answered
    output logic                    tb_valid_o,    // CRC of the transport block, after finish
    output logic                    tb_ok_o,

    // BITS, FIRST BIT IN BIT 63
    input  logic        word_valid_i,
    output logic        word_ready_o,
    input  logic [63:0] word_i,
    input  logic [ 6:0] word_bits_i,
    input  logic        skip_valid_i,  // undecoded code block, only while word_ready_o
    input  logic [13:0] skip_bits_i,

    // DMA OUTPUT CLIENT
    output logic              req_valid_o,
    input  logic              req_ready_i,
    output dma_req_t          req_o,
    output logic              wr_valid_o,
    input  logic              wr_ready_i,
    output dma_wr_t           wr_o,
    input  logic              rsp_valid_i,
    output logic              rsp_ready_o,
    input  dma_wr_rsp_t       rsp_i,
    output logic              err_valid_o,
    output logic        [1:0] err_resp_o
);

  localparam int unsigned BeatBits = AxiDataBits;
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned WordBits = 64;
  localparam int unsigned WideBits = BeatBits + WordBits;
  localparam int unsigned WideBytes = WideBits / 8;
  localparam int unsigned InBeatBits = $clog2(BeatBits);
  localparam int unsigned ByteBits = $clog2(BeatBytes);
  localparam int unsigned BeatIndexBits = PosBits - InBeatBits;
  localparam int unsigned OffsetBits = BeatIndexBits + ByteBits;  // byte offset in the block
  localparam int unsigned HighBits = AxiAddrBits - OffsetBits;
  localparam int unsigned Outstanding = 15;

  typedef struct packed {
    logic [BeatBits-1:0]      bits;   // stream order, bit b of the beat at index b
    logic [BeatBytes-1:0]     mask;   // bytes holding a decoded bit
    logic [BeatIndexBits-1:0] index;
  } beat_t;

  // JOB STATE
  // The high address bits above the largest byte offset take their increment at the start,
  // so a request adds only the offset bits and picks the high bits by the carry.
  job_id_t                  job_q;
  axi_addr_t                base_q;
  logic      [HighBits-1:0] base_high_step_q;
  logic                     crc16_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q            <= job_i;
      base_q           <= out_addr_i;
      base_high_step_q <= out_addr_i[AxiAddrBits-1:OffsetBits] + HighBits'(1);
      crc16_q          <= crc16_i;
    end
  end

  // ASSEMBLY
  logic  [  BeatBits-1:0] asm_q;
  logic  [ BeatBytes-1:0] mask_q;
  logic  [   PosBits-1:0] pos_q;
  logic  [  WordBits-1:0] stream_word;
  logic  [  WideBits-1:0] placed;
  logic  [ WideBytes-1:0] touched;
  logic  [  WideBits-1:0] merged;
  logic  [ WideBytes-1:0] merged_mask;
  logic  [InBeatBits-1:0] offset;
  logic  [InBeatBits+1:0] end_pos;
  logic  [   PosBits-1:0] word_end;
  logic  [   PosBits-1:0] skip_end;
  logic  [   PosBits-4:0] written_bytes_q;  // bytes up to the last decoded bit
  logic                   fifo_full;
  logic                   take_word;
  logic                   beat_ends;
  logic                   skip_ends;
  logic                   skip_gap;
  logic                   skip_push;
  logic                   push;
  beat_t                  push_beat;

  assign offset   = pos_q[InBeatBits-1:0];
  assign end_pos  = (InBeatBits + 2)'(offset) + (InBeatBits + 2)'(word_bits_i);
  assign word_end = pos_q + PosBits'(word_bits_i);
  assign skip_end = pos_q + PosBits'(skip_bits_i);

  always_comb begin
    for (int unsigned k = 0; k < WordBits; k++) begin
      stream_word[k] = word_i[WordBits-1-k] && (k < 32'(word_bits_i));
    end
    placed = WideBits'(stream_word) << offset;
    for (int unsigned j = 0; j < WideBytes; j++) begin
      touched[j] = (8 * j + 7 >= 32'(offset)) && (8 * j < 32'(end_pos));
    end
    merged = WideBits'(asm_q) | placed;
    merged_mask = WideBytes'(mask_q) | touched;
  end

  assign word_ready_o = !fifo_full;
  assign take_word = word_valid_i && word_ready_o;
  assign beat_ends = 32'(end_pos) >= BeatBits;
  assign skip_ends = skip_end[PosBits-1:InBeatBits] != pos_q[PosBits-1:InBeatBits];

  // A write covers one run of bytes, so a skip that leaves a whole byte without a decoded bit
  // sends the beat so far, and the next block starts a second write into the same beat.
  assign skip_gap = skip_end[PosBits-1:3] > written_bytes_q;
  assign skip_push = skip_ends || skip_gap;

  // Words, skips and the finish never meet in one cycle, so the beat is picked by the word
  // alone and the skip compare only enables the push.
  always_comb begin
    push = 1'b0;
    push_beat = '{bits: asm_q, mask: mask_q, index: pos_q[PosBits-1:InBeatBits]};
    if (take_word && beat_ends) begin
      push = 1'b1;
      push_beat.bits = merged[BeatBits-1:0];
      push_beat.mask = merged_mask[BeatBytes-1:0];
    end else if ((skip_valid_i && skip_push) || finish_i) begin
      push = mask_q != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q          <= '0;
      pos_q           <= '0;
      written_bytes_q <= '0;
    end else if (start_i) begin
      mask_q          <= '0;
      pos_q           <= '0;
      written_bytes_q <= '0;
    end else if (take_word) begin
      pos_q           <= word_end;
      written_bytes_q <= word_end[PosBits-1:3] + (PosBits - 3)'(word_end[2:0] != '0);
      if (beat_ends) begin
        mask_q <= BeatBytes'(merged_mask[WideBytes-1:BeatBytes]);
      end else begin
        mask_q <= merged_mask[BeatBytes-1:0];
      end
    end else if (skip_valid_i) begin
      pos_q <= skip_end;
      if (skip_push) mask_q <= '0;
    end else if (finish_i) begin
      mask_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      asm_q <= '0;
    end else if (take_word) begin
      asm_q <= beat_ends ? BeatBits'(merged[WideBits-1:BeatBits]) : merged[BeatBits-1:0];
    end else if ((skip_valid_i && skip_push) || finish_i) begin
      asm_q <= '0;
    end
  end

  // BEAT QUEUE
  beat_t head;
  logic  fifo_empty;
  logic  pop;

  abj_fifo #(
      .data_t(beat_t),
      .Depth (2)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (push_beat),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(fifo_empty),
      .full_o (fifo_full)
  );

  // ONE WRITE PER BEAT
  // A beat covers its bytes from the first to the last decoded one. They are one run, because
  // the assembly sends a beat at every gap of whole bytes.
  logic [ByteBits-1:0] first_byte;
  logic [ByteBits-1:0] last_byte;
  logic [BeatBits-1:0] bus_order;
  logic [BeatBits-1:0] shifted;

  always_comb begin
    first_byte = '0;
    last_byte  = '0;
    for (int j = BeatBytes - 1; j >= 0; j--) begin
      if (head.mask[j]) first_byte = ByteBits'(j);
    end
    for (int j = 0; j < BeatBytes; j++) begin
      if (head.mask[j]) last_byte = ByteBits'(j);
    end
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      for (int unsigned i = 0; i < 8; i++) begin
        bus_order[8*j+7-i] = head.bits[8*j+i];
      end
    end
  end

  assign shifted = bus_order >> {first_byte, 3'd0};

  logic                                  range_valid_q;
  logic      [             ByteBits-1:0] range_first_q;
  logic      [               ByteBits:0] range_bytes_q;
  logic      [        BeatIndexBits-1:0] range_index_q;
  logic                                  range_load;
  logic      [             OffsetBits:0] addr_low;
  axi_addr_t                             addr;
  logic                                  req_valid_q;
  dma_req_t                              req_q;
  logic                                  req_sent_q;
  logic                                  data_sent_q;
  logic      [                      1:0] crc_word_q;
  logic                                  crc_fed_q;
  logic      [$clog2(Outstanding+1)-1:0] open_q;
  logic                                  room;
  logic                                  req_fire;
  logic                                  wr_fire;
  logic                                  rsp_fire;
  logic                                  crc_step;
  logic                                  crc_done_beat;

  // REQUEST REGISTERS
  // The DMA client splits the request in the cycle it takes it, so address and length leave
  // from flops. The byte range of the head beat is registered first, and the address is added
  // from flops in the next cycle. Both steps fall within the CRC words of the beat.
  assign addr_low = {1'b0, base_q[OffsetBits-1:0]} + {1'b0, range_index_q, range_first_q};
  assign addr = {
    addr_low[OffsetBits] ? base_high_step_q : base_q[AxiAddrBits-1:OffsetBits],
    addr_low[OffsetBits-1:0]
  };
  assign room = 32'(open_q) < Outstanding;
  assign range_load = !fifo_empty && !range_valid_q && !req_valid_q && !req_sent_q && !stop_i &&
      room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_valid_q <= 1'b0;
      req_valid_q   <= 1'b0;
    end else if (pop) begin
      range_valid_q <= 1'b0;
      req_valid_q   <= 1'b0;
    end else begin
      range_valid_q <= range_load;
      if (range_valid_q) begin
        req_valid_q <= 1'b1;
      end else if (req_fire) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (range_load) begin
      range_first_q <= first_byte;
      range_bytes_q <= (ByteBits + 1)'(last_byte - first_byte) + (ByteBits + 1)'(1);
      range_index_q <= head.index;
    end
    if (range_valid_q) begin
      req_q <= '{addr: addr, len: DmaLenWidth'(range_bytes_q), job: job_q};
    end
  end

  assign req_valid_o = req_valid_q && !stop_i;
  assign req_o = req_q;
  assign req_fire = req_valid_o && req_ready_i;
  assign wr_valid_o = !fifo_empty && (req_sent_q || req_fire) && !data_sent_q;
  assign wr_o = '{data: shifted, last: 1'b1};
  assign wr_fire = wr_valid_o && wr_ready_i;
  assign rsp_ready_o = 1'b1;
  assign rsp_fire = rsp_valid_i;
  assign err_valid_o = rsp_fire && !rsp_i.killed && rsp_i.resp[1];
  assign err_resp_o = rsp_i.resp;

  // TRANSPORT-BLOCK CRC
  // The bits left are counted down so that the word size comes from a register.
  logic                tb_first_q;
  logic [ PosBits-1:0] tb_left_q;
  logic                tb_last;
  logic [         6:0] tb_bits;
  logic [WordBits-1:0] crc_data;
  logic                crc_valid;
  logic [        23:0] unused_crc;
  logic                crc_zero;

  assign tb_last = tb_left_q <= PosBits'(WordBits);
  assign tb_bits = tb_last ? 7'(tb_left_q) : 7'(WordBits);
  assign crc_step = !fifo_empty && !crc_fed_q && tb_left_q != '0;
  assign crc_done_beat = crc_fed_q || tb_left_q == '0 ||
      (crc_step && (crc_word_q == 2'd3 || tb_last));

  always_comb begin
    for (int unsigned k = 0; k < WordBits; k++) begin
      crc_data[WordBits-1-k] = head.bits[WordBits*32'(crc_word_q)+k];
    end
  end

  // The word is registered on its way in, which keeps the beat read and the CRC step apart.
  logic                crc_in_valid_q;
  logic                crc_in_first_q;
  logic                crc_in_last_q;
  logic [WordBits-1:0] crc_in_data_q;
  logic [         6:0] crc_in_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_in_valid_q <= 1'b0;
    end else begin
      crc_in_valid_q <= crc_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crc_step) begin
      crc_in_first_q <= tb_first_q;
      crc_in_last_q  <= tb_last;
      crc_in_data_q  <= crc_data;
      crc_in_bits_q  <= tb_bits;
    end
  end

  abj_crc u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(crc_in_valid_q),
      .first_i(crc_in_first_q),
      .last_i (crc_in_last_q),
      .sel_i  (crc16_q ? 2'd2 : 2'd0),
      .data_i (crc_in_data_q),
      .bits_i (crc_in_bits_q),
      .valid_o(crc_valid),
      .crc_o  (unused_crc),
      .zero_o (crc_zero)
  );

  // A stopped job drops the beats that have no write yet.
  assign pop = !fifo_empty && ((stop_i && !req_sent_q && !req_fire) ||
      ((data_sent_q || wr_fire) && crc_done_beat));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_sent_q  <= 1'b0;
      data_sent_q <= 1'b0;
      crc_word_q  <= '0;
      crc_fed_q   <= 1'b0;
      open_q      <= '0;
      tb_first_q  <= 1'b0;
      tb_left_q   <= '0;
      tb_valid_o  <= 1'b0;
      tb_ok_o     <= 1'b0;
    end else begin
      open_q <= open_q + ($clog2(
          Outstanding + 1
      ))'(req_fire) - ($clog2(
          Outstanding + 1
      ))'(rsp_fire);
      if (pop) begin
        req_sent_q  <= 1'b0;
        data_sent_q <= 1'b0;
        crc_word_q  <= '0;
        crc_fed_q   <= 1'b0;
      end else begin
        if (req_fire) req_sent_q <= 1'b1;
        if (wr_fire) data_sent_q <= 1'b1;
        if (crc_step) begin
          crc_word_q <= crc_word_q + 2'd1;
          if (crc_done_beat) crc_fed_q <= 1'b1;
        end
      end
      if (crc_step) begin
        tb_first_q <= 1'b0;
        tb_left_q  <= tb_left_q - PosBits'(tb_bits);
      end
      if (start_i) begin
        tb_first_q <= 1'b1;
        tb_left_q  <= total_bits_i;
        tb_valid_o <= 1'b0;
        tb_ok_o    <= 1'b0;
      end else if (crc_valid) begin
        tb_valid_o <= 1'b1;
        tb_ok_o    <= crc_zero;
      end
    end
  end

  assign idle_o = fifo_empty && open_q == '0 && mask_q == '0;

`ifndef SYNTHESIS
  // ASSERTIONS
  response_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> open_q != '0)
  else $error("abj_out_pack: write response without an open write");

  one_input_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {word_valid_i, skip_valid_i, finish_i, start_i}
  ))
  else $error("abj_out_pack: bits, gap, finish and start in one cycle");

  request_has_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   range_valid_q || req_valid_q |-> !fifo_empty && !req_sent_q)
  else $error("abj_out_pack: registered request without its beat");

  request_one_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(range_valid_q && req_valid_q))
  else $error("abj_out_pack: two requests of one beat in the request registers");

  request_address_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   range_valid_q |-> addr == base_q + axi_addr_t'({range_index_q, range_first_q}))
  else $error("abj_out_pack: request address %h from a stale high part", addr);

  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o && !req_ready_i |=> $stable(
      req_o
  ))
  else $error("abj_out_pack: request changed while offered");

  beat_one_run_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push |-> ((push_beat.mask + (push_beat.mask & -push_beat.mask)) & push_beat.mask) == '0)
  else $error("abj_out_pack: beat mask %h has a gap", push_beat.mask);

  no_push_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !fifo_full)
  else $error("abj_out_pack: beat lost on a full queue");
`endif

endmodule
