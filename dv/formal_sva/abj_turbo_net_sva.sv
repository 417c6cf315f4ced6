// Concurrent forms of the abj_turbo_net permutation, inverse and QPP lane properties.
module abj_turbo_net_sva
  import abj_turbo_il_pkg::*;
#(
    parameter int unsigned Width = 4
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input lane_ctrl_t                           ctrl_i,
    input logic       [Lanes-1:0][   Width-1:0] data_i,
    input logic       [Lanes-1:0][   Width-1:0] gathered_i,
    input logic       [Lanes-1:0][   Width-1:0] scattered_i,
    input logic       [Lanes-1:0][   Width-1:0] restored_i,      // gather of the scatter output
    input logic       [Lanes-1:0][LaneBits-1:0] gather_index_i,  // gather of the lane numbers
    input logic       [Lanes-1:0][LaneBits-1:0] scatter_index_i
);

  typedef logic [Lanes-1:0][Width-1:0] word_t;
  typedef logic [Lanes-1:0][LaneBits-1:0] index_t;

  function automatic logic distinct(index_t index);
    for (int unsigned x = 0; x < Lanes; x++) begin
      for (int unsigned y = x + 1; y < Lanes; y++) begin
        if (index[x] == index[y]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic follows(word_t result, word_t source, index_t index);
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (result[j] != source[index[j]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic gathers_qpp(lane_ctrl_t ctrl, index_t index);
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (index[j] != lane_of(ctrl, j)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic scatters_qpp(lane_ctrl_t ctrl, index_t index);
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (index[lane_of(ctrl, j)] != LaneBits'(j)) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic qpp;

  assign qpp = ctrl_i.a[0] && !ctrl_i.b[0];

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  gather_distinct_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) distinct(gather_index_i))
  else $error("abj_turbo_net_sva: gather of control %h is no permutation", ctrl_i);
  scatter_distinct_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) distinct(scatter_index_i))
  else $error("abj_turbo_net_sva: scatter of control %h is no permutation", ctrl_i);
  gather_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) follows(
      gathered_i, data_i, gather_index_i
  ))
  else $error("abj_turbo_net_sva: gathered data leave the lane map of control %h", ctrl_i);
  scatter_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) follows(
      scattered_i, data_i, scatter_index_i
  ))
  else $error("abj_turbo_net_sva: scattered data leave the lane map of control %h", ctrl_i);
  gather_lane_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qpp |-> gathers_qpp(
      ctrl_i, gather_index_i
  ))
  else $error("abj_turbo_net_sva: gather of control %h misses the QPP lanes", ctrl_i);
  scatter_lane_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qpp |-> scatters_qpp(
      ctrl_i, scatter_index_i
  ))
  else $error("abj_turbo_net_sva: scatter of control %h misses the QPP lanes", ctrl_i);
  inverse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restored_i == data_i)
  else $error("abj_turbo_net_sva: gather does not undo scatter for control %h", ctrl_i);
  // verilator lint_on SYNCASYNCNET

endmodule
