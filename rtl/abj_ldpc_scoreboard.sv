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
    input  logic [  AddrBits-1:0] issue_addr_i,
    output logic                  issue_marked_o,
    output logic [           6:0] issue_lambda_o,
    input  logic [  AddrBits-1:0] prefetch_addr_i,
    output logic                  prefetch_marked_o,
    input  logic [LambdaBits-1:0] out_row_i,
    output logic [           6:0] out_lambda_o
);

  logic [      Rows-1:0]      marked_q;
  logic [LambdaRows-1:0][6:0] lambda_q;

  assign issue_marked_o = marked_q[issue_addr_i];
  assign prefetch_marked_o = marked_q[prefetch_addr_i];
  assign issue_lambda_o = lambda_q[issue_addr_i[LambdaBits-1:0]];
  assign out_lambda_o = lambda_q[out_row_i];

  // Marks come after clears, so a mark wins a clear of the same row in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= '0;
      lambda_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (clr_valid_i[k]) marked_q[clr_addr_i[k]] <= 1'b0;
      end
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) post_mark_i |-> !marked_q[post_addr_i])
  else $error("abj_ldpc_scoreboard: read of a row whose write is in flight");

  post_in_frame_rows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   post_mark_i |-> 32'(post_addr_i) < LambdaRows)
  else $error("abj_ldpc_scoreboard: core row beyond the frame-offset table");

  for (genvar k = 0; k < 2; k++) begin : gen_clear_check
    clear_marked_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     clr_valid_i[k] |-> marked_q[clr_addr_i[k]])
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
      if (!marked_q[r]) unmarked_at_q[r] <= now_q;
    end
  end

  always_comb begin
    overdue = 1'b0;
    overdue_row = 0;
    for (int r = 0; r < Rows; r++) begin
      if (marked_q[r] && StampBits'(now_q - unmarked_at_q[r]) > StampBits'(ClearBound)) begin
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
