// Pass loop of rate recovery: per-stream column decisions and segment tracking.
module abj_rr_pass
  import abj_rr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SEQUENCE
    input  logic       idle_i,    // no block
    input  logic       start_i,   // first cycle of a pass
    input  logic       run_i,     // beats of the pass are taken
    input  logic       flush_i,   // open columns are closed
    input  logic       repeat_i,  // one pass per stream
    input  logic [3:0] pass_i,
    input  logic [3:0] qm_i,
    output logic       end_o,     // the last beat of the pass was taken in the previous cycle
    output logic       open_o,    // an active stream still has an open column

    // GEOMETRY
    input pos_t z_i,
    input pos_t ncb_i,
    input pos_t fill_lo_i,  // first filler position
    input pos_t fill_hi_i,  // first position after the filler
    input logic [6:0] fill_col_i,  // block column at fill_hi_i
    input logic [6:0] start_col_i[Slots],
    input pos_t start_base_i[Slots],
    input elem_t start_x_i[Slots],
    input left_t start_left_i[Slots],

    // HEAD BEAT
    input  logic  head_valid_i,
    input  head_t head_i,
    output logic  pop_o,

    // COLUMNS
    input logic [Slots-1:0] entry_free_i,  // row engine, this cycle
    input logic [Slots-1:0] slot_free_i,  // save and high words free
    input logic [Spares-1:0] spare_free_i,
    output logic [Slots-1:0] close_o,
    output logic [Slots-1:0] spill_o,  // the column goes to a spare
    output logic [Spares-1:0] spill_target_o,  // the lowest free spare
    output count_t take_o[Slots],
    output count_t carry_o[Slots],
    output count_t used_o[Slots],
    output elem_t x_o[Slots],
    output logic [6:0] col_o[Slots],
    output pos_t base_o[Slots]
);

  // STREAM STATE
  logic [6:0] col_q[Slots];
  pos_t base_q[Slots];  // position of element 0 of the column
  elem_t x_q[Slots];
  left_t left_q[Slots];  // positions left in the segment
  count_t used_q[Slots];  // values of the head beat already written
  left_t need_q[Slots];  // used_q + left_q, the head count that reaches the segment end
  logic [Slots-1:0] dirty_q;
  logic [Slots-1:0] stale_q;  // first cycle of a pass, which closes nothing
  logic [Slots-1:0] active;
  logic end_q;  // the last beat of the pass left in the previous cycle

  // DECISIONS
  count_t avail[Slots];
  logic [Slots-1:0] wants;
  logic [Slots-1:0] ends;
  logic [Slots-1:0] room;  // the run stays below the save while the last column is queued
  logic [Slots-1:0] below_save;  // the segment ends at or below the save size
  logic [Slots-1:0] grant;
  logic [Slots-1:0] spill;  // the column goes to the spare, because the slot is still queued
  logic [Slots-1:0] advance;  // the stream moves to its next segment
  logic [Slots-1:0] flush_grant;
  logic [Slots-1:0] close;
  logic [Spares-1:0] spill_target;
  count_t take[Slots];
  count_t carry[Slots];  // values that start the next column in the same cycle
  logic beat_done;
  logic pass_fire;
  logic [6:0] next_col[Slots];
  pos_t next_base[Slots];
  left_t next_left[Slots];

  // The end of a pass is registered, so the decisions below do not reach the control state.
  // No beat is taken in the cycle after the last one, because the beats of the next pass of a
  // repeated block may already be in the FIFO.
  assign pass_fire = run_i && head_valid_i && !end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) end_q <= 1'b0;
    else end_q <= pop_o && head_i.last;
  end

  // Streams of the pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= '0;
    end else if (start_i) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        active[s] <= repeat_i ? (4'(s) == pass_i) : (4'(s) < qm_i);
      end
    end
  end

  // Column ends and save room
  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      avail[s] = head_i.count[s] - used_q[s];
      wants[s] = pass_fire && active[s] && (avail[s] != '0);
      ends[s] = wants[s] && ((ElemBits + 1)'(head_i.count[s]) >= need_q[s]);
      room[s] = entry_free_i[s] || (32'(x_q[s]) + 32'(avail[s]) <= save_elements(s));
      below_save[s] = 32'(x_q[s]) + 32'(left_q[s]) <= save_elements(s);
    end
  end

  // A stream closes a column into its save once the row engine has let go of the previous one.
  // Until then one stream per cycle may close into a free spare instead, if the segment ends
  // below the save size. The save interlock has then held the whole column below it.
  always_comb begin
    logic [Slots-1:0] spill_want;
    logic [Slots-1:0] spill_before;  // a lower stream wants a spare
    spill_target = '0;
    for (int k = Spares - 1; k >= 0; k--) begin
      if (spare_free_i[k]) spill_target = Spares'(1) << k;
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      grant[s] = ends[s] && !stale_q[s] && slot_free_i[s];
      spill_want[s] = ends[s] && !stale_q[s] && !slot_free_i[s] && below_save[s];
      flush_grant[s] = flush_i && dirty_q[s] && active[s] && slot_free_i[s];
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      spill_before[s] = (spill_want & ((Slots'(1) << s) - Slots'(1))) != '0;
    end
    spill   = spill_want & ~spill_before & {Slots{spare_free_i != '0}};
    advance = grant | spill;
    close   = advance | flush_grant;
  end

  // An advance adds the next segment and a finished beat takes its count away. The four sums are
  // formed from registers and the decisions only pick one.
  function automatic left_t need_step(input left_t need, input left_t following,
                                      input count_t count, input logic advanced, input logic done);
    left_t stay_kept = need;
    left_t stay_done = need - (ElemBits + 1)'(count);
    left_t next_kept = need + following;
    left_t next_done = need + following - (ElemBits + 1)'(count);
    case ({
      advanced, done
    })
      2'b01:   return stay_done;
      2'b10:   return next_kept;
      2'b11:   return next_done;
      default: return stay_kept;
    endcase
  endfunction

  // The beat is done for a stream when it takes every value left in it, which is decided from
  // the compares above, not from the sum of take and carry.
  always_comb begin
    beat_done = 1'b1;
    for (int unsigned s = 0; s < Slots; s++) begin
      count_t beyond;
      logic   fits_next;  // the values after the segment end stay short of the next one's end
      beyond    = count_t'((ElemBits + 1)'(head_i.count[s]) - need_q[s]);
      fits_next = (ElemBits + 1)'(beyond) < next_left[s];
      if (!wants[s]) take[s] = '0;
      else if (advance[s]) take[s] = count_t'(left_q[s]);
      else if (!room[s]) take[s] = '0;
      else if (!ends[s]) take[s] = avail[s];
      else take[s] = count_t'(left_q[s] - 1'b1);

      // The carry stops short of the next column end, which needs a grant of its own.
      carry[s] = '0;
      if (advance[s] && avail[s] > count_t'(left_q[s])) begin
        carry[s] = fits_next ? beyond : count_t'(next_left[s] - 1'b1);
      end
      if (active[s] && avail[s] != '0 && !(room[s] && !ends[s]) && !(advance[s] && fits_next)) begin
        beat_done = 1'b0;
      end
    end
  end

  assign pop_o = pass_fire && beat_done;

  // NEXT SEGMENT
  // A segment ends at the column end, at the first filler position (the stream goes on after the
  // filler) or at Ncb (the stream goes on at position 0). Each stream keeps a segment register
  // with the distances from its base, and from one column on, to the filler and to Ncb, so the
  // segment after it takes compares and one add. While step_q is set the register still holds
  // the segment before the next one, and an advance only sets step_q. No advance drives a wide
  // enable, and a stream can advance in consecutive cycles, as the short segments before the
  // filler and Ncb need.
  function automatic left_t segment_left(input dist_t to_fill, input dist_t to_ncb);
    dist_t limit;
    limit = (to_fill > 0) ? to_fill : to_ncb;
    return (limit > dist_t'(z_i)) ? left_t'(z_i) : left_t'(limit);
  endfunction

  // Block constants, settled three cycles after the setup has set the geometry.
  pos_t  skip_base_q;  // after the filler: its end, or 0 when that is Ncb
  dist_t skip_lo_q;
  dist_t skip_ncb_q;
  dist_t skip_ahead_lo_q;
  dist_t skip_ahead_ncb_q;
  left_t skip_left_q;
  dist_t wrap_ahead_lo_q;
  dist_t wrap_ahead_ncb_q;
  left_t wrap_left_q;
  dist_t skip_ahead2_lo_q;
  dist_t skip_ahead2_ncb_q;
  dist_t wrap_ahead2_lo_q;
  dist_t wrap_ahead2_ncb_q;

  always_ff @(posedge clk_i) begin
    wrap_ahead2_lo_q  <= wrap_ahead_lo_q - dist_t'(z_i);
    wrap_ahead2_ncb_q <= wrap_ahead_ncb_q - dist_t'(z_i);
    skip_ahead2_lo_q  <= skip_ahead_lo_q - dist_t'(z_i);
    skip_ahead2_ncb_q <= skip_ahead_ncb_q - dist_t'(z_i);
    skip_base_q       <= (fill_hi_i >= ncb_i) ? '0 : fill_hi_i;
    wrap_ahead_lo_q   <= dist_t'(fill_lo_i) - dist_t'(z_i);
    wrap_ahead_ncb_q  <= dist_t'(ncb_i) - dist_t'(z_i);
    wrap_left_q       <= segment_left(dist_t'(fill_lo_i), dist_t'(ncb_i));
    skip_lo_q         <= dist_t'(fill_lo_i) - dist_t'(skip_base_q);
    skip_ncb_q        <= dist_t'(ncb_i) - dist_t'(skip_base_q);
    skip_ahead_lo_q   <= wrap_ahead_lo_q - dist_t'(skip_base_q);
    skip_ahead_ncb_q  <= wrap_ahead_ncb_q - dist_t'(skip_base_q);
    skip_left_q       <= segment_left(skip_lo_q, skip_ncb_q);
  end

  typedef struct packed {
    logic [6:0] col;
    pos_t       base;
    left_t      left;
    dist_t      lo;
    dist_t      ncb;
    dist_t      ahead_lo;
    dist_t      ahead_ncb;
    dist_t      ahead2_lo;   // two columns on
    dist_t      ahead2_ncb;
  } segment_t;

  function automatic logic ends_full(input dist_t lo, input dist_t ncb);
    return ((lo > 0) ? lo : ncb) > dist_t'(z_i);
  endfunction

  // The segment functions read only the fields they need.
  // verilator lint_off UNUSEDSIGNAL
  // The segment after this one.
  function automatic segment_t segment_after(input segment_t current);
    segment_t next;
    if (ends_full(current.lo, current.ncb)) begin
      next.base       = current.base + z_i;
      next.left       = segment_left(current.ahead_lo, current.ahead_ncb);
      next.col        = current.col + 7'd1;
      next.lo         = current.ahead_lo;
      next.ncb        = current.ahead_ncb;
      next.ahead_lo   = current.ahead2_lo;
      next.ahead_ncb  = current.ahead2_ncb;
      next.ahead2_lo  = current.ahead2_lo - dist_t'(z_i);
      next.ahead2_ncb = current.ahead2_ncb - dist_t'(z_i);
    end else if (current.lo > 0 && skip_base_q != '0) begin
      next.base       = skip_base_q;
      next.left       = skip_left_q;
      next.col        = fill_col_i;
      next.lo         = skip_lo_q;
      next.ncb        = skip_ncb_q;
      next.ahead_lo   = skip_ahead_lo_q;
      next.ahead_ncb  = skip_ahead_ncb_q;
      next.ahead2_lo  = skip_ahead2_lo_q;
      next.ahead2_ncb = skip_ahead2_ncb_q;
    end else begin
      next.base       = '0;
      next.left       = wrap_left_q;
      next.col        = 7'd2;
      next.lo         = dist_t'(fill_lo_i);
      next.ncb        = dist_t'(ncb_i);
      next.ahead_lo   = wrap_ahead_lo_q;
      next.ahead_ncb  = wrap_ahead_ncb_q;
      next.ahead2_lo  = wrap_ahead2_lo_q;
      next.ahead2_ncb = wrap_ahead2_ncb_q;
    end
    return next;
  endfunction

  // Lengths of the segments after the skip and the wrap segments, block constants like them.
  left_t skip_after_left_q;
  left_t wrap_after_left_q;

  always_ff @(posedge clk_i) begin
    if (ends_full(skip_lo_q, skip_ncb_q))
      skip_after_left_q <= segment_left(skip_ahead_lo_q, skip_ahead_ncb_q);
    else skip_after_left_q <= wrap_left_q;
    if (ends_full(dist_t'(fill_lo_i), dist_t'(ncb_i))) begin
      wrap_after_left_q <= segment_left(wrap_ahead_lo_q, wrap_ahead_ncb_q);
    end else if (skip_base_q != '0 && fill_lo_i > '0) begin
      wrap_after_left_q <= skip_left_q;
    end else begin
      wrap_after_left_q <= wrap_left_q;
    end
  end

  // Length of the segment after the next one, read from distances only.
  function automatic left_t length_after_next(input segment_t current);
    if (!ends_full(current.lo, current.ncb)) begin
      return (current.lo > 0 && skip_base_q != '0) ? skip_after_left_q : wrap_after_left_q;
    end
    if (ends_full(current.ahead_lo, current.ahead_ncb))
      return segment_left(current.ahead2_lo, current.ahead2_ncb);
    return (current.ahead_lo > 0 && skip_base_q != '0) ? skip_left_q : wrap_left_q;
  endfunction

  // Length of the segment after this one.
  function automatic left_t length_after(input segment_t current);
    if (ends_full(current.lo, current.ncb))
      return segment_left(current.ahead_lo, current.ahead_ncb);
    return (current.lo > 0 && skip_base_q != '0) ? skip_left_q : wrap_left_q;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  segment_t             segment_q                                              [Slots];
  logic     [Slots-1:0] step_q;  // the next segment is the one after segment_q
  segment_t             next_segment                                           [Slots];

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      next_segment[s] = step_q[s] ? segment_after(segment_q[s]) : segment_q[s];
    end
  end

  // A pass starts from the segment of the stream start, which steps once in the first cycle.
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      if (start_i) begin
        segment_q[s].col        <= start_col_i[s];
        segment_q[s].base       <= start_base_i[s];
        segment_q[s].left       <= start_left_i[s];
        segment_q[s].lo         <= dist_t'(fill_lo_i) - dist_t'(start_base_i[s]);
        segment_q[s].ncb        <= dist_t'(ncb_i) - dist_t'(start_base_i[s]);
        segment_q[s].ahead_lo   <= wrap_ahead_lo_q - dist_t'(start_base_i[s]);
        segment_q[s].ahead_ncb  <= wrap_ahead_ncb_q - dist_t'(start_base_i[s]);
        segment_q[s].ahead2_lo  <= wrap_ahead2_lo_q - dist_t'(start_base_i[s]);
        segment_q[s].ahead2_ncb <= wrap_ahead2_ncb_q - dist_t'(start_base_i[s]);
      end else begin
        segment_q[s] <= next_segment[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) step_q <= '0;
    else if (start_i) step_q <= '1;
    else step_q <= advance;
  end

  // The pass loop reads the length of the next segment early, so the length of the segment
  // after the one in segment_q is registered beside it, formed from the distances of segment_q
  // alone. It is off in the first cycle of a pass, which grants nothing.
  left_t after_left_q[Slots];

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      after_left_q[s] <= step_q[s] ? length_after_next(segment_q[s]) : length_after(segment_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '1;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        stale_q[s] <= start_i || idle_i;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      next_col[s]  = next_segment[s].col;
      next_base[s] = next_segment[s].base;
      next_left[s] = step_q[s] ? after_left_q[s] : segment_q[s].left;
    end
  end

  // Beat counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        used_q[s] <= '0;
        need_q[s] <= '0;
      end
    end else if (start_i || idle_i) begin
      dirty_q <= '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        used_q[s] <= '0;
        need_q[s] <= start_left_i[s];
      end
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (close[s]) dirty_q[s] <= (carry[s] != '0);
        else if (take[s] != '0) dirty_q[s] <= 1'b1;
        if (pass_fire) begin
          used_q[s] <= beat_done ? '0 : used_q[s] + take[s] + carry[s];
          need_q[s] <= need_step(need_q[s], next_left[s], head_i.count[s], advance[s], beat_done);
        end
      end
    end
  end

  // Column position
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      if (start_i) begin
        col_q[s]  <= start_col_i[s];
        base_q[s] <= start_base_i[s];
        x_q[s]    <= start_x_i[s];
        left_q[s] <= start_left_i[s];
      end else if (advance[s]) begin
        col_q[s]  <= next_col[s];
        base_q[s] <= next_base[s];
        x_q[s]    <= elem_t'(carry[s]);
        left_q[s] <= next_left[s] - (ElemBits + 1)'(carry[s]);
      end else if (take[s] != '0) begin
        x_q[s]    <= x_q[s] + elem_t'(take[s]);
        left_q[s] <= left_q[s] - (ElemBits + 1)'(take[s]);
      end
    end
  end

  // OUTPUTS
  assign end_o          = end_q;
  assign open_o         = (dirty_q & active) != '0;
  assign close_o        = close;
  assign spill_o        = spill;
  assign spill_target_o = spill_target;
  assign take_o         = take;
  assign carry_o        = carry;
  assign used_o         = used_q;
  assign x_o            = x_q;
  assign col_o          = col_q;
  assign base_o         = base_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  close_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((close & ~spill) & ~slot_free_i) == '0)
  else $error("abj_rr_pass: column closed while the previous one of its slot is queued");

  end_gap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_q |-> !pop_o)
  else $error("abj_rr_pass: beat taken in the cycle after the last beat of a pass");

  for (genvar s = 0; s < Slots; s++) begin : g_save_check
    save_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      take[s] != '0 && !entry_free_i[s] |-> 32'(x_q[s]) + 32'(take[s]) <= save_elements(
        s
    ))
    else $error("abj_rr_pass: stream %0d wrote past its save while its column was queued", s);
  end

  // The segment of a column base, in positions, against which the distance registers are checked.
  function automatic pos_t segment_end(input pos_t start);
    pos_t limit = (start < fill_lo_i) ? fill_lo_i : ncb_i;
    return (start + z_i < limit) ? start + z_i : limit;
  endfunction

  function automatic pos_t jump_of(input pos_t start);
    pos_t stop = segment_end(start);
    pos_t jump = (stop == fill_lo_i) ? fill_hi_i : stop;
    return (jump >= ncb_i) ? '0 : jump;
  endfunction

  function automatic pos_t left_after(input pos_t start);
    pos_t jump = jump_of(start);
    return segment_end(jump) - jump;
  endfunction

  logic       settled_q;  // geometry unchanged for three cycles
  logic [1:0] steady_q;
  pos_t       fill_lo_d_q;
  pos_t       fill_hi_d_q;
  pos_t       ncb_d_q;
  pos_t       z_d_q;

  always_ff @(posedge clk_i) begin
    fill_lo_d_q <= fill_lo_i;
    fill_hi_d_q <= fill_hi_i;
    ncb_d_q     <= ncb_i;
    z_d_q       <= z_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_q  <= '0;
      settled_q <= 1'b0;
    end else begin
      if (fill_lo_d_q != fill_lo_i || fill_hi_d_q != fill_hi_i || ncb_d_q != ncb_i
          || z_d_q != z_i) begin
        steady_q <= '0;
      end else if (steady_q != 2'd3) begin
        steady_q <= steady_q + 2'd1;
      end
      settled_q <= steady_q == 2'd3;
    end
  end

  logic [Slots-1:0] dist_ok;
  logic [Slots-1:0] next_ok;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      dist_ok[s] = next_segment[s].lo == dist_t'(fill_lo_i) - dist_t'(next_segment[s].base) &&
          next_segment[s].ncb == dist_t'(ncb_i) - dist_t'(next_segment[s].base) &&
          next_segment[s].ahead_lo == next_segment[s].lo - dist_t'(z_i) &&
          next_segment[s].ahead_ncb == next_segment[s].ncb - dist_t'(z_i);
      next_ok[s] = next_segment[s].base == jump_of(base_q[s]) &&
          pos_t'(next_segment[s].left) == left_after(base_q[s]);
    end
  end

  constants_settled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> settled_q)
  else $error("abj_rr_pass: pass started before the segment constants settled");

  for (genvar s = 0; s < Slots; s++) begin : g_segment_check
    distances_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (run_i || flush_i) && active[s] && !stale_q[s] |-> dist_ok[s])
    else $error("abj_rr_pass: distance registers of stream %0d off its next column base", s);

    need_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (run_i || flush_i) && active[s] |-> need_q[s] == (ElemBits + 1)'(used_q[s]) + left_q[s])
    else $error("abj_rr_pass: need of stream %0d is not its used count plus the positions left", s);

    next_left_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (run_i || flush_i) && active[s] && !stale_q[s] |-> next_left[s] == next_segment[s].left)
    else $error("abj_rr_pass: early next length of stream %0d differs from its next segment", s);

    next_segment_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (run_i || flush_i) && active[s] && !stale_q[s] |-> next_ok[s])
    else $error("abj_rr_pass: next segment of stream %0d differs from its positions", s);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
