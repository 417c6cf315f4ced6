// Slot write stage of rate recovery: stream column buffers and the spare columns.
module abj_rr_write
  import abj_rr_pkg::*;
#(
    parameter int unsigned LlrBits = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_all_i, // first pass of a block

    // PASS DECISIONS
    input logic [Slots-1:0] close_i,
    input logic [Slots-1:0] spill_i,
    input logic [Spares-1:0] spill_target_i,
    input count_t take_i[Slots],
    input count_t carry_i[Slots],
    input count_t used_i[Slots],
    input elem_t x_i[Slots],
    input logic [6:0] col_i[Slots],
    input pos_t base_i[Slots],
    input logic [RunTotal-1:0][LlrBits-1:0] run_i,  // head beat
    output logic busy_o,  // a close of the previous cycle is written now
    output logic [Slots-1:0] slot_free_o,  // registered
    output logic [Spares-1:0] spare_free_o,  // registered

    // ROW ENGINE
    input  logic [Entries-1:0] entry_free_i,
    // A spill overwrites the whole spare, so a spare's release clears nothing.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [Entries-1:0] entry_release_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [Entries-1:0] entry_close_o,
    output logic [        6:0] entry_col_o    [Entries],
    output pos_t               entry_base_o   [Entries],
    output logic [LlrBits-1:0] columns_o      [Entries][Elements]
);

  typedef logic [RunTotal-1:0][LlrBits-1:0] runs_t;

  // SLOT WRITE STAGE
  // The slots write what the pass loop decided in the previous cycle, so the loop ends in narrow
  // registers. The row engine queues a column in the cycle of its close and reads it
  // from the second cycle on, when the slot has taken the last write.
  logic   [Slots-1:0] close_q;
  logic   [Slots-1:0] spill_q;
  count_t             write_first_q[Slots];
  count_t             write_count_q[Slots];
  count_t             write_carry_q[Slots];
  elem_t              write_start_q[Slots];
  runs_t              write_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= '0;
      spill_q <= '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        write_count_q[s] <= '0;
        write_carry_q[s] <= '0;
      end
    end else begin
      close_q <= close_i;
      spill_q <= spill_i;
      for (int unsigned s = 0; s < Slots; s++) begin
        write_count_q[s] <= take_i[s];
        write_carry_q[s] <= carry_i[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_run_q <= run_i;
    for (int unsigned s = 0; s < Slots; s++) begin
      write_first_q[s] <= used_i[s];
      write_start_q[s] <= x_i[s];
    end
  end

  // COLUMN BUFFERS
  // The row engine serves the slots first in its entries, then the spares.
  logic [ Spares-1:0] spill_target_q;
  logic [LlrBits-1:0] closing        [ Slots][SpareElements];
  logic [LlrBits-1:0] spare_q        [Spares][SpareElements];
  logic [Entries-1:0] entry_close;
  logic [LlrBits-1:0] spare_columns  [Spares][Elements];

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    localparam int unsigned RunLanes = run_lanes(s);
    localparam int unsigned RunBits = $clog2(RunLanes + 1);

    abj_rr_slot #(
        .RunLanes    (RunLanes),
        .SaveElements(save_elements(s)),
        .Elements    (Elements),
        .LlrBits     (LlrBits)
    ) u_slot (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .run_i      (write_run_q[run_offset(s)+:RunLanes]),
        .first_i    (RunBits'(write_first_q[s])),
        .count_i    (RunBits'(write_count_q[s])),
        .start_i    (write_start_q[s]),
        .carry_i    (RunBits'(write_carry_q[s])),
        .close_i    (close_q[s]),
        .spill_i    (spill_q[s]),
        .release_i  (entry_release_i[s]),
        .clear_all_i(clear_all_i),
        .column_o   (columns_o[s]),
        .closing_o  (closing[s])
    );
  end

  // Spare columns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) spill_target_q <= '0;
    else spill_target_q <= (spill_i != '0) ? spill_target_i : '0;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < SpareElements; x++) begin
      logic [LlrBits-1:0] value;
      value = '0;
      for (int unsigned s = 0; s < Slots; s++) value |= spill_q[s] ? closing[s][x] : '0;
      for (int unsigned k = 0; k < Spares; k++) begin
        if (spill_target_q[k]) spare_q[k][x] <= value;
      end
    end
  end

  // Row engine entries
  always_comb begin
    logic [6:0] spill_col;
    pos_t       spill_base;
    spill_col  = '0;
    spill_base = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      entry_col_o[s]  = col_i[s];
      entry_base_o[s] = base_i[s];
      spill_col |= spill_i[s] ? col_i[s] : '0;
      spill_base |= spill_i[s] ? base_i[s] : '0;
    end
    for (int unsigned k = 0; k < Spares; k++) begin
      entry_col_o[Slots+k]  = spill_col;
      entry_base_o[Slots+k] = spill_base;
      for (int unsigned x = 0; x < Elements; x++) begin
        spare_columns[k][x] = (x < SpareElements) ? spare_q[k][x] : '0;
      end
    end
    entry_close = {spill_target_i & {Spares{spill_i != '0}}, close_i & ~spill_i};
  end

  // The slot instances drive the first entries of columns_o, so the spares join them through
  // continuous assigns to keep one kind of driver on the array.
  for (genvar k = 0; k < Spares; k++) begin : g_spare
    assign columns_o[Slots+k] = spare_columns[k];
  end

  assign entry_close_o = entry_close;
  assign busy_o        = close_q != '0;

  // Closes see a slot or spare free one cycle after the row engine lets it go, which keeps the
  // row engine out of the advance path. A close in this cycle takes the entry at once. The save
  // interlock reads the engine directly, because the save sizes leave no cycle to spare.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_o  <= '0;
      spare_free_o <= '0;
    end else begin
      slot_free_o  <= entry_free_i[Slots-1:0] & ~entry_close[Slots-1:0];
      spare_free_o <= entry_free_i[Entries-1:Slots] & ~entry_close[Entries-1:Slots];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  one_spill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(spill_i))
  else $error("abj_rr_write: streams %b spill in one cycle", spill_i);
  spill_target_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill_i != '0 |-> $onehot(spill_target_i))
  else $error("abj_rr_write: spill into spares %b", spill_target_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
