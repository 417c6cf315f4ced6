// Submission rings, job slots and completion ring.
module abj_queue
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg      = AbjDefaultCfg,
    localparam int unsigned Queues   = Cfg.Queues,
    localparam int unsigned Slots    = Cfg.JobSlots,
    localparam int unsigned RingBits = (Queues > 1) ? $clog2(Queues) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // REGISTERS
    input  logic                                    quiesce_i,
    input  logic      [      31:0]                  job_timeout_i,
    input  logic      [      31:0]                  drain_timeout_i,
    input  logic      [      15:0]                  irq_threshold_i,
    input  logic      [      31:0]                  irq_timer_i,
    input  axi_addr_t                               cpl_base_i,
    input  logic      [       3:0]                  cpl_size_i,
    input  logic      [      15:0]                  cpl_cons_i,
    input  logic                                    cpl_cons_write_i,
    input  logic                                    cpl_enable_i,
    input  logic                                    cpl_restart_i,
    input  logic                                    cpl_b_valid_i,
    input  logic                                    cpl_b_error_i,
    input  logic      [Queues-1:0][AxiAddrBits-1:0] q_base_i,
    input  logic      [Queues-1:0][            3:0] q_size_i,
    input  logic      [Queues-1:0][           15:0] q_head_i,
    input  logic      [Queues-1:0]                  q_enable_i,
    input  logic      [Queues-1:0][            1:0] q_priority_i,
    input  logic      [Queues-1:0]                  q_abort_i,
    input  logic      [Queues-1:0]                  q_enable_set_i,
    output logic      [Queues-1:0][           15:0] q_tail_o,
    output logic      [Queues-1:0]                  q_aborting_o,
    output logic      [Queues-1:0]                  q_fetch_stopped_o,
    output logic      [      15:0]                  cpl_prod_o,
    output logic                                    cpl_stopped_o,
    output logic                                    fatal_o,
    output logic                                    busy_o,
    output logic                                    irq_cpl_o,
    output logic                                    err_cpl_write_o,
    output logic                                    err_drain_timeout_o,
    output logic      [Queues-1:0]                  err_fetch_o,
    output logic      [Queues-1:0]                  err_axi_job_o,
    output logic      [       1:0]                  table_loaded_o,
    output axi_addr_t [       1:0]                  table_addr_o,

    // ENGINES (start ready must not depend on start valid)
    output logic                    dec_start_valid_o,
    input  logic                    dec_start_ready_i,
    output job_t                    dec_start_o,
    input  logic                    dec_result_valid_i,
    input  job_result_t             dec_result_i,
    output logic                    enc_start_valid_o,
    input  logic                    enc_start_ready_i,
    output job_t                    enc_start_o,
    input  logic                    enc_result_valid_i,
    input  job_result_t             enc_result_i,
    output logic        [Slots-1:0] job_kill_o,
    input  logic   [Slots-1:0][1:0] job_error_i,  // failing AXI response of each job slot

    // DMA CLIENTS
    output logic        desc_req_valid_o,
    input  logic        desc_req_ready_i,
    output dma_req_t    desc_req_o,
    input  logic        desc_valid_i,
    output logic        desc_ready_o,
    input  dma_rd_t     desc_i,
    output logic        table_req_valid_o,
    input  logic        table_req_ready_i,
    output dma_req_t    table_req_o,
    input  logic        table_valid_i,
    output logic        table_ready_o,
    input  dma_rd_t     table_i,
    output logic        cpl_req_valid_o,
    input  logic        cpl_req_ready_i,
    output dma_req_t    cpl_req_o,
    output logic        cpl_valid_o,
    input  logic        cpl_ready_i,
    output dma_wr_t     cpl_o,
    input  logic        cpl_rsp_valid_i,
    output logic        cpl_rsp_ready_o,
    input  dma_wr_rsp_t cpl_rsp_i
);

  // CONFIGURATION CHECKS
  if (Slots != 2 ** JobIdWidth) begin : gen_slots_check
    $error("abj_queue: JobSlots must be %0d to match the job ID width", 2 ** JobIdWidth);
  end
  if (Cfg.PrefetchDepth < 2 || $countones(Cfg.PrefetchDepth) != 1) begin : gen_depth_check
    $error("abj_queue: PrefetchDepth must be a power of two, at least 2");
  end
  if (Queues < 2 || Queues > 4 || (Queues & (Queues - 1)) != 0) begin : gen_queues_check
    $error("abj_queue: the register map holds two or four rings");
  end

  // DESCRIPTOR FETCH
  logic      [Queues-1:0]       ring_ready;
  desc_raw_t [Queues-1:0]       ring_desc;
  logic      [Queues-1:0][15:0] ring_index;
  status_e   [Queues-1:0]       ring_verdict;
  job_kind_t [Queues-1:0]       ring_kind;
  logic      [Queues-1:0]       ring_pop;
  logic      [Queues-1:0]       jobs_open;
  logic                         fatal;

  abj_queue_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .quiesce_i      (quiesce_i),
      .fatal_i        (fatal),
      .base_i         (q_base_i),
      .size_i         (q_size_i),
      .head_i         (q_head_i),
      .enable_i       (q_enable_i),
      .abort_i        (q_abort_i),
      .enable_set_i   (q_enable_set_i),
      .jobs_open_i    (jobs_open),
      .job_kill_i     (job_kill_o),
      .tail_o         (q_tail_o),
      .aborting_o     (q_aborting_o),
      .fetch_stopped_o(q_fetch_stopped_o),
      .fetch_error_o  (err_fetch_o),
      .rd_req_valid_o (desc_req_valid_o),
      .rd_req_ready_i (desc_req_ready_i),
      .rd_req_o       (desc_req_o),
      .rd_valid_i     (desc_valid_i),
      .rd_ready_o     (desc_ready_o),
      .rd_i           (desc_i),
      .ready_o        (ring_ready),
      .desc_o         (ring_desc),
      .index_o        (ring_index),
      .verdict_o      (ring_verdict),
      .kind_o         (ring_kind),
      .pop_i          (ring_pop)
  );

  // START CONDITIONS
  // A ring takes part in arbitration when its head is ready, a slot of its side is free, its
  // engine has room and no ended job of the ring waits for an older one. A descriptor that fails
  // its checks or that an abort completes needs no engine. The decoder's queue holds as many
  // jobs as there are slots, so a decode job always finds room there.
  logic [       1:0] slot_free;
  logic              enc_room;
  logic              load_idle;
  logic [Queues-1:0] ring_held;
  logic [Queues-1:0] ring_eligible;

  for (genvar q = 0; q < Queues; q++) begin : gen_eligible
    logic runs;
    logic engine_room;

    assign runs = ring_verdict[q] == StOk && !q_aborting_o[q];
    assign engine_room = !runs || (ring_kind[q].code_load ? load_idle
                                                          : !ring_kind[q].encode || enc_room);
    assign ring_eligible[q] = ring_ready[q] && !ring_held[q] && slot_free[ring_kind[q].encode]
                              && engine_room;
  end

  // START ARBITRATION
  logic                start_valid;
  logic                start_ready;
  logic [RingBits-1:0] start_ring;

  abj_queue_arb #(
      .Queues(Queues)
  ) u_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ready_i   (ring_eligible),
      .priority_i(q_priority_i),
      .valid_o   (start_valid),
      .grant_o   (start_ring),
      .accept_i  (start_valid && start_ready)
  );

  for (genvar q = 0; q < Queues; q++) begin : gen_pop
    assign ring_pop[q] = start_valid && start_ready && 32'(start_ring) == q;
  end

  // JOBS
  job_id_t    [     Slots-1:0] order_job;
  logic       [JobIdWidth:0]   order_end;
  cpl_entry_t [     Slots-1:0] job_entry;
  logic                        free_valid;
  job_id_t                     free_job;

  abj_job_ctrl #(
      .Cfg(Cfg)
  ) u_job_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .quiesce_i          (quiesce_i),
      .job_timeout_i      (job_timeout_i),
      .drain_timeout_i    (drain_timeout_i),
      .aborting_i         (q_aborting_o),
      .start_valid_i      (start_valid),
      .start_ready_o      (start_ready),
      .start_queue_i      (start_ring),
      .start_index_i      (ring_index[start_ring]),
      .start_desc_i       (ring_desc[start_ring]),
      .start_verdict_i    (ring_verdict[start_ring]),
      .start_kind_i       (ring_kind[start_ring]),
      .slot_free_o        (slot_free),
      .enc_room_o         (enc_room),
      .load_idle_o        (load_idle),
      .ring_held_o        (ring_held),
      .dec_start_valid_o  (dec_start_valid_o),
      .dec_start_ready_i  (dec_start_ready_i),
      .dec_start_o        (dec_start_o),
      .dec_result_valid_i (dec_result_valid_i),
      .dec_result_i       (dec_result_i),
      .enc_start_valid_o  (enc_start_valid_o),
      .enc_start_ready_i  (enc_start_ready_i),
      .enc_start_o        (enc_start_o),
      .enc_result_valid_i (enc_result_valid_i),
      .enc_result_i       (enc_result_i),
      .job_kill_o         (job_kill_o),
      .job_error_i        (job_error_i),
      .table_req_valid_o  (table_req_valid_o),
      .table_req_ready_i  (table_req_ready_i),
      .table_req_o        (table_req_o),
      .table_valid_i      (table_valid_i),
      .table_ready_o      (table_ready_o),
      .table_i            (table_i),
      .order_job_o        (order_job),
      .order_end_o        (order_end),
      .entry_o            (job_entry),
      .free_valid_i       (free_valid),
      .free_job_i         (free_job),
      .fatal_o            (fatal),
      .busy_o             (busy_o),
      .jobs_open_o        (jobs_open),
      .err_drain_timeout_o(err_drain_timeout_o),
      .err_axi_job_o      (err_axi_job_o),
      .table_loaded_o     (table_loaded_o),
      .table_addr_o       (table_addr_o)
  );

  // COMPLETION RING
  abj_cpl #(
      .Cfg(Cfg)
  ) u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fatal_i        (fatal),
      .base_i         (cpl_base_i),
      .size_i         (cpl_size_i),
      .cons_i         (cpl_cons_i),
      .cons_write_i   (cpl_cons_write_i),
      .enable_i       (cpl_enable_i),
      .restart_i      (cpl_restart_i),
      .irq_threshold_i(irq_threshold_i),
      .irq_timer_i    (irq_timer_i),
      .bus_b_valid_i  (cpl_b_valid_i),
      .bus_b_error_i  (cpl_b_error_i),
      .order_job_i    (order_job),
      .order_end_i    (order_end),
      .entry_i        (job_entry),
      .free_valid_o   (free_valid),
      .free_job_o     (free_job),
      .wr_req_valid_o (cpl_req_valid_o),
      .wr_req_ready_i (cpl_req_ready_i),
      .wr_req_o       (cpl_req_o),
      .wr_valid_o     (cpl_valid_o),
      .wr_ready_i     (cpl_ready_i),
      .wr_o           (cpl_o),
      .wr_rsp_valid_i (cpl_rsp_valid_i),
      .wr_rsp_ready_o (cpl_rsp_ready_o),
      .wr_rsp_i       (cpl_rsp_i),
      .prod_o         (cpl_prod_o),
      .stopped_o      (cpl_stopped_o),
      .err_write_o    (err_cpl_write_o),
      .irq_cpl_o      (irq_cpl_o)
  );

  assign fatal_o = fatal;

endmodule
