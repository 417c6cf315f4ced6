// Random traffic through a four-entry abj_fifo under its concurrent properties.
module abj_fifo_sva_tb;

  localparam int unsigned Depth = 4;
  localparam int unsigned Rounds = 400;
  localparam int unsigned MaxCycles = 200_000;

  typedef logic [7:0] data_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        push = 1'b0;
  logic        pop = 1'b0;
  data_t       data_in = '0;
  data_t       data_out;
  logic        empty;
  logic        full;
  logic        pick_first = 1'b0;
  logic        pick_second = 1'b0;

  int unsigned cycles = 0;
  int unsigned checked = 0;
  int unsigned pairs = 0;
  int unsigned full_pushes = 0;
  data_t       expected           [$];

  abj_fifo #(
      .data_t(data_t),
      .Depth (Depth)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (push),
      .data_i (data_in),
      .pop_i  (pop),
      .data_o (data_out),
      .empty_o(empty),
      .full_o (full)
  );

  abj_fifo_sva #(
      .Depth(Depth)
  ) u_sva (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .push_i       (push),
      .pop_i        (pop),
      .data_i       (data_in),
      .data_o       (data_out),
      .empty_o      (empty),
      .full_o       (full),
      .pick_first_i (pick_first),
      .pick_second_i(pick_second)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: %0d cycles, %0d pops checked", cycles, checked);
  end

  // SCOREBOARD
  always @(posedge clk) begin
    if (rst_n) begin
      if (pop) begin
        if (expected.size() == 0) $error("pop with nothing pushed");
        else if (data_out !== expected.pop_front()) $error("popped %h out of order", data_out);
        checked++;
      end
      if (push) expected.push_back(data_in);
      if (u_sva.second_out) pairs++;
      if (push && full) full_pushes++;
    end
  end

  // STIMULUS
  // Each round runs until both watched values have left. Every second round ends
  // in a reset, often with entries still inside, which also restarts the watch.
  task automatic drive(input int unsigned push_percent, input int unsigned pop_percent);
    @(negedge clk);
    pop = !empty && $urandom_range(99) < pop_percent;
    push = (!full || pop) && $urandom_range(99) < push_percent;
    data_in = 8'($urandom);
    pick_first = $urandom_range(7) == 0;
    pick_second = $urandom_range(3) == 0;
  endtask

  initial begin
    repeat (3) @(negedge clk);
    for (int unsigned round = 0; round < Rounds; round++) begin
      automatic int unsigned push_percent = $urandom_range(20, 95);
      automatic int unsigned pop_percent = $urandom_range(20, 95);
      automatic int unsigned length = $urandom_range(8, 80);
      @(negedge clk);
      rst_n = 1'b1;
      for (int unsigned step = 0; step < length || u_sva.second_q == u_sva.Held; step++) begin
        drive(push_percent, pop_percent);
      end
      @(negedge clk);
      push = 1'b0;
      pop  = 1'b0;
      if (round % 2 == 1) begin
        rst_n = 1'b0;
        expected.delete();
      end else begin
        while (!empty) begin
          pop = 1'b1;
          @(negedge clk);
        end
        pop = 1'b0;
      end
    end
    @(negedge clk);
    if (pairs < Rounds / 4) $error("only %0d watched pairs left the FIFO", pairs);
    if (full_pushes == 0) $error("no push and pop while full");
    $display("%0d pops, %0d watched pairs, %0d pushes while full", checked, pairs, full_pushes);
    $display("PASS formal_sva_fifo");
    $finish;
  end

endmodule
