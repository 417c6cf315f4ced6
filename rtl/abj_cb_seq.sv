// Decoder side of an LDPC job: edge-list intake, code-block decodes, output passes and results.
module abj_cb_seq
  import abj_pkg::*;
#(
    parameter int unsigned PosBits = 22
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // JOB
    input  logic              job_valid_i,
    output logic              job_ready_o,
    // Only the descriptor and the slot of a job are read.
    // verilator lint_off UNUSEDSIGNAL
    input  job_t              job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  axi_addr_t   [1:0] table_addr_i,
    output job_id_t           job_o,
    output logic              busy_o,
    input  logic              kill_i,          // the job of job_o is killed
    input  logic        [1:0] err_resp_i,      // first AXI error of the job of job_o
    input  logic              harq_open_i,     // HARQ writes of the job of job_o await a response
    input  logic        [7:0] harq_blocks_i,   // its blocks whose HARQ writes all returned OKAY
    output logic              result_valid_o,
    output job_result_t       result_o,

    // ORDER TABLE VERDICT FOR THE LOADER
    output logic    verdict_valid_o,
    output job_id_t verdict_job_o,
    output logic    verdict_ok_o,

    // EDGE LIST AND ORDER TABLE READS
    output logic           tbl_req_valid_o,
    input  logic           tbl_req_ready_i,
    output dma_req_t       tbl_req_o,
    input  logic           tbl_valid_i,
    output logic           tbl_ready_o,
    input  dma_rd_t        tbl_i,
    output logic           err_valid_o,
    output logic     [1:0] err_resp_o,

    // DECODER JOB SETUP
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

    // DECODER CODE BLOCK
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

    // CODE-BLOCK RECORDS FROM THE LOADER
    input  logic       rec_valid_i,
    output logic       rec_ready_o,
    output logic       rec_wait_o,   // decoder free, next code block not landed yet
    input  logic       rec_end_i,
    input  logic       rec_skip_i,
    input  logic [6:0] rec_landed_i,

    // OUTPUT PASS
    output logic        op_start_o,
    output logic        op_write_o,
    output logic [ 8:0] op_z_o,
    output logic [ 2:0] op_chunks_o,
    output logic [13:0] op_kprime_o,
    output logic [13:0] op_out_bits_o,
    output logic [ 1:0] op_crc_sel_o,
    input  logic        op_busy_i,
    input  logic        op_done_i,
    input  logic        op_crc_ok_i,

    // PACKER
    output logic                    pk_start_o,
    output axi_addr_t               pk_out_addr_o,
    output logic      [PosBits-1:0] pk_total_bits_o,
    output logic                    pk_crc16_o,
    output logic                    pk_stop_o,
    output logic                    pk_finish_o,
    output logic                    pk_skip_valid_o,
    output logic      [       13:0] pk_skip_bits_o,
    input  logic                    pk_ready_i,
    input  logic                    pk_idle_i,
    input  logic                    pk_tb_valid_i,
    input  logic                    pk_tb_ok_i,

    // CODE-BLOCK RESULT WRITES
    output logic              res_req_valid_o,
    input  logic              res_req_ready_i,
    output dma_req_t          res_req_o,
    output logic              res_valid_o,
    input  logic              res_ready_i,
    output dma_wr_t           res_o,
    input  logic              res_rsp_valid_i,
    output logic              res_rsp_ready_o,
    input  dma_wr_rsp_t       res_rsp_i,
    output logic              res_err_valid_o,
    output logic        [1:0] res_err_resp_o
);

  localparam int unsigned CountBits = 9;
  localparam int unsigned OpenBits = 4;
  localparam logic [1:0] CrcSel24A = 2'd0;
  localparam logic [1:0] CrcSel24B = 2'd1;
  localparam logic [1:0] CrcSel16 = 2'd2;

  typedef enum logic [3:0] {
    SqIdle,
    SqSetup,
    SqCoreWait,
    SqCount,
    SqOrder,
    SqEdges,
    SqIntake,
    SqRecord,
    SqDecode,
    SqFinal,
    SqResult,
    SqFinish,
    SqDrain
  } state_e;

  state_e     state_q;
  // The HARQ addresses, Ncb, Qm and rv belong to the loader.
  // verilator lint_off UNUSEDSIGNAL
  ldpc_desc_t desc;
  // verilator lint_on UNUSEDSIGNAL
  logic       stop;

  assign desc = ldpc_desc_t'(job_i.desc);

  // JOB FIELDS
  job_id_t                 job_q;
  logic                    bg2_q;
  logic      [        8:0] z_q;
  logic      [       13:0] kprime_q;
  logic      [        7:0] num_cb_q;
  logic                    harq_on_q;
  logic      [        7:0] layers_q;
  logic      [        1:0] offset_q;
  logic      [        4:0] maxit_q;
  logic                    stop_syn_q;
  logic                    stop_crc_q;
  logic                    crc16_q;
  axi_addr_t               out_addr_q;
  axi_addr_t               cb_addr_q;
  axi_addr_t               order_addr_q;
  axi_addr_t               edge_addr_q;
  logic      [        2:0] set_q;
  logic      [       13:0] edge_offset_q;  // 32 + 4 * E * i_LS
  axi_addr_t               table_base_q;
  logic      [       13:0] out_bits_q;
  logic      [PosBits-1:0] total_bits_q;

  assign stop   = kill_i || err_resp_i != '0;
  assign job_o  = job_q;
  assign busy_o = state_q != SqIdle;

  // Set index of 38.212 Table 5.3.2-1: Z is a * 2^j and a = 2, 3, 5, ..., 15 maps to 0 to 7.
  function automatic logic [2:0] set_index(input logic [8:0] z);
    logic [8:0] odd;
    odd = z;
    for (int k = 0; k < 8; k++) begin
      if (!odd[0]) odd = odd >> 1;
    end
    return (odd == 9'd1) ? 3'd0 : 3'(odd >> 1);
  endfunction

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      job_q        <= job_i.id;
      bg2_q        <= desc.ctrl.bg2;
      z_q          <= desc.z;
      kprime_q     <= desc.kprime;
      num_cb_q     <= desc.num_cb;
      harq_on_q    <= desc.ctrl.harq != 2'(HarqOff);
      layers_q     <= desc.layers;
      offset_q     <= desc.ctrl.offset;
      maxit_q      <= desc.ctrl.maxit;
      stop_syn_q   <= desc.ctrl.stop_syn;
      stop_crc_q   <= desc.ctrl.stop_crc;
      crc16_q      <= desc.ctrl.tb_crc16;
      out_addr_q   <= desc.out_addr[AxiAddrBits-1:0];
      cb_addr_q    <= desc.cb_addr[AxiAddrBits-1:0];
      order_addr_q <= desc.order_addr[AxiAddrBits-1:0];
      out_bits_q   <= (desc.num_cb > 8'd1) ? desc.kprime - 14'd24 : desc.kprime;
      set_q        <= set_index(desc.z);
    end

    // The edge array address takes two steps, the offset in the setup cycle and the sum while
    // the decoder side waits for the core, which lasts at least one cycle.
    if (state_q == SqSetup) begin
      edge_offset_q <= 14'd32 + 14'(set_q) * (bg2_q ? 14'(4 * Bg2Edges) : 14'(4 * Bg1Edges));
      table_base_q  <= table_addr_i[bg2_q];
      total_bits_q  <= PosBits'(num_cb_q) * PosBits'(out_bits_q);
    end
    if (state_q == SqCoreWait) begin
      edge_addr_q <= table_base_q + axi_addr_t'(edge_offset_q);
    end
  end

  // TABLE READS
  // A job with an order table reads its edge array twice, first to count the entries of its
  // rows, then for the intake, with the order table in between.
  logic [          8:0] edges_total;
  logic [          5:0] rows;
  logic                 table_load;
  logic [CountBits-1:0] table_words;
  logic                 table_done;
  logic                 table_open;
  logic [CountBits-1:0] table_counted;

  assign edges_total = bg2_q ? 9'(Bg2Edges) : 9'(Bg1Edges);
  assign rows = (layers_q == '0) ? (bg2_q ? 6'(Bg2Rows) : 6'(Bg1Rows)) : 6'(layers_q);
  assign table_load = (state_q == SqCoreWait && !core_cb_busy_i && !op_busy_i) ||
      (state_q inside {SqCount, SqOrder} && table_done);
  assign table_words = (state_q == SqCount) ? table_counted : CountBits'(edges_total);

  abj_cb_table #(
      .CountBits(CountBits)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (table_load),
      .load_words_i   (table_words),
      .load_unit16_i  (state_q == SqCount),
      .run_i          (state_q inside {SqCount, SqOrder, SqEdges}),
      .count_i        (state_q == SqCount),
      .rows_i         (rows),
      .addr_i         ((state_q == SqOrder) ? order_addr_q : edge_addr_q),
      .job_i          (job_q),
      .stop_i         (stop),
      .done_o         (table_done),
      .open_o         (table_open),
      .counted_o      (table_counted),
      .tbl_req_valid_o(tbl_req_valid_o),
      .tbl_req_ready_i(tbl_req_ready_i),
      .tbl_req_o      (tbl_req_o),
      .tbl_valid_i    (tbl_valid_i),
      .tbl_ready_o    (tbl_ready_o),
      .tbl_i          (tbl_i),
      .err_valid_o    (err_valid_o),
      .err_resp_o     (err_resp_o),
      .core_valid_o   (core_tbl_valid_o),
      .core_ready_i   (core_tbl_ready_i),
      .core_data_o    (core_tbl_data_o),
      .core_last_o    (core_tbl_last_o)
  );

  // DECODER SETUP
  assign core_bg2_o = bg2_q;
  assign core_z_o = z_q;
  assign core_layers_o = layers_q;
  assign core_order_o = order_addr_q != '0;

  // CODE BLOCK STATE
  logic [ 7:0] cb_q;
  logic        flush_q;  // block released without a decode
  logic        crc_wait_q;  // output pass for the CRC stop in progress
  logic        final_q;  // final output pass in progress
  logic        ok_q;  // intake passed
  logic        desc_error_q;
  logic        all_done_q;
  logic        all_crc_q;
  logic [ 4:0] iterations_q;
  logic [15:0] weight_q;
  logic [31:0] cycles_q;
  logic [31:0] hazard_q;
  logic [31:0] bank_q;
  logic        crc_ok_q;
  logic        skip_q;  // result of a code block that is not decoded
  logic [ 4:0] cb_maxit_q;
  logic        cb_stop_syn_q;
  logic        cb_stop_crc_q;

  assign verdict_valid_o = state_q inside {SqRecord, SqDecode, SqFinal, SqResult, SqFinish, SqDrain};
  assign verdict_job_o = job_q;
  assign verdict_ok_o = ok_q;

  assign rec_ready_o = state_q == SqRecord && !op_busy_i && !core_cb_busy_i &&
      (!rec_skip_i || pk_ready_i);

  assign rec_wait_o = state_q == SqRecord && !op_busy_i && !core_cb_busy_i && !rec_valid_i;

  logic rec_take;
  logic rec_decode;

  assign rec_take = rec_valid_i && rec_ready_o;
  assign rec_decode = rec_take && !rec_end_i && !rec_skip_i;

  assign core_cb_start_o = rec_decode;
  assign core_cb_landed_o = rec_landed_i;
  assign core_cb_offset_o = offset_q;

  logic [4:0] cb_maxit;
  logic       cb_stop_syn;
  logic       cb_stop_crc;

  assign cb_maxit = (stop || !ok_q) ? 5'd1 : maxit_q;
  assign cb_stop_syn = stop_syn_q && !stop && ok_q;
  assign cb_stop_crc = stop_crc_q && !stop && ok_q;

  // The decoder samples these with the start and reads them again during the decode, so they
  // are shown with the start and held afterwards, even when a stop arrives in between.
  assign core_cb_maxit_o = rec_decode ? cb_maxit : cb_maxit_q;
  assign core_cb_stop_syn_o = rec_decode ? cb_stop_syn : cb_stop_syn_q;
  assign core_cb_stop_crc_o = rec_decode ? cb_stop_crc : cb_stop_crc_q;
  assign core_cb_flush_o = stop || !ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_maxit_q    <= 5'd1;
      cb_stop_syn_q <= 1'b0;
      cb_stop_crc_q <= 1'b0;
    end else if (rec_decode) begin
      cb_maxit_q    <= cb_maxit;
      cb_stop_syn_q <= cb_stop_syn;
      cb_stop_crc_q <= cb_stop_crc;
    end
  end

  // CRC STOP AND OUTPUT PASSES
  logic op_crc_start;
  logic op_final_start;

  assign op_crc_start = state_q == SqDecode && core_crc_req_i && !crc_wait_q && !op_busy_i &&
      !flush_q && !stop;
  assign op_final_start = state_q == SqFinal && !final_q && !op_busy_i && !stop;
  assign op_start_o = op_crc_start || op_final_start;
  assign op_write_o = op_final_start;
  assign op_z_o = z_q;
  assign op_chunks_o = core_chunks_i;
  assign op_kprime_o = kprime_q;
  assign op_out_bits_o = out_bits_q;
  assign op_crc_sel_o = (num_cb_q > 8'd1) ? CrcSel24B : (crc16_q ? CrcSel16 : CrcSel24A);

  // A flushed or stopped block answers its CRC requests at once so the decode ends.
  assign core_crc_done_o = (state_q == SqDecode && core_crc_req_i && (flush_q || stop) &&
                            !crc_wait_q) || (crc_wait_q && op_done_i);
  assign core_crc_pass_o = crc_wait_q ? op_crc_ok_i : 1'b1;

  // PACKER
  assign pk_start_o = state_q == SqCoreWait && !core_cb_busy_i && !op_busy_i;
  assign pk_out_addr_o = out_addr_q;
  assign pk_total_bits_o = total_bits_q;
  assign pk_crc16_o = crc16_q;
  assign pk_stop_o = stop;
  assign pk_skip_valid_o = rec_take && rec_skip_i;
  assign pk_skip_bits_o = out_bits_q;
  assign pk_finish_o = state_q == SqFinish && pk_ready_i && !op_busy_i;

  // RESULT WRITES
  logic                     res_sent_q;
  axi_addr_t                res_addr_q;
  logic      [OpenBits-1:0] res_open_q;
  logic      [        31:0] word1;
  logic      [        31:0] word3;
  logic                     res_req_fire;
  logic                     res_fire;

  function automatic logic [15:0] sat16(input logic [31:0] value);
    return (value[31:16] != '0) ? 16'hFFFF : value[15:0];
  endfunction

  // The address follows the block number one cycle late, so the request leaves from flops. The
  // block number never changes on the way into SqResult, so the address has settled there.
  always_ff @(posedge clk_i) begin
    res_addr_q <= cb_addr_q + axi_addr_t'({cb_q, 4'd4});
  end

  assign word1 = skip_q ? '0 : {1'b1, 8'd0, weight_q[14:0], 1'b0, weight_q == '0, crc_ok_q,
                               iterations_q};
  assign word3 = skip_q ? '0 : {sat16(bank_q), sat16(hazard_q)};
  assign res_req_valid_o = state_q == SqResult && !res_sent_q && !stop &&
      32'(res_open_q) < (1 << OpenBits) - 1;
  assign res_req_o = '{addr: res_addr_q, len: DmaLenWidth'(12), job: job_q};
  assign res_req_fire = res_req_valid_o && res_req_ready_i;
  assign res_valid_o = state_q == SqResult && res_sent_q;
  assign res_o = '{data: AxiDataBits'({word3, skip_q ? 32'd0 : cycles_q, word1}), last: 1'b1};
  assign res_fire = res_valid_o && res_ready_i;
  assign res_rsp_ready_o = 1'b1;
  assign res_err_valid_o = res_rsp_valid_i && !res_rsp_i.killed && res_rsp_i.resp[1];
  assign res_err_resp_o = res_rsp_i.resp;

  // JOB TOTALS
  logic [15:0] cb_done_q;
  logic [15:0] total_it_q;
  logic [ 7:0] max_it_q;
  logic [31:0] weight_sum_q;
  logic [31:0] cycles_sum_q;
  logic [31:0] hazard_sum_q;
  logic [31:0] bank_sum_q;
  logic        drained;

  assign drained = pk_idle_i && res_open_q == '0 && !op_busy_i && !harq_open_i &&
      (stop || !ok_q || !all_done_q || pk_tb_valid_i);

  always_comb begin
    result_o = '0;
    result_o.id = job_q;
    if (kill_i) begin
      result_o.status = 8'(StAborted);
    end else if (err_resp_i == AxiRespDecErr) begin
      result_o.status = 8'(StDecErr);
    end else if (err_resp_i == AxiRespSlvErr) begin
      result_o.status = 8'(StSlvErr);
    end else if (desc_error_q) begin
      result_o.status = 8'(StDescError);
    end else begin
      result_o.status           = 8'(StOk);
      result_o.tb_crc_ok        = all_done_q && pk_tb_ok_i;
      result_o.cb_crc_all       = all_done_q && all_crc_q;
      result_o.cb_done          = cb_done_q;
      result_o.total_iterations = total_it_q;
      result_o.max_iterations   = max_it_q;
      result_o.syndrome_weight  = weight_sum_q;
      result_o.decode_cycles    = cycles_sum_q;
      result_o.hazard_stalls    = hazard_sum_q;
      result_o.bank_stalls      = bank_sum_q;
    end
    // Only a DESC_ERROR ends the job before any transfer, so only it reports 0 with the buffer
    // untouched.
    result_o.harq_incomplete = harq_on_q && harq_blocks_i != num_cb_q
                               && result_o.status != 8'(StDescError);
  end

  // CONTROL
  assign job_ready_o = state_q == SqIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= SqIdle;
      result_valid_o   <= 1'b0;
      core_job_start_o <= 1'b0;
      cb_q             <= '0;
      flush_q          <= 1'b0;
      crc_wait_q       <= 1'b0;
      final_q          <= 1'b0;
      ok_q             <= 1'b0;
      desc_error_q     <= 1'b0;
      all_done_q       <= 1'b0;
      all_crc_q        <= 1'b0;
      res_sent_q       <= 1'b0;
      skip_q           <= 1'b0;
      res_open_q       <= '0;
      cb_done_q        <= '0;
      total_it_q       <= '0;
      max_it_q         <= '0;
      weight_sum_q     <= '0;
      cycles_sum_q     <= '0;
      hazard_sum_q     <= '0;
      bank_sum_q       <= '0;
    end else begin
      result_valid_o   <= 1'b0;
      core_job_start_o <= 1'b0;

      // result writes
      if (res_req_fire) res_sent_q <= 1'b1;
      res_open_q <= res_open_q + OpenBits'(res_req_fire) - OpenBits'(res_rsp_valid_i);

      unique case (state_q)
        SqIdle: begin
          if (job_valid_i) begin
            state_q      <= SqSetup;
            cb_q         <= '0;
            ok_q         <= 1'b0;
            desc_error_q <= 1'b0;
            all_done_q   <= 1'b1;
            all_crc_q    <= 1'b1;
            cb_done_q    <= '0;
            total_it_q   <= '0;
            max_it_q     <= '0;
            weight_sum_q <= '0;
            cycles_sum_q <= '0;
            hazard_sum_q <= '0;
            bank_sum_q   <= '0;
          end
        end

        SqSetup: begin
          state_q <= SqCoreWait;
        end

        // The intake may only start while the decoder holds no code block.
        SqCoreWait: begin
          if (!core_cb_busy_i && !op_busy_i) begin
            core_job_start_o <= 1'b1;
            state_q          <= (order_addr_q != '0) ? SqCount : SqEdges;
          end
        end

        SqCount: begin
          if (table_done) state_q <= SqOrder;
        end

        SqOrder: begin
          if (table_done) state_q <= SqEdges;
        end

        SqEdges: begin
          if (table_done) state_q <= SqIntake;
        end

        SqIntake: begin
          if (core_job_done_i) begin
            ok_q         <= !core_job_error_i;
            desc_error_q <= core_job_error_i;
            state_q      <= SqRecord;
          end
        end

        SqRecord: begin
          if (rec_take) begin
            if (rec_end_i) begin
              state_q <= SqFinish;
            end else if (rec_skip_i) begin
              skip_q     <= 1'b1;
              res_sent_q <= 1'b0;
              all_done_q <= 1'b0;
              all_crc_q  <= 1'b0;
              state_q    <= SqResult;
            end else begin
              skip_q  <= 1'b0;
              flush_q <= stop || !ok_q;
              state_q <= SqDecode;
            end
          end
        end

        SqDecode: begin
          if (op_crc_start) crc_wait_q <= 1'b1;
          if (crc_wait_q && op_done_i) crc_wait_q <= 1'b0;
          if (core_cb_done_i) begin
            final_q <= 1'b0;
            if (flush_q || stop) begin
              cb_q    <= cb_q + 8'd1;
              state_q <= SqRecord;
            end else begin
              state_q <= SqFinal;
            end
          end
        end

        SqFinal: begin
          if (op_final_start) final_q <= 1'b1;
          if (final_q && op_done_i) begin
            res_sent_q <= 1'b0;
            state_q    <= SqResult;
          end else if (stop && !final_q) begin
            cb_q    <= cb_q + 8'd1;
            state_q <= SqRecord;
          end
        end

        // A request already sent still needs its data beat after a stop.
        SqResult: begin
          if (skip_q && (res_fire || (stop && !res_sent_q))) begin
            cb_q    <= cb_q + 8'd1;
            state_q <= SqRecord;
          end else if (res_fire || (stop && !res_sent_q)) begin
            cb_q         <= cb_q + 8'd1;
            cb_done_q    <= cb_done_q + 16'd1;
            total_it_q   <= total_it_q + 16'(iterations_q);
            max_it_q     <= (8'(iterations_q) > max_it_q) ? 8'(iterations_q) : max_it_q;
            weight_sum_q <= weight_sum_q + 32'(weight_q);
            cycles_sum_q <= cycles_sum_q + cycles_q;
            hazard_sum_q <= hazard_sum_q + hazard_q;
            bank_sum_q   <= bank_sum_q + bank_q;
            if (!crc_ok_q) all_crc_q <= 1'b0;
            state_q <= SqRecord;
          end
        end

        SqFinish: begin
          if (pk_finish_o) state_q <= SqDrain;
        end

        default: begin
          if (drained && !table_open) begin
            result_valid_o <= 1'b1;
            state_q        <= SqIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SqDecode && core_cb_done_i) begin
      iterations_q <= core_cb_iterations_i;
      weight_q     <= core_cb_weight_i;
      cycles_q     <= core_cb_decode_cycles_i;
      hazard_q     <= core_cb_hazard_stalls_i;
      bank_q       <= core_cb_bank_stalls_i;
    end
    if (state_q == SqFinal && final_q && op_done_i) begin
      crc_ok_q <= op_crc_ok_i;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  one_result_per_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |=> !result_valid_o)
  else $error("abj_cb_seq: two results in a row");

  result_response_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_rsp_valid_i |-> res_open_q != '0)
  else $error("abj_cb_seq: result write response without an open write");

  result_address_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_req_valid_o |-> res_addr_q == cb_addr_q + axi_addr_t'({cb_q, 4'd4}))
  else $error("abj_cb_seq: result write address not settled");

  crc_pass_in_decode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_crc_done_o |-> state_q == SqDecode)
  else $error("abj_cb_seq: CRC answer outside a decode");
`endif

endmodule
