// Loader side of an LDPC job: E reads, rate recovery and HARQ combining into the landing buffer.
module abj_cb_land
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg   = AbjDefaultCfg,
    localparam int unsigned Slots = Cfg.JobSlots,
    localparam int unsigned Lanes = Cfg.Lanes
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // JOB
    input  logic    job_valid_i,
    output logic    job_ready_o,
    input  job_t    job_i,
    output logic    busy_o,
    output job_id_t job_o,
    input  logic    stop_i,       // the job of job_o was killed or saw an AXI error

    // ORDER TABLE VERDICT OF THE DECODER SIDE
    input logic    verdict_valid_i,
    input job_id_t verdict_job_i,
    input logic    verdict_ok_i,

    // CODE-BLOCK TABLE READS
    output logic     tbl_req_valid_o,
    input  logic     tbl_req_ready_i,
    output dma_req_t tbl_req_o,
    input  logic     tbl_valid_i,
    output logic     tbl_ready_o,
    input  dma_rd_t  tbl_i,

    // AXI ERRORS AND HARQ WRITE STATE
    output logic                     load_err_valid_o,
    output logic    [      1:0]      load_err_resp_o,
    output logic                     llr_err_valid_o,
    output logic    [      1:0]      llr_err_resp_o,
    output logic                     harq_rd_err_valid_o,
    output logic    [      1:0]      harq_rd_err_resp_o,
    output logic                     harq_wr_err_valid_o,
    output job_id_t                  harq_wr_err_job_o,
    output logic    [      1:0]      harq_wr_err_resp_o,
    output logic    [Slots-1:0]      harq_open_o,
    output logic    [Slots-1:0][7:0] harq_blocks_o,

    // DMA LLR CLIENT
    output logic     llr_req_valid_o,
    input  logic     llr_req_ready_i,
    output dma_req_t llr_req_o,
    input  logic     llr_valid_i,
    output logic     llr_ready_o,
    input  dma_rd_t  llr_i,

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

    // LANDING BUFFER
    input  logic                               land_empty_i,
    output logic                               land_we_o,
    output logic                               land_re_o,
    output logic [      8:0]                   land_addr_o,
    output logic [Lanes-1:0][Cfg.LlrWidth-1:0] land_wdata_o,
    input  logic [Lanes-1:0][Cfg.LlrWidth-1:0] land_rdata_i,
    output logic                               land_commit_o,
    output logic                               land_four_o,

    // CODE-BLOCK RECORDS
    output logic       rec_valid_o,
    input  logic       rec_ready_i,
    output logic       rec_end_o,
    output logic       rec_skip_o,
    output logic [6:0] rec_landed_o
);

  // LOADER
  logic                          rr_valid;
  logic                          rr_ready;
  logic                          rr_bg2;
  logic                   [ 8:0] rr_z;
  logic                   [ 2:0] rr_chunks;
  logic                   [ 7:0] rr_lanes;
  logic                   [ 7:0] rr_active;
  logic                   [13:0] rr_kprime;
  logic                   [15:0] rr_ncb;
  logic                   [23:0] rr_e;
  logic                   [ 3:0] rr_qm;
  logic                   [ 1:0] rr_rv;
  axi_addr_t                     rr_addr;
  logic                          rr_done;
  logic                          rr_abort;
  logic                          harq_valid;
  logic                          harq_ready;
  abj_harq_pkg::harq_cb_t        harq_cb;
  logic                          harq_done;
  logic                          harq_abort;

  abj_cb_load u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (job_valid_i),
      .job_ready_o    (job_ready_o),
      .job_i          (job_i),
      .busy_o         (busy_o),
      .job_o          (job_o),
      .stop_i         (stop_i),
      .verdict_valid_i(verdict_valid_i),
      .verdict_job_i  (verdict_job_i),
      .verdict_ok_i   (verdict_ok_i),
      .tbl_req_valid_o(tbl_req_valid_o),
      .tbl_req_ready_i(tbl_req_ready_i),
      .tbl_req_o      (tbl_req_o),
      .tbl_valid_i    (tbl_valid_i),
      .tbl_ready_o    (tbl_ready_o),
      .tbl_i          (tbl_i),
      .err_valid_o    (load_err_valid_o),
      .err_resp_o     (load_err_resp_o),
      .rr_valid_o     (rr_valid),
      .rr_ready_i     (rr_ready),
      .rr_bg2_o       (rr_bg2),
      .rr_z_o         (rr_z),
      .rr_chunks_o    (rr_chunks),
      .rr_lanes_o     (rr_lanes),
      .rr_active_o    (rr_active),
      .rr_kprime_o    (rr_kprime),
      .rr_ncb_o       (rr_ncb),
      .rr_e_o         (rr_e),
      .rr_qm_o        (rr_qm),
      .rr_rv_o        (rr_rv),
      .rr_addr_o      (rr_addr),
      .rr_done_i      (rr_done),
      .rr_abort_o     (rr_abort),
      .harq_valid_o   (harq_valid),
      .harq_ready_i   (harq_ready),
      .harq_o         (harq_cb),
      .harq_done_i    (harq_done),
      .harq_abort_o   (harq_abort),
      .land_empty_i   (land_empty_i),
      .land_commit_o  (land_commit_o),
      .rec_valid_o    (rec_valid_o),
      .rec_ready_i    (rec_ready_i),
      .rec_end_o      (rec_end_o),
      .rec_skip_o     (rec_skip_o),
      .rec_landed_o   (rec_landed_o)
  );

  // RATE RECOVERY
  logic                               rr_lb_en;
  logic                               rr_lb_we;
  logic [      8:0]                   rr_lb_addr;
  logic [Lanes-1:0][Cfg.LlrWidth-1:0] rr_lb_wdata;
  logic                               lb_en;
  logic                               lb_we;
  logic [      8:0]                   lb_addr;
  logic [Lanes-1:0][Cfg.LlrWidth-1:0] lb_wdata;

  abj_rate_rec #(
      .Cfg(Cfg)
  ) u_rate_rec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cb_valid_i     (rr_valid),
      .cb_ready_o     (rr_ready),
      .cb_bg2_i       (rr_bg2),
      .cb_z_i         (rr_z),
      .cb_chunks_i    (rr_chunks),
      .cb_lanes_i     (rr_lanes),
      .cb_active_i    (rr_active),
      .cb_kprime_i    (rr_kprime),
      .cb_ncb_i       (rr_ncb),
      .cb_e_i         (rr_e),
      .cb_qm_i        (rr_qm),
      .cb_rv_i        (rr_rv),
      .cb_addr_i      (rr_addr),
      .cb_job_i       (job_o),
      .cb_done_o      (rr_done),
      .abort_i        (rr_abort),
      .llr_req_valid_o(llr_req_valid_o),
      .llr_req_ready_i(llr_req_ready_i),
      .llr_req_o      (llr_req_o),
      .llr_valid_i    (llr_valid_i),
      .llr_ready_o    (llr_ready_o),
      .llr_i          (llr_i),
      .lb_en_o        (rr_lb_en),
      .lb_we_o        (rr_lb_we),
      .lb_addr_o      (rr_lb_addr),
      .lb_wdata_o     (rr_lb_wdata),
      .lb_rdata_i     (land_rdata_i)
  );

  // HARQ COMBINER
  // It reads and writes the landing rows only after rate recovery is done with the block, so
  // the two never drive the row port in the same cycle.
  logic                               harq_lb_en;
  logic                               harq_lb_we;
  logic [      8:0]                   harq_lb_addr;
  logic [Lanes-1:0][Cfg.LlrWidth-1:0] harq_lb_wdata;

  // Rate recovery also finishes the blocks of jobs without HARQ, which the combiner never holds.
  logic                               harq_land_done;

  assign harq_land_done = rr_done && harq_cb.mode != HarqOff;

  abj_harq #(
      .Cfg(Cfg)
  ) u_harq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cb_valid_i    (harq_valid),
      .cb_ready_o    (harq_ready),
      .cb_i          (harq_cb),
      .land_done_i   (harq_land_done),
      .cb_done_o     (harq_done),
      .abort_i       (harq_abort),
      .job_clear_i   (job_valid_i),
      .job_clear_id_i(job_i.id),
      .wr_open_o     (harq_open_o),
      .blocks_ok_o   (harq_blocks_o),
      .rd_err_valid_o(harq_rd_err_valid_o),
      .rd_err_resp_o (harq_rd_err_resp_o),
      .wr_err_valid_o(harq_wr_err_valid_o),
      .wr_err_job_o  (harq_wr_err_job_o),
      .wr_err_resp_o (harq_wr_err_resp_o),
      .rd_req_valid_o(harq_rd_req_valid_o),
      .rd_req_ready_i(harq_rd_req_ready_i),
      .rd_req_o      (harq_rd_req_o),
      .rd_valid_i    (harq_rd_valid_i),
      .rd_ready_o    (harq_rd_ready_o),
      .rd_i          (harq_rd_i),
      .wr_req_valid_o(harq_wr_req_valid_o),
      .wr_req_ready_i(harq_wr_req_ready_i),
      .wr_req_o      (harq_wr_req_o),
      .wr_valid_o    (harq_wr_valid_o),
      .wr_ready_i    (harq_wr_ready_i),
      .wr_o          (harq_wr_o),
      .wr_rsp_valid_i(harq_wr_rsp_valid_i),
      .wr_rsp_ready_o(harq_wr_rsp_ready_o),
      .wr_rsp_i      (harq_wr_rsp_i),
      .lb_en_o       (harq_lb_en),
      .lb_we_o       (harq_lb_we),
      .lb_addr_o     (harq_lb_addr),
      .lb_wdata_o    (harq_lb_wdata),
      .lb_rdata_i    (land_rdata_i)
  );

  assign lb_en    = rr_lb_en || harq_lb_en;
  assign lb_we    = harq_lb_en ? harq_lb_we : rr_lb_we;
  assign lb_addr  = harq_lb_en ? harq_lb_addr : rr_lb_addr;
  assign lb_wdata = harq_lb_en ? harq_lb_wdata : rr_lb_wdata;

  assign land_we_o    = lb_en && lb_we;
  assign land_re_o    = lb_en && !lb_we;
  assign land_addr_o  = lb_addr;
  assign land_wdata_o = lb_wdata;
  assign land_four_o  = rr_chunks == 3'd4;

  assign llr_err_valid_o = llr_valid_i && llr_ready_o && !llr_i.killed && llr_i.resp[1];
  assign llr_err_resp_o  = llr_i.resp;

`ifndef SYNTHESIS
  // ASSERTIONS
  landing_port_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rr_lb_en && harq_lb_en))
  else $error("abj_cb_land: rate recovery and the combiner drive the landing rows together");
`endif

endmodule
