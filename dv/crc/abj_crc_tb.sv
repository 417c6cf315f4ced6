// Random messages through the CRC unit against a bitwise reference.
module abj_crc_tb;

  localparam int unsigned Messages = 400;
  localparam int unsigned MaxBits = 8600;
  localparam int unsigned MaxCycles = 400_000;

  localparam logic [23:0] Polys[3] = '{24'h864CFB, 24'h800063, 24'h001021};
  localparam int unsigned Widths[3] = '{24, 24, 16};

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               valid = 1'b0;
  logic               first = 1'b0;
  logic               last = 1'b0;
  logic        [ 1:0] sel = '0;
  logic        [63:0] data = '0;
  logic        [ 6:0] bits = '0;
  logic               crc_valid;
  logic        [23:0] crc;
  logic               zero;

  int unsigned        cycles = 0;
  int unsigned        checked = 0;
  int unsigned        zero_checked = 0;
  logic        [23:0] expected         [$];

  abj_crc dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .first_i(first),
      .last_i (last),
      .sel_i  (sel),
      .data_i (data),
      .bits_i (bits),
      .valid_o(crc_valid),
      .crc_o  (crc),
      .zero_o (zero)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles)
      $fatal(1, "watchdog: %0d cycles, %0d remainders checked", cycles, checked);
  end

  // REFERENCE
  function automatic logic [23:0] reference(input bit message[], input int unsigned kind);
    logic [23:0] state = '0;
    logic [23:0] mask = 24'((32'd1 << Widths[kind]) - 1);
    foreach (message[k]) begin
      logic feedback = state[Widths[kind]-1] ^ message[k];
      state = (state << 1) & mask;
      if (feedback) state = state ^ Polys[kind];
    end
    return state;
  endfunction

  // CHECKER
  always @(posedge clk) begin
    if (rst_n && crc_valid) begin
      logic [23:0] want;
      if (expected.size() == 0) $fatal(1, "remainder with no message outstanding");
      want = expected.pop_front();
      if (crc !== want) $error("remainder %h, expected %h", crc, want);
      if (zero !== (want == '0)) $error("zero flag %b for remainder %h", zero, want);
      checked++;
      if (want == '0) zero_checked++;
    end
  end

  // STIMULUS
  task automatic send(input bit message[], input int unsigned kind);
    int unsigned words = (message.size() + 63) / 64;
    for (int unsigned w = 0; w < words; w++) begin
      while ($urandom_range(
          3
      ) == 0) begin
        @(negedge clk);
        valid = 1'b0;
        data  = {$urandom, $urandom};
      end
      @(negedge clk);
      valid = 1'b1;
      first = (w == 0);
      last  = (w == words - 1);
      sel   = 2'(kind);
      bits  = 7'(message.size() - 64 * w > 64 ? 64 : message.size() - 64 * w);
      data  = {$urandom, $urandom};  // bits past the message must not matter
      for (int unsigned k = 0; k < 64; k++) begin
        if (64 * w + k < message.size()) data[63-k] = message[64*w+k];
      end
    end
    @(negedge clk);
    valid = 1'b0;
    first = 1'b0;
    last  = 1'b0;
  endtask

  task automatic send_back_to_back(input bit message[], input int unsigned kind);
    int unsigned words = (message.size() + 63) / 64;
    for (int unsigned w = 0; w < words; w++) begin
      @(negedge clk);
      valid = 1'b1;
      first = (w == 0);
      last  = (w == words - 1);
      sel   = 2'(kind);
      bits  = 7'(message.size() - 64 * w > 64 ? 64 : message.size() - 64 * w);
      data  = {$urandom, $urandom};
      for (int unsigned k = 0; k < 64; k++) begin
        if (64 * w + k < message.size()) data[63-k] = message[64*w+k];
      end
    end
  endtask

  initial begin
    bit message[];
    int unsigned length;
    int unsigned kind;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned m = 0; m < Messages; m++) begin
      kind = m % 3;
      case (m % 8)
        0: length = $urandom_range(1, 64);
        1: length = 64 * $urandom_range(1, 20);
        default: length = $urandom_range(1, MaxBits);
      endcase
      message = new[length];
      foreach (message[k]) message[k] = 1'($urandom);

      // Every fourth message carries its own CRC and leaves a zero remainder.
      if (m % 4 == 3) begin
        automatic logic [23:0] parity = reference(message, kind);
        message = new[length + Widths[kind]] (message);
        for (int unsigned k = 0; k < Widths[kind]; k++) begin
          message[length+k] = parity[Widths[kind]-1-k];
        end
      end
      expected.push_back(reference(message, kind));
      if (m % 5 == 4) send_back_to_back(message, kind);
      else send(message, kind);
    end
    @(negedge clk);
    valid = 1'b0;

    repeat (20) @(negedge clk);
    if (expected.size() != 0) $error("%0d remainders missing", expected.size());
    if (zero_checked < Messages / 4) $error("only %0d zero remainders seen", zero_checked);
    $display("%0d remainders checked, %0d of them zero", checked, zero_checked);
    $display("PASS crc_all");
    $finish;
  end

endmodule
