// AXI4 manager DMA with per-client read and write request ports.
module abj_dma #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    parameter type axi_req_t = abj_pkg::axi_req_t,
    parameter type axi_rsp_t = abj_pkg::axi_rsp_t,
    // Clients with a read or write port, by AXI ID
    parameter logic [abj_pkg::DmaClients-1:0] RdClients = 12'b0101_0000_1111,
    parameter logic [abj_pkg::DmaClients-1:0] WrClients = 12'b1010_1111_0000,
    // Clients that follow job_kill_i. Descriptor fetch and completion writes belong to no job.
    parameter logic [abj_pkg::DmaClients-1:0] KillClients = 12'b1111_0111_1110,
    localparam int unsigned NumClients = abj_pkg::DmaClients
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  quiesce_i,
    output logic                                  idle_o,
    input  logic                 [           3:0] job_kill_i,
    output logic                 [3:0][      1:0] job_error_o,
    // READ CLIENTS
    input  logic                 [NumClients-1:0] rd_req_valid_i,
    output logic                 [NumClients-1:0] rd_req_ready_o,
    input  abj_pkg::dma_req_t    [NumClients-1:0] rd_req_i,
    output logic                 [NumClients-1:0] rd_valid_o,
    input  logic                 [NumClients-1:0] rd_ready_i,
    output abj_pkg::dma_rd_t     [NumClients-1:0] rd_o,
    // WRITE CLIENTS
    input  logic                 [NumClients-1:0] wr_req_valid_i,
    output logic                 [NumClients-1:0] wr_req_ready_o,
    input  abj_pkg::dma_req_t    [NumClients-1:0] wr_req_i,
    input  logic                 [NumClients-1:0] wr_valid_i,
    output logic                 [NumClients-1:0] wr_ready_o,
    input  abj_pkg::dma_wr_t     [NumClients-1:0] wr_i,
    output logic                 [NumClients-1:0] wr_rsp_valid_o,
    input  logic                 [NumClients-1:0] wr_rsp_ready_i,
    output abj_pkg::dma_wr_rsp_t [NumClients-1:0] wr_rsp_o,
    // MANAGER PORT
    output axi_req_t                              m_axi_req_o,
    input  axi_rsp_t                              m_axi_rsp_i
);

  // RUN ENABLE
  // Every ready towards clients and the bus waits for the first edge after reset.
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // READ PATH
  logic             rd_idle;
  logic             rd_fail;
  abj_pkg::job_id_t rd_fail_job;
  logic [1:0]       rd_fail_resp;

  abj_dma_rd #(
      .Cfg        (Cfg),
      .Clients    (RdClients),
      .KillClients(KillClients)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (run_q),
      .quiesce_i     (quiesce_i),
      .idle_o        (rd_idle),
      .job_kill_i    (job_kill_i),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .rd_req_i      (rd_req_i),
      .rd_valid_o    (rd_valid_o),
      .rd_ready_i    (rd_ready_i),
      .rd_o          (rd_o),
      .ar_o          (m_axi_req_o.ar),
      .ar_valid_o    (m_axi_req_o.ar_valid),
      .ar_ready_i    (m_axi_rsp_i.ar_ready),
      .r_i           (m_axi_rsp_i.r),
      .r_valid_i     (m_axi_rsp_i.r_valid),
      .r_ready_o     (m_axi_req_o.r_ready),
      .fail_valid_o  (rd_fail),
      .fail_job_o    (rd_fail_job),
      .fail_resp_o   (rd_fail_resp)
  );

  // WRITE PATH
  logic             wr_idle;
  logic             wr_fail;
  abj_pkg::job_id_t wr_fail_job;
  logic [1:0]       wr_fail_resp;

  abj_dma_wr #(
      .Cfg        (Cfg),
      .Clients    (WrClients),
      .KillClients(KillClients)
  ) u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (run_q),
      .quiesce_i     (quiesce_i),
      .idle_o        (wr_idle),
      .job_kill_i    (job_kill_i),
      .wr_req_valid_i(wr_req_valid_i),
      .wr_req_ready_o(wr_req_ready_o),
      .wr_req_i      (wr_req_i),
      .wr_valid_i    (wr_valid_i),
      .wr_ready_o    (wr_ready_o),
      .wr_i          (wr_i),
      .wr_rsp_valid_o(wr_rsp_valid_o),
      .wr_rsp_ready_i(wr_rsp_ready_i),
      .wr_rsp_o      (wr_rsp_o),
      .aw_o          (m_axi_req_o.aw),
      .aw_valid_o    (m_axi_req_o.aw_valid),
      .aw_ready_i    (m_axi_rsp_i.aw_ready),
      .w_o           (m_axi_req_o.w),
      .w_valid_o     (m_axi_req_o.w_valid),
      .w_ready_i     (m_axi_rsp_i.w_ready),
      .b_i           (m_axi_rsp_i.b),
      .b_valid_i     (m_axi_rsp_i.b_valid),
      .b_ready_o     (m_axi_req_o.b_ready),
      .fail_valid_o  (wr_fail),
      .fail_job_o    (wr_fail_job),
      .fail_resp_o   (wr_fail_resp)
  );

  assign idle_o = rd_idle && wr_idle;

  // JOB ERRORS
  // A failing R beat or B response is shown for its job slot in the cycle after it is taken, from
  // a register, so that job control can stop the job at once. When a read and a write of one job
  // fail in the same cycle, the read is shown.
  logic [3:0][1:0] job_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_error_q <= '0;
    end else begin
      for (int unsigned j = 0; j < 4; j++) begin
        if (rd_fail && 32'(rd_fail_job) == j) begin
          job_error_q[j] <= rd_fail_resp;
        end else if (wr_fail && 32'(wr_fail_job) == j) begin
          job_error_q[j] <= wr_fail_resp;
        end else begin
          job_error_q[j] <= abj_pkg::AxiRespOkay;
        end
      end
    end
  end

  assign job_error_o = job_error_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  idle_means_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o && quiesce_i |-> !m_axi_req_o.ar_valid && !m_axi_req_o.aw_valid &&
                            !m_axi_req_o.w_valid)
  else $error("abj_dma: bus active while idle and quiesced");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
