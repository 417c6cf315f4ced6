// Column buffer of one de-interleaved stream, written in runs of consecutive elements.
module abj_rr_slot #(
    parameter int unsigned RunLanes = 32,  // longest run per beat, a power of two
    parameter int unsigned SaveElements = 160,  // low part of a closed column, RunLanes multiple
    parameter int unsigned Elements = 384,  // largest lifting size
    parameter int unsigned SpareElements = 160,  // low part offered to a spare, at least the save
    parameter int unsigned LlrBits = 6,
    localparam int unsigned ElemBits = $clog2(Elements),
    localparam int unsigned RunBits = $clog2(RunLanes + 1)
) (
    input logic clk_i,
    input logic rst_ni,  // checks only
    input logic [RunLanes-1:0][LlrBits-1:0] run_i,
    input logic [RunBits-1:0] first_i,  // run index written to start_i
    input logic [RunBits-1:0] count_i,  // elements written, 0 to RunLanes
    input logic [ElemBits-1:0] start_i,  // first element written
    input logic [RunBits-1:0] carry_i,  // run values after them, for the next column
    input logic close_i,  // the column ends in this cycle
    input logic spill_i,  // with close_i: the column goes to the spare, and the save keeps its own
    input logic release_i,  // the row engine is done with the closed column
    input logic clear_all_i,
    output logic [LlrBits-1:0] column_o[Elements],  // closed column, from the cycle after close_i
    output logic [LlrBits-1:0] closing_o[SpareElements]  // low part of the column closing now
);

  localparam int unsigned LaneBits = (RunLanes > 1) ? $clog2(RunLanes) : 1;
  localparam int unsigned Words = Elements / RunLanes;
  localparam int unsigned SaveWords = SaveElements / RunLanes;
  localparam int unsigned WordBits = $clog2(Words);
  localparam int unsigned WordSpan = 2 ** WordBits;

  typedef logic [LaneBits-1:0] lane_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [RunLanes-1:0][LlrBits-1:0] run_t;

  run_t                 main_q       [    Words];
  run_t                 save_q       [SaveWords];  // low words of the closed column
  run_t                 main_view    [ WordSpan];
  run_t                 closing      [SaveWords];
  run_t                 rotated;
  run_t                 carry_word;
  run_t                 low_merged;
  run_t                 high_merged;
  lane_t                offset;
  lane_t                carry_offset;
  logic  [ElemBits-1:0] stop;
  word_t                low_word;
  word_t                high_word;
  logic                 one_word;
  logic                 writing;
  logic                 low_kept;
  logic                 high_kept;

  // RUN ALIGNMENT
  // Element x takes run index x - start_i + first_i, which is lane x of the run rotated by
  // start_i - first_i, because a run never spans more than RunLanes elements. The carry into the
  // next column starts at element 0.
  assign offset       = lane_t'(start_i) - lane_t'(first_i);
  assign carry_offset = lane_t'(first_i) + lane_t'(count_i);

  always_comb begin
    for (int unsigned k = 0; k < RunLanes; k++) begin
      rotated[k]    = run_i[lane_t'(lane_t'(k)-offset)];
      carry_word[k] = (RunBits'(k) < carry_i) ? run_i[lane_t'(lane_t'(k)+carry_offset)] : '0;
    end
  end

  // WRITE WINDOW
  // A run touches at most two words, so only those two are merged.
  assign writing   = (count_i != '0);
  assign stop      = start_i + ElemBits'(count_i) - ElemBits'(1);
  assign low_word  = word_t'(start_i >> LaneBits);
  assign high_word = word_t'(stop >> LaneBits);
  assign one_word  = (low_word == high_word);

  // The word index reaches past the buffer only when nothing is written. Those indices read 0
  // from a view padded to a power of two, so every read is defined.
  always_comb begin
    for (int unsigned w = 0; w < WordSpan; w++) main_view[w] = (w < Words) ? main_q[w] : '0;
  end

  always_comb begin
    low_merged  = main_view[low_word];
    high_merged = main_view[high_word];
    for (int unsigned k = 0; k < RunLanes; k++) begin
      if (lane_t'(k) >= lane_t'(start_i) && (!one_word || lane_t'(k) <= lane_t'(stop))) begin
        low_merged[k] = rotated[k];
      end
      if (lane_t'(k) <= lane_t'(stop)) high_merged[k] = rotated[k];
    end
  end

  // At close_i the low words restart with the carry, so writes to them go to the save instead.
  assign low_kept  = writing && (!close_i || 32'(low_word) >= SaveWords);
  assign high_kept = writing && !one_word && (!close_i || 32'(high_word) >= SaveWords);

  // STORAGE
  // The high words of a closed column stay in place until release_i, which clears them. The
  // stream may not write there before, and a write in the release cycle itself wins.
  always_ff @(posedge clk_i) begin
    if (clear_all_i) begin
      for (int unsigned w = 0; w < Words; w++) main_q[w] <= '0;
    end else begin
      if (release_i) begin
        for (int unsigned w = SaveWords; w < Words; w++) main_q[w] <= '0;
      end
      if (close_i) begin
        for (int unsigned w = 0; w < SaveWords; w++) main_q[w] <= (w == 0) ? carry_word : '0;
      end
      if (low_kept) main_q[low_word] <= low_merged;
      if (high_kept) main_q[high_word] <= high_merged;
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < SaveWords; w++) begin
      // Lane by lane from the word itself, without the word read of the merge.
      for (int unsigned k = 0; k < RunLanes; k++) begin
        logic low_hit;
        logic high_hit;
        low_hit = word_t'(w) == low_word && lane_t'(k) >= lane_t'(start_i) &&
            (!one_word || lane_t'(k) <= lane_t'(stop));
        high_hit = word_t'(w) == high_word && !one_word && lane_t'(k) <= lane_t'(stop);
        closing[w][k] = (writing && (low_hit || high_hit)) ? rotated[k] : main_q[w][k];
      end
    end
    for (int unsigned x = 0; x < SpareElements; x++) begin
      if (x < SaveElements) closing_o[x] = closing[x/RunLanes][x%RunLanes];
      else closing_o[x] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_i && !spill_i) save_q <= closing;
  end

  always_comb begin
    for (int unsigned x = 0; x < Elements; x++) begin
      if (x < SaveElements) column_o[x] = save_q[x/RunLanes][x%RunLanes];
      else column_o[x] = main_q[x/RunLanes][x%RunLanes];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_i != '0 |-> 32'(start_i) + 32'(count_i) <= Elements)
  else $error("abj_rr_slot: run of %0d at element %0d leaves the buffer", count_i, start_i);
  run_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(first_i) + 32'(count_i) + 32'(carry_i) <= RunLanes)
  else $error("abj_rr_slot: run index %0d + %0d + %0d past the run", first_i, count_i, carry_i);
  spill_on_close_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill_i |-> close_i)
  else $error("abj_rr_slot: spill without a column end");
  carry_on_close_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) carry_i != '0 |-> close_i)
  else $error("abj_rr_slot: carry written without a column end");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
