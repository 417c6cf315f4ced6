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
  logic      [      31:0]                  loader_wait;
  logic                                    loader_wait_clear;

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
      .err_axi_job_i      (err_axi_job),
      .loader_wait_i      (loader_wait),
      .loader_wait_clear_o(loader_wait_clear)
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
  logic   [Slots-1:0][  1:0] job_error;

  // TABLE CLIENT SHARING
  // The CODE_LOAD header reads of the queue and the code-table reads of the LDPC path
  // share the table client.
  localparam int unsigned TableQueue = 0;
  localparam int unsigned TableLdpc = 1;

  logic     [1:0] table_req_valid;
  logic     [1:0] table_req_ready;
  dma_req_t [1:0] table_req;
  logic     [1:0] table_valid;
  logic     [1:0] table_ready;
  dma_rd_t  [1:0] table_rd;

  // COMPLETION RESPONSES
  logic cpl_b_valid;
  logic cpl_b_error;

  // TABLE SHARE AND COMPLETION B
  abj_glue u_glue (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .table_req_valid_i (table_req_valid),
      .table_req_ready_o (table_req_ready),
      .table_req_i       (table_req),
      .table_valid_o     (table_valid),
      .table_ready_i     (table_ready),
      .table_o           (table_rd),
      .client_req_valid_o(rd_req_valid[DmaTable]),
      .client_req_ready_i(rd_req_ready[DmaTable]),
      .client_req_o      (rd_req[DmaTable]),
      .client_valid_i    (rd_valid[DmaTable]),
      .client_ready_o    (rd_ready[DmaTable]),
      .client_i          (rd[DmaTable]),
      .b_valid_i         (m_axi_rsp_i.b_valid),
      .b_ready_i         (m_axi_req_o.b_ready),
      .b_id_i            (m_axi_rsp_i.b.id),
      .b_error_i         (m_axi_rsp_i.b.resp[1]),
      .cpl_b_valid_o     (cpl_b_valid),
      .cpl_b_error_o     (cpl_b_error)
  );

  // QUEUES AND JOBS
  logic              dec_start_valid;
  logic              dec_start_ready;
  job_t              dec_start;
  logic              dec_result_valid;
  job_result_t       dec_result;
  logic              enc_start_valid;
  logic              enc_start_ready;
  job_t              enc_start;
  logic              enc_result_valid;
  job_result_t       enc_result;
  axi_addr_t   [1:0] table_addr;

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
      .cpl_b_valid_i      (cpl_b_valid),
      .cpl_b_error_i      (cpl_b_error),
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
      .dec_start_ready_i  (dec_start_ready),
      .dec_start_o        (dec_start),
      .dec_result_valid_i (dec_result_valid),
      .dec_result_i       (dec_result),
      .enc_start_valid_o  (enc_start_valid),
      .enc_start_ready_i  (enc_start_ready),
      .enc_start_o        (enc_start),
      .enc_result_valid_i (enc_result_valid),
      .enc_result_i       (enc_result),
      .job_kill_o         (job_kill),
      .job_error_i        (job_error),
      .desc_req_valid_o   (rd_req_valid[DmaDesc]),
      .desc_req_ready_i   (rd_req_ready[DmaDesc]),
      .desc_req_o         (rd_req[DmaDesc]),
      .desc_valid_i       (rd_valid[DmaDesc]),
      .desc_ready_o       (rd_ready[DmaDesc]),
      .desc_i             (rd[DmaDesc]),
      .table_req_valid_o  (table_req_valid[TableQueue]),
      .table_req_ready_i  (table_req_ready[TableQueue]),
      .table_req_o        (table_req[TableQueue]),
      .table_valid_i      (table_valid[TableQueue]),
      .table_ready_o      (table_ready[TableQueue]),
      .table_i            (table_rd[TableQueue]),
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

  // QUEUE TO ENGINES
  logic                                        ldpc_start_valid;
  logic                                        ldpc_start_ready;
  job_t                                        ldpc_start;
  logic                                        ldpc_result_valid;
  job_result_t                                 ldpc_result;
  logic                                        turbo_start_valid;
  logic                                        turbo_start_ready;
  job_t                                        turbo_start;
  logic                                        turbo_result_valid;
  job_result_t                                 turbo_result;
  logic                                        turbo_sel;
  macro_req_t  [PoolMacros-1:0]                turbo_pool_req;
  logic        [PoolMacros-1:0][MacroBits-1:0] turbo_pool_rdata;
  macro_req_t  [LandMacros-1:0]                turbo_land_req;
  logic        [LandMacros-1:0][MacroBits-1:0] turbo_land_rdata;
  qfifo_req_t                                  turbo_qf_req;
  logic        [ QFifoBits-1:0]                turbo_qf_rdata;

  abj_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .dec_start_valid_i   (dec_start_valid),
      .dec_start_ready_o   (dec_start_ready),
      .dec_start_i         (dec_start),
      .dec_result_valid_o  (dec_result_valid),
      .dec_result_o        (dec_result),
      .ldpc_start_valid_o  (ldpc_start_valid),
      .ldpc_start_ready_i  (ldpc_start_ready),
      .ldpc_start_o        (ldpc_start),
      .ldpc_result_valid_i (ldpc_result_valid),
      .ldpc_result_i       (ldpc_result),
      .turbo_start_valid_o (turbo_start_valid),
      .turbo_start_ready_i (turbo_start_ready),
      .turbo_start_o       (turbo_start),
      .turbo_result_valid_i(turbo_result_valid),
      .turbo_result_i      (turbo_result),
      .turbo_sel_o         (turbo_sel)
  );

  // TURBO PATH
  abj_turbo_core #(
      .Cfg(Cfg)
  ) u_turbo (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .start_valid_i     (turbo_start_valid),
      .start_ready_o     (turbo_start_ready),
      .start_i           (turbo_start),
      .result_valid_o    (turbo_result_valid),
      .result_o          (turbo_result),
      .job_kill_i        (job_kill),
      .in_req_valid_o    (rd_req_valid[DmaTurboIn]),
      .in_req_ready_i    (rd_req_ready[DmaTurboIn]),
      .in_req_o          (rd_req[DmaTurboIn]),
      .in_valid_i        (rd_valid[DmaTurboIn]),
      .in_ready_o        (rd_ready[DmaTurboIn]),
      .in_i              (rd[DmaTurboIn]),
      .out_req_valid_o   (wr_req_valid[DmaTurboOut]),
      .out_req_ready_i   (wr_req_ready[DmaTurboOut]),
      .out_req_o         (wr_req[DmaTurboOut]),
      .out_valid_o       (wr_valid[DmaTurboOut]),
      .out_ready_i       (wr_ready[DmaTurboOut]),
      .out_o             (wr[DmaTurboOut]),
      .out_rsp_valid_i   (wr_rsp_valid[DmaTurboOut]),
      .out_rsp_ready_o   (wr_rsp_ready[DmaTurboOut]),
      .out_rsp_i         (wr_rsp[DmaTurboOut]),
      .turbo_sel_i       (turbo_sel),
      .turbo_pool_req_o  (turbo_pool_req),
      .turbo_pool_rdata_i(turbo_pool_rdata),
      .turbo_land_req_o  (turbo_land_req),
      .turbo_land_rdata_i(turbo_land_rdata),
      .turbo_qf_req_o    (turbo_qf_req),
      .turbo_qf_rdata_i  (turbo_qf_rdata)
  );

  // LDPC PATH
  abj_ldpc #(
      .Cfg(Cfg)
  ) u_ldpc (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .start_valid_i      (ldpc_start_valid),
      .start_ready_o      (ldpc_start_ready),
      .start_i            (ldpc_start),
      .result_valid_o     (ldpc_result_valid),
      .result_o           (ldpc_result),
      .job_kill_i         (job_kill),
      .table_addr_i       (table_addr),
      .table_req_valid_o  (table_req_valid[TableLdpc]),
      .table_req_ready_i  (table_req_ready[TableLdpc]),
      .table_req_o        (table_req[TableLdpc]),
      .table_valid_i      (table_valid[TableLdpc]),
      .table_ready_o      (table_ready[TableLdpc]),
      .table_i            (table_rd[TableLdpc]),
      .llr_req_valid_o    (rd_req_valid[DmaLlr]),
      .llr_req_ready_i    (rd_req_ready[DmaLlr]),
      .llr_req_o          (rd_req[DmaLlr]),
      .llr_valid_i        (rd_valid[DmaLlr]),
      .llr_ready_o        (rd_ready[DmaLlr]),
      .llr_i              (rd[DmaLlr]),
      .out_req_valid_o    (wr_req_valid[DmaOut]),
      .out_req_ready_i    (wr_req_ready[DmaOut]),
      .out_req_o          (wr_req[DmaOut]),
      .out_valid_o        (wr_valid[DmaOut]),
      .out_ready_i        (wr_ready[DmaOut]),
      .out_o              (wr[DmaOut]),
      .out_rsp_valid_i    (wr_rsp_valid[DmaOut]),
      .out_rsp_ready_o    (wr_rsp_ready[DmaOut]),
      .out_rsp_i          (wr_rsp[DmaOut]),
      .result_req_valid_o (wr_req_valid[DmaResult]),
      .result_req_ready_i (wr_req_ready[DmaResult]),
      .result_req_o       (wr_req[DmaResult]),
      .result_wr_valid_o  (wr_valid[DmaResult]),
      .result_wr_ready_i  (wr_ready[DmaResult]),
      .result_wr_o        (wr[DmaResult]),
      .result_rsp_valid_i (wr_rsp_valid[DmaResult]),
      .result_rsp_ready_o (wr_rsp_ready[DmaResult]),
      .result_rsp_i       (wr_rsp[DmaResult]),
      .harq_rd_req_valid_o(rd_req_valid[DmaHarqRd]),
      .harq_rd_req_ready_i(rd_req_ready[DmaHarqRd]),
      .harq_rd_req_o      (rd_req[DmaHarqRd]),
      .harq_rd_valid_i    (rd_valid[DmaHarqRd]),
      .harq_rd_ready_o    (rd_ready[DmaHarqRd]),
      .harq_rd_i          (rd[DmaHarqRd]),
      .harq_wr_req_valid_o(wr_req_valid[DmaHarqWr]),
      .harq_wr_req_ready_i(wr_req_ready[DmaHarqWr]),
      .harq_wr_req_o      (wr_req[DmaHarqWr]),
      .harq_wr_valid_o    (wr_valid[DmaHarqWr]),
      .harq_wr_ready_i    (wr_ready[DmaHarqWr]),
      .harq_wr_o          (wr[DmaHarqWr]),
      .harq_wr_rsp_valid_i(wr_rsp_valid[DmaHarqWr]),
      .harq_wr_rsp_ready_o(wr_rsp_ready[DmaHarqWr]),
      .harq_wr_rsp_i      (wr_rsp[DmaHarqWr]),
      .loader_wait_clear_i(loader_wait_clear),
      .loader_wait_o      (loader_wait),
      .turbo_sel_i        (turbo_sel),
      .turbo_pool_req_i   (turbo_pool_req),
      .turbo_pool_rdata_o (turbo_pool_rdata),
      .turbo_land_req_i   (turbo_land_req),
      .turbo_land_rdata_o (turbo_land_rdata),
      .turbo_qf_req_i     (turbo_qf_req),
      .turbo_qf_rdata_o   (turbo_qf_rdata)
  );

  // ENCODER PATH
  abj_ldpc_enc #(
      .Cfg(Cfg)
  ) u_enc (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_valid_i  (enc_start_valid),
      .start_ready_o  (enc_start_ready),
      .start_i        (enc_start),
      .result_valid_o (enc_result_valid),
      .result_o       (enc_result),
      .job_kill_i     (job_kill),
      .table_addr_i   (table_addr),
      .in_req_valid_o (rd_req_valid[DmaEncIn]),
      .in_req_ready_i (rd_req_ready[DmaEncIn]),
      .in_req_o       (rd_req[DmaEncIn]),
      .in_valid_i     (rd_valid[DmaEncIn]),
      .in_ready_o     (rd_ready[DmaEncIn]),
      .in_i           (rd[DmaEncIn]),
      .out_req_valid_o(wr_req_valid[DmaEncOut]),
      .out_req_ready_i(wr_req_ready[DmaEncOut]),
      .out_req_o      (wr_req[DmaEncOut]),
      .out_valid_o    (wr_valid[DmaEncOut]),
      .out_ready_i    (wr_ready[DmaEncOut]),
      .out_o          (wr[DmaEncOut]),
      .out_rsp_valid_i(wr_rsp_valid[DmaEncOut]),
      .out_rsp_ready_o(wr_rsp_ready[DmaEncOut]),
      .out_rsp_i      (wr_rsp[DmaEncOut])
  );

  // UNUSED CLIENT PORTS
  // The unused directions of the clients are real DMA ports that wait for their engines. They
  // are held idle and accept any response.
  for (genvar c = 0; c < Clients; c++) begin : gen_idle_client
    if (c != DmaDesc && c != DmaTable && c != DmaLlr && c != DmaTurboIn &&
        c != DmaHarqRd && c != DmaEncIn) begin : gen_rd_idle
      assign rd_req_valid[c] = 1'b0;
      assign rd_req[c]       = '0;
      assign rd_ready[c]     = 1'b1;
    end
    if (c != DmaCpl && c != DmaOut && c != DmaResult && c != DmaTurboOut &&
        c != DmaHarqWr && c != DmaEncOut) begin : gen_wr_idle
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
      .job_error_o   (job_error),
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

`ifndef SYNTHESIS
  // ASSERTIONS
  ldpc_gets_ldpc_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   ldpc_start_valid |-> ldpc_start.desc[7:0] == 8'(OpLdpc))
  else $error("abj_top: a job other than LDPC reached the LDPC path");

  turbo_gets_turbo_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   turbo_start_valid |-> turbo_start.desc[7:0] == 8'(OpTurbo))
  else $error("abj_top: a job other than TURBO reached the turbo path");

  enc_gets_enc_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   enc_start_valid |-> enc_start.desc[7:0] == 8'(OpLdpcEnc))
  else $error("abj_top: a job other than LDPC_ENC reached the encoder");
`endif

endmodule
