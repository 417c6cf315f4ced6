// Order, occupancy and flag proof harness for abj_fifo.
module abj_fifo_check #(
    parameter int unsigned Depth = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic       pop_i,
    input logic [7:0] data_i,
    input logic       pick_first_i,  // follow the value pushed in this cycle
    input logic       pick_second_i
);

  typedef logic [7:0] data_t;
  typedef logic [3:0] level_t;

  typedef enum logic [1:0] {
    Waiting,
    Held,
    Gone
  } watch_e;

  logic [7:0] head;
  logic       empty;
  logic       full;

  abj_fifo #(
      .data_t(data_t),
      .Depth (Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .data_o (head),
      .empty_o(empty),
      .full_o (full)
  );

  // RESET FIRST
  // Formal only: the first cycle is a reset, taken from an initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // HANDSHAKE
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!(push_i && full && !pop_i));
      assume (!(pop_i && empty));
    end
  end

  // OCCUPANCY
  level_t level_q;
  level_t ahead;  // entries in front of a value pushed in this cycle

  assign ahead = level_q - level_t'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + level_t'(push_i) - level_t'(pop_i);
    end
  end

  // WATCHED VALUES
  watch_e first_q;
  watch_e second_q;
  level_t first_ahead_q;
  level_t second_ahead_q;
  data_t  first_value_q;
  data_t  second_value_q;
  logic   take_first;
  logic   take_second;
  logic   first_out;
  logic   second_out;

  assign take_first = push_i && pick_first_i && first_q == Waiting;
  assign take_second = push_i && pick_second_i && !take_first && first_q != Waiting
                       && second_q == Waiting;
  assign first_out = pop_i && first_q == Held && first_ahead_q == '0;
  assign second_out = pop_i && second_q == Held && second_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q        <= Waiting;
      second_q       <= Waiting;
      first_ahead_q  <= '0;
      second_ahead_q <= '0;
    end else begin
      if (take_first) begin
        first_q       <= Held;
        first_ahead_q <= ahead;
      end else if (first_out) begin
        first_q <= Gone;
      end else if (pop_i && first_q == Held) begin
        first_ahead_q <= first_ahead_q - 1'b1;
      end

      if (take_second) begin
        second_q       <= Held;
        second_ahead_q <= ahead;
      end else if (second_out) begin
        second_q <= Gone;
      end else if (pop_i && second_q == Held) begin
        second_ahead_q <= second_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_first) begin
      first_value_q <= data_i;
    end
    if (take_second) begin
      second_value_q <= data_i;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      level_bound_c : assert (level_q <= level_t'(Depth));
      empty_flag_c : assert (empty == (level_q == '0));
      full_flag_c : assert (full == (level_q == level_t'(Depth)));
      first_value_c : assert (!first_out || head == first_value_q);
      second_value_c : assert (!second_out || head == second_value_q);
      second_after_first_c : assert (!second_out || first_q == Gone);
      first_inside_c : assert (first_q != Held || first_ahead_q < level_q);
      second_inside_c : assert (second_q != Held || second_ahead_q < level_q);
    end
  end

  // INDUCTION STRENGTHENING
  // These tie the watch state to the storage so that k-induction closes. They name
  // internal registers of abj_fifo and are not part of the unit's contract.
  typedef logic [$clog2(Depth)-1:0] ptr_t;

  function automatic ptr_t slot_after(ptr_t base, level_t offset);
    logic [4:0] sum;
    sum = 5'(base) + 5'(offset);
    return ptr_t'((sum >= 5'(Depth)) ? sum - 5'(Depth) : sum);
  endfunction

  always_comb begin
    if (rst_ni) begin
      count_c : assert (u_fifo.count_q == level_q);
      write_pointer_c : assert (u_fifo.write_ptr_q == slot_after(u_fifo.read_ptr_q, level_q));
      read_pointer_c : assert (32'(u_fifo.read_ptr_q) < Depth);
      first_stored_c :
      assert (first_q != Held || u_fifo.store_q[slot_after(
          u_fifo.read_ptr_q, first_ahead_q
      )] == first_value_q);
      second_stored_c :
      assert (second_q != Held || u_fifo.store_q[slot_after(
          u_fifo.read_ptr_q, second_ahead_q
      )] == second_value_q);
      watch_state_c : assert (first_q != 2'd3 && second_q != 2'd3);
      watch_order_c : assert (first_q == Held || second_q != Held || first_q == Gone);
      ahead_order_c :
      assert (first_q != Held || second_q != Held || first_ahead_q < second_ahead_q);
    end
  end

endmodule
