// Every control value of the turbo network with random data under its concurrent properties.
module abj_turbo_net_sva_tb;

  import abj_turbo_il_pkg::*;

  localparam int unsigned Width = 4;
  localparam int unsigned Rounds = 16;  // data words per control value
  localparam int unsigned MaxCycles = 20_000;

  typedef logic [Lanes-1:0][Width-1:0] word_t;
  typedef logic [Lanes-1:0][LaneBits-1:0] index_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  lane_ctrl_t  ctrl = LaneIdentity;
  word_t       data = '0;
  word_t       gathered;
  word_t       scattered;
  word_t       restored;
  index_t      lanes;
  index_t      gather_index;
  index_t      scatter_index;

  int unsigned cycles = 0;
  int unsigned applied = 0;
  int unsigned qpp_controls = 0;
  int unsigned errors = 0;

  for (genvar j = 0; j < Lanes; j++) begin : gen_lanes
    assign lanes[j] = LaneBits'(j);
  end

  abj_turbo_net #(
      .Width  (Width),
      .Scatter(1'b0)
  ) u_gather (
      .ctrl_i(ctrl),
      .data_i(data),
      .data_o(gathered)
  );

  abj_turbo_net #(
      .Width  (Width),
      .Scatter(1'b1)
  ) u_scatter (
      .ctrl_i(ctrl),
      .data_i(data),
      .data_o(scattered)
  );

  abj_turbo_net #(
      .Width  (Width),
      .Scatter(1'b0)
  ) u_back (
      .ctrl_i(ctrl),
      .data_i(scattered),
      .data_o(restored)
  );

  abj_turbo_net #(
      .Width  (LaneBits),
      .Scatter(1'b0)
  ) u_gather_index (
      .ctrl_i(ctrl),
      .data_i(lanes),
      .data_o(gather_index)
  );

  abj_turbo_net #(
      .Width  (LaneBits),
      .Scatter(1'b1)
  ) u_scatter_index (
      .ctrl_i(ctrl),
      .data_i(lanes),
      .data_o(scatter_index)
  );

  abj_turbo_net_sva #(
      .Width(Width)
  ) u_sva (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .data_i         (data),
      .gathered_i     (gathered),
      .scattered_i    (scattered),
      .restored_i     (restored),
      .gather_index_i (gather_index),
      .scatter_index_i(scatter_index)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles)
      $fatal(1, "FAIL watchdog: %0d cycles, %0d controls applied", cycles, applied);
  end

  // The identity control of decoder 1 is also checked here, outside the properties.
  always @(posedge clk) begin
    if (rst_n && ctrl == LaneIdentity && (gathered != data || scattered != data)) begin
      errors++;
      $error("FAIL the identity control moves data");
    end
  end

  // STIMULUS
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned value = 0; value < 2 ** $bits(lane_ctrl_t); value++) begin
      ctrl = lane_ctrl_t'(value);
      if (ctrl.a[0] && !ctrl.b[0]) qpp_controls++;
      for (int unsigned round = 0; round < Rounds; round++) begin
        for (int unsigned j = 0; j < Lanes; j++) data[j] = Width'($urandom());
        @(negedge clk);
      end
      applied++;
    end
    @(negedge clk);
    if (applied != 512 || qpp_controls != 128) begin
      errors++;
      $error("FAIL %0d controls applied, %0d of them QPP steps", applied, qpp_controls);
    end
    $display("%0d controls, %0d of them QPP steps, %0d data words each", applied, qpp_controls,
             Rounds);
    if (errors == 0) $display("PASS formal_sva_turbo_net");
    $finish;
  end

endmodule
