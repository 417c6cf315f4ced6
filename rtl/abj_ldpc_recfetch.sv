// Record prefetch of the LDPC scheduler from banks that no other read uses.
module abj_ldpc_recfetch #(
    parameter int unsigned AddrBits = 9,
    parameter int unsigned Banks = 4,
    parameter int unsigned DataBits = 1024,
    parameter int unsigned SubBits = 8,
    localparam int unsigned BankBits = $clog2(Banks)
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                start_i,
    input logic [AddrBits-1:0] base_i,     // record of sub-layer 0, sampled with start_i
    input logic [ SubBits-1:0] subs_i,     // sub-layers per iteration
    input logic                running_i,
    input logic [         4:0] maxit_i,
    input logic                consumed_i, // the record went to the check-node array

    // pool read
    input  logic [   Banks-1:0]               taken_banks_i,  // banks of other reads
    input  logic                              issue_i,        // an edge is issued
    input  logic [BankBits-1:0]               issue_bank_i,
    output logic                              want_o,         // read_o but for the issued edge
    output logic                              read_o,
    output logic [AddrBits-1:0]               addr_o,
    output logic [AddrBits-1:0]               record_o,       // first row of the record
    output logic [AddrBits-1:0]               record_next_o,  // and of the one after it
    input  logic [         1:0]               marked_i,       // row waits for a write
    input  logic [   Banks-1:0][DataBits-1:0] pool_rdata_i,

    output logic                     ready_o,  // the next sub-layer's record is held
    output logic [1:0][DataBits-1:0] rec_o
);

  logic [         4:0] it_q;
  logic [ SubBits-1:0] sub_q;
  logic [AddrBits-1:0] base_q;
  logic [AddrBits-1:0] next_q;
  logic [         1:0] rows_q;  // rows read
  logic [         1:0] have_q;  // rows captured
  logic                capture_q;
  logic                capture_row_q;
  logic [BankBits-1:0] capture_bank_q;
  logic [BankBits-1:0] bank;

  // The first iteration reads zero records, so nothing is fetched for it.
  assign ready_o = it_q == '0 || have_q == 2'd2;
  assign record_o = next_q;
  assign record_next_o = (sub_q == subs_i - 1'b1) ? base_q : next_q + AddrBits'(2);
  assign addr_o = next_q + AddrBits'(rows_q[0]);
  assign bank = addr_o[BankBits-1:0];
  assign want_o = running_i && it_q != '0 && it_q < maxit_i && rows_q != 2'd2 &&
      !marked_i[rows_q[0]] && !taken_banks_i[bank];
  assign read_o = want_o && !(issue_i && issue_bank_i == bank);

  always_ff @(posedge clk_i) begin
    if (capture_q) rec_o[capture_row_q] <= pool_rdata_i[capture_bank_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q    <= '0;
      have_q    <= '0;
      capture_q <= 1'b0;
    end else begin
      capture_q <= read_o;
      if (read_o) begin
        rows_q         <= rows_q + 2'd1;
        capture_row_q  <= rows_q[0];
        capture_bank_q <= bank;
      end
      if (capture_q) have_q <= have_q + 2'd1;

      if (consumed_i) begin
        rows_q <= '0;
        have_q <= '0;
        if (sub_q == subs_i - 1'b1) begin
          sub_q  <= '0;
          next_q <= base_q;
          it_q   <= it_q + 5'd1;
        end else begin
          sub_q  <= sub_q + 1'b1;
          next_q <= next_q + AddrBits'(2);
        end
      end

      if (start_i) begin
        it_q   <= '0;
        sub_q  <= '0;
        rows_q <= '0;
        have_q <= '0;
        base_q <= base_i;
        next_q <= base_i;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  consumed_when_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consumed_i |-> ready_o)
  else $error("abj_ldpc_recfetch: record used before both rows arrived");
`endif

endmodule
