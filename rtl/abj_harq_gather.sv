// Collects the stored soft values of one block column from the HARQ read beats.
module abj_harq_gather
  import abj_harq_pkg::*;
#(
    parameter type dma_rd_t = abj_pkg::dma_rd_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,  // new block or abort
    input logic read_i,   // the block reads the buffer, else every stored value is 0

    // COLUMNS
    input  logic      col_valid_i,
    output logic      col_ready_o,
    input  harq_col_t col_i,

    // READ BEATS
    input  logic    rd_valid_i,
    output logic    rd_ready_o,
    // The job reports the response and kill flags.
    // verilator lint_off UNUSEDSIGNAL
    input  dma_rd_t rd_i,
    // verilator lint_on UNUSEDSIGNAL

    // STORED VALUES, HELD UNTIL old_ready_i
    output logic                     old_valid_o,
    input  logic                     old_ready_i,
    output harq_col_t                old_col_o,
    output logic      [SoftBits-1:0] old_o         [Elements]
);

  localparam int unsigned BeatBits = abj_pkg::AxiDataBits;
  localparam int unsigned BufBits = ColBeats * BeatBits;
  localparam int unsigned BeatIndexBits = $clog2(ColBeats);

  // BEATS OF THE CURRENT COLUMN
  // A collected column waits in buf_q until the combine stage takes it. The next record waits
  // in next_q and becomes the current one in the cycle of the last beat, so the walker's ready
  // comes from a flop and the read port does not reach the walker's enables. The next column's
  // beats overwrite buf_q only while the waiting column moves in the same cycle, which a free
  // output register shows from flops alone, so that the read port never waits on the combine
  // stage's ready.
  logic                                        hold_q;  // a column is being collected
  logic                                        full_q;  // its beats are in after a drain
  harq_col_t                                   col_q;
  logic      [BeatIndexBits-1:0]               beat_q;
  logic      [     ColBeats-1:0][BeatBits-1:0] buf_q;
  logic                                        done_q;  // buf_q holds a collected column
  harq_col_t                                   done_col_q;
  logic                                        next_valid_q;
  harq_col_t                                   next_q;
  logic                                        take_next;
  logic                                        last_take;
  logic                                        collected;
  logic                                        move;
  logic                                        want;
  logic                                        beat_take;
  logic                                        col_read;  // the column has beats to collect

  assign col_read    = read_i && !col_q.filler_group;
  assign move        = done_q && (!old_valid_o || old_ready_i);
  assign want        = hold_q && col_read && !full_q && (!done_q || !old_valid_o);
  assign collected   = last_take || (hold_q && (full_q || !col_read) && (!done_q || move));
  assign take_next   = next_valid_q && (!hold_q || collected);
  assign col_ready_o = !next_valid_q;

  // STREAM WINDOW
  // A read request covers a group of columns, and its beats arrive aligned to the group's first
  // byte. The window holds one beat of the stream and a byte pointer into it. A column beat is
  // cut from the window and, when it runs past the window, from the beat waiting at the port.
  // Neighbouring columns share the byte that holds the tail of the earlier one, so the pointer
  // steps to the next column's first byte and not past the column's last.
  logic [BeatBits-1:0] window_q;
  logic                window_valid_q;
  logic [         4:0] at_q;  // first byte of the next column beat
  logic                final_beat;
  logic [         5:0] beat_bytes;
  logic                need_port;
  logic [         5:0] advance;
  logic [         6:0] next_at;
  logic                flush;
  logic                step_over;
  logic [BeatBits-1:0] aligned;
  logic                pop;
  logic                load_window;
  logic                window_last_q;  // the window holds the last beat of its request
  logic                read_end;
  logic                drain_q;  // beats up to the end of the group's read are dropped

  assign final_beat = 32'(beat_q) + 1 == (32'(col_q.rd_len) + 31) / 32;
  assign beat_bytes = final_beat && col_q.rd_len[4:0] != '0 ? 6'(col_q.rd_len[4:0]) : 6'd32;
  assign need_port  = 7'(at_q) + 7'(beat_bytes) > 7'd32;
  assign flush      = final_beat && col_q.group_last;
  assign advance    = final_beat ? 6'(col_q.wr_len - {beat_q, 5'b0}) : 6'd32;
  assign next_at    = 7'(at_q) + 7'(advance);
  assign step_over  = !flush && next_at >= 7'd32;
  assign aligned    = BeatBits'({rd_i.data, window_q} >> {at_q, 3'b000});

  assign beat_take  = want && window_valid_q && (!need_port || rd_valid_i);
  assign last_take  = beat_take && final_beat && !(flush && !read_end);
  // A group ends with the last beat of its read. Should the read run longer than its columns,
  // the rest is dropped up to that beat, so that no group is taken from another group's read.
  assign read_end   = need_port ? rd_i.last : window_last_q;
  assign rd_ready_o = drain_q || !window_valid_q || (want && (need_port || step_over));
  assign pop        = rd_valid_i && rd_ready_o;
  assign load_window = pop && !drain_q && !(beat_take && flush);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= 1'b0;
      at_q           <= '0;
    end else if (clear_i) begin
      window_valid_q <= 1'b0;
      at_q           <= '0;
    end else if (beat_take) begin
      window_valid_q <= step_over ? rd_valid_i : !flush;
      at_q           <= flush ? '0 : next_at[4:0];
    end else if (load_window) begin
      window_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_last_q <= 1'b0;
      drain_q       <= 1'b0;
    end else if (clear_i) begin
      window_last_q <= 1'b0;
      drain_q       <= 1'b0;
    end else begin
      if (load_window) window_last_q <= rd_i.last;
      if (beat_take && flush && !read_end) drain_q <= 1'b1;
      else if (drain_q && pop && rd_i.last) drain_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_window) window_q <= rd_i.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      full_q <= 1'b0;
      beat_q <= '0;
    end else if (clear_i) begin
      hold_q <= 1'b0;
      full_q <= 1'b0;
      beat_q <= '0;
    end else begin
      if (beat_take) beat_q <= beat_q + 1'b1;
      if (drain_q && pop && rd_i.last) full_q <= 1'b1;
      if (collected) begin
        hold_q <= 1'b0;
        full_q <= 1'b0;
      end
      if (take_next) begin
        hold_q <= 1'b1;
        full_q <= 1'b0;
        beat_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (clear_i) begin
      done_q <= 1'b0;
    end else if (collected) begin
      done_q <= 1'b1;
    end else if (move) begin
      done_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
    end else if (clear_i) begin
      next_valid_q <= 1'b0;
    end else if (col_valid_i && col_ready_o) begin
      next_valid_q <= 1'b1;
    end else if (take_next) begin
      next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (col_valid_i && col_ready_o) next_q <= col_i;
    if (take_next) col_q <= next_q;
    if (collected) done_col_q <= col_q;
    if (beat_take) buf_q[beat_q] <= aligned;
  end

  // EXTRACTION
  // Element x sits at bit offset + 6x of the realigned bytes. Filler elements and those at or
  // past Ncb read as 0, so that they add nothing to the landing rows.
  logic [ BufBits-1:0] bits;
  logic [SoftBits-1:0] value[Elements];

  assign bits = buf_q;

  always_comb begin
    for (int unsigned x = 0; x < Elements; x++) begin
      logic [SoftBits-1:0] pick;
      case (done_col_q.offset)
        3'd2:    pick = bits[SoftBits*x+2+:SoftBits];
        3'd4:    pick = bits[SoftBits*x+4+:SoftBits];
        3'd6:    pick = bits[SoftBits*x+6+:SoftBits];
        default: pick = bits[SoftBits*x+:SoftBits];
      endcase
      if (!read_i || (ElemBits + 1)'(x) >= done_col_q.count ||
          (ElemBits + 1)'(x) >= done_col_q.fill) begin
        pick = '0;
      end
      value[x] = pick;
    end
  end

  // HAND-OFF
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_valid_o <= 1'b0;
    end else if (clear_i) begin
      old_valid_o <= 1'b0;
    end else if (move) begin
      old_valid_o <= 1'b1;
    end else if (old_ready_i) begin
      old_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      old_col_o <= done_col_q;
      old_o     <= value;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  beat_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take |-> 32'(beat_q) < ColBeats)
  else $error("abj_harq_gather: column read longer than %0d beats", ColBeats);
  full_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop && !rd_i.last |-> rd_i.bytes == 6'd32)
  else $error("abj_harq_gather: short beat before the last one");
  // The stream position is counted from the group's first byte. A column starts at its group
  // offset, a group ends with the last beat of its request, and the cut never reaches past it.
  int unsigned stream_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_base <= 0;
    end else if (clear_i) begin
      stream_base <= 0;
    end else begin
      if (beat_take && flush) begin
        stream_base <= 0;
      end else if (beat_take && step_over) begin
        stream_base <= stream_base + 32;
      end
    end
  end

  column_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take && beat_q == '0 |-> stream_base + 32'(at_q) == 32'(col_q.group_at))
  else $error("abj_harq_gather: column starts at byte %0d of its group, expected %0d",
              stream_base + 32'(at_q), col_q.group_at);
  group_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take && flush |-> read_end)
  else $error("abj_harq_gather: group read does not end with its last column");
  group_inside_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take && !flush && (need_port || step_over) |-> !window_last_q)
  else $error("abj_harq_gather: column runs past the end of its group read");
  // Columns are counted at the ports. One can be handed on only when more came in than went
  // out, and for a reading block only once the beats of its read have arrived.
  int unsigned cols_in;
  int unsigned cols_out;
  int unsigned col_beats;
  int unsigned done_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cols_in    <= 0;
      cols_out   <= 0;
      col_beats  <= 0;
      done_beats <= 0;
    end else if (clear_i) begin
      cols_in    <= 0;
      cols_out   <= 0;
      col_beats  <= 0;
      done_beats <= 0;
    end else begin
      if (col_valid_i && col_ready_o) cols_in <= cols_in + 1;
      if (old_valid_o && old_ready_i) cols_out <= cols_out + 1;
      if (take_next) col_beats <= 0;
      else if (beat_take) col_beats <= col_beats + 1;
      if (collected) done_beats <= col_beats + 32'(beat_take);
    end
  end

  ready_old_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) old_ready_i |-> cols_out < cols_in)
  else $error("abj_harq_gather: stored values taken before a column came in");
  beats_before_move_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    move && read_i && !done_col_q.filler_group |->
        32'(done_beats) == (32'(done_col_q.rd_len) + 31) / 32)
  else $error("abj_harq_gather: column handed on after %0d beats", done_beats);
  buffer_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take && done_q |-> move)
  else $error("abj_harq_gather: beat written over a column that does not move");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
