// Block-column walker over the landing rows, filler and soft-buffer bytes of each column.
module abj_harq_walk
  import abj_harq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // BLOCK
    input logic                                start_i,
    input logic                                clear_i,
    input logic               [           9:0] z_i,            // Z, or positions per group
    input logic               [           9:0] group_z_i,      // positions per read group
    input logic               [           2:0] chunks_i,
    input logic               [ GroupBits-1:0] group_i,        // columns per read group
    input logic               [ GroupBits-1:0] write_group_i,  // columns per write group
    input logic               [   PosBits-1:0] ncb_i,
    input logic               [   PosBits-1:0] fill_lo_i,      // first filler position
    input logic               [   PosBits-1:0] fill_hi_i,      // first position after the filler
    input logic               [  ElemBits+2:0] six_z_i,
    input logic               [BitPosBits-1:0] six_ncb_i,
    input logic               [  ByteBits-1:0] total_bytes_i,  // ceil(6 Ncb / 8)
    input abj_pkg::axi_addr_t                  rd_base_i,
    input abj_pkg::axi_addr_t                  wr_base_i,

    // COLUMNS
    output logic      valid_o,
    input  logic      step_i,
    output harq_col_t col_o
);

  typedef logic signed [PosBits:0] rel_t;

  // NEXT COLUMN
  // Positions are tracked relative to the column start, so no step needs more than a subtract.
  logic                                 next_valid_q;
  logic               [    PosBits-1:0] rem_q;  // Ncb - base
  logic               [ BitPosBits-1:0] six_rem_q;  // 6 (Ncb - base)
  logic               [ BitPosBits-1:0] bit_q;  // 6 base
  logic               [RowAddrBits-1:0] row_q;
  rel_t                                 lo_q;  // first filler position - base
  rel_t                                 hi_q;  // end of the filler - base
  logic                                 load;
  logic                                 last;
  logic               [     ElemBits:0] count;
  logic               [   ElemBits+2:0] six_count;
  logic               [     ElemBits:0] fill;
  logic               [   ByteBits-1:0] byte_index;
  logic               [            2:0] offset;
  logic               [ ColLenBits-1:0] rd_len;
  abj_pkg::axi_addr_t                   rd_addr;
  logic               [            5:0] rd_span;
  logic               [ ColLenBits+1:0] rd_end;
  rel_t                                 zrel;
  logic                                 group_first_q;
  logic               [  GroupBits-1:0] group_left_q;  // columns after this one in its group
  logic               [   ByteBits-1:0] group_byte_q;
  logic                                 group_last;
  logic               [  GroupBits-1:0] write_left_q;  // columns after this one in its write group
  logic                                 write_last;
  logic                                 filler_group;  // the read group starting here
  logic                                 filler_group_q;

  assign zrel = rel_t'(z_i);
  assign last = rem_q <= PosBits'(z_i);
  assign count = last ? (ElemBits + 1)'(rem_q) : (ElemBits + 1)'(z_i);
  assign six_count = last ? (ElemBits + 3)'(six_rem_q) : six_z_i;
  assign byte_index = ByteBits'(bit_q >> 3);
  assign offset = bit_q[2:0];
  assign rd_len     = ColLenBits'(((ElemBits + 4)'(offset) + (ElemBits + 4)'(six_count) +
                                    (ElemBits + 4)'(7)) >> 3);

  // COLUMN ADDRESSES
  // The byte index is added to the low half of a base only. The high half of the base and its
  // successor are registered ahead, while the base is steady, so the carry merely selects one.
  localparam int unsigned LowBits = ByteBits + 1;
  localparam int unsigned HighBits = abj_pkg::AxiAddrBits - LowBits;

  logic [HighBits-1:0] rd_high_q;
  logic [HighBits-1:0] wr_high_q;

  always_ff @(posedge clk_i) begin
    rd_high_q <= rd_base_i[abj_pkg::AxiAddrBits-1:LowBits] + HighBits'(1);
    wr_high_q <= wr_base_i[abj_pkg::AxiAddrBits-1:LowBits] + HighBits'(1);
  end

  function automatic abj_pkg::axi_addr_t column_addr(input abj_pkg::axi_addr_t base,
                                                     input logic [HighBits-1:0] high_next,
                                                     input logic [ByteBits-1:0] index);
    logic [LowBits:0] low;
    low = {1'b0, base[LowBits-1:0]} + (LowBits + 1)'(index);
    return {low[LowBits] ? high_next : base[abj_pkg::AxiAddrBits-1:LowBits], low[LowBits-1:0]};
  endfunction

  assign rd_addr = column_addr(rd_base_i, rd_high_q, byte_index);
  assign rd_span = 6'(rd_addr[4:0]);
  assign rd_end  = (ColLenBits + 2)'(rd_span) + (ColLenBits + 2)'(rd_len) + (ColLenBits + 2)'(31);

  always_comb begin
    if (lo_q <= 0 && hi_q > 0) fill = '0;
    else if (lo_q > 0 && lo_q < zrel) fill = (ElemBits + 1)'(lo_q);
    else fill = '1;
  end

  // REQUEST GROUPS
  // A read group is read with one request. Its columns follow each other in the soft buffer, so
  // a column is placed by its first byte relative to the group's. Write groups are counted
  // apart, because they are longer.
  assign group_last = last || group_left_q == '0;
  assign write_last = last || write_left_q == '0;

  // A group that starts inside the filler and ends before it does, or at Ncb, holds no value to
  // read. The filler always ends on a column boundary.
  assign filler_group = lo_q <= 0 && (hi_q >= rel_t'(group_z_i) || hi_q >= rel_t'(rem_q));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      group_first_q <= 1'b1;
      group_left_q  <= group_i - 1'b1;
      write_left_q  <= write_group_i - 1'b1;
    end else if (load) begin
      group_first_q <= group_last;
      group_left_q  <= group_last ? group_i - 1'b1 : group_left_q - 1'b1;
      write_left_q  <= write_last ? write_group_i - 1'b1 : write_left_q - 1'b1;
      if (group_first_q) begin
        group_byte_q   <= byte_index;
        filler_group_q <= filler_group;
      end
    end
  end

  // CURRENT COLUMN
  logic valid_q;

  assign load    = next_valid_q && (!valid_q || step_i);
  assign valid_o = valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      valid_q      <= 1'b0;
    end else if (clear_i) begin
      next_valid_q <= 1'b0;
      valid_q      <= 1'b0;
    end else if (start_i) begin
      next_valid_q <= 1'b1;
      valid_q      <= 1'b0;
    end else begin
      if (load) next_valid_q <= !last;
      if (load) valid_q <= 1'b1;
      else if (step_i) valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q     <= ncb_i;
      six_rem_q <= six_ncb_i;
      bit_q     <= '0;
      row_q     <= '0;
      lo_q      <= rel_t'(fill_lo_i);
      hi_q      <= rel_t'(fill_hi_i);
    end else if (load) begin
      rem_q     <= rem_q - PosBits'(z_i);
      six_rem_q <= six_rem_q - BitPosBits'(six_z_i);
      bit_q     <= bit_q + BitPosBits'(six_z_i);
      row_q     <= row_q + RowAddrBits'(chunks_i);
      lo_q      <= lo_q - zrel;
      hi_q      <= hi_q - zrel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      col_o.last <= last;
      col_o.row <= row_q;
      col_o.count <= count;
      col_o.fill <= fill;
      col_o.offset <= offset;
      col_o.rd_addr <= rd_addr;
      col_o.rd_len <= rd_len;
      col_o.rd_cost <= CostBits'(rd_end >> 5);
      col_o.wr_addr <= column_addr(wr_base_i, wr_high_q, byte_index);
      col_o.wr_len  <= last ? ColLenBits'(total_bytes_i - byte_index)
                            : ColLenBits'(((ElemBits + 4)'(offset) + (ElemBits + 4)'(six_z_i)) >> 3);
      col_o.group_last <= group_last;
      col_o.write_last <= write_last;
      col_o.group_at <= group_first_q ? '0 : ColLenBits'(byte_index - group_byte_q);
      col_o.filler_group <= group_first_q ? filler_group : filler_group_q;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  count_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> count != '0 && count <= (ElemBits + 1)'(z_i))
  else $error("abj_harq_walk: column of %0d elements at Z = %0d", count, z_i);
  step_when_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i |-> valid_q)
  else $error("abj_harq_walk: step without a column");
  read_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> 32'(rd_end >> 5) <= 16)
  else $error("abj_harq_walk: column read of %0d bytes", rd_len);
  address_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |=> col_o.rd_addr == $past(
      rd_base_i + abj_pkg::axi_addr_t'(byte_index)
  ) && col_o.wr_addr == $past(
      wr_base_i + abj_pkg::axi_addr_t'(byte_index)
  ))
  else $error("abj_harq_walk: column address split wrong");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
