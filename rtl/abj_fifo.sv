// Flop-based synchronous FIFO.
module abj_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  push_i,
    input  data_t data_i,
    input  logic  pop_i,
    output data_t data_o,
    output logic  empty_o,
    output logic  full_o
);

  localparam int unsigned CountBits = $clog2(Depth + 1);

  localparam logic [PtrBits-1:0] LastSlot = PtrBits'(Depth - 1);

  data_t                 store_q     [Depth];
  logic  [  PtrBits-1:0] read_ptr_q;
  logic  [  PtrBits-1:0] write_ptr_q;
  logic  [CountBits-1:0] count_q;

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      store_q[write_ptr_q] <= data_i;
    end
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
      case ({
        push_i, pop_i
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

  // HEAD
  if (Depth == 2 ** PtrBits) begin : g_full_range
    assign data_o = store_q[read_ptr_q];
  end else begin : g_part_range
    // The pointer never leaves 0 to Depth-1, but an index past the end would be
    // undefined in the netlist, so the head is picked by compare.
    always_comb begin
      data_o = store_q[0];
      for (int unsigned slot = 1; slot < Depth; slot++) begin
        if (read_ptr_q == PtrBits'(slot)) begin
          data_o = store_q[slot];
        end
      end
    end
  end

  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountBits'(Depth));

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o |-> !push_i || pop_i)
  else $error("abj_fifo: push while full");
  no_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("abj_fifo: pop while empty");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
