// Column buffer of one de-interleaved stream, written in runs of consecutive elements.
module abj_rr_slot #(
    parameter int unsigned RunLanes = 32,  // longest run per beat, a power of two
    parameter int unsigned Elements = 384,  // largest lifting size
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
    input logic clear_high_i,  // cycle after close_i
    input logic clear_all_i,
    output logic [Elements-1:0][LlrBits-1:0] column_o  // the closed column, cycle after close_i
);

  localparam int unsigned LaneBits = (RunLanes > 1) ? $clog2(RunLanes) : 1;
  localparam int unsigned Words = Elements / RunLanes;
  localparam int unsigned WordBits = $clog2(Words);

  typedef logic [LaneBits-1:0] lane_t;
  typedef logic [WordBits-1:0] word_t;

  logic  [Elements-1:0][LlrBits-1:0] column_q;
  logic  [RunLanes-1:0][LlrBits-1:0] low_q;  // elements below RunLanes of the closed column
  logic  [RunLanes-1:0][LlrBits-1:0] rotated;
  logic  [RunLanes-1:0][LlrBits-1:0] carry_rotated;
  lane_t                             offset;
  lane_t                             carry_offset;
  logic  [ElemBits-1:0]              stop;
  word_t                             low_word;
  word_t                             high_word;
  logic  [RunLanes-1:0]              from_low;
  logic  [RunLanes-1:0]              to_high;
  logic  [   Words-1:0]              is_low;
  logic  [   Words-1:0]              is_high;
  logic                              one_word;
  logic  [Elements-1:0]              write;
  logic  [RunLanes-1:0]              carry_write;

  // RUN ALIGNMENT
  // Element x takes run index x - start_i + first_i, which is lane x of the run rotated by
  // start_i - first_i, because a run never spans more than RunLanes elements. The carry into the
  // next column starts at element 0.
  assign offset       = lane_t'(start_i) - lane_t'(first_i);
  assign carry_offset = lane_t'(first_i) + lane_t'(count_i);

  always_comb begin
    for (int unsigned k = 0; k < RunLanes; k++) begin
      rotated[k]       = run_i[lane_t'(lane_t'(k)-offset)];
      carry_rotated[k] = run_i[lane_t'(lane_t'(k)+carry_offset)];
      carry_write[k]   = (RunBits'(k) < carry_i);
    end
  end

  // WRITE WINDOW
  assign stop      = start_i + ElemBits'(count_i) - ElemBits'(1);
  assign low_word  = word_t'(start_i >> LaneBits);
  assign high_word = word_t'(stop >> LaneBits);
  assign one_word  = (low_word == high_word);

  always_comb begin
    for (int unsigned k = 0; k < RunLanes; k++) begin
      from_low[k] = (lane_t'(k) >= lane_t'(start_i));
      to_high[k]  = (lane_t'(k) <= lane_t'(stop));
    end
    for (int unsigned w = 0; w < Words; w++) begin
      is_low[w]  = (word_t'(w) == low_word);
      is_high[w] = (word_t'(w) == high_word);
    end
  end

  always_comb begin
    for (int unsigned x = 0; x < Elements; x++) begin
      write[x] = (count_i != '0) &&
          ((is_low[x/RunLanes] && from_low[x%RunLanes] && (!one_word || to_high[x%RunLanes])) ||
           (is_high[x/RunLanes] && !one_word && to_high[x%RunLanes]));
    end
  end

  // STORAGE
  // At close_i the low elements move to low_q and restart with the carry, and the high
  // elements stay one more cycle for the snapshot before they are cleared.
  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < Elements; x++) begin
      if (x < RunLanes && close_i) begin
        column_q[x] <= carry_write[x] ? carry_rotated[x] : '0;
      end else if (write[x]) begin
        column_q[x] <= rotated[x%RunLanes];
      end else if (clear_all_i || (x >= RunLanes && clear_high_i)) begin
        column_q[x] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_i) begin
      for (int unsigned x = 0; x < RunLanes; x++) begin
        low_q[x] <= write[x] ? rotated[x] : column_q[x];
      end
    end
  end

  always_comb begin
    column_o = column_q;
    for (int unsigned x = 0; x < RunLanes; x++) begin
      column_o[x] = low_q[x];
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
  carry_on_close_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) carry_i != '0 |-> close_i)
  else $error("abj_rr_slot: carry written without a column end");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
