// Synthesized abj_top netlist behind the parameter list of the RTL top.
module abj_top #(
    parameter abj_pkg::abj_cfg_t Cfg        = abj_pkg::AbjDefaultCfg,
    parameter type               axi_req_t  = abj_pkg::axi_req_t,
    parameter type               axi_rsp_t  = abj_pkg::axi_rsp_t,
    parameter type               axil_req_t = abj_pkg::axil_req_t,
    parameter type               axil_rsp_t = abj_pkg::axil_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  axil_req_t s_axil_req_i,
    output axil_rsp_t s_axil_rsp_o,
    output axi_req_t  m_axi_req_o,
    input  axi_rsp_t  m_axi_rsp_i,
    output logic      irq_o
);

  // The netlist is built from the default configuration and the package's bus types only.
  initial begin
    if (Cfg != abj_pkg::AbjDefaultCfg) begin
      $fatal(1, "abj_top netlist: built for the default configuration only");
    end
    if ($bits(axi_req_t) != $bits(abj_pkg::axi_req_t) || $bits(axi_rsp_t) != $bits(abj_pkg::axi_rsp_t) ||
        $bits(axil_req_t) != $bits(abj_pkg::axil_req_t) || $bits(axil_rsp_t) != $bits(abj_pkg::axil_rsp_t)) begin
      $fatal(1, "abj_top netlist: bus types differ from abj_pkg");
    end
  end

  abj_top_netlist u_netlist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s_axil_req_i(s_axil_req_i),
      .s_axil_rsp_o(s_axil_rsp_o),
      .m_axi_req_o (m_axi_req_o),
      .m_axi_rsp_i (m_axi_rsp_i),
      .irq_o       (irq_o)
  );

  // JOB STARTS
  // The top-level testbench takes each job start from the start handshake inside the queue, which
  // the flat netlist does not keep. Here a start is a job slot that leaves JobFree, taken from the
  // slot registers at the falling edge after the clock edge that loaded them, with the ring and
  // index loaded at that edge. Every register drives its QN pin only, so each bit is inverted back.
  localparam int unsigned Slots = 4;

  logic [Slots-1:0][ 1:0] slot_state;
  logic [Slots-1:0][ 1:0] slot_ring;
  logic [Slots-1:0][15:0] slot_index;
  logic [Slots-1:0][ 1:0] last_state;
  logic                   start_tap_valid = 1'b0;
  logic [      1:0]       start_tap_ring;
  logic [     15:0]       start_tap_index;

  assign slot_state[0][0] = !u_netlist.\u_queue.u_job_ctrl.state_q[0]$_DFFE_PN0P_ .QN;
  assign slot_state[0][1] = !u_netlist.\u_queue.u_job_ctrl.state_q[1]$_DFFE_PN0P_ .QN;
  assign slot_state[1][0] = !u_netlist.\u_queue.u_job_ctrl.state_q[2]$_DFFE_PN0P_ .QN;
  assign slot_state[1][1] = !u_netlist.\u_queue.u_job_ctrl.state_q[3]$_DFFE_PN0P_ .QN;
  assign slot_state[2][0] = !u_netlist.\u_queue.u_job_ctrl.state_q[4]$_DFFE_PN0P_ .QN;
  assign slot_state[2][1] = !u_netlist.\u_queue.u_job_ctrl.state_q[5]$_DFFE_PN0P_ .QN;
  assign slot_state[3][0] = !u_netlist.\u_queue.u_job_ctrl.state_q[6]$_DFFE_PN0P_ .QN;
  assign slot_state[3][1] = !u_netlist.\u_queue.u_job_ctrl.state_q[7]$_DFFE_PN0P_ .QN;
  assign slot_ring[0][0] = !u_netlist.\u_queue.u_job_ctrl.queue_q[0]$_DFFE_PN0P_ .QN;
  assign slot_ring[0][1] = !u_netlist.\u_queue.u_job_ctrl.queue_q[1]$_DFFE_PN0P_ .QN;
  assign slot_ring[1][0] = !u_netlist.\u_queue.u_job_ctrl.queue_q[2]$_DFFE_PN0P_ .QN;
  assign slot_ring[1][1] = !u_netlist.\u_queue.u_job_ctrl.queue_q[3]$_DFFE_PN0P_ .QN;
  assign slot_ring[2][0] = !u_netlist.\u_queue.u_job_ctrl.queue_q[4]$_DFFE_PN0P_ .QN;
  assign slot_ring[2][1] = !u_netlist.\u_queue.u_job_ctrl.queue_q[5]$_DFFE_PN0P_ .QN;
  assign slot_ring[3][0] = !u_netlist.\u_queue.u_job_ctrl.queue_q[6]$_DFFE_PN0P_ .QN;
  assign slot_ring[3][1] = !u_netlist.\u_queue.u_job_ctrl.queue_q[7]$_DFFE_PN0P_ .QN;
  assign slot_index[0][0] = !u_netlist.\u_queue.u_job_ctrl.index_q[0]$_DFFE_PP_ .QN;
  assign slot_index[0][1] = !u_netlist.\u_queue.u_job_ctrl.index_q[1]$_DFFE_PP_ .QN;
  assign slot_index[0][2] = !u_netlist.\u_queue.u_job_ctrl.index_q[2]$_DFFE_PP_ .QN;
  assign slot_index[0][3] = !u_netlist.\u_queue.u_job_ctrl.index_q[3]$_DFFE_PP_ .QN;
  assign slot_index[0][4] = !u_netlist.\u_queue.u_job_ctrl.index_q[4]$_DFFE_PP_ .QN;
  assign slot_index[0][5] = !u_netlist.\u_queue.u_job_ctrl.index_q[5]$_DFFE_PP_ .QN;
  assign slot_index[0][6] = !u_netlist.\u_queue.u_job_ctrl.index_q[6]$_DFFE_PP_ .QN;
  assign slot_index[0][7] = !u_netlist.\u_queue.u_job_ctrl.index_q[7]$_DFFE_PP_ .QN;
  assign slot_index[0][8] = !u_netlist.\u_queue.u_job_ctrl.index_q[8]$_DFFE_PP_ .QN;
  assign slot_index[0][9] = !u_netlist.\u_queue.u_job_ctrl.index_q[9]$_DFFE_PP_ .QN;
  assign slot_index[0][10] = !u_netlist.\u_queue.u_job_ctrl.index_q[10]$_DFFE_PP_ .QN;
  assign slot_index[0][11] = !u_netlist.\u_queue.u_job_ctrl.index_q[11]$_DFFE_PP_ .QN;
  assign slot_index[0][12] = !u_netlist.\u_queue.u_job_ctrl.index_q[12]$_DFFE_PP_ .QN;
  assign slot_index[0][13] = !u_netlist.\u_queue.u_job_ctrl.index_q[13]$_DFFE_PP_ .QN;
  assign slot_index[0][14] = !u_netlist.\u_queue.u_job_ctrl.index_q[14]$_DFFE_PP_ .QN;
  assign slot_index[0][15] = !u_netlist.\u_queue.u_job_ctrl.index_q[15]$_DFFE_PP_ .QN;
  assign slot_index[1][0] = !u_netlist.\u_queue.u_job_ctrl.index_q[16]$_DFFE_PP_ .QN;
  assign slot_index[1][1] = !u_netlist.\u_queue.u_job_ctrl.index_q[17]$_DFFE_PP_ .QN;
  assign slot_index[1][2] = !u_netlist.\u_queue.u_job_ctrl.index_q[18]$_DFFE_PP_ .QN;
  assign slot_index[1][3] = !u_netlist.\u_queue.u_job_ctrl.index_q[19]$_DFFE_PP_ .QN;
  assign slot_index[1][4] = !u_netlist.\u_queue.u_job_ctrl.index_q[20]$_DFFE_PP_ .QN;
  assign slot_index[1][5] = !u_netlist.\u_queue.u_job_ctrl.index_q[21]$_DFFE_PP_ .QN;
  assign slot_index[1][6] = !u_netlist.\u_queue.u_job_ctrl.index_q[22]$_DFFE_PP_ .QN;
  assign slot_index[1][7] = !u_netlist.\u_queue.u_job_ctrl.index_q[23]$_DFFE_PP_ .QN;
  assign slot_index[1][8] = !u_netlist.\u_queue.u_job_ctrl.index_q[24]$_DFFE_PP_ .QN;
  assign slot_index[1][9] = !u_netlist.\u_queue.u_job_ctrl.index_q[25]$_DFFE_PP_ .QN;
  assign slot_index[1][10] = !u_netlist.\u_queue.u_job_ctrl.index_q[26]$_DFFE_PP_ .QN;
  assign slot_index[1][11] = !u_netlist.\u_queue.u_job_ctrl.index_q[27]$_DFFE_PP_ .QN;
  assign slot_index[1][12] = !u_netlist.\u_queue.u_job_ctrl.index_q[28]$_DFFE_PP_ .QN;
  assign slot_index[1][13] = !u_netlist.\u_queue.u_job_ctrl.index_q[29]$_DFFE_PP_ .QN;
  assign slot_index[1][14] = !u_netlist.\u_queue.u_job_ctrl.index_q[30]$_DFFE_PP_ .QN;
  assign slot_index[1][15] = !u_netlist.\u_queue.u_job_ctrl.index_q[31]$_DFFE_PP_ .QN;
  assign slot_index[2][0] = !u_netlist.\u_queue.u_job_ctrl.index_q[32]$_DFFE_PP_ .QN;
  assign slot_index[2][1] = !u_netlist.\u_queue.u_job_ctrl.index_q[33]$_DFFE_PP_ .QN;
  assign slot_index[2][2] = !u_netlist.\u_queue.u_job_ctrl.index_q[34]$_DFFE_PP_ .QN;
  assign slot_index[2][3] = !u_netlist.\u_queue.u_job_ctrl.index_q[35]$_DFFE_PP_ .QN;
  assign slot_index[2][4] = !u_netlist.\u_queue.u_job_ctrl.index_q[36]$_DFFE_PP_ .QN;
  assign slot_index[2][5] = !u_netlist.\u_queue.u_job_ctrl.index_q[37]$_DFFE_PP_ .QN;
  assign slot_index[2][6] = !u_netlist.\u_queue.u_job_ctrl.index_q[38]$_DFFE_PP_ .QN;
  assign slot_index[2][7] = !u_netlist.\u_queue.u_job_ctrl.index_q[39]$_DFFE_PP_ .QN;
  assign slot_index[2][8] = !u_netlist.\u_queue.u_job_ctrl.index_q[40]$_DFFE_PP_ .QN;
  assign slot_index[2][9] = !u_netlist.\u_queue.u_job_ctrl.index_q[41]$_DFFE_PP_ .QN;
  assign slot_index[2][10] = !u_netlist.\u_queue.u_job_ctrl.index_q[42]$_DFFE_PP_ .QN;
  assign slot_index[2][11] = !u_netlist.\u_queue.u_job_ctrl.index_q[43]$_DFFE_PP_ .QN;
  assign slot_index[2][12] = !u_netlist.\u_queue.u_job_ctrl.index_q[44]$_DFFE_PP_ .QN;
  assign slot_index[2][13] = !u_netlist.\u_queue.u_job_ctrl.index_q[45]$_DFFE_PP_ .QN;
  assign slot_index[2][14] = !u_netlist.\u_queue.u_job_ctrl.index_q[46]$_DFFE_PP_ .QN;
  assign slot_index[2][15] = !u_netlist.\u_queue.u_job_ctrl.index_q[47]$_DFFE_PP_ .QN;
  assign slot_index[3][0] = !u_netlist.\u_queue.u_job_ctrl.index_q[48]$_DFFE_PP_ .QN;
  assign slot_index[3][1] = !u_netlist.\u_queue.u_job_ctrl.index_q[49]$_DFFE_PP_ .QN;
  assign slot_index[3][2] = !u_netlist.\u_queue.u_job_ctrl.index_q[50]$_DFFE_PP_ .QN;
  assign slot_index[3][3] = !u_netlist.\u_queue.u_job_ctrl.index_q[51]$_DFFE_PP_ .QN;
  assign slot_index[3][4] = !u_netlist.\u_queue.u_job_ctrl.index_q[52]$_DFFE_PP_ .QN;
  assign slot_index[3][5] = !u_netlist.\u_queue.u_job_ctrl.index_q[53]$_DFFE_PP_ .QN;
  assign slot_index[3][6] = !u_netlist.\u_queue.u_job_ctrl.index_q[54]$_DFFE_PP_ .QN;
  assign slot_index[3][7] = !u_netlist.\u_queue.u_job_ctrl.index_q[55]$_DFFE_PP_ .QN;
  assign slot_index[3][8] = !u_netlist.\u_queue.u_job_ctrl.index_q[56]$_DFFE_PP_ .QN;
  assign slot_index[3][9] = !u_netlist.\u_queue.u_job_ctrl.index_q[57]$_DFFE_PP_ .QN;
  assign slot_index[3][10] = !u_netlist.\u_queue.u_job_ctrl.index_q[58]$_DFFE_PP_ .QN;
  assign slot_index[3][11] = !u_netlist.\u_queue.u_job_ctrl.index_q[59]$_DFFE_PP_ .QN;
  assign slot_index[3][12] = !u_netlist.\u_queue.u_job_ctrl.index_q[60]$_DFFE_PP_ .QN;
  assign slot_index[3][13] = !u_netlist.\u_queue.u_job_ctrl.index_q[61]$_DFFE_PP_ .QN;
  assign slot_index[3][14] = !u_netlist.\u_queue.u_job_ctrl.index_q[62]$_DFFE_PP_ .QN;
  assign slot_index[3][15] = !u_netlist.\u_queue.u_job_ctrl.index_q[63]$_DFFE_PP_ .QN;

  initial begin
    if (Cfg.JobSlots != Slots) $fatal(1, "abj_top netlist: the start taps are written for %0d job slots", Slots);
    last_state = 'x;
  end

  // A slot is free in state 0. Only one job starts per cycle.
  always @(negedge clk_i) begin
    #1ns;
    start_tap_valid = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (last_state[s] === 2'd0 && !$isunknown(slot_state[s]) && slot_state[s] != 2'd0) begin
        start_tap_valid = 1'b1;
        start_tap_ring  = slot_ring[s];
        start_tap_index = slot_index[s];
      end
      last_state[s] = slot_state[s];
    end
  end

  // PROGRESS
  longint cycle = 0;
  always @(posedge clk_i) begin
    cycle++;
    if (cycle % 10_000 == 0) $display("gate: %m at cycle %0d", cycle);
  end

  // X PROBE
`ifdef ABJ_GATE_XPROBE
  abj_gate_xprobe u_xprobe (.clk_i(clk_i));
`endif

endmodule
