// Packs the combined soft values of each write group into write beats of the HARQ write buffer.
module abj_harq_pack
  import abj_harq_pkg::*;
#(
    parameter type dma_req_t = abj_pkg::dma_req_t,
    parameter type dma_wr_t  = abj_pkg::dma_wr_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,  // new block, no tail bits carried
    input logic stop_i,  // take no further column
    input abj_pkg::job_id_t job_i,

    // COMBINED VALUES, TAKEN WITH THE LAST BEAT OF THE COLUMN
    input  logic                     new_valid_i,
    output logic                     new_ready_o,
    // The landing rows and the read range of the column are not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input  harq_col_t                new_col_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [SoftBits-1:0] new_i      [Elements],

    // WRITES
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output dma_req_t req_o,
    output logic     req_last_o,   // the request holds the last column of the block
    output logic     wr_valid_o,
    input  logic     wr_ready_i,
    output dma_wr_t  wr_o,
    output logic     sent_last_o,  // last beat of the block's last request accepted
    output logic     idle_o
);

  localparam int unsigned BeatBits = abj_pkg::AxiDataBits;
  localparam int unsigned BufBits = ColBeats * BeatBits;
  localparam int unsigned ValueBits = Elements * SoftBits;
  localparam int unsigned BeatIndexBits = $clog2(ColBeats);
  localparam int unsigned SlotBits = $clog2(StoreBeats);
  localparam int unsigned CountBits = $clog2(StoreBeats + 1);
  localparam int unsigned GroupBytes = 6 * 3 * Elements / 8;  // three columns at Z = 384

  // BIT STRING
  // The string starts at the byte that holds element 0. Its low bits are the tail of the
  // previous column, which that column's bytes left out because a byte strobe cannot split
  // a byte. Filler elements and elements at or past Ncb are written as 0.
  logic [SoftBits-1:0] value[Elements];
  logic [ValueBits-1:0] values;
  logic [BufBits-1:0] string_bits;
  logic [5:0] carry_q;
  logic [5:0] carry_next;
  logic [SoftBits-1:0] last_value;
  logic [2:0] tail_bits;
  logic [ElemBits-1:0] last_index;
  logic [2**ElemBits-1:0][SoftBits-1:0] padded;  // the index is below Z, the rest reads 0

  assign padded = (2 ** ElemBits * SoftBits)'(values);

  always_comb begin
    for (int unsigned x = 0; x < Elements; x++) begin
      if ((ElemBits + 1)'(x) >= new_col_i.count || (ElemBits + 1)'(x) >= new_col_i.fill) begin
        value[x] = '0;
      end else begin
        value[x] = new_i[x];
      end
      values[SoftBits*x+:SoftBits] = value[x];
    end
  end

  always_comb begin
    case (new_col_i.offset)
      3'd2:    string_bits = BufBits'({values, carry_q[1:0]});
      3'd4:    string_bits = BufBits'({values, carry_q[3:0]});
      3'd6:    string_bits = BufBits'({values, carry_q[5:0]});
      default: string_bits = BufBits'(values);
    endcase
  end

  // The bits past the last whole byte all belong to the last element.
  assign last_index = ElemBits'(new_col_i.count - 1'b1);
  assign last_value = padded[last_index];
  assign tail_bits  = 3'(new_col_i.offset + 3'(SoftBits * new_col_i.count));

  always_comb begin
    case (tail_bits)
      3'd2:    carry_next = {4'b0, last_value[5:4]};
      3'd4:    carry_next = {2'b0, last_value[5:2]};
      3'd6:    carry_next = last_value;
      default: carry_next = '0;
    endcase
  end

  // GROUP STREAM
  // The columns of a group follow each other byte for byte. Each string beat is shifted up by
  // the bytes already in the open stream beat and merged with them. Bits past the column's last
  // whole byte are the tail that the next column carries, so merging them twice is harmless.
  typedef struct packed {
    logic                last;
    logic [BeatBits-1:0] data;
  } beat_t;

  logic                     open_q;  // a group has taken columns and is not complete
  logic                     pending_q;  // the group's request is on offer
  logic                     accepted_q;  // the open group's request is accepted
  logic                     flush_q;  // the open stream beat ends the group
  logic [BeatIndexBits-1:0] beat_q;  // string beat of the column
  logic [              4:0] fill_q;  // bytes in the open stream beat
  logic [     BeatBits-1:0] partial_q;
  logic [    CountBits-1:0] count_q;  // stream beats held
  logic [    CountBits-1:0] sendable_q;  // held beats of accepted requests
  logic [    CountBits-1:0] group_beats_q;  // held beats of the group not yet accepted
  logic                     last_group_q;  // the committed group ends the block
  logic                     committed;
  logic                     room;
  logic                     may_stream;
  logic                     stream_beat;
  logic                     commit;
  logic                     drop;
  logic                     final_string;
  logic [              5:0] string_bytes;
  logic [              6:0] filled;
  logic [   2*BeatBits-1:0] merged;
  logic [     BeatBits-1:0] string_beat;
  logic                     push;
  logic                     group_done;
  beat_t                    push_beat;
  logic                     req_fire;
  logic                     beat_fire;

  always_comb begin
    string_beat = string_bits[BeatBits-1:0];
    for (int unsigned k = 1; k < ColBeats; k++) begin
      if (beat_q == BeatIndexBits'(k)) string_beat = string_bits[BeatBits*k+:BeatBits];
    end
  end

  assign final_string = 32'(beat_q) + 1 == (32'(new_col_i.wr_len) + 31) / 32;
  assign string_bytes = final_string && new_col_i.wr_len[4:0] != '0 ? 6'(new_col_i.wr_len[4:0])
                                                                    : 6'd32;
  assign filled       = 7'(fill_q) + 7'(string_bytes);
  assign merged       = {BeatBits'(0), partial_q} |
      ((2 * BeatBits)'(string_beat) << {fill_q, 3'b000});

  // A group commits when its last column arrives, and its request goes out then. The column
  // registers of the combine stage hold that column until it is taken and are not cleared by an
  // abort, so after an abort a committed group is streamed to its end from those registers. A
  // string beat is taken only while the store has room for the beat it may complete.
  assign committed    = pending_q || accepted_q;
  assign room         = count_q != CountBits'(StoreBeats);
  assign may_stream   = !flush_q && room && (committed ? open_q : !stop_i && !pending_q);
  assign stream_beat  = may_stream && (new_valid_i || (committed && stop_i));
  assign new_ready_o  = may_stream && final_string;
  assign commit       = stream_beat && !committed && beat_q == '0 && new_col_i.write_last;
  assign drop         = stop_i && !committed && sendable_q == '0;

  assign push         = (stream_beat && filled >= 7'd32) || (flush_q && room);
  assign group_done   = flush_q ? push
                                : stream_beat && final_string && new_col_i.write_last &&
                                  filled[4:0] == '0;
  assign push_beat    = '{last: group_done, data: flush_q ? partial_q : merged[BeatBits-1:0]};
  assign req_fire     = req_valid_o && req_ready_i;
  assign beat_fire    = wr_valid_o && wr_ready_i;

  // The group's address is that of its first column, and its length the sum of its columns.
  dma_req_t req_q;

  always_ff @(posedge clk_i) begin
    if (stream_beat && beat_q == '0 && !committed) begin
      req_q.job  <= job_i;
      req_q.addr <= open_q ? req_q.addr : new_col_i.wr_addr;
      req_q.len  <= (open_q ? req_q.len : '0) + abj_pkg::DmaLenWidth'(new_col_i.wr_len);
    end
    if (stream_beat) begin
      partial_q <= filled >= 7'd32 ? merged[2*BeatBits-1:BeatBits] : merged[BeatBits-1:0];
    end
    if (flush_q && push) partial_q <= '0;
    if (drop || clear_i) partial_q <= '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      pending_q     <= 1'b0;
      accepted_q    <= 1'b0;
      flush_q       <= 1'b0;
      beat_q        <= '0;
      fill_q        <= '0;
      carry_q       <= '0;
      group_beats_q <= '0;
      sendable_q    <= '0;
      last_group_q  <= 1'b0;
    end else begin
      if (stream_beat) begin
        beat_q <= final_string ? '0 : beat_q + 1'b1;
        fill_q <= filled[4:0];
        open_q <= 1'b1;
        if (final_string) carry_q <= carry_next;
        if (final_string && new_col_i.write_last && filled[4:0] != '0) flush_q <= 1'b1;
      end
      if (commit) begin
        pending_q    <= 1'b1;
        last_group_q <= new_col_i.last;
      end
      if (flush_q && push) begin
        flush_q <= 1'b0;
        fill_q  <= '0;
      end

      // Beats of a group count as sendable once its request is accepted.
      if (req_fire) begin
        pending_q     <= 1'b0;
        accepted_q    <= open_q && !group_done;
        group_beats_q <= '0;
      end else if (push && !accepted_q) begin
        group_beats_q <= group_beats_q + 1'b1;
      end
      sendable_q <= sendable_q + (req_fire ? group_beats_q + CountBits'(push) : '0) +
          CountBits'(push && accepted_q) - CountBits'(beat_fire);
      if (group_done) begin
        open_q     <= 1'b0;
        accepted_q <= 1'b0;
      end

      if (drop) begin
        open_q        <= 1'b0;
        beat_q        <= '0;
        fill_q        <= '0;
        group_beats_q <= '0;
      end
      if (clear_i) begin
        carry_q      <= '0;
        last_group_q <= 1'b0;
      end
    end
  end

  // BEAT STORE
  // Beats wait here until the DMA takes them. The beats of a group that has not committed are
  // never sent, and an abort drops them once the committed beats are out. The store is split
  // into two banks by the low slot bit, because synthesis takes a single array of more than
  // 4,096 bits as a memory.
  localparam int unsigned BankBeats = StoreBeats / 2;

  if (StoreBeats % 2 != 0) begin : g_store_even
    $error("abj_harq_pack: the store of %0d beats does not split into two banks", StoreBeats);
  end

  beat_t                store_even_q[BankBeats];
  beat_t                store_odd_q [BankBeats];
  logic  [SlotBits-1:0] head_q;
  logic  [SlotBits-1:0] tail_q;

  always_ff @(posedge clk_i) begin
    if (push && !tail_q[0]) store_even_q[tail_q[SlotBits-1:1]] <= push_beat;
    if (push && tail_q[0]) store_odd_q[tail_q[SlotBits-1:1]] <= push_beat;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (drop) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) tail_q <= tail_q == SlotBits'(StoreBeats - 1) ? '0 : tail_q + 1'b1;
      if (beat_fire) head_q <= head_q == SlotBits'(StoreBeats - 1) ? '0 : head_q + 1'b1;
      count_q <= count_q + CountBits'(push) - CountBits'(beat_fire);
    end
  end

  beat_t head_even;
  beat_t head_odd;
  beat_t head;

  always_comb begin
    head_even = store_even_q[0];
    head_odd  = store_odd_q[0];
    for (int unsigned slot = 1; slot < BankBeats; slot++) begin
      if (head_q[SlotBits-1:1] == (SlotBits - 1)'(slot)) begin
        head_even = store_even_q[slot];
        head_odd  = store_odd_q[slot];
      end
    end
    head = head_q[0] ? head_odd : head_even;
  end

  assign req_valid_o = pending_q;
  assign req_o       = req_q;
  assign req_last_o  = last_group_q;
  assign wr_valid_o  = sendable_q != '0;
  assign wr_o        = '{data: head.data, last: head.last};
  // Beats leave in group order, so the last sendable beat after the block's last group is
  // complete ends the block.
  assign sent_last_o = beat_fire && last_group_q && !open_q && !committed &&
      sendable_q == CountBits'(1);
  assign idle_o      = !open_q && !committed && sendable_q == '0;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("abj_harq_pack: request changed before it was accepted");
  beat_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("abj_harq_pack: write beat changed before it was accepted");
  length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stream_beat |-> new_col_i.wr_len != '0 && 32'(new_col_i.wr_len) <= ColBeats * 32)
  else $error("abj_harq_pack: column write of %0d bytes", new_col_i.wr_len);
  group_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o |-> 32'(req_q.len) <= GroupBytes)
  else $error("abj_harq_pack: group of %0d bytes", req_q.len);
  // The write group rule keeps the beats of an uncommitted group below the store size, so a
  // full store always holds beats that the DMA will take.
  store_drains_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q == CountBits'(StoreBeats) |-> sendable_q != '0 || pending_q)
  else $error("abj_harq_pack: store full of beats without a request");
  sendable_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sendable_q <= count_q)
  else $error("abj_harq_pack: %0d beats to send, %0d held", sendable_q, count_q);
  clear_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> idle_o)
  else $error("abj_harq_pack: block cleared with a group in flight");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
