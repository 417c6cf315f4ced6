// LDPC path: code-block control beside the decoder core.
module abj_ldpc
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg   = AbjDefaultCfg,
    localparam int unsigned Slots = Cfg.JobSlots,
    localparam int unsigned Lanes = Cfg.Lanes
) (
    input logic clk_i,
    input logic rst_ni,

    // JOBS (start ready does not depend on start valid)
    input  logic                    start_valid_i,
    output logic                    start_ready_o,
    input  job_t                    start_i,
    output logic                    result_valid_o,
    output job_result_t             result_o,
    input  logic        [Slots-1:0] job_kill_i,
    input  axi_addr_t   [      1:0] table_addr_i,

    // DMA TABLE CLIENT
    output logic     table_req_valid_o,
    input  logic     table_req_ready_i,
    output dma_req_t table_req_o,
    input  logic     table_valid_i,
    output logic     table_ready_o,
    input  dma_rd_t  table_i,

    // DMA LLR CLIENT
    output logic     llr_req_valid_o,
    input  logic     llr_req_ready_i,
    output dma_req_t llr_req_o,
    input  logic     llr_valid_i,
    output logic     llr_ready_o,
    input  dma_rd_t  llr_i,

    // DMA OUTPUT CLIENT
    output logic        out_req_valid_o,
    input  logic        out_req_ready_i,
    output dma_req_t    out_req_o,
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output dma_wr_t     out_o,
    input  logic        out_rsp_valid_i,
    output logic        out_rsp_ready_o,
    input  dma_wr_rsp_t out_rsp_i,

    // DMA RESULT CLIENT
    output logic        result_req_valid_o,
    input  logic        result_req_ready_i,
    output dma_req_t    result_req_o,
    output logic        result_wr_valid_o,
    input  logic        result_wr_ready_i,
    output dma_wr_t     result_wr_o,
    input  logic        result_rsp_valid_i,
    output logic        result_rsp_ready_o,
    input  dma_wr_rsp_t result_rsp_i,

    // DMA HARQ CLIENTS
    output logic        harq_rd_req_valid_o,
    input  logic        harq_rd_req_ready_i,
    output dma_req_t    harq_rd_req_o,
    input  logic        harq_rd_valid_i,
    output logic        harq_rd_ready_o,
    input  dma_rd_t     harq_rd_i,
    output logic        harq_wr_req_valid_o,
    input  logic        harq_wr_req_ready_i,
    output dma_req_t    harq_wr_req_o,
    output logic        harq_wr_valid_o,
    input  logic        harq_wr_ready_i,
    output dma_wr_t     harq_wr_o,
    input  logic        harq_wr_rsp_valid_i,
    output logic        harq_wr_rsp_ready_o,
    input  dma_wr_rsp_t harq_wr_rsp_i,

    // PERFORMANCE COUNT
    input  logic        loader_wait_clear_i,
    output logic [31:0] loader_wait_o,

    // SHARED MEMORIES FOR THE TURBO DECODER (turbo_sel_i only while this unit is idle)
    input  logic                                       turbo_sel_i,
    input  macro_req_t [PoolMacros-1:0]                turbo_pool_req_i,
    output logic       [PoolMacros-1:0][MacroBits-1:0] turbo_pool_rdata_o,
    input  macro_req_t [LandMacros-1:0]                turbo_land_req_i,
    output logic       [LandMacros-1:0][MacroBits-1:0] turbo_land_rdata_o,
    input  qfifo_req_t                                 turbo_qf_req_i,
    output logic       [ QFifoBits-1:0]                turbo_qf_rdata_o
);

  // DECODER CORE PORTS
  logic                               core_job_start;
  logic                               core_bg2;
  logic [      8:0]                   core_z;
  logic [      7:0]                   core_layers;
  logic                               core_order;
  logic                               core_tbl_valid;
  logic                               core_tbl_ready;
  logic [     31:0]                   core_tbl_data;
  logic                               core_tbl_last;
  logic                               core_job_done;
  logic                               core_job_error;
  logic [      2:0]                   core_chunks;
  logic                               core_land_empty;
  logic                               core_land_we;
  logic                               core_land_re;
  logic [      8:0]                   core_land_addr;
  logic [Lanes-1:0][Cfg.LlrWidth-1:0] core_land_wdata;
  logic [Lanes-1:0][Cfg.LlrWidth-1:0] core_land_rdata;
  logic                               core_land_commit;
  logic                               core_land_four;
  logic                               core_cb_start;
  logic [      6:0]                   core_cb_landed;
  logic [      1:0]                   core_cb_offset;
  logic [      4:0]                   core_cb_maxit;
  logic                               core_cb_stop_syn;
  logic                               core_cb_stop_crc;
  logic                               core_cb_flush;
  logic                               core_cb_busy;
  logic                               core_cb_done;
  logic [      4:0]                   core_cb_iterations;
  logic [     15:0]                   core_cb_weight;
  logic [     31:0]                   core_cb_decode_cycles;
  logic [     31:0]                   core_cb_hazard_stalls;
  logic [     31:0]                   core_cb_bank_stalls;
  logic                               core_crc_req;
  logic                               core_crc_done;
  logic                               core_crc_pass;
  logic                               core_out_ready;
  logic                               core_out_req;
  logic [      6:0]                   core_out_col;
  logic [      1:0]                   core_out_chunk;
  logic                               core_out_valid;
  logic [Lanes-1:0]                   core_out_hard;
  logic                               unused_job_busy;
  logic [      6:0]                   unused_lanes;
  logic [     31:0]                   unused_edge_cycles;

  // CODE-BLOCK CONTROL
  abj_cb_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .start_valid_i          (start_valid_i),
      .start_ready_o          (start_ready_o),
      .start_i                (start_i),
      .result_valid_o         (result_valid_o),
      .result_o               (result_o),
      .job_kill_i             (job_kill_i),
      .table_addr_i           (table_addr_i),
      .table_req_valid_o      (table_req_valid_o),
      .table_req_ready_i      (table_req_ready_i),
      .table_req_o            (table_req_o),
      .table_valid_i          (table_valid_i),
      .table_ready_o          (table_ready_o),
      .table_i                (table_i),
      .llr_req_valid_o        (llr_req_valid_o),
      .llr_req_ready_i        (llr_req_ready_i),
      .llr_req_o              (llr_req_o),
      .llr_valid_i            (llr_valid_i),
      .llr_ready_o            (llr_ready_o),
      .llr_i                  (llr_i),
      .out_req_valid_o        (out_req_valid_o),
      .out_req_ready_i        (out_req_ready_i),
      .out_req_o              (out_req_o),
      .out_valid_o            (out_valid_o),
      .out_ready_i            (out_ready_i),
      .out_o                  (out_o),
      .out_rsp_valid_i        (out_rsp_valid_i),
      .out_rsp_ready_o        (out_rsp_ready_o),
      .out_rsp_i              (out_rsp_i),
      .result_req_valid_o     (result_req_valid_o),
      .result_req_ready_i     (result_req_ready_i),
      .result_req_o           (result_req_o),
      .result_wr_valid_o      (result_wr_valid_o),
      .result_wr_ready_i      (result_wr_ready_i),
      .result_wr_o            (result_wr_o),
      .result_rsp_valid_i     (result_rsp_valid_i),
      .result_rsp_ready_o     (result_rsp_ready_o),
      .result_rsp_i           (result_rsp_i),
      .harq_rd_req_valid_o    (harq_rd_req_valid_o),
      .harq_rd_req_ready_i    (harq_rd_req_ready_i),
      .harq_rd_req_o          (harq_rd_req_o),
      .harq_rd_valid_i        (harq_rd_valid_i),
      .harq_rd_ready_o        (harq_rd_ready_o),
      .harq_rd_i              (harq_rd_i),
      .harq_wr_req_valid_o    (harq_wr_req_valid_o),
      .harq_wr_req_ready_i    (harq_wr_req_ready_i),
      .harq_wr_req_o          (harq_wr_req_o),
      .harq_wr_valid_o        (harq_wr_valid_o),
      .harq_wr_ready_i        (harq_wr_ready_i),
      .harq_wr_o              (harq_wr_o),
      .harq_wr_rsp_valid_i    (harq_wr_rsp_valid_i),
      .harq_wr_rsp_ready_o    (harq_wr_rsp_ready_o),
      .harq_wr_rsp_i          (harq_wr_rsp_i),
      .loader_wait_clear_i    (loader_wait_clear_i),
      .loader_wait_o          (loader_wait_o),
      .core_job_start_o       (core_job_start),
      .core_bg2_o             (core_bg2),
      .core_z_o               (core_z),
      .core_layers_o          (core_layers),
      .core_order_o           (core_order),
      .core_tbl_valid_o       (core_tbl_valid),
      .core_tbl_ready_i       (core_tbl_ready),
      .core_tbl_data_o        (core_tbl_data),
      .core_tbl_last_o        (core_tbl_last),
      .core_job_done_i        (core_job_done),
      .core_job_error_i       (core_job_error),
      .core_chunks_i          (core_chunks),
      .core_land_empty_i      (core_land_empty),
      .core_land_we_o         (core_land_we),
      .core_land_addr_o       (core_land_addr),
      .core_land_wdata_o      (core_land_wdata),
      .core_land_commit_o     (core_land_commit),
      .core_land_re_o         (core_land_re),
      .core_land_rdata_i      (core_land_rdata),
      .core_land_four_o       (core_land_four),
      .core_cb_start_o        (core_cb_start),
      .core_cb_landed_o       (core_cb_landed),
      .core_cb_offset_o       (core_cb_offset),
      .core_cb_maxit_o        (core_cb_maxit),
      .core_cb_stop_syn_o     (core_cb_stop_syn),
      .core_cb_stop_crc_o     (core_cb_stop_crc),
      .core_cb_flush_o        (core_cb_flush),
      .core_cb_busy_i         (core_cb_busy),
      .core_cb_done_i         (core_cb_done),
      .core_cb_iterations_i   (core_cb_iterations),
      .core_cb_weight_i       (core_cb_weight),
      .core_cb_decode_cycles_i(core_cb_decode_cycles),
      .core_cb_hazard_stalls_i(core_cb_hazard_stalls),
      .core_cb_bank_stalls_i  (core_cb_bank_stalls),
      .core_crc_req_i         (core_crc_req),
      .core_crc_done_o        (core_crc_done),
      .core_crc_pass_o        (core_crc_pass),
      .core_out_ready_i       (core_out_ready),
      .core_out_req_o         (core_out_req),
      .core_out_col_o         (core_out_col),
      .core_out_chunk_o       (core_out_chunk),
      .core_out_valid_i       (core_out_valid),
      .core_out_hard_i        (core_out_hard)
  );

  // DECODER CORE
  abj_ldpc_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_start_i       (core_job_start),
      .bg2_i             (core_bg2),
      .z_i               (core_z),
      .layers_i          (core_layers),
      .order_i           (core_order),
      .tbl_valid_i       (core_tbl_valid),
      .tbl_ready_o       (core_tbl_ready),
      .tbl_data_i        (core_tbl_data),
      .tbl_last_i        (core_tbl_last),
      .job_busy_o        (unused_job_busy),
      .job_done_o        (core_job_done),
      .job_error_o       (core_job_error),
      .chunks_o          (core_chunks),
      .lanes_o           (unused_lanes),
      .land_empty_o      (core_land_empty),
      .land_we_i         (core_land_we),
      .land_addr_i       (core_land_addr),
      .land_wdata_i      (core_land_wdata),
      .land_commit_i     (core_land_commit),
      .land_re_i         (core_land_re),
      .land_raddr_i      (core_land_addr),
      .land_rdata_o      (core_land_rdata),
      .land_four_i       (core_land_four),
      .cb_start_i        (core_cb_start),
      .cb_landed_i       (core_cb_landed),
      .cb_offset_i       (core_cb_offset),
      .cb_maxit_i        (core_cb_maxit),
      .cb_stop_syn_i     (core_cb_stop_syn),
      .cb_stop_crc_i     (core_cb_stop_crc),
      .cb_flush_i        (core_cb_flush),
      .cb_busy_o         (core_cb_busy),
      .cb_done_o         (core_cb_done),
      .cb_iterations_o   (core_cb_iterations),
      .cb_weight_o       (core_cb_weight),
      .cb_decode_cycles_o(core_cb_decode_cycles),
      .cb_edge_cycles_o  (unused_edge_cycles),
      .cb_hazard_stalls_o(core_cb_hazard_stalls),
      .cb_bank_stalls_o  (core_cb_bank_stalls),
      .crc_req_o         (core_crc_req),
      .crc_done_i        (core_crc_done),
      .crc_pass_i        (core_crc_pass),
      .out_ready_o       (core_out_ready),
      .out_valid_i       (core_out_req),
      .out_col_i         (core_out_col),
      .out_chunk_i       (core_out_chunk),
      .out_valid_o       (core_out_valid),
      .out_hard_o        (core_out_hard),
      .turbo_sel_i       (turbo_sel_i),
      .turbo_pool_req_i  (turbo_pool_req_i),
      .turbo_pool_rdata_o(turbo_pool_rdata_o),
      .turbo_land_req_i  (turbo_land_req_i),
      .turbo_land_rdata_o(turbo_land_rdata_o),
      .turbo_qf_req_i    (turbo_qf_req_i),
      .turbo_qf_rdata_o  (turbo_qf_rdata_o)
  );

endmodule
