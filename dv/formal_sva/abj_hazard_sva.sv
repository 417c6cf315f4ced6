// Concurrent forms of the LDPC pool hazard properties: no read of a row in flight, and the
// clear bound of the write buffer.
module abj_hazard_sva #(
    parameter int unsigned Rows = 512,
    parameter int unsigned Banks = 4,
    parameter int unsigned Depth = 8,
    localparam int unsigned AddrBits = $clog2(Rows),
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               clear_frames_i,
    input logic                               post_mark_i,
    input logic [ AddrBits-1:0]               post_addr_i,
    input logic                               rec_mark_i,
    input logic [ AddrBits-1:0]               rec_addr_i,
    input logic                               issue_load_i,
    input logic [ AddrBits-1:0]               issue_addr_i,
    input logic                               issue_marked_i,
    input logic [ AddrBits-1:0]               prefetch_addr_i,
    input logic [          1:0]               prefetch_marked_i,
    input logic                               wr_post_i,
    input logic [ AddrBits-1:0]               wr_post_addr_i,
    input logic                               wr_rec_i,
    input logic [ AddrBits-1:0]               wr_rec_addr_i,
    input logic [    Banks-1:0]               busy_i,
    input logic                               awaited_valid_i,
    input logic [ AddrBits-1:0]               awaited_addr_i,
    input logic [          1:0]               clr_valid_i,
    input logic [          1:0][AddrBits-1:0] clr_addr_i,
    input logic [    Banks-1:0]               wr_en_i,
    input logic [CountBits-1:0]               count_i
);

  typedef enum logic [1:0] {
    Idle,    // no write-back in flight
    Marked,  // read issued, write not yet in the buffer
    Held     // write waits in the buffer
  } row_state_e;

  // ROW RECORD
  row_state_e  [Rows-1:0] state_q;
  logic        [Rows-1:0] cleared;
  int unsigned            held;

  always_comb begin
    cleared = '0;
    for (int k = 0; k < 2; k++) begin
      if (clr_valid_i[k]) cleared[clr_addr_i[k]] = 1'b1;
    end
    held = 0;
    for (int r = 0; r < Rows; r++) held += int'(state_q[r] == Held);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      for (int r = 0; r < Rows; r++) begin
        if (cleared[r]) state_q[r] <= Idle;
      end
      if (wr_post_i) state_q[wr_post_addr_i] <= Held;
      if (wr_rec_i) begin
        state_q[wr_rec_addr_i]                 <= Held;
        state_q[AddrBits'(wr_rec_addr_i+1'b1)] <= Held;
      end
      if (post_mark_i) state_q[post_addr_i] <= Marked;
      if (rec_mark_i) begin
        state_q[rec_addr_i]                 <= Marked;
        state_q[AddrBits'(rec_addr_i+1'b1)] <= Marked;
      end
    end
  end

  logic issue_loaded_q;
  logic frames_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_loaded_q   <= 1'b0;
      frames_started_q <= 1'b0;
    end else begin
      if (issue_load_i) issue_loaded_q <= 1'b1;
      if (clear_frames_i) frames_started_q <= 1'b1;
    end
  end

  // CLEAR BOUND
  // A held row counts the cycles in which it could drain: its bank is not read and no awaited
  // row of the same bank is held.
  int unsigned chances_q    [Rows];
  logic        overdue;
  int unsigned overdue_row;
  logic        awaited_held;

  assign awaited_held = awaited_valid_i && state_q[awaited_addr_i] == Held;

  function automatic logic chance(int unsigned r);
    logic [AddrBits-1:0] row;
    row = AddrBits'(r);
    return state_q[r] == Held && !busy_i[row[BankBits-1:0]]
           && !(awaited_held && awaited_addr_i != row
                && awaited_addr_i[BankBits-1:0] == row[BankBits-1:0]);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < Rows; r++) chances_q[r] <= 0;
    end else begin
      for (int r = 0; r < Rows; r++) begin
        if (state_q[r] != Held || cleared[r]) chances_q[r] <= 0;
        else if (chance(r)) chances_q[r] <= chances_q[r] + 1;
      end
    end
  end

  always_comb begin
    overdue     = 1'b0;
    overdue_row = 0;
    for (int r = 0; r < Rows; r++) begin
      if (chance(r) && chances_q[r] >= Depth - 1 && !cleared[r]) begin
        overdue     = 1'b1;
        overdue_row = r;
      end
    end
  end

  // ASSERTIONS
  logic [AddrBits-1:0] rec_second;
  logic [AddrBits-1:0] wr_rec_second;
  logic [AddrBits-1:0] prefetch_second;

  assign rec_second      = rec_addr_i + 1'b1;
  assign wr_rec_second   = wr_rec_addr_i + 1'b1;
  assign prefetch_second = prefetch_addr_i + 1'b1;

  // verilator lint_off SYNCASYNCNET
  post_idle_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) post_mark_i |-> state_q[post_addr_i] == Idle)
  else $error("abj_hazard_sva: row %0d marked with a write-back in flight", post_addr_i);
  rec_idle_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_mark_i |-> state_q[rec_addr_i] == Idle && state_q[rec_second] == Idle)
  else $error("abj_hazard_sva: record row %0d marked with a write-back in flight", rec_addr_i);
  marks_apart_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   post_mark_i && rec_mark_i |-> post_addr_i != rec_addr_i
                                                 && post_addr_i != rec_second)
  else $error("abj_hazard_sva: one row marked twice in a cycle");
  post_write_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_post_i |-> state_q[wr_post_addr_i] == Marked)
  else $error("abj_hazard_sva: write of row %0d, which is not marked", wr_post_addr_i);
  rec_write_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_rec_i |-> state_q[wr_rec_addr_i] == Marked && state_q[wr_rec_second] == Marked)
  else $error("abj_hazard_sva: record write of row %0d, which is not marked", wr_rec_addr_i);
  writes_apart_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_post_i && wr_rec_i |-> wr_post_addr_i != wr_rec_addr_i
                                             && wr_post_addr_i != wr_rec_second)
  else $error("abj_hazard_sva: one row written twice in a cycle");
  credit_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(count_i) + 32'(wr_post_i) + 2 * 32'(wr_rec_i) <= Depth)
  else $error("abj_hazard_sva: write beyond the buffer credits");

  issue_read_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_loaded_q && !issue_marked_i |-> state_q[issue_addr_i] == Idle)
  else $error("abj_hazard_sva: issue row %0d readable with a write-back in flight", issue_addr_i);
  issue_stall_needed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_loaded_q && issue_marked_i |-> state_q[issue_addr_i] != Idle)
  else $error("abj_hazard_sva: issue row %0d held back with no write-back in flight", issue_addr_i);
  prefetch_first_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frames_started_q && !prefetch_marked_i[0] |-> state_q[prefetch_addr_i] == Idle)
  else
    $error("abj_hazard_sva: record row %0d readable with a write-back in flight", prefetch_addr_i);
  prefetch_second_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frames_started_q && !prefetch_marked_i[1] |-> state_q[prefetch_second] == Idle)
  else
    $error("abj_hazard_sva: record row %0d readable with a write-back in flight", prefetch_second);

  clear_held_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_valid_i[0] |-> state_q[clr_addr_i[0]] == Held)
  else $error("abj_hazard_sva: clear of row %0d, which is not held", clr_addr_i[0]);
  clear_held_second_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_valid_i[1] |-> state_q[clr_addr_i[1]] == Held)
  else $error("abj_hazard_sva: clear of row %0d, which is not held", clr_addr_i[1]);
  clears_distinct_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_valid_i == 2'b11 |-> clr_addr_i[0] != clr_addr_i[1])
  else $error("abj_hazard_sva: row %0d cleared twice in a cycle", clr_addr_i[0]);
  clear_idle_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_en_i & busy_i) == '0)
  else $error("abj_hazard_sva: drain into a bank claimed by a read");
  count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_i) == held)
  else $error("abj_hazard_sva: buffer count %0d for %0d rows held", count_i, held);
  drain_by_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overdue)
  else $error("abj_hazard_sva: row %0d missed %0d chances to drain", $sampled(overdue_row), Depth);
  // verilator lint_on SYNCASYNCNET

endmodule
