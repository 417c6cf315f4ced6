// Top level of the Abidjan-FEC decoder instance.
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

  import abj_pkg::*;

  localparam int unsigned Queues = Cfg.Queues;
  localparam int unsigned Slots = Cfg.JobSlots;
  localparam int unsigned Clients = DmaClients;

  // RESET
  logic rst_n;

  abj_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // REGISTERS
  logic                                    quiesce;
  logic      [      31:0]                  job_timeout;
  logic      [      31:0]                  drain_timeout;
  logic      [      15:0]                  irq_threshold;
  logic      [      31:0]                  irq_timer;
  axi_addr_t                               cpl_base;
  logic      [       3:0]                  cpl_size;
  logic      [      15:0]                  cpl_cons;
  logic                                    cpl_cons_write;
  logic                                    cpl_enable;
  logic                                    cpl_restart;
  logic      [Queues-1:0][AxiAddrBits-1:0] q_base;
  logic      [Queues-1:0][            3:0] q_size;
  logic      [Queues-1:0][           15:0] q_head;
  logic      [Queues-1:0]                  q_enable;
  logic      [Queues-1:0][            1:0] q_priority;
  logic      [Queues-1:0]                  q_abort;
  logic      [Queues-1:0]                  q_enable_set;
  logic      [Queues-1:0][           15:0] q_tail;
  logic      [Queues-1:0]                  q_aborting;
  logic      [Queues-1:0]                  q_fetch_stopped;
  logic      [      15:0]                  cpl_prod;
  logic                                    cpl_stopped;
  logic                                    dma_idle;
  logic                                    fatal;
  logic      [       1:0]                  table_loaded;
  logic                                    busy;
  logic                                    irq_cpl;
  logic                                    err_cpl_write;
  logic                                    err_drain_timeout;
  logic      [Queues-1:0]                  err_fetch;
  logic      [Queues-1:0]                  err_axi_job;

  abj_regs #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .s_axil_req_i       (s_axil_req_i),
      .s_axil_rsp_o       (s_axil_rsp_o),
      .irq_o              (irq_o),
      .quiesce_o          (quiesce),
      .job_timeout_o      (job_timeout),
      .drain_timeout_o    (drain_timeout),
      .irq_threshold_o    (irq_threshold),
      .irq_timer_o        (irq_timer),
      .cpl_base_o         (cpl_base),
      .cpl_size_o         (cpl_size),
      .cpl_cons_o         (cpl_cons),
      .cpl_cons_write_o   (cpl_cons_write),
      .cpl_enable_o       (cpl_enable),
      .cpl_restart_o      (cpl_restart),
      .q_base_o           (q_base),
      .q_size_o           (q_size),
      .q_head_o           (q_head),
      .q_enable_o         (q_enable),
      .q_priority_o       (q_priority),
      .q_abort_o          (q_abort),
      .q_enable_set_o     (q_enable_set),
      .q_tail_i           (q_tail),
      .q_aborting_i       (q_aborting),
      .q_fetch_stopped_i  (q_fetch_stopped),
      .cpl_prod_i         (cpl_prod),
      .cpl_stopped_i      (cpl_stopped),
      .dma_idle_i         (dma_idle),
      .fatal_i            (fatal),
      .table_loaded_i     (table_loaded),
      .busy_i             (busy),
      .irq_cpl_i          (irq_cpl),
      .err_cpl_write_i    (err_cpl_write),
      .err_drain_timeout_i(err_drain_timeout),
      .err_fetch_i        (err_fetch),
      .err_axi_job_i      (err_axi_job)
  );

  // DMA CLIENT PORTS
  // Responses towards the idle clients are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [Clients-1:0] rd_req_valid;
  logic        [Clients-1:0] rd_req_ready;
  dma_req_t    [Clients-1:0] rd_req;
  logic        [Clients-1:0] rd_valid;
  logic        [Clients-1:0] rd_ready;
  dma_rd_t     [Clients-1:0] rd;
  logic        [Clients-1:0] wr_req_valid;
  logic        [Clients-1:0] wr_req_ready;
  dma_req_t    [Clients-1:0] wr_req;
  logic        [Clients-1:0] wr_valid;
  logic        [Clients-1:0] wr_ready;
  dma_wr_t     [Clients-1:0] wr;
  logic        [Clients-1:0] wr_rsp_valid;
  logic        [Clients-1:0] wr_rsp_ready;
  dma_wr_rsp_t [Clients-1:0] wr_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  Slots-1:0] job_kill;

  // QUEUES AND JOBS
  // The decoder start and the registered tables wait for the decoder path.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      dec_start_valid;
  job_t                      dec_start;
  axi_addr_t   [        1:0] table_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  abj_queue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .quiesce_i          (quiesce),
      .job_timeout_i      (job_timeout),
      .drain_timeout_i    (drain_timeout),
      .irq_threshold_i    (irq_threshold),
      .irq_timer_i        (irq_timer),
      .cpl_base_i         (cpl_base),
      .cpl_size_i         (cpl_size),
      .cpl_cons_i         (cpl_cons),
      .cpl_cons_write_i   (cpl_cons_write),
      .cpl_enable_i       (cpl_enable),
      .cpl_restart_i      (cpl_restart),
      .q_base_i           (q_base),
      .q_size_i           (q_size),
      .q_head_i           (q_head),
      .q_enable_i         (q_enable),
      .q_priority_i       (q_priority),
      .q_abort_i          (q_abort),
      .q_enable_set_i     (q_enable_set),
      .q_tail_o           (q_tail),
      .q_aborting_o       (q_aborting),
      .q_fetch_stopped_o  (q_fetch_stopped),
      .cpl_prod_o         (cpl_prod),
      .cpl_stopped_o      (cpl_stopped),
      .fatal_o            (fatal),
      .busy_o             (busy),
      .irq_cpl_o          (irq_cpl),
      .err_cpl_write_o    (err_cpl_write),
      .err_drain_timeout_o(err_drain_timeout),
      .err_fetch_o        (err_fetch),
      .err_axi_job_o      (err_axi_job),
      .table_loaded_o     (table_loaded),
      .table_addr_o       (table_addr),
      .dec_start_valid_o  (dec_start_valid),
      .dec_start_ready_i  (1'b0),
      .dec_start_o        (dec_start),
      .dec_result_valid_i (1'b0),
      .dec_result_i       ('0),
      .job_kill_o         (job_kill),
      .desc_req_valid_o   (rd_req_valid[DmaDesc]),
      .desc_req_ready_i   (rd_req_ready[DmaDesc]),
      .desc_req_o         (rd_req[DmaDesc]),
      .desc_valid_i       (rd_valid[DmaDesc]),
      .desc_ready_o       (rd_ready[DmaDesc]),
      .desc_i             (rd[DmaDesc]),
      .table_req_valid_o  (rd_req_valid[DmaTable]),
      .table_req_ready_i  (rd_req_ready[DmaTable]),
      .table_req_o        (rd_req[DmaTable]),
      .table_valid_i      (rd_valid[DmaTable]),
      .table_ready_o      (rd_ready[DmaTable]),
      .table_i            (rd[DmaTable]),
      .cpl_req_valid_o    (wr_req_valid[DmaCpl]),
      .cpl_req_ready_i    (wr_req_ready[DmaCpl]),
      .cpl_req_o          (wr_req[DmaCpl]),
      .cpl_valid_o        (wr_valid[DmaCpl]),
      .cpl_ready_i        (wr_ready[DmaCpl]),
      .cpl_o              (wr[DmaCpl]),
      .cpl_rsp_valid_i    (wr_rsp_valid[DmaCpl]),
      .cpl_rsp_ready_o    (wr_rsp_ready[DmaCpl]),
      .cpl_rsp_i          (wr_rsp[DmaCpl])
  );

  // UNUSED CLIENT PORTS
  // The LLR, HARQ, output and result clients and the unused directions of the
  // other clients are real DMA ports that wait for the decoder path. They are
  // held idle and accept any response.
  for (genvar c = 0; c < Clients; c++) begin : gen_idle_client
    if (c != DmaDesc && c != DmaTable) begin : gen_rd_idle
      assign rd_req_valid[c] = 1'b0;
      assign rd_req[c]       = '0;
      assign rd_ready[c]     = 1'b1;
    end
    if (c != DmaCpl) begin : gen_wr_idle
      assign wr_req_valid[c] = 1'b0;
      assign wr_req[c]       = '0;
      assign wr_valid[c]     = 1'b0;
      assign wr[c]           = '0;
      assign wr_rsp_ready[c] = 1'b1;
    end
  end

  // DMA
  abj_dma #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .quiesce_i     (quiesce),
      .idle_o        (dma_idle),
      .job_kill_i    (job_kill),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i      (rd_req),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_o          (rd),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_req_i      (wr_req),
      .wr_valid_i    (wr_valid),
      .wr_ready_o    (wr_ready),
      .wr_i          (wr),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_ready_i(wr_rsp_ready),
      .wr_rsp_o      (wr_rsp),
      .m_axi_req_o   (m_axi_req_o),
      .m_axi_rsp_i   (m_axi_rsp_i)
  );

endmodule
