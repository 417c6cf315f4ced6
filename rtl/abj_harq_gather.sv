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
    output logic      [SoftBits-1:0] old_o         [Elements],
    output logic                     release_o,                 // a column read is complete
    output logic      [CostBits-1:0] release_cost_o
);

  localparam int unsigned BeatBits = abj_pkg::AxiDataBits;
  localparam int unsigned BufBits = ColBeats * BeatBits;
  localparam int unsigned BeatIndexBits = $clog2(ColBeats);

  // BEATS OF THE CURRENT COLUMN
  logic                                        hold_q;  // a column is being collected
  logic                                        full_q;  // its last beat is in
  harq_col_t                                   col_q;
  logic      [BeatIndexBits-1:0]               beat_q;
  logic      [     ColBeats-1:0][BeatBits-1:0] buf_q;
  logic                                        complete;
  logic                                        move;
  logic                                        beat_take;

  assign complete    = hold_q && (full_q || !read_i);
  assign move        = complete && (!old_valid_o || old_ready_i);
  assign col_ready_o = !hold_q || move;
  assign rd_ready_o  = hold_q && read_i && !full_q;
  assign beat_take   = rd_valid_i && rd_ready_o;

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
      if (col_valid_i && col_ready_o) begin
        hold_q <= 1'b1;
        full_q <= 1'b0;
        beat_q <= '0;
      end else if (move) begin
        hold_q <= 1'b0;
      end
      if (beat_take) begin
        beat_q <= beat_q + 1'b1;
        if (rd_i.last) full_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (col_valid_i && col_ready_o) col_q <= col_i;
    if (beat_take) buf_q[beat_q] <= rd_i.data;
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
      case (col_q.offset)
        3'd2:    pick = bits[SoftBits*x+2+:SoftBits];
        3'd4:    pick = bits[SoftBits*x+4+:SoftBits];
        3'd6:    pick = bits[SoftBits*x+6+:SoftBits];
        default: pick = bits[SoftBits*x+:SoftBits];
      endcase
      if (!read_i || (ElemBits + 1)'(x) >= col_q.count || (ElemBits + 1)'(x) >= col_q.fill) begin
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
      old_col_o <= col_q;
      old_o     <= value;
    end
  end

  assign release_o      = move && read_i;
  assign release_cost_o = col_q.rd_cost;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  beat_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take |-> 32'(beat_q) < ColBeats && (rd_i.last || 32'(beat_q) + 1 < ColBeats))
  else $error("abj_harq_gather: column read longer than %0d beats", ColBeats);
  full_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take && !rd_i.last |-> rd_i.bytes == 6'd32)
  else $error("abj_harq_gather: short beat before the last one");
  // Columns are counted at the ports. One can be handed on only when more came in than went
  // out, and for a reading block only once the beats of its read have arrived.
  int unsigned cols_in;
  int unsigned cols_out;
  int unsigned col_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cols_in   <= 0;
      cols_out  <= 0;
      col_beats <= 0;
    end else if (clear_i) begin
      cols_in   <= 0;
      cols_out  <= 0;
      col_beats <= 0;
    end else begin
      if (col_valid_i && col_ready_o) cols_in <= cols_in + 1;
      if (old_valid_o && old_ready_i) cols_out <= cols_out + 1;
      if (col_valid_i && col_ready_o) col_beats <= 0;
      else if (beat_take) col_beats <= col_beats + 1;
    end
  end

  ready_old_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) old_ready_i |-> cols_out < cols_in)
  else $error("abj_harq_gather: stored values taken before a column came in");
  beats_before_move_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    move && read_i |-> 32'(col_beats) == (32'(col_q.rd_len) + 31) / 32)
  else $error("abj_harq_gather: column handed on after %0d beats", col_beats);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
