// Pool write buffer draining up to two rows per cycle to banks left idle by reads.
module abj_ldpc_wbuf #(
    parameter int unsigned Depth = 8,
    parameter int unsigned AddrBits = 9,
    parameter int unsigned DataBits = 1024,
    parameter int unsigned Banks = 4,
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned RowBits = AddrBits - BankBits,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // posterior row
    input logic                post_valid_i,
    input logic [AddrBits-1:0] post_addr_i,
    input logic [DataBits-1:0] post_data_i,

    // record, two rows at consecutive addresses
    input logic                  rec_valid_i,
    input logic [  AddrBits-1:0] rec_addr_i,
    input logic [2*DataBits-1:0] rec_data_i,
    input logic                  rec_keep_i,   // the second row keeps its degree-1 macros

    input logic [   Banks-1:0] busy_i,           // banks claimed by reads this cycle
    input logic                awaited_valid_i,
    input logic [AddrBits-1:0] awaited_addr_i,
    input logic                awaited_load_i,   // the issue stage takes awaited_next_i
    input logic [AddrBits-1:0] awaited_next_i,

    output logic [    Banks-1:0]               wr_en_o,
    output logic [    Banks-1:0][ RowBits-1:0] wr_row_o,
    output logic [    Banks-1:0]               wr_keep_o,
    output logic [    Banks-1:0][DataBits-1:0] wr_data_o,
    output logic [          1:0]               clr_valid_o,
    output logic [          1:0][AddrBits-1:0] clr_addr_o,
    output logic [CountBits-1:0]               count_o
);

  logic [Depth-1:0]               valid_q;
  logic [Depth-1:0][AddrBits-1:0] addr_q;
  logic [Depth-1:0][DataBits-1:0] data_q;
  logic [Depth-1:0]               keep_q;
  logic [Depth-1:0][   Depth-1:0] older_q;  // older_q[i][j]: slot i entered before slot j

  // DRAIN CANDIDATES
  // Each bank has one candidate, the row that a stalled issue waits for or else its oldest
  // row. The candidates and their rows and data follow from registers alone, so the late bank
  // claims of the reads only choose among four banks and never steer the 1,024-bit data or
  // the row address.
  logic [Depth-1:0]               awaited_hit;
  logic [Banks-1:0][   Depth-1:0] in_bank;
  logic [Banks-1:0][   Depth-1:0] cand;
  logic [Banks-1:0]               cand_valid;
  logic [Banks-1:0]               cand_awaited;
  logic [Banks-1:0][   Banks-1:0] cand_older;  // [b][c]: candidate of b entered first
  logic [Banks-1:0][AddrBits-1:0] cand_addr;
  logic [Banks-1:0][DataBits-1:0] cand_data;
  logic [Banks-1:0]               cand_keep;

  function automatic logic [Depth-1:0] oldest(input logic [Depth-1:0] candidates,
                                              input logic [Depth-1:0][Depth-1:0] older);
    logic [Depth-1:0] pick;
    for (int i = 0; i < Depth; i++) begin
      pick[i] = candidates[i];
      for (int j = 0; j < Depth; j++) begin
        if (j != i && candidates[j] && older[j][i]) pick[i] = 1'b0;
      end
    end
    return pick;
  endfunction

  // Every slot is compared with the issue-stage row one cycle ahead (AWAITED ROW below), so that
  // the drain choice starts from registers.
  logic [Depth-1:0] awaited_match_q;

  for (genvar i = 0; i < Depth; i++) begin : gen_awaited
    assign awaited_hit[i] = valid_q[i] && awaited_valid_i && awaited_match_q[i];
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_cand
    for (genvar i = 0; i < Depth; i++) begin : gen_entry
      assign in_bank[b][i] = valid_q[i] && addr_q[i][BankBits-1:0] == BankBits'(b);
    end

    assign cand_awaited[b] = (awaited_hit & in_bank[b]) != '0;
    assign cand[b] = cand_awaited[b] ? awaited_hit & in_bank[b] : oldest(in_bank[b], older_q);
    assign cand_valid[b] = in_bank[b] != '0;

    always_comb begin
      cand_addr[b] = '0;
      cand_data[b] = '0;
      cand_keep[b] = 1'b0;
      for (int i = 0; i < Depth; i++) begin
        if (cand[b][i]) begin
          cand_addr[b] = addr_q[i];
          cand_data[b] = data_q[i];
          cand_keep[b] = keep_q[i];
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int c = 0; c < Banks; c++) begin
        cand_older[b][c] = 1'b0;
        for (int i = 0; i < Depth; i++) begin
          for (int j = 0; j < Depth; j++) begin
            if (cand[b][i] && cand[c][j] && older_q[i][j]) cand_older[b][c] = 1'b1;
          end
        end
      end
    end
  end

  // BANK CHOICE
  // The awaited row goes first when its bank is free, then the oldest candidates, at most two
  // banks per cycle. The order of the candidates is known early, so a bank needs only the count
  // of free banks ahead of it.
  logic [Banks-1:0]            bank_ok;
  logic [Banks-1:0][Banks-1:0] goes_before;  // [c][b]: candidate of c drains before that of b
  logic [Banks-1:0]            first_bank;
  logic [Banks-1:0]            second_bank;

  assign bank_ok = cand_valid & ~busy_i;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int c = 0; c < Banks; c++) begin
        goes_before[c][b] = c != b && (cand_awaited[c] || (!cand_awaited[b] && cand_older[c][b]));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic [1:0] ahead;
      ahead = '0;
      for (int c = 0; c < Banks; c++) begin
        if (bank_ok[c] && goes_before[c][b] && ahead != 2'd2) ahead = ahead + 2'd1;
      end
      first_bank[b]  = bank_ok[b] && ahead == 2'd0;
      second_bank[b] = bank_ok[b] && ahead == 2'd1;
    end
  end

  // DRAIN PORTS
  logic [Depth-1:0] leaving;

  always_comb begin
    wr_en_o     = first_bank | second_bank;
    clr_valid_o = '0;
    clr_addr_o  = '0;
    leaving     = '0;
    for (int b = 0; b < Banks; b++) begin
      wr_row_o[b]  = cand_addr[b][AddrBits-1:BankBits];
      wr_data_o[b] = cand_data[b];
      wr_keep_o[b] = cand_keep[b];
      if (first_bank[b]) begin
        clr_valid_o[0] = 1'b1;
        clr_addr_o[0]  = cand_addr[b];
      end
      if (second_bank[b]) begin
        clr_valid_o[1] = 1'b1;
        clr_addr_o[1]  = cand_addr[b];
      end
      if (wr_en_o[b]) leaving = leaving | cand[b];
    end
  end

  // SLOT ALLOCATION
  // Up to three rows arrive in one cycle and take the lowest free slots.
  logic [      2:0]               push;
  logic [      2:0][AddrBits-1:0] push_addr;
  logic [      2:0][DataBits-1:0] push_data;
  logic [      2:0][   Depth-1:0] slot;
  logic [Depth-1:0]               taken;

  assign push = {rec_valid_i, rec_valid_i, post_valid_i};
  assign push_addr = {rec_addr_i + AddrBits'(1), rec_addr_i, post_addr_i};
  assign push_data = {rec_data_i[DataBits+:DataBits], rec_data_i[0+:DataBits], post_data_i};

  always_comb begin
    logic [Depth-1:0] used;
    used = valid_q;
    slot = '0;
    for (int p = 0; p < 3; p++) begin
      if (push[p]) begin
        for (int i = Depth - 1; i >= 0; i--) begin
          if (!used[i]) begin
            slot[p] = '0;
            slot[p][i] = 1'b1;
          end
        end
        used = used | slot[p];
      end
    end
    taken = slot[0] | slot[1] | slot[2];
  end

  // AWAITED ROW
  logic [AddrBits-1:0] awaited_addr;

  assign awaited_addr = awaited_load_i ? awaited_next_i : awaited_addr_i;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      logic [AddrBits-1:0] slot_addr;
      slot_addr = addr_q[i];
      for (int p = 0; p < 3; p++) begin
        if (slot[p][i]) slot_addr = push_addr[p];
      end
      awaited_match_q[i] <= slot_addr == awaited_addr;
    end
  end

  // A new row is younger than every row held. Rows arriving together are ordered post,
  // record row 0, record row 1.
  logic [Depth-1:0][      1:0] rank;
  logic [Depth-1:0][Depth-1:0] older_d;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      rank[i] = '0;
      for (int p = 0; p < 3; p++) begin
        if (slot[p][i]) rank[i] = 2'(p);
      end
    end
    for (int i = 0; i < Depth; i++) begin
      for (int j = 0; j < Depth; j++) begin
        if (taken[i] && taken[j]) older_d[i][j] = rank[i] < rank[j];
        else if (taken[i]) older_d[i][j] = 1'b0;
        else if (taken[j]) older_d[i][j] = valid_q[i] && !leaving[i];
        else older_d[i][j] = older_q[i][j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
    end else begin
      valid_q <= (valid_q & ~leaving) | taken;
      older_q <= older_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      for (int p = 0; p < 3; p++) begin
        if (slot[p][i]) begin
          addr_q[i] <= push_addr[p];
          data_q[i] <= push_data[p];
          keep_q[i] <= rec_keep_i && p == 2;
        end
      end
    end
  end

  // The count is kept in a register, because a count of valid_q sat in front of the issue
  // decision of the scheduler.
  logic [CountBits-1:0] count_q;

  assign count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountBits'(post_valid_i) + CountBits'({rec_valid_i, 1'b0}) -
          CountBits'(clr_valid_o[0]) - CountBits'(clr_valid_o[1]);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [CountBits+1:0] arriving;

  assign arriving = (CountBits + 2)'(post_valid_i) + (CountBits + 2)'({rec_valid_i, 1'b0});

  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (CountBits + 2)'(count_o) + arriving <= (CountBits + 2)'(Depth))
  else $error("abj_ldpc_wbuf: write buffer overflow");

  count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == $countones(valid_q))
  else $error("abj_ldpc_wbuf: count %0d for %0d rows held", count_q, $countones(valid_q));

  distinct_banks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      clr_valid_o
  ) == $countones(
      wr_en_o
  ))
  else $error("abj_ldpc_wbuf: two drains went to one bank");

  drain_idle_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_en_o & busy_i) == '0)
  else $error("abj_ldpc_wbuf: drain to a bank claimed by a read");

  unique_rows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   post_valid_i |-> !(|(valid_q & ~leaving & addr_match(
      post_addr_i
  ))))
  else $error("abj_ldpc_wbuf: row buffered twice");

  function automatic logic [Depth-1:0] addr_match(input logic [AddrBits-1:0] addr);
    for (int i = 0; i < Depth; i++) addr_match[i] = addr_q[i] == addr;
  endfunction
`endif

endmodule
