// Permutation, inverse and QPP lane proof harness for abj_turbo_net.
module abj_turbo_net_check
  import abj_turbo_il_pkg::*;
#(
    parameter int unsigned Width = 4
) (
    input lane_ctrl_t                        ctrl_i,
    input logic       [Lanes-1:0][Width-1:0] data_i
);

  typedef logic [Lanes-1:0][Width-1:0] word_t;
  typedef logic [Lanes-1:0][LaneBits-1:0] index_t;

  word_t  gathered;
  word_t  scattered;
  word_t  restored;
  index_t lanes;
  index_t gather_index;
  index_t scatter_index;

  for (genvar j = 0; j < Lanes; j++) begin : gen_lanes
    assign lanes[j] = LaneBits'(j);
  end

  abj_turbo_net #(
      .Width  (Width),
      .Scatter(1'b0)
  ) u_gather (
      .ctrl_i(ctrl_i),
      .data_i(data_i),
      .data_o(gathered)
  );

  abj_turbo_net #(
      .Width  (Width),
      .Scatter(1'b1)
  ) u_scatter (
      .ctrl_i(ctrl_i),
      .data_i(data_i),
      .data_o(scattered)
  );

  abj_turbo_net #(
      .Width  (Width),
      .Scatter(1'b0)
  ) u_back (
      .ctrl_i(ctrl_i),
      .data_i(scattered),
      .data_o(restored)
  );

  abj_turbo_net #(
      .Width  (LaneBits),
      .Scatter(1'b0)
  ) u_gather_index (
      .ctrl_i(ctrl_i),
      .data_i(lanes),
      .data_o(gather_index)
  );

  abj_turbo_net #(
      .Width  (LaneBits),
      .Scatter(1'b1)
  ) u_scatter_index (
      .ctrl_i(ctrl_i),
      .data_i(lanes),
      .data_o(scatter_index)
  );

  // QPP LANES
  index_t expected;
  logic   qpp;

  assign qpp = ctrl_i.a[0] && !ctrl_i.b[0];

  always_comb begin
    lane_t lane;
    lane_t step;
    lane = ctrl_i.q0;
    step = ctrl_i.a + ctrl_i.b;
    for (int unsigned j = 0; j < Lanes; j++) begin
      expected[j] = lane;
      lane = lane + step;
      step = step + (ctrl_i.b << 1);
    end
  end

  // PROPERTIES
  // Every control value is free, and the 512 values reach every switch pattern.
  for (genvar x = 0; x < Lanes; x++) begin : gen_lane
    for (genvar y = x + 1; y < Lanes; y++) begin : gen_pair
      always_comb begin
        gather_distinct_c : assert (gather_index[x] != gather_index[y]);
        scatter_distinct_c : assert (scatter_index[x] != scatter_index[y]);
      end
    end

    always_comb begin
      gather_follows_c : assert (gathered[x] == data_i[gather_index[x]]);
      scatter_follows_c : assert (scattered[x] == data_i[scatter_index[x]]);
      gather_lane_c : assert (!qpp || gather_index[x] == expected[x]);
      scatter_lane_c : assert (!qpp || scatter_index[expected[x]] == LaneBits'(x));
    end
  end

  always_comb begin
    inverse_c : assert (restored == data_i);
  end

endmodule
