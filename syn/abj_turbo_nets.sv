// Both turbo networks at their product widths, synthesized beside the shifter for the area ratio.
module abj_turbo_nets
  import abj_turbo_il_pkg::*;
(
    input  lane_ctrl_t                  read_ctrl_i,
    input  logic       [Lanes-1:0][7:0] read_i,
    output logic       [Lanes-1:0][7:0] read_o,
    input  lane_ctrl_t                  write_ctrl_i,
    input  logic       [Lanes-1:0][8:0] write_i,
    output logic       [Lanes-1:0][8:0] write_o
);

  // LA READ, MEMORY LANES TO SISOS
  abj_turbo_net #(
      .Width  (8),
      .Scatter(1'b0)
  ) u_read_net (
      .ctrl_i(read_ctrl_i),
      .data_i(read_i),
      .data_o(read_o)
  );

  // LE AND HARD BIT WRITE, SISOS TO MEMORY LANES
  abj_turbo_net #(
      .Width  (9),
      .Scatter(1'b1)
  ) u_write_net (
      .ctrl_i(write_ctrl_i),
      .data_i(write_i),
      .data_o(write_o)
  );

endmodule
