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
