// Splits one client's byte requests into bus bursts of at most 16 beats within a 4 KB page.
module abj_dma_split
  import abj_dma_pkg::*;
#(
    parameter bit Killable = 1'b1  // the client's requests belong to a job slot
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    run_i,
    input  logic              [3:0] job_kill_i,
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  abj_pkg::dma_req_t       req_i,
    output logic                    burst_valid_o,
    output burst_t                  burst_o,
    output abj_pkg::job_id_t        job_o,
    input  logic                    take_i,
    input  burst_len_t              take_beats_i    // at most burst_o.shape.beats
);

  logic                               active_q;
  beat_addr_t                         beat_addr_q;
  logic             [ReqBeatBits-1:0] beats_left_q;
  logic                               first_q;
  offset_t                            offset_q;
  bytes_t                             tail_bytes_q;
  logic                               flush_q;
  abj_pkg::job_id_t                   job_q;
  logic                               killed_q;

  // REQUEST DECODE
  offset_t                            req_offset;
  bytes_t                             req_tail_bytes;
  logic             [ReqBeatBits-1:0] req_beats;
  logic             [ OffsetBits-1:0] unused_span_low;
  logic                               accept;

  assign accept = req_valid_i && req_ready_o;
  assign req_offset = req_i.addr[OffsetBits-1:0];
  assign req_tail_bytes = {1'b0, offset_t'(req_i.len - 1'b1)} + 1'b1;
  assign {req_beats, unused_span_low} = (abj_pkg::DmaLenWidth + 1)'(req_i.len) +
                                        (abj_pkg::DmaLenWidth + 1)'(req_offset) +
                                        (abj_pkg::DmaLenWidth + 1)'(BeatBytes - 1);

  // NEXT BURST
  // The length and the last flag of the offered burst are registers, so that the room checks
  // and the arbiter behind them start from flops.
  burst_len_t beats_q;
  logic       last_q;
  logic       reload_q;  // length is rebuilt after a cut take
  logic       kill_now;

  assign kill_now                 = Killable && (killed_q || job_kill_i[job_q]);

  assign burst_valid_o            = active_q && !reload_q;
  assign burst_o.beat_addr        = beat_addr_q;
  assign burst_o.shape.beats      = beats_q;
  assign burst_o.shape.first      = first_q;
  assign burst_o.shape.last       = last_q;
  assign burst_o.shape.offset     = offset_q;
  assign burst_o.shape.tail_bytes = tail_bytes_q;
  assign burst_o.shape.flush      = flush_q;
  assign burst_o.shape.killed     = kill_now;
  assign job_o                    = job_q;

  assign req_ready_o              = run_i && !active_q;

  // LENGTH AFTER A WHOLE TAKE
  // Built from the registers alone, ahead of the take. Only the low byte of the count left
  // is subtracted, because any higher bit leaves at least 240 beats, more than a page holds.
  localparam int unsigned LowBits = PageBits + 1;

  logic       [ LowBits-1:0] left_low_after;
  logic                      left_big;
  logic       [PageBits-1:0] page_offset_after;
  logic       [  PageBits:0] page_room_after;
  burst_len_t                beats_after;
  logic                      last_after;

  assign left_low_after = beats_left_q[LowBits-1:0] - LowBits'(beats_q);
  assign left_big = (beats_left_q >> LowBits) != '0;
  assign page_offset_after = beat_addr_q[PageBits-1:0] + PageBits'(beats_q);
  assign page_room_after = (PageBits + 1)'(PageBeats) - (PageBits + 1)'(page_offset_after);
  assign last_after        = !left_big && (left_low_after <= LowBits'(MaxBurstBeats)) &&
                             (left_low_after <= page_room_after);

  always_comb begin
    beats_after = burst_len_t'(MaxBurstBeats);
    if (page_room_after < (PageBits + 1)'(MaxBurstBeats)) begin
      beats_after = burst_len_t'(page_room_after);
    end
    if (!left_big && (left_low_after < LowBits'(beats_after))) begin
      beats_after = burst_len_t'(left_low_after);
    end
  end

  // LENGTH OF THE FIRST BURST
  // A request of 1 KB or more spans over 16 beats, so only the low length bits take part
  // in the add, and the 24-bit span is left to the count of beats.
  localparam int unsigned ShortBits = $clog2(2 * MaxBurstBeats * BeatBytes);
  localparam int unsigned ShortBeatBits = ShortBits - OffsetBits + 1;

  logic       [      ShortBits:0] short_span;
  logic       [ShortBeatBits-1:0] short_beats;
  logic       [       PageBits:0] req_page_room;
  burst_len_t                     req_first_beats;
  logic                           req_long;
  offset_t                        unused_short_low;

  assign req_long = (req_i.len >> ShortBits) != '0;
  assign short_span    = (ShortBits + 1)'(req_i.len[ShortBits-1:0]) + (ShortBits + 1)'(req_offset) +
                         (ShortBits + 1)'(BeatBytes - 1);
  assign {short_beats, unused_short_low} = short_span;
  assign req_page_room = (PageBits + 1)'(PageBeats) -
                         (PageBits + 1)'(req_i.addr[OffsetBits+:PageBits]);

  always_comb begin
    req_first_beats = burst_len_t'(MaxBurstBeats);
    if (req_page_room < (PageBits + 1)'(MaxBurstBeats)) begin
      req_first_beats = burst_len_t'(req_page_room);
    end
    if (!req_long && (short_beats < ShortBeatBits'(req_first_beats))) begin
      req_first_beats = burst_len_t'(short_beats);
    end
  end

  // NEXT BURST ADDRESS
  // Only the offset within the page waits for the late take. The page number or its
  // increment, built from the register alone, is picked by the carry of that add.
  localparam int unsigned PageNumberBits = BeatAddrBits - PageBits;

  logic       [        PageBits:0] page_offset_next;
  logic       [PageNumberBits-1:0] page_number_step;
  beat_addr_t                      beat_addr_next;
  logic                            take_ends;

  assign page_offset_next = {1'b0, beat_addr_q[PageBits-1:0]} + (PageBits + 1)'(take_beats_i);
  assign page_number_step = beat_addr_q[BeatAddrBits-1:PageBits] + 1'b1;
  assign beat_addr_next = page_offset_next[PageBits] ?
                          {page_number_step, page_offset_next[PageBits-1:0]} :
                          {beat_addr_q[BeatAddrBits-1:PageBits], page_offset_next[PageBits-1:0]};

  // The count left is split the same way. The take borrows at most once from the upper
  // bits, whose decrement is built from the register alone.
  localparam int unsigned LeftHighBits = ReqBeatBits - BurstBits;

  logic [     BurstBits:0] left_low_next;
  logic [LeftHighBits-1:0] left_high_step;
  logic [ ReqBeatBits-1:0] beats_left_next;

  assign left_low_next = {1'b0, beats_left_q[BurstBits-1:0]} - {1'b0, take_beats_i};
  assign left_high_step = beats_left_q[ReqBeatBits-1:BurstBits] - 1'b1;
  assign beats_left_next = left_low_next[BurstBits] ?
                           {left_high_step, left_low_next[BurstBits-1:0]} :
                           {beats_left_q[ReqBeatBits-1:BurstBits], left_low_next[BurstBits-1:0]};

  // LENGTH AFTER A CUT TAKE
  // A cut take is rare, so the client offers nothing for one cycle while the length is
  // rebuilt from the advanced registers, and the late take stays out of it.
  logic                    cut;
  logic       [PageBits:0] page_room_now;
  burst_len_t              beats_now;

  assign cut           = (take_beats_i != beats_q);
  assign take_ends     = last_q && !cut;
  assign page_room_now = (PageBits + 1)'(PageBeats) - (PageBits + 1)'(beat_addr_q[PageBits-1:0]);

  always_comb begin
    beats_now = burst_len_t'(MaxBurstBeats);
    if (page_room_now < (PageBits + 1)'(MaxBurstBeats)) begin
      beats_now = burst_len_t'(page_room_now);
    end
    if (beats_left_q < ReqBeatBits'(beats_now)) begin
      beats_now = burst_len_t'(beats_left_q);
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      killed_q <= 1'b0;
      reload_q <= 1'b0;
    end else if (accept) begin
      active_q <= 1'b1;
      killed_q <= 1'b0;
      reload_q <= 1'b0;
    end else if (active_q) begin
      if (take_i && take_ends) begin
        active_q <= 1'b0;
      end
      killed_q <= kill_now;
      reload_q <= take_i && cut;
    end
  end

  // REQUEST STATE
  always_ff @(posedge clk_i) begin
    if (accept) begin
      beat_addr_q <= req_i.addr[abj_pkg::AxiAddrBits-1:OffsetBits];
      beats_left_q <= req_beats;
      first_q <= 1'b1;
      offset_q <= req_offset;
      tail_bytes_q <= req_tail_bytes;
      flush_q      <= (req_offset != '0) &&
                      ((OffsetBits + 1)'(req_offset) + req_tail_bytes <=
                       (OffsetBits + 1)'(BeatBytes));
      job_q <= req_i.job;
      beats_q <= req_first_beats;
      last_q <= !req_long && (short_beats == ShortBeatBits'(req_first_beats));
    end else if (take_i) begin
      beat_addr_q  <= beat_addr_next;
      beats_left_q <= beats_left_next;
      first_q      <= 1'b0;
      beats_q      <= beats_after;
      last_q       <= last_after;
    end else if (reload_q) begin
      beats_q <= beats_now;
      last_q  <= (beats_left_q == ReqBeatBits'(beats_now));
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  nonzero_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_i.len != '0)
  else $error("abj_dma_split: request of zero bytes");
  take_needs_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> burst_valid_o && (take_beats_i != '0) && (take_beats_i <= beats_q))
  else $error("abj_dma_split: burst taken while idle or beyond its length");
  burst_in_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o |-> (32'(beat_addr_q[PageBits-1:0]) + 32'(beats_q) <= PageBeats))
  else $error("abj_dma_split: burst crosses 4 KB");
  burst_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o |-> (beats_q != '0) && (32'(beats_q) <= MaxBurstBeats) &&
                 (ReqBeatBits'(beats_q) <= beats_left_q))
  else $error("abj_dma_split: burst of %0d beats", beats_q);
  last_flag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o |-> last_q == (beats_left_q == ReqBeatBits'(beats_q)))
  else $error("abj_dma_split: last flag does not match the beats left");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
