// Pool row scoreboard and frame offsets of the LDPC scheduler.
module abj_ldpc_scoreboard #(
    parameter int unsigned Rows = 512,
    parameter int unsigned LambdaRows = 128,
    parameter int unsigned ClearBound = 4096,
    localparam int unsigned AddrBits = $clog2(Rows),
    localparam int unsigned LambdaBits = $clog2(LambdaRows)
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic clear_frames_i,  // code-block start

    // marks
    input logic                post_mark_i,
    input logic [AddrBits-1:0] post_addr_i,
    input logic [         6:0] post_frame_i,
    input logic                rec_mark_i,
    input logic [AddrBits-1:0] rec_addr_i,    // first of two consecutive rows

    // clears from the write buffer
    input logic [1:0]               clr_valid_i,
    input logic [1:0][AddrBits-1:0] clr_addr_i,

    // lookups
    input  logic                  issue_load_i,        // the issue stage takes issue_next_i
    input  logic [  AddrBits-1:0] issue_next_i,
    input  logic [  AddrBits-1:0] issue_addr_i,
    output logic                  issue_marked_o,
    output logic [           6:0] issue_lambda_o,
    input  logic [  AddrBits-1:0] prefetch_addr_i,     // first row of the record
    input  logic [  AddrBits-1:0] prefetch_next_i,     // first row of the record after it
    input  logic                  prefetch_move_i,     // prefetch_addr_i takes prefetch_next_i
    input  logic                  prefetch_restart_i,  // both records change
    output logic [           1:0] prefetch_marked_o,   // per row, or not known yet
    input  logic [LambdaBits-1:0] out_row_i,
    output logic [           6:0] out_lambda_o
);

  logic [      Rows-1:0]               marked_q;
  logic [LambdaRows-1:0][         6:0] lambda_q;

  // REGISTERED CLEARS
  // The table takes the clears a cycle late, because the clear decode of 512 rows behind the
  // drain choice of the write buffer missed the clock. The tracking registers take each clear
  // at once, and a lookup compares its row with the registered clears beside the table.
  logic [           1:0]               clr_valid_q;
  logic [           1:0][AddrBits-1:0] clr_addr_q;
  logic [      Rows-1:0]               clearing;  // rows of the registered clears
  logic [      Rows-1:0]               marked;  // the table with the registered clears applied

  always_comb begin
    clearing = '0;
    for (int k = 0; k < 2; k++) begin
      if (clr_valid_q[k]) clearing[clr_addr_q[k]] = 1'b1;
    end
  end

  assign marked = marked_q & ~clearing;

  always_ff @(posedge clk_i) begin
    clr_addr_q <= clr_addr_i;
  end

  // ISSUE-STAGE MARK
  // The mark of the issue-stage row is kept in a register and follows the marks and clears of
  // the row, so that the issue decision does not wait for a lookup in the 512 marks.
  logic                issue_marked_q;
  logic                track_marked;
  logic [AddrBits-1:0] track_addr;
  logic                track_hit_clear;
  logic                track_hit_mark;
  logic                next_cleared;

  assign track_addr = issue_load_i ? issue_next_i : issue_addr_i;
  assign next_cleared = (clr_valid_q[0] && clr_addr_q[0] == issue_next_i) ||
      (clr_valid_q[1] && clr_addr_q[1] == issue_next_i);
  assign track_marked = issue_load_i ? marked_q[issue_next_i] && !next_cleared : issue_marked_q;
  assign track_hit_clear = (clr_valid_i[0] && clr_addr_i[0] == track_addr) ||
      (clr_valid_i[1] && clr_addr_i[1] == track_addr);
  assign track_hit_mark = (post_mark_i && post_addr_i == track_addr) ||
      (rec_mark_i && (rec_addr_i == track_addr || rec_addr_i + 1'b1 == track_addr));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) issue_marked_q <= 1'b0;
    else issue_marked_q <= (track_marked && !track_hit_clear) || track_hit_mark;
  end

  // PREFETCH MARKS
  // The marks of both rows of the record to prefetch, and of the record after it, are kept in
  // registers in the same way. When the prefetch moves on, the marks of the following record
  // become current, so the prefetch never waits for a lookup. A following record looked up
  // in the cycle of a move is not known yet, and its rows then count as marked for a cycle.
  logic [1:0]               cur_marked_q;
  logic                     cur_known_q;
  logic [1:0]               next_marked_q;
  logic                     next_known_q;
  logic [3:0][AddrBits-1:0] prefetch_row;
  logic [3:0]               prefetch_hit_clear;
  logic [3:0]               prefetch_hit_mark;
  logic [3:0]               prefetch_seen;
  logic [1:0]               following_cleared;

  assign prefetch_seen = {next_marked_q, cur_marked_q};

  for (genvar k = 0; k < 2; k++) begin : gen_following
    assign following_cleared[k] = (clr_valid_q[0] && clr_addr_q[0] == prefetch_row[k+2]) ||
        (clr_valid_q[1] && clr_addr_q[1] == prefetch_row[k+2]);
  end

  for (genvar k = 0; k < 4; k++) begin : gen_prefetch_row
    assign prefetch_row[k] = (k < 2) ? prefetch_addr_i + AddrBits'(k) :
        prefetch_next_i + AddrBits'(k - 2);
    assign prefetch_hit_clear[k] = (clr_valid_i[0] && clr_addr_i[0] == prefetch_row[k]) ||
        (clr_valid_i[1] && clr_addr_i[1] == prefetch_row[k]);
    assign prefetch_hit_mark[k] = (post_mark_i && post_addr_i == prefetch_row[k]) ||
        (rec_mark_i && (rec_addr_i == prefetch_row[k] || rec_addr_i + 1'b1 == prefetch_row[k]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_marked_q  <= '0;
      cur_known_q   <= 1'b0;
      next_marked_q <= '0;
      next_known_q  <= 1'b0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (prefetch_move_i) begin
          cur_marked_q[k] <= (prefetch_seen[k+2] && !prefetch_hit_clear[k+2]) ||
              prefetch_hit_mark[k+2];
        end else begin
          cur_marked_q[k] <= (prefetch_seen[k] && !prefetch_hit_clear[k]) || prefetch_hit_mark[k];
        end
        next_marked_q[k] <= (marked_q[prefetch_row[k+2]] && !following_cleared[k] &&
            !prefetch_hit_clear[k+2]) || prefetch_hit_mark[k+2];
      end
      cur_known_q  <= !prefetch_restart_i && (prefetch_move_i ? next_known_q : cur_known_q);
      next_known_q <= !prefetch_restart_i && !prefetch_move_i;
    end
  end

  assign prefetch_marked_o = cur_known_q ? cur_marked_q : 2'b11;

  // LOOKUPS
  assign issue_marked_o = issue_marked_q;
  assign issue_lambda_o = lambda_q[issue_addr_i[LambdaBits-1:0]];
  assign out_lambda_o = lambda_q[out_row_i];

  // A row is marked only while unmarked and cleared only while marked, so a mark and a
  // registered clear never meet on one row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clr_valid_q <= '0;
      marked_q    <= '0;
      lambda_q    <= '0;
    end else begin
      clr_valid_q <= clr_valid_i;
      marked_q    <= marked;
      if (post_mark_i) marked_q[post_addr_i] <= 1'b1;
      if (rec_mark_i) begin
        marked_q[rec_addr_i] <= 1'b1;
        marked_q[rec_addr_i+1'b1] <= 1'b1;
      end

      if (clear_frames_i) lambda_q <= '0;
      else if (post_mark_i) lambda_q[post_addr_i[LambdaBits-1:0]] <= post_frame_i;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  post_unmarked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) post_mark_i |-> !marked[post_addr_i])
  else $error("abj_ldpc_scoreboard: read of a row whose write is in flight");

  rec_unmarked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_mark_i |-> !marked[rec_addr_i] && !marked[rec_addr_i+1'b1])
  else $error("abj_ldpc_scoreboard: record row %0d marked with a write in flight", rec_addr_i);

  logic issue_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) issue_loaded_q <= 1'b0;
    else if (issue_load_i) issue_loaded_q <= 1'b1;
  end

  issue_mark_tracks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_loaded_q |-> issue_marked_q == marked[issue_addr_i])
  else
    $error("abj_ldpc_scoreboard: issue-stage mark differs from the mark of row %0d", issue_addr_i);

  // The prefetch row is defined from the first code-block start on.
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= 1'b0;
    else if (clear_frames_i) started_q <= 1'b1;
  end

  prefetch_mark_tracks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   started_q && cur_known_q |->
                   cur_marked_q == {marked[prefetch_row[1]], marked[prefetch_row[0]]})
  else
    $error("abj_ldpc_scoreboard: prefetch marks differ from the marks of row %0d", prefetch_addr_i);

  prefetch_next_tracks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   started_q && next_known_q |->
                   next_marked_q == {marked[prefetch_row[3]], marked[prefetch_row[2]]})
  else
    $error("abj_ldpc_scoreboard: marks of the following record differ at row %0d", prefetch_next_i);

  post_in_frame_rows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   post_mark_i |-> 32'(post_addr_i) < LambdaRows)
  else $error("abj_ldpc_scoreboard: core row beyond the frame-offset table");

  for (genvar k = 0; k < 2; k++) begin : gen_clear_check
    clear_marked_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     clr_valid_i[k] |-> marked[clr_addr_i[k]])
    else $error("abj_ldpc_scoreboard: clear of an unmarked row");
  end

  // Every marked row must clear within the bound, which a hang would break. Each row keeps
  // the cycle at which it was last seen unmarked, so its age is one subtraction.
  localparam int unsigned StampBits = $clog2(ClearBound) + 1;

  logic        [StampBits-1:0]                now_q;
  logic        [     Rows-1:0][StampBits-1:0] unmarked_at_q;
  logic                                       overdue;
  int unsigned                                overdue_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < Rows; r++) begin
      if (!marked[r]) unmarked_at_q[r] <= now_q;
    end
  end

  always_comb begin
    overdue = 1'b0;
    overdue_row = 0;
    for (int r = 0; r < Rows; r++) begin
      if (marked[r] && StampBits'(now_q - unmarked_at_q[r]) > StampBits'(ClearBound)) begin
        overdue = 1'b1;
        overdue_row = r;
      end
    end
  end

  mark_clears_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overdue)
  else
    $error("abj_ldpc_scoreboard: pool row %0d marked for over %0d cycles", overdue_row, ClearBound);
`endif

endmodule
