// Code-block control of the LDPC path, from channel LLRs in memory to decoded bytes and results.
module abj_cb_ctrl
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg     = AbjDefaultCfg,
    localparam int unsigned Slots   = Cfg.JobSlots,
    localparam int unsigned Lanes   = Cfg.Lanes,
    localparam int unsigned PosBits = 22
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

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

    // CORE JOB AND EDGE LIST
    output logic        core_job_start_o,
    output logic        core_bg2_o,
    output logic [ 8:0] core_z_o,
    output logic [ 7:0] core_layers_o,
    output logic        core_order_o,
    output logic        core_tbl_valid_o,
    input  logic        core_tbl_ready_i,
    output logic [31:0] core_tbl_data_o,
    output logic        core_tbl_last_o,
    input  logic        core_job_done_i,
    input  logic        core_job_error_i,
    input  logic [ 2:0] core_chunks_i,

    // CORE LANDING BUFFER
    input  logic                               core_land_empty_i,
    output logic                               core_land_we_o,
    output logic                               core_land_re_o,
    output logic [      8:0]                   core_land_addr_o,
    output logic [Lanes-1:0][Cfg.LlrWidth-1:0] core_land_wdata_o,
    input  logic [Lanes-1:0][Cfg.LlrWidth-1:0] core_land_rdata_i,
    output logic                               core_land_commit_o,
    output logic                               core_land_four_o,

    // CORE CODE BLOCK
    output logic        core_cb_start_o,
    output logic [ 6:0] core_cb_landed_o,
    output logic [ 1:0] core_cb_offset_o,
    output logic [ 4:0] core_cb_maxit_o,
    output logic        core_cb_stop_syn_o,
    output logic        core_cb_stop_crc_o,
    output logic        core_cb_flush_o,
    input  logic        core_cb_busy_i,
    input  logic        core_cb_done_i,
    input  logic [ 4:0] core_cb_iterations_i,
    input  logic [15:0] core_cb_weight_i,
    input  logic [31:0] core_cb_decode_cycles_i,
    input  logic [31:0] core_cb_hazard_stalls_i,
    input  logic [31:0] core_cb_bank_stalls_i,
    input  logic        core_crc_req_i,
    output logic        core_crc_done_o,
    output logic        core_crc_pass_o,

    // CORE OUTPUT PORT
    input  logic             core_out_ready_i,
    output logic             core_out_req_o,
    output logic [      6:0] core_out_col_o,
    output logic [      1:0] core_out_chunk_o,
    input  logic             core_out_valid_i,
    input  logic [Lanes-1:0] core_out_hard_i
);

  // JOB HAND-OFF
  // The loader takes a job as soon as it is free, and the decoder side gets the
  // same job through a queue, so the loader can run one job ahead.
  logic load_job_ready;
  logic seq_job_valid;
  logic seq_job_ready;
  job_t seq_job;
  logic job_queue_full;
  logic job_queue_empty;
  logic start_fire;

  assign start_ready_o = load_job_ready && !job_queue_full;
  assign start_fire = start_valid_i && start_ready_o;
  assign seq_job_valid = !job_queue_empty;

  abj_fifo #(
      .data_t(job_t),
      .Depth (2)
  ) u_jobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (start_fire),
      .data_i (start_i),
      .pop_i  (seq_job_valid && seq_job_ready),
      .data_o (seq_job),
      .empty_o(job_queue_empty),
      .full_o (job_queue_full)
  );

  // JOB ERRORS
  // The first SLVERR or DECERR of a job is kept per slot and stops both sides.
  logic    [Slots-1:0][1:0] err_q;
  job_id_t                  load_job;
  job_id_t                  seq_job_id;
  logic                     load_err_valid;
  logic    [      1:0]      load_err_resp;
  logic                     llr_err_valid;
  logic    [      1:0]      llr_err_resp;
  logic                     seq_err_valid;
  logic    [      1:0]      seq_err_resp;
  logic                     pack_err_valid;
  logic    [      1:0]      pack_err_resp;
  logic                     res_err_valid;
  logic    [      1:0]      res_err_resp;
  logic                     load_stop;
  logic                     harq_rd_err_valid;
  logic    [      1:0]      harq_rd_err_resp;
  logic                     harq_wr_err_valid;
  job_id_t                  harq_wr_err_job;
  logic    [      1:0]      harq_wr_err_resp;

  assign load_stop = job_kill_i[load_job] || err_q[load_job] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (start_fire && 32'(start_i.id) == s) begin
          err_q[s] <= '0;
        end else if (err_q[s] == '0) begin
          if (32'(load_job) == s && load_err_valid) begin
            err_q[s] <= load_err_resp;
          end else if (32'(load_job) == s && llr_err_valid) begin
            err_q[s] <= llr_err_resp;
          end else if (32'(load_job) == s && harq_rd_err_valid) begin
            err_q[s] <= harq_rd_err_resp;
          end else if (32'(harq_wr_err_job) == s && harq_wr_err_valid) begin
            err_q[s] <= harq_wr_err_resp;
          end else if (32'(seq_job_id) == s && seq_err_valid) begin
            err_q[s] <= seq_err_resp;
          end else if (32'(seq_job_id) == s && pack_err_valid) begin
            err_q[s] <= pack_err_resp;
          end else if (32'(seq_job_id) == s && res_err_valid) begin
            err_q[s] <= res_err_resp;
          end
        end
      end
    end
  end

  // TABLE CLIENT SHARING
  logic     [1:0] share_req_valid;
  logic     [1:0] share_req_ready;
  dma_req_t [1:0] share_req;
  logic     [1:0] share_valid;
  logic     [1:0] share_ready;
  dma_rd_t  [1:0] share_rd;

  abj_dma_rd_share #(
      .Depth(4)
  ) u_table_share (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (share_req_valid),
      .req_ready_o       (share_req_ready),
      .req_i             (share_req),
      .rd_valid_o        (share_valid),
      .rd_ready_i        (share_ready),
      .rd_o              (share_rd),
      .client_req_valid_o(table_req_valid_o),
      .client_req_ready_i(table_req_ready_i),
      .client_req_o      (table_req_o),
      .client_valid_i    (table_valid_i),
      .client_ready_o    (table_ready_o),
      .client_i          (table_i)
  );

  // LOADER SIDE
  logic                     verdict_valid;
  job_id_t                  verdict_job;
  logic                     verdict_ok;
  logic    [Slots-1:0]      harq_open;
  logic    [Slots-1:0][7:0] harq_blocks;
  logic                     rec_push;
  logic                     rec_full;
  logic                     rec_end;
  logic                     rec_skip;
  logic    [      6:0]      rec_landed;
  logic                     load_busy;

  abj_cb_land #(
      .Cfg(Cfg)
  ) u_land (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_valid_i        (start_fire),
      .job_ready_o        (load_job_ready),
      .job_i              (start_i),
      .busy_o             (load_busy),
      .job_o              (load_job),
      .stop_i             (load_stop),
      .verdict_valid_i    (verdict_valid),
      .verdict_job_i      (verdict_job),
      .verdict_ok_i       (verdict_ok),
      .tbl_req_valid_o    (share_req_valid[1]),
      .tbl_req_ready_i    (share_req_ready[1]),
      .tbl_req_o          (share_req[1]),
      .tbl_valid_i        (share_valid[1]),
      .tbl_ready_o        (share_ready[1]),
      .tbl_i              (share_rd[1]),
      .load_err_valid_o   (load_err_valid),
      .load_err_resp_o    (load_err_resp),
      .llr_err_valid_o    (llr_err_valid),
      .llr_err_resp_o     (llr_err_resp),
      .harq_rd_err_valid_o(harq_rd_err_valid),
      .harq_rd_err_resp_o (harq_rd_err_resp),
      .harq_wr_err_valid_o(harq_wr_err_valid),
      .harq_wr_err_job_o  (harq_wr_err_job),
      .harq_wr_err_resp_o (harq_wr_err_resp),
      .harq_open_o        (harq_open),
      .harq_blocks_o      (harq_blocks),
      .llr_req_valid_o    (llr_req_valid_o),
      .llr_req_ready_i    (llr_req_ready_i),
      .llr_req_o          (llr_req_o),
      .llr_valid_i        (llr_valid_i),
      .llr_ready_o        (llr_ready_o),
      .llr_i              (llr_i),
      .harq_rd_req_valid_o(harq_rd_req_valid_o),
      .harq_rd_req_ready_i(harq_rd_req_ready_i),
      .harq_rd_req_o      (harq_rd_req_o),
      .harq_rd_valid_i    (harq_rd_valid_i),
      .harq_rd_ready_o    (harq_rd_ready_o),
      .harq_rd_i          (harq_rd_i),
      .harq_wr_req_valid_o(harq_wr_req_valid_o),
      .harq_wr_req_ready_i(harq_wr_req_ready_i),
      .harq_wr_req_o      (harq_wr_req_o),
      .harq_wr_valid_o    (harq_wr_valid_o),
      .harq_wr_ready_i    (harq_wr_ready_i),
      .harq_wr_o          (harq_wr_o),
      .harq_wr_rsp_valid_i(harq_wr_rsp_valid_i),
      .harq_wr_rsp_ready_o(harq_wr_rsp_ready_o),
      .harq_wr_rsp_i      (harq_wr_rsp_i),
      .land_empty_i       (core_land_empty_i),
      .land_we_o          (core_land_we_o),
      .land_re_o          (core_land_re_o),
      .land_addr_o        (core_land_addr_o),
      .land_wdata_o       (core_land_wdata_o),
      .land_rdata_i       (core_land_rdata_i),
      .land_commit_o      (core_land_commit_o),
      .land_four_o        (core_land_four_o),
      .rec_valid_o        (rec_push),
      .rec_ready_i        (!rec_full),
      .rec_end_o          (rec_end),
      .rec_skip_o         (rec_skip),
      .rec_landed_o       (rec_landed)
  );

  // CODE-BLOCK RECORDS
  typedef struct packed {
    logic       last;
    logic       skip;
    logic [6:0] landed;
  } record_t;

  record_t rec_head;
  logic    rec_empty;
  logic    rec_pop;

  abj_fifo #(
      .data_t(record_t),
      .Depth (4)
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rec_push && !rec_full),
      .data_i ('{last: rec_end, skip: rec_skip, landed: rec_landed}),
      .pop_i  (rec_pop),
      .data_o (rec_head),
      .empty_o(rec_empty),
      .full_o (rec_full)
  );

  // OUTPUT PASS
  logic        op_start;
  logic        op_write;
  logic [ 8:0] op_z;
  logic [ 2:0] op_chunks;
  logic [13:0] op_kprime;
  logic [13:0] op_out_bits;
  logic [ 1:0] op_crc_sel;
  logic        op_busy;
  logic        op_done;
  logic        op_crc_ok;
  logic        word_valid;
  logic        word_ready;
  logic [63:0] word;
  logic [ 6:0] word_bits;
  logic        unused_word_last;

  abj_cb_outpass #(
      .Cfg(Cfg)
  ) u_outpass (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (op_start),
      .write_i     (op_write),
      .z_i         (op_z),
      .chunks_i    (op_chunks),
      .kprime_i    (op_kprime),
      .out_bits_i  (op_out_bits),
      .crc_sel_i   (op_crc_sel),
      .busy_o      (op_busy),
      .done_o      (op_done),
      .crc_ok_o    (op_crc_ok),
      .core_ready_i(core_out_ready_i),
      .core_valid_o(core_out_req_o),
      .core_col_o  (core_out_col_o),
      .core_chunk_o(core_out_chunk_o),
      .core_valid_i(core_out_valid_i),
      .core_hard_i (core_out_hard_i),
      .word_valid_o(word_valid),
      .word_ready_i(word_ready),
      .word_o      (word),
      .word_bits_o (word_bits),
      .word_last_o (unused_word_last)
  );

  // PACKER
  logic                    pk_start;
  axi_addr_t               pk_out_addr;
  logic      [PosBits-1:0] pk_total_bits;
  logic                    pk_crc16;
  logic                    pk_stop;
  logic                    pk_finish;
  logic                    pk_skip_valid;
  logic      [       13:0] pk_skip_bits;
  logic                    pk_idle;
  logic                    pk_tb_valid;
  logic                    pk_tb_ok;

  abj_out_pack #(
      .PosBits(PosBits)
  ) u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (pk_start),
      .job_i       (seq_job_id),
      .out_addr_i  (pk_out_addr),
      .total_bits_i(pk_total_bits),
      .crc16_i     (pk_crc16),
      .stop_i      (pk_stop),
      .finish_i    (pk_finish),
      .idle_o      (pk_idle),
      .tb_valid_o  (pk_tb_valid),
      .tb_ok_o     (pk_tb_ok),
      .word_valid_i(word_valid),
      .word_ready_o(word_ready),
      .word_i      (word),
      .word_bits_i (word_bits),
      .skip_valid_i(pk_skip_valid),
      .skip_bits_i (pk_skip_bits),
      .req_valid_o (out_req_valid_o),
      .req_ready_i (out_req_ready_i),
      .req_o       (out_req_o),
      .wr_valid_o  (out_valid_o),
      .wr_ready_i  (out_ready_i),
      .wr_o        (out_o),
      .rsp_valid_i (out_rsp_valid_i),
      .rsp_ready_o (out_rsp_ready_o),
      .rsp_i       (out_rsp_i),
      .err_valid_o (pack_err_valid),
      .err_resp_o  (pack_err_resp)
  );

  // DECODER SIDE
  logic seq_busy;
  logic rec_ready;
  logic rec_wait;

  assign rec_pop = !rec_empty && rec_ready;

  abj_cb_seq #(
      .PosBits(PosBits)
  ) u_seq (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .job_valid_i            (seq_job_valid),
      .job_ready_o            (seq_job_ready),
      .job_i                  (seq_job),
      .table_addr_i           (table_addr_i),
      .job_o                  (seq_job_id),
      .busy_o                 (seq_busy),
      .kill_i                 (job_kill_i[seq_job_id]),
      .err_resp_i             (err_q[seq_job_id]),
      .harq_open_i            (harq_open[seq_job_id]),
      .harq_blocks_i          (harq_blocks[seq_job_id]),
      .result_valid_o         (result_valid_o),
      .result_o               (result_o),
      .verdict_valid_o        (verdict_valid),
      .verdict_job_o          (verdict_job),
      .verdict_ok_o           (verdict_ok),
      .tbl_req_valid_o        (share_req_valid[0]),
      .tbl_req_ready_i        (share_req_ready[0]),
      .tbl_req_o              (share_req[0]),
      .tbl_valid_i            (share_valid[0]),
      .tbl_ready_o            (share_ready[0]),
      .tbl_i                  (share_rd[0]),
      .err_valid_o            (seq_err_valid),
      .err_resp_o             (seq_err_resp),
      .core_job_start_o       (core_job_start_o),
      .core_bg2_o             (core_bg2_o),
      .core_z_o               (core_z_o),
      .core_layers_o          (core_layers_o),
      .core_order_o           (core_order_o),
      .core_tbl_valid_o       (core_tbl_valid_o),
      .core_tbl_ready_i       (core_tbl_ready_i),
      .core_tbl_data_o        (core_tbl_data_o),
      .core_tbl_last_o        (core_tbl_last_o),
      .core_job_done_i        (core_job_done_i),
      .core_job_error_i       (core_job_error_i),
      .core_chunks_i          (core_chunks_i),
      .core_cb_start_o        (core_cb_start_o),
      .core_cb_landed_o       (core_cb_landed_o),
      .core_cb_offset_o       (core_cb_offset_o),
      .core_cb_maxit_o        (core_cb_maxit_o),
      .core_cb_stop_syn_o     (core_cb_stop_syn_o),
      .core_cb_stop_crc_o     (core_cb_stop_crc_o),
      .core_cb_flush_o        (core_cb_flush_o),
      .core_cb_busy_i         (core_cb_busy_i),
      .core_cb_done_i         (core_cb_done_i),
      .core_cb_iterations_i   (core_cb_iterations_i),
      .core_cb_weight_i       (core_cb_weight_i),
      .core_cb_decode_cycles_i(core_cb_decode_cycles_i),
      .core_cb_hazard_stalls_i(core_cb_hazard_stalls_i),
      .core_cb_bank_stalls_i  (core_cb_bank_stalls_i),
      .core_crc_req_i         (core_crc_req_i),
      .core_crc_done_o        (core_crc_done_o),
      .core_crc_pass_o        (core_crc_pass_o),
      .rec_valid_i            (!rec_empty),
      .rec_ready_o            (rec_ready),
      .rec_wait_o             (rec_wait),
      .rec_end_i              (rec_head.last),
      .rec_skip_i             (rec_head.skip),
      .rec_landed_i           (rec_head.landed),
      .op_start_o             (op_start),
      .op_write_o             (op_write),
      .op_z_o                 (op_z),
      .op_chunks_o            (op_chunks),
      .op_kprime_o            (op_kprime),
      .op_out_bits_o          (op_out_bits),
      .op_crc_sel_o           (op_crc_sel),
      .op_busy_i              (op_busy),
      .op_done_i              (op_done),
      .op_crc_ok_i            (op_crc_ok),
      .pk_start_o             (pk_start),
      .pk_out_addr_o          (pk_out_addr),
      .pk_total_bits_o        (pk_total_bits),
      .pk_crc16_o             (pk_crc16),
      .pk_stop_o              (pk_stop),
      .pk_finish_o            (pk_finish),
      .pk_skip_valid_o        (pk_skip_valid),
      .pk_skip_bits_o         (pk_skip_bits),
      .pk_ready_i             (word_ready),
      .pk_idle_i              (pk_idle),
      .pk_tb_valid_i          (pk_tb_valid),
      .pk_tb_ok_i             (pk_tb_ok),
      .res_req_valid_o        (result_req_valid_o),
      .res_req_ready_i        (result_req_ready_i),
      .res_req_o              (result_req_o),
      .res_valid_o            (result_wr_valid_o),
      .res_ready_i            (result_wr_ready_i),
      .res_o                  (result_wr_o),
      .res_rsp_valid_i        (result_rsp_valid_i),
      .res_rsp_ready_o        (result_rsp_ready_o),
      .res_rsp_i              (result_rsp_i),
      .res_err_valid_o        (res_err_valid),
      .res_err_resp_o         (res_err_resp)
  );

  // LOADER WAIT COUNT
  logic [31:0] loader_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loader_wait_q <= '0;
    end else if (loader_wait_clear_i) begin
      loader_wait_q <= '0;
    end else if (rec_wait && loader_wait_q != '1) begin
      loader_wait_q <= loader_wait_q + 32'd1;
    end
  end

  assign loader_wait_o = loader_wait_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  start_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i && !start_ready_o |=> $stable(
      start_i
  ) || !start_valid_i)
  else $error("abj_cb_ctrl: job changed while waiting");

  result_for_open_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> $past(seq_busy))
  else $error("abj_cb_ctrl: job result while the decoder side is idle");

  wait_has_loader_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_wait |-> load_busy)
  else $error("abj_cb_ctrl: decoder waits for a code block while the loader is idle");

  loader_job_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_busy |-> !job_queue_empty || seq_busy)
  else $error("abj_cb_ctrl: loader runs a job the decoder side never got");
`endif

endmodule
