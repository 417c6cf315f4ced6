// Turbo interleaver with the QPP addresses and both lane networks around a one-cycle memory.
module abj_turbo_il
  import abj_turbo_il_pkg::*;
#(
    parameter int unsigned ReadWidth = abj_pkg::TurboExtBits,  // La
    parameter int unsigned WriteWidth = abj_pkg::TurboExtBits + 1,  // Le and hard bit
    localparam int unsigned KBits = abj_pkg::TurboKBits,
    localparam int unsigned StepBits = abj_pkg::TurboStepBits,
    localparam int unsigned CoefBits = 10
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // JOB SETUP
    input  logic                                start_i,
    input  logic [   KBits-1:0]                 k_i,
    input  logic [StepBits-1:0]                 m_i,
    input  logic [CoefBits-1:0]                 f1_i,
    input  logic [CoefBits-1:0]                 f2_i,
    input  logic                                interleaved_i,
    output logic                                ready_o,
    // SISO FETCH REQUESTS
    input  logic                                fetch_valid_i,
    input  logic [StepBits-1:0]                 fetch_step_i,
    input  logic                                fetch_first_i,
    // MEMORY READ (data one cycle after the row)
    output logic                                mem_re_o,
    output logic [StepBits-1:0]                 mem_raddr_o,
    input  logic [   Lanes-1:0][ ReadWidth-1:0] mem_rdata_i,
    // READ DATA (SISO order, three cycles after the fetch)
    output logic                                read_valid_o,
    output logic [   Lanes-1:0][ ReadWidth-1:0] read_data_o,
    // SISO RESULTS (SISO order)
    input  logic                                write_valid_i,
    input  logic [StepBits-1:0]                 write_step_i,
    input  logic [   Lanes-1:0][WriteWidth-1:0] write_data_i,
    // MEMORY WRITE (lane order, one cycle after the result)
    output logic                                mem_we_o,
    output logic [StepBits-1:0]                 mem_waddr_o,
    output logic [   Lanes-1:0][WriteWidth-1:0] mem_wdata_o
);

  lane_ctrl_t                             rd_ctrl;
  lane_ctrl_t                             wr_ctrl;
  lane_ctrl_t                             gather_ctrl_q;
  logic                                   gather_valid_q;
  logic       [Lanes-1:0][ ReadWidth-1:0] gathered;
  logic       [Lanes-1:0][WriteWidth-1:0] write_data_q;

  abj_turbo_qpp u_qpp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .k_i          (k_i),
      .m_i          (m_i),
      .f1_i         (f1_i),
      .f2_i         (f2_i),
      .interleaved_i(interleaved_i),
      .ready_o      (ready_o),
      .fetch_valid_i(fetch_valid_i),
      .fetch_step_i (fetch_step_i),
      .fetch_first_i(fetch_first_i),
      .rd_valid_o   (mem_re_o),
      .rd_row_o     (mem_raddr_o),
      .rd_ctrl_o    (rd_ctrl),
      .wr_valid_i   (write_valid_i),
      .wr_step_i    (write_step_i),
      .wr_valid_o   (mem_we_o),
      .wr_row_o     (mem_waddr_o),
      .wr_ctrl_o    (wr_ctrl)
  );

  // READ PATH
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_valid_q <= 1'b0;
      read_valid_o   <= 1'b0;
    end else begin
      gather_valid_q <= mem_re_o;
      read_valid_o   <= gather_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_re_o) begin
      gather_ctrl_q <= rd_ctrl;
    end
    if (gather_valid_q) begin
      read_data_o <= gathered;
    end
  end

  abj_turbo_net #(
      .Width  (ReadWidth),
      .Scatter(1'b0)
  ) u_read_net (
      .ctrl_i(gather_ctrl_q),
      .data_i(mem_rdata_i),
      .data_o(gathered)
  );

  // WRITE PATH
  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      write_data_q <= write_data_i;
    end
  end

  abj_turbo_net #(
      .Width  (WriteWidth),
      .Scatter(1'b1)
  ) u_write_net (
      .ctrl_i(wr_ctrl),
      .data_i(write_data_q),
      .data_o(mem_wdata_o)
  );

endmodule
