// Reset of the gate-level top from flops that all start unknown.
module abj_gate_reset_tb;
  import abj_pkg::*;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5ns clk = ~clk;

  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  axi_req_t  axi_req;
  axi_rsp_t  axi_rsp;
  logic      irq;

  abj_top u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .s_axil_req_i(axil_req),
      .s_axil_rsp_o(axil_rsp),
      .m_axi_req_o (axi_req),
      .m_axi_rsp_i (axi_rsp),
      .irq_o       (irq)
  );

  // CONTROL OUTPUTS
  typedef struct {
    string name;
    logic  value;
  } control_t;

  function automatic void sample(output control_t controls[11]);
    controls[0]  = '{"m_axi aw_valid", axi_req.aw_valid};
    controls[1]  = '{"m_axi w_valid", axi_req.w_valid};
    controls[2]  = '{"m_axi b_ready", axi_req.b_ready};
    controls[3]  = '{"m_axi ar_valid", axi_req.ar_valid};
    controls[4]  = '{"m_axi r_ready", axi_req.r_ready};
    controls[5]  = '{"irq_o", irq};
    controls[6]  = '{"s_axil aw_ready", axil_rsp.aw_ready};
    controls[7]  = '{"s_axil w_ready", axil_rsp.w_ready};
    controls[8]  = '{"s_axil b_valid", axil_rsp.b_valid};
    controls[9]  = '{"s_axil ar_ready", axil_rsp.ar_ready};
    controls[10] = '{"s_axil r_valid", axil_rsp.r_valid};
  endfunction

  // STIMULUS AND CHECK
  // The buses stay idle, so every control output must come from reset state alone.
  int errors = 0;
  control_t controls[11];

  initial begin
    axil_req = '0;
    axi_rsp  = '0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      sample(controls);
      foreach (controls[i]) begin
        if ($isunknown(controls[i].value)) begin
          errors++;
          if (errors <= 20) begin
            $error("cycle %0d after reset: %s is %b", cycle, controls[i].name, controls[i].value);
          end
        end
      end
    end
    if (errors == 0) begin
      $display("PASS gate_reset: %0d control outputs known on each of %0d cycles after reset", $size(controls),
               CheckCycles);
    end else begin
      $display("FAIL gate_reset: %0d unknown control outputs after reset", errors);
    end
    $finish;
  end

endmodule
