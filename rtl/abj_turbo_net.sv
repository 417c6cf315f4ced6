// Three-stage butterfly between the eight turbo SISOs and the eight memory lanes.
module abj_turbo_net
  import abj_turbo_il_pkg::*;
#(
    parameter int unsigned Width = 8,
    parameter bit Scatter = 1'b0  // 0: data_o[j] = data_i[q_j], 1: data_o[q_j] = data_i[j]
) (
    input  lane_ctrl_t                        ctrl_i,
    input  logic       [Lanes-1:0][Width-1:0] data_i,
    output logic       [Lanes-1:0][Width-1:0] data_o
);

  // SWITCH SETTINGS
  // Bit k of q_j is bit k of j flipped by a function of the lower bits of j, and stage k
  // applies that flip. The flips are bits of q_0 to q_3, placed by the lane that a value
  // holds when it reaches the stage. Only those bits of the lane sums are read.
  // verilator lint_off UNUSEDSIGNAL
  lane_t                         lane_one;
  lane_t                         lane_two;
  lane_t                         lane_three;
  // verilator lint_on UNUSEDSIGNAL
  logic                          flip_low;
  logic  [       1:0]            flip_mid;  // by bit 0 of j
  logic  [       3:0]            flip_high;  // by bits 1:0 of j
  logic  [Stages-1:0][Lanes-1:0] swap;  // by stage bit and lane

  assign lane_one   = ctrl_i.q0 + ctrl_i.a + ctrl_i.b;
  assign lane_two   = ctrl_i.q0 + (ctrl_i.a << 1) + (ctrl_i.b << 2);
  assign lane_three = ctrl_i.q0 + ctrl_i.a + (ctrl_i.a << 1) + ctrl_i.b;

  assign flip_low   = ctrl_i.q0[0];
  assign flip_mid   = {lane_one[1], ctrl_i.q0[1]};
  assign flip_high  = {lane_three[2], lane_two[2], lane_one[2], ctrl_i.q0[2]};

  always_comb begin
    for (int unsigned p = 0; p < Lanes; p++) begin
      logic low;
      logic mid;
      low        = p[0] ^ flip_low;
      mid        = p[1] ^ flip_mid[low];
      swap[0][p] = flip_low;
      swap[1][p] = flip_mid[low];
      swap[2][p] = flip_high[{mid, low}];
    end
  end

  // BUTTERFLY
  // Scatter runs the stages from bit 0 up, gather from bit 2 down with the same settings,
  // so the two directions are inverse to each other.
  logic [Stages:0][Lanes-1:0][Width-1:0] level;

  assign level[0] = data_i;

  for (genvar s = 0; s < Stages; s++) begin : gen_stage
    localparam int unsigned Bit = Scatter ? s : Stages - 1 - s;
    for (genvar p = 0; p < Lanes; p++) begin : gen_lane
      localparam int unsigned Partner = p ^ (1 << Bit);
      assign level[s+1][p] = swap[Bit][p] ? level[s][Partner] : level[s][p];
    end
  end

  assign data_o = level[Stages];

endmodule
