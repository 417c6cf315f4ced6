// Lane control of the turbo interleaver networks.
package abj_turbo_il_pkg;

  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneBits = 3;
  localparam int unsigned Stages = 3;

  typedef logic [LaneBits-1:0] lane_t;

  // SISO j reaches memory lane (q0 + a*j + b*j^2) mod 8
  typedef struct packed {
    lane_t q0;
    lane_t a;   // odd for every QPP step
    lane_t b;   // even for every QPP step
  } lane_ctrl_t;

  localparam lane_ctrl_t LaneIdentity = '{q0: 3'd0, a: 3'd1, b: 3'd0};

  // Memory lane of SISO j, by adds only
  function automatic lane_t lane_of(lane_ctrl_t ctrl, int unsigned siso);
    lane_t lane;
    lane_t step;
    lane = ctrl.q0;
    step = ctrl.a + ctrl.b;
    for (int unsigned j = 0; j < siso; j++) begin
      lane = lane + step;
      step = step + (ctrl.b << 1);
    end
    return lane;
  endfunction

  // True when no two SISOs reach the same memory lane
  function automatic logic lanes_unique(lane_ctrl_t ctrl);
    logic [Lanes-1:0] seen;
    seen = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      seen[lane_of(ctrl, j)] = 1'b1;
    end
    return &seen;
  endfunction

endpackage
