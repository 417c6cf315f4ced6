// Concurrent forms of the abj_fifo order, occupancy and flag properties.
module abj_fifo_sva #(
    parameter int unsigned Depth = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic       pop_i,
    input logic [7:0] data_i,
    input logic [7:0] data_o,
    input logic       empty_o,
    input logic       full_o,
    input logic       pick_first_i,
    input logic       pick_second_i
);

  typedef logic [7:0] data_t;
  typedef logic [3:0] level_t;

  typedef enum logic [1:0] {
    Waiting,
    Held,
    Gone
  } watch_e;

  // OCCUPANCY
  level_t level_q;
  level_t ahead;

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

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  push_when_room_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) push_i && full_o |-> pop_i)
  else $error("abj_fifo_sva: push while full");
  pop_when_filled_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("abj_fifo_sva: pop while empty");

  level_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= level_t'(Depth))
  else $error("abj_fifo_sva: more entries than the depth");
  empty_flag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o == (level_q == '0))
  else $error("abj_fifo_sva: empty flag with %0d entries", level_q);
  full_flag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o == (level_q == level_t'(Depth)))
  else $error("abj_fifo_sva: full flag with %0d entries", level_q);
  first_value_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_out |-> data_o == first_value_q)
  else $error("abj_fifo_sva: first watched value popped as %h, pushed %h", data_o, first_value_q);
  second_value_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_out |-> data_o == second_value_q)
  else $error("abj_fifo_sva: second watched value popped as %h, pushed %h", data_o, second_value_q);
  second_after_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_out |-> first_q == Gone)
  else $error("abj_fifo_sva: second watched value left before the first");
  first_inside_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_q == Held |-> first_ahead_q < level_q)
  else $error("abj_fifo_sva: first watched value is no longer counted");
  second_inside_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_q == Held |-> second_ahead_q < level_q)
  else $error("abj_fifo_sva: second watched value is no longer counted");
  // verilator lint_on SYNCASYNCNET

endmodule
