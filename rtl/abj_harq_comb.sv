// Combines the stored soft values of one block column with its landing rows.
module abj_harq_comb
  import abj_harq_pkg::*;
#(
    parameter int unsigned Lanes   = 128,
    parameter int unsigned LlrBits = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i, // new block or abort

    // BLOCK
    input logic [2:0] chunks_i,      // C
    input logic [7:0] lanes_i,       // L
    input logic [7:0] active_i,      // M
    input logic       land_read_i,   // add the rows of rate recovery
    input logic       land_write_i,  // write the sums back
    input logic       go_i,          // the landing rows are final

    // STORED VALUES
    input  logic                     old_valid_i,
    output logic                     old_ready_o,
    input  harq_col_t                old_col_i,
    input  logic      [SoftBits-1:0] old_i      [Elements],

    // COMBINED VALUES, HELD UNTIL new_ready_i
    output logic                     new_valid_o,
    input  logic                     new_ready_i,
    output harq_col_t                new_col_o,
    output logic      [SoftBits-1:0] new_o      [Elements],

    // LANDING BUFFER, READ DATA ONE CYCLE AFTER A READ
    output logic                                lb_en_o,
    output logic                                lb_we_o,
    output logic [RowAddrBits-1:0]              lb_addr_o,
    output logic [      Lanes-1:0][LlrBits-1:0] lb_wdata_o,
    input  logic [      Lanes-1:0][LlrBits-1:0] lb_rdata_i
);

  localparam logic signed [LlrBits-1:0] LlrLimit = LlrBits'(abj_pkg::LlrMax);
  localparam logic signed [LlrBits:0] SumLimit = (LlrBits + 1)'(abj_pkg::LlrMax);
  localparam int unsigned RowLimit = 264;  // 66 columns of four chunks

  typedef logic [Lanes-1:0][LlrBits-1:0] row_t;

  function automatic logic [LlrBits-1:0] sat_add(input logic [LlrBits-1:0] a,
                                                 input logic [LlrBits-1:0] b);
    logic signed [LlrBits:0] sum;
    sum = $signed({a[LlrBits-1], a}) + $signed({b[LlrBits-1], b});
    return (sum > SumLimit) ? LlrLimit : (sum < -SumLimit) ? -LlrLimit : sum[LlrBits-1:0];
  endfunction

  // CHUNK SCHEDULE
  // A chunk is issued (landing read and row of stored values), added one cycle later and then
  // retired (written back and spread into the staged column). At most two chunks are between
  // issue and retirement, and a read never shares the row port with a write, which gives 2C
  // cycles per column for read and write back. The stored values are released with the last
  // issue, and each row keeps its landing row and chunk, so the next column can be issued while
  // rows of this one wait. On the port, the rest of a column is issued ahead of a retirement, and
  // a retirement ahead of the next column's first chunk, which keeps the retirements of one
  // column close together.
  logic                   busy;  // stored values of a column are held
  logic [            2:0] issued_q;  // chunks issued of the column held
  logic [            2:0] retired_q;  // chunks retired of the oldest column in flight
  logic                   inflight_q;  // a chunk was issued in the previous cycle
  logic [            1:0] chunk_inflight_q;
  logic [RowAddrBits-1:0] row_inflight_q;
  logic [            2:0] count_q;  // rows added, not yet retired
  logic                   full_q;  // new_o holds a column for the packer
  logic                   staged_q;  // staged_values_q holds a whole column
  logic                   hand_on;  // the staged column moves to new_o
  logic                   new_room;
  logic                   retire_wants;
  logic                   port_shared;  // chunks are read and written back
  logic                   last_issue;
  logic                   column_done;
  logic                   issue;
  logic                   retire;

  assign busy = old_valid_i && go_i;
  assign hand_on = staged_q && (!full_q || new_ready_i);
  assign new_room = !staged_q || hand_on;
  assign retire_wants = go_i && new_room && (count_q != '0);
  assign port_shared = land_read_i && land_write_i;
  assign issue = busy && (3'(inflight_q) + count_q < 3'd2) &&
      !(issued_q == '0 && retire_wants && port_shared);
  assign last_issue = issue && issued_q + 3'd1 == chunks_i;
  assign retire = retire_wants && !(issue && port_shared);
  assign column_done = retire && retired_q + 3'd1 == chunks_i;

  // ROW OF STORED VALUES
  // The lane layout of rate recovery, with +31 at filler lanes only when there is no landing row
  // to carry it (E = 0); otherwise the filler values come from the row itself.
  row_t               old_row;
  row_t               old_row_q;
  logic [LlrBits-1:0] old_column[Elements];
  logic [ ElemBits:0] old_fill;

  always_comb begin
    for (int unsigned x = 0; x < Elements; x++) old_column[x] = old_i[x];
  end

  assign old_fill = land_read_i ? '1 : old_col_i.fill;

  abj_rr_row #(
      .Lanes   (Lanes),
      .Elements(Elements),
      .LlrBits (LlrBits)
  ) u_row (
      .column_i(old_column),
      .zero_i  (1'b0),
      .filler_i(old_fill),
      .chunks_i(chunks_i),
      .chunk_i (issued_q[1:0]),
      .lanes_i (lanes_i),
      .active_i(active_i),
      .row_o   (old_row)
  );

  // ADDER
  row_t land_row;
  row_t sum_row;

  assign land_row = land_read_i ? lb_rdata_i : '0;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) sum_row[i] = sat_add(land_row[i], old_row_q[i]);
  end

  // ROWS AWAITING RETIREMENT
  row_t                   rows_q                               [2];
  logic [            1:0] row_chunk_q                          [2];
  logic [RowAddrBits-1:0] row_addr_q                           [2];
  logic                   head_q;  // oldest of the two entries
  logic [RowAddrBits-1:0] read_row;

  assign read_row = old_col_i.row + RowAddrBits'(issued_q[1:0]);

  // The entry written this cycle is behind the head by the count before the retirement.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      old_row_q        <= old_row;
      chunk_inflight_q <= issued_q[1:0];
      row_inflight_q   <= read_row;
    end
    if (inflight_q) begin
      rows_q[head_q^count_q[0]]      <= sum_row;
      row_chunk_q[head_q^count_q[0]] <= chunk_inflight_q;
      row_addr_q[head_q^count_q[0]]  <= row_inflight_q;
    end
  end

  // Chunk counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q   <= '0;
      retired_q  <= '0;
      inflight_q <= 1'b0;
      count_q    <= '0;
      head_q     <= 1'b0;
      full_q     <= 1'b0;
      staged_q   <= 1'b0;
    end else if (clear_i) begin
      issued_q   <= '0;
      retired_q  <= '0;
      inflight_q <= 1'b0;
      count_q    <= '0;
      head_q     <= 1'b0;
      full_q     <= 1'b0;
      staged_q   <= 1'b0;
    end else begin
      inflight_q <= issue;
      if (issue) issued_q <= last_issue ? '0 : issued_q + 3'd1;
      count_q <= count_q + 3'(inflight_q) - 3'(retire);
      if (retire) begin
        head_q    <= !head_q;
        retired_q <= column_done ? '0 : retired_q + 3'd1;
      end
      if (column_done) staged_q <= 1'b1;
      else if (hand_on) staged_q <= 1'b0;
      if (hand_on) full_q <= 1'b1;
      else if (new_ready_i) full_q <= 1'b0;
    end
  end

  // COLUMN RECORDS
  // A column whose last chunk is issued keeps its record here until its last chunk retires.
  // Each such column has a row in flight, so two entries suffice.
  harq_col_t       records_q      [2];
  logic            record_head_q;
  logic      [1:0] record_count_q;

  always_ff @(posedge clk_i) begin
    if (last_issue) records_q[record_head_q^record_count_q[0]] <= old_col_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_head_q  <= 1'b0;
      record_count_q <= '0;
    end else if (clear_i) begin
      record_head_q  <= 1'b0;
      record_count_q <= '0;
    end else begin
      if (column_done) record_head_q <= !record_head_q;
      record_count_q <= record_count_q + 2'(last_issue) - 2'(column_done);
    end
  end

  // LANDING PORT
  // Both row addresses are formed before the port decision, which arrives late.
  row_t                   retire_row;
  logic [            1:0] retire_chunk;
  logic                   port_read;
  logic                   port_write;
  logic [RowAddrBits-1:0] write_row;

  assign retire_row   = rows_q[head_q];
  assign retire_chunk = row_chunk_q[head_q];
  assign write_row    = row_addr_q[head_q];
  assign port_read    = issue && land_read_i;
  assign port_write   = retire && land_write_i;
  assign lb_en_o      = port_read || port_write;
  assign lb_we_o      = port_write;
  assign lb_addr_o    = port_write ? write_row : read_row;
  assign lb_wdata_o   = retire_row;

  // COLUMN OF COMBINED VALUES
  // Chunks are spread into a staged column, which moves to new_o whole once the packer has let
  // go of the previous column, at the earliest in the cycle it takes that column's last beat.
  // The packer thus streams one column while the next one is combined. Element x of chunk k
  // sits in lane x for C = 1 and in lane x / C when x mod C = k.
  logic      [SoftBits-1:0] staged_values_q[Elements];
  harq_col_t                staged_col_q;

  always_ff @(posedge clk_i) begin
    if (retire) begin
      for (int unsigned x = 0; x < Elements; x++) begin
        case (chunks_i)
          3'd2: if (x % 2 == 32'(retire_chunk)) staged_values_q[x] <= retire_row[x/2];
          3'd3: if (x % 3 == 32'(retire_chunk)) staged_values_q[x] <= retire_row[x/3];
          3'd4: if (x % 4 == 32'(retire_chunk)) staged_values_q[x] <= retire_row[x/4];
          default: if (x < Lanes) staged_values_q[x] <= retire_row[x];
        endcase
      end
    end
    if (column_done) staged_col_q <= records_q[record_head_q];
  end

  // The packer needs the column record after the stored values have gone, and an abort
  // leaves both, so that a committed group can still be streamed from them.
  always_ff @(posedge clk_i) begin
    if (hand_on) begin
      new_o     <= staged_values_q;
      new_col_o <= staged_col_q;
    end
  end

  assign new_valid_o = full_q;
  assign old_ready_o = last_issue;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  logic [Lanes-1:0] wrapped;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      logic signed [  LlrBits:0] exact;
      logic signed [LlrBits-1:0] result;
      exact = $signed({land_row[i][LlrBits-1], land_row[i]}) +
          $signed({old_row_q[i][LlrBits-1], old_row_q[i]});
      result = $signed(sum_row[i]);
      wrapped[i] = result > LlrLimit || result < -LlrLimit || (exact > 0 && result <= 0) ||
          (exact < 0 && result >= 0) || (exact == 0 && result != 0);
    end
  end

  adder_saturates_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> wrapped == '0)
  else $error("abj_harq_comb: soft value wrapped or left +-31, lanes %h", wrapped);

  // Rows are followed at the landing port. A row written back must have been read before when
  // the block reads its rows, and a row read must not be read again before its write-back.
  logic [RowLimit-1:0] row_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_read_q <= '0;
    end else if (clear_i) begin
      row_read_q <= '0;
    end else if (lb_en_o && 32'(lb_addr_o) < RowLimit) begin
      row_read_q[lb_addr_o] <= !lb_we_o;
    end
  end

  write_after_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lb_en_o && lb_we_o && land_read_i |-> row_read_q[lb_addr_o])
  else $error("abj_harq_comb: landing row %0d written back before it was read", lb_addr_o);
  read_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lb_en_o && !lb_we_o && land_write_i |-> !row_read_q[lb_addr_o])
  else $error("abj_harq_comb: landing row %0d read twice before its write-back", lb_addr_o);
  records_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_count_q <= 2'd2)
  else $error("abj_harq_comb: %0d column records held", record_count_q);
  record_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) column_done |-> record_count_q != '0)
  else $error("abj_harq_comb: column retired without its record");
  rows_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 3'(inflight_q) + count_q <= 3'd2)
  else $error("abj_harq_comb: more than two rows between issue and retirement");
  chunks_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> retire_chunk == retired_q[1:0])
  else $error("abj_harq_comb: chunk %0d retired out of order", retire_chunk);
  row_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_en_o |-> 32'(lb_addr_o) < RowLimit)
  else $error("abj_harq_comb: landing row %0d out of range", lb_addr_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
