// Turbo job control from landing to result, with the half-iteration sequence and CRC stop.
module abj_turbo_ctrl
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg      = AbjDefaultCfg,
    localparam int unsigned Slots    = Cfg.JobSlots,
    localparam int unsigned InBits   = TurboInBits,
    localparam int unsigned Lanes    = TurboStates,
    localparam int unsigned LaneBits = InBits * Lanes,
    localparam int unsigned RowBits  = TurboStepBits
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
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
    output logic                    busy_o,

    // DMA INPUT CLIENT
    output logic     in_req_valid_o,
    input  logic     in_req_ready_i,
    output dma_req_t in_req_o,
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  dma_rd_t  in_i,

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

    // BLOCK SETUP
    output logic [TurboKBits-1:0]                  k_o,
    output logic [   RowBits-1:0]                  m_o,
    output logic [           9:0]                  f1_o,
    output logic [           9:0]                  f2_o,
    output logic [           3:0]                  ext_scale_o,
    output logic [           2:0][1:0][InBits-1:0] tail_o,       // [step][1: systematic, 0: parity]

    // INTERLEAVER SETUP
    output logic qpp_start_o,
    output logic qpp_interleaved_o,
    input  logic qpp_ready_i,

    // INTERLEAVED SYSTEMATIC PASS
    output logic pass_start_o,
    input  logic pass_done_i,

    // HALF-ITERATIONS
    output logic        half_start_o,
    output logic        decoder_o,      // 0: decoder 1, 1: decoder 2
    output logic        first_run_o,
    output logic        hard_buffer_o,
    input  logic        half_done_i,    // last extrinsic written
    input  logic [31:0] half_cycles_i,  // with half_done_i

    // LANDING BUFFER
    output logic                                land_we_o,
    output logic [           3:0]               land_wmacro_o,
    output logic [           7:0]               land_waddr_o,
    output logic [  LaneBits-1:0]               land_wdata_o,
    output logic [LandMacros-1:0]               land_re_o,
    output logic [LandMacros-1:0][         7:0] land_raddr_o,
    input  logic [LandMacros-1:0][LaneBits-1:0] land_rdata_i,

    // CHANNEL COLUMN WRITES (Ls, Lp1, Lp2)
    output logic [2:0]               col_we_o,
    output logic [2:0][ RowBits-1:0] col_wrow_o,
    output logic [2:0][LaneBits-1:0] col_wdata_o,

    // HARD DECISION READS
    output logic [        1:0]            hard_re_o,
    output logic [RowBits-4:0]            hard_rgroup_o,
    input  logic [  Lanes-1:0][Lanes-1:0] hard_rdata_i
);

  localparam int unsigned IterBits = 5;

  // JOB QUEUE
  // The landing side takes a job at start, and the decode side holds the head of this queue
  // until the result. The next block can then land while the current one decodes.
  logic        land_job_ready;
  logic        start_fire;
  logic        jobs_empty;
  logic        jobs_full;
  logic        dec_take;
  logic        dec_done;
  // Only the slot, the block fields and the addresses of the job are read.
  // verilator lint_off UNUSEDSIGNAL
  job_t        dec_job;
  turbo_desc_t desc;
  // verilator lint_on UNUSEDSIGNAL

  assign start_ready_o = land_job_ready && !jobs_full;
  assign start_fire    = start_valid_i && start_ready_o;
  assign desc          = turbo_desc_t'(dec_job.desc);

  abj_fifo #(
      .data_t(job_t),
      .Depth (2)
  ) u_jobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (start_fire),
      .data_i (start_i),
      .pop_i  (dec_done),
      .data_o (dec_job),
      .empty_o(jobs_empty),
      .full_o (jobs_full)
  );

  // LANDING
  typedef struct packed {
    status_e                     status;
    logic [2:0][3:0][InBits-1:0] tail;
  } record_t;

  logic    land_full_q;
  logic    rec_valid;
  record_t rec_in;
  record_t rec;
  logic    recs_empty;
  logic    recs_full;
  logic    copy_done;
  logic    land_release_q;

  abj_turbo_ctrl_land #(
      .Cfg(Cfg)
  ) u_land (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (start_fire),
      .job_ready_o   (land_job_ready),
      .job_i         (start_i),
      .job_kill_i    (job_kill_i),
      .land_free_i   (!land_full_q),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (!recs_full),
      .rec_status_o  (rec_in.status),
      .rec_tail_o    (rec_in.tail),
      .in_req_valid_o(in_req_valid_o),
      .in_req_ready_i(in_req_ready_i),
      .in_req_o      (in_req_o),
      .in_valid_i    (in_valid_i),
      .in_ready_o    (in_ready_o),
      .in_i          (in_i),
      .land_we_o     (land_we_o),
      .land_wmacro_o (land_wmacro_o),
      .land_waddr_o  (land_waddr_o),
      .land_wdata_o  (land_wdata_o)
  );

  abj_fifo #(
      .data_t(record_t),
      .Depth (2)
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rec_valid && !recs_full),
      .data_i (rec_in),
      .pop_i  (dec_done),
      .data_o (rec),
      .empty_o(recs_empty),
      .full_o (recs_full)
  );

  // The buffer is full from a landed record until its copy ends or its job is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_full_q <= 1'b0;
    end else if (rec_valid && !recs_full && rec_in.status == StOk) begin
      land_full_q <= 1'b1;
    end else if (copy_done || land_release_q) begin
      land_full_q <= 1'b0;
    end
  end

  // SEQUENCE
  typedef enum logic [3:0] {
    SeqIdle,
    SeqCopy,
    SeqPassSetup,
    SeqPass,
    SeqHalfSetup,
    SeqHalf,
    SeqHalfEnd,
    SeqCrcWait,
    SeqOutWait,
    SeqDrain,
    SeqResult
  } seq_state_e;

  seq_state_e                state_q;
  job_id_t                   job_q;
  status_e                   status_q;
  logic                      decoder_q;
  logic       [IterBits-1:0] iter_q;
  logic       [IterBits-1:0] final_iter_q;
  logic                      crc_pending_q;  // a CRC-only pass of iteration iter_q - 1 runs
  logic                      crc_ready_q;  // that pass has ended
  logic                      crc_pass_q;
  logic       [        31:0] cycles_max_q;
  logic       [        31:0] cycles_sum_q;
  logic                      killed;
  logic                      stop_enabled;
  logic                      setup_sent_q;
  logic                      copy_start;
  logic                      copy_busy;

  logic                      out_start;
  logic                      out_output;
  logic                      out_buffer;
  logic                      out_busy;
  logic                      out_done;
  logic                      out_crc_zero;
  logic       [         1:0] out_wr_resp;
  logic                      out_wr_killed;
  logic                      out_output_q;
  logic                      out_buffer_q;

  // OUTPUT STAGE
  // The output pass of a block overlaps the copy and first half of the next block. The next
  // block waits only before its first decoder-2 half, because that half writes a hard buffer.
  logic                      post_q;
  job_id_t                   post_job_q;
  logic       [IterBits-1:0] post_iter_q;
  logic       [        31:0] post_cycles_q;
  logic       [        31:0] post_sum_q;
  logic       [         1:0] post_crc_sel_q;
  logic       [ RowBits-1:0] post_m_q;
  axi_addr_t                 post_addr_q;
  logic                      post_take;
  logic                      post_done;
  logic                      seq_result;

  assign dec_take     = state_q == SeqIdle && !jobs_empty && !recs_empty;
  assign post_take    = state_q == SeqOutWait && !killed && !out_busy && !out_done && !post_q;
  assign post_done    = post_q && out_done;
  assign seq_result   = state_q == SeqResult && !post_q;
  assign dec_done     = post_take || seq_result;
  assign killed       = job_kill_i[job_q];
  assign stop_enabled = desc.stop_crc && desc.crc_sel != 2'd0;

  // The CRC pass of iteration i runs during decoder 1 of iteration i + 1 and checks the other
  // hard buffer than the one decoder 2 of iteration i + 1 would write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SeqIdle;
      job_q          <= '0;
      status_q       <= StOk;
      decoder_q      <= 1'b0;
      iter_q         <= '0;
      final_iter_q   <= '0;
      crc_pending_q  <= 1'b0;
      crc_ready_q    <= 1'b0;
      crc_pass_q     <= 1'b0;
      cycles_max_q   <= '0;
      cycles_sum_q   <= '0;
      setup_sent_q   <= 1'b0;
      land_release_q <= 1'b0;
    end else begin
      land_release_q <= 1'b0;
      if (out_done && !out_output_q) begin
        crc_ready_q <= 1'b1;
        crc_pass_q  <= out_crc_zero;
      end
      unique case (state_q)
        SeqIdle: begin
          if (dec_take) begin
            job_q         <= dec_job.id;
            status_q      <= rec.status;
            decoder_q     <= 1'b0;
            iter_q        <= IterBits'(1);
            final_iter_q  <= '0;
            crc_pending_q <= 1'b0;
            crc_ready_q   <= 1'b0;
            cycles_max_q  <= '0;
            cycles_sum_q  <= '0;
            if (rec.status != StOk) begin
              state_q <= SeqResult;
            end else if (job_kill_i[dec_job.id]) begin
              status_q       <= StAborted;
              land_release_q <= 1'b1;
              state_q        <= SeqResult;
            end else begin
              state_q <= SeqCopy;
            end
          end
        end

        SeqCopy: begin
          if (copy_done) state_q <= SeqPassSetup;
        end

        SeqPassSetup: begin
          setup_sent_q <= 1'b1;
          if (setup_sent_q && qpp_ready_i) begin
            setup_sent_q <= 1'b0;
            state_q      <= SeqPass;
          end
        end

        SeqPass: begin
          if (pass_done_i) state_q <= SeqHalfSetup;
        end

        SeqHalfSetup: begin
          if (qpp_start_o) setup_sent_q <= 1'b1;
          if (setup_sent_q && qpp_ready_i) begin
            setup_sent_q <= 1'b0;
            state_q      <= SeqHalf;
          end
        end

        SeqHalf: begin
          if (half_done_i) begin
            state_q <= SeqHalfEnd;
            if (half_cycles_i > cycles_max_q) cycles_max_q <= half_cycles_i;
            cycles_sum_q <= cycles_sum_q + half_cycles_i;
          end
        end

        SeqHalfEnd: begin
          if (killed) begin
            status_q <= StAborted;
            state_q  <= SeqDrain;
          end else if (!decoder_q) begin
            if (crc_pending_q) begin
              state_q <= SeqCrcWait;
            end else begin
              decoder_q <= 1'b1;
              state_q   <= SeqHalfSetup;
            end
          end else if (iter_q == desc.maxit) begin
            final_iter_q <= iter_q;
            state_q      <= SeqOutWait;
          end else begin
            crc_pending_q <= stop_enabled;
            decoder_q     <= 1'b0;
            iter_q        <= iter_q + IterBits'(1);
            state_q       <= SeqHalfSetup;
          end
        end

        SeqCrcWait: begin
          if (crc_ready_q) begin
            crc_pending_q <= 1'b0;
            crc_ready_q   <= 1'b0;
            if (crc_pass_q) begin
              final_iter_q <= iter_q - IterBits'(1);
              state_q      <= SeqOutWait;
            end else begin
              decoder_q <= 1'b1;
              state_q   <= SeqHalfSetup;
            end
          end
        end

        SeqOutWait: begin
          if (killed) begin
            status_q <= StAborted;
            state_q  <= SeqDrain;
          end else if (post_take) begin
            state_q <= SeqIdle;
          end
        end

        SeqDrain: begin
          if (!out_busy) state_q <= SeqResult;
        end

        default: begin
          if (seq_result) state_q <= SeqIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_q <= 1'b0;
    end else if (post_take) begin
      post_q <= 1'b1;
    end else if (post_done) begin
      post_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_take) begin
      post_job_q     <= job_q;
      post_iter_q    <= final_iter_q;
      post_cycles_q  <= cycles_max_q;
      post_sum_q     <= cycles_sum_q;
      post_crc_sel_q <= desc.crc_sel;
      post_m_q       <= m_o;
      post_addr_q    <= desc.out_addr[AxiAddrBits-1:0];
    end
  end

  assign busy_o = state_q != SeqIdle || !jobs_empty || post_q;

  // COPY
  assign copy_start = state_q == SeqIdle && dec_take && rec.status == StOk &&
      !job_kill_i[dec_job.id];

  abj_turbo_ctrl_copy u_copy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (copy_start),
      .m_i         (m_o),
      .busy_o      (copy_busy),
      .done_o      (copy_done),
      .land_re_o   (land_re_o),
      .land_raddr_o(land_raddr_o),
      .land_rdata_i(land_rdata_i),
      .col_we_o    (col_we_o),
      .col_wrow_o  (col_wrow_o),
      .col_wdata_o (col_wdata_o)
  );

  // BLOCK FIELDS
  // The fields follow the head of the job queue, which the decode side holds until its result.
  logic [2:0][3:0][InBits-1:0] tail;

  assign tail        = rec.tail;
  assign k_o         = desc.k;
  assign m_o         = desc.k[TurboKBits-1:3];
  assign f1_o        = desc.f1;
  assign f2_o        = desc.f2;
  assign ext_scale_o = desc.ext_scale;

  always_comb begin
    if (!decoder_q) begin
      tail_o[0] = '{tail[0][0], tail[1][0]};
      tail_o[1] = '{tail[2][0], tail[0][1]};
      tail_o[2] = '{tail[1][1], tail[2][1]};
    end else begin
      tail_o[0] = '{tail[0][2], tail[1][2]};
      tail_o[1] = '{tail[2][2], tail[0][3]};
      tail_o[2] = '{tail[1][3], tail[2][3]};
    end
  end

  assign qpp_start_o = (state_q == SeqPassSetup || (state_q == SeqHalfSetup &&
                        !(decoder_q && post_q))) && !setup_sent_q;
  assign qpp_interleaved_o = state_q == SeqPassSetup || decoder_q;
  assign pass_start_o = state_q == SeqPassSetup && setup_sent_q && qpp_ready_i;
  assign half_start_o = state_q == SeqHalfSetup && setup_sent_q && qpp_ready_i;
  assign decoder_o = decoder_q;
  assign first_run_o = iter_q == IterBits'(1);
  assign hard_buffer_o = iter_q[0];

  // HARD DECISION PASSES
  assign out_start = (state_q == SeqHalfEnd && !killed && decoder_q && iter_q != desc.maxit &&
                      stop_enabled) || post_take;
  assign out_output = post_take;
  assign out_buffer = state_q == SeqOutWait ? final_iter_q[0] : iter_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_output_q <= 1'b0;
      out_buffer_q <= 1'b0;
    end else if (out_start) begin
      out_output_q <= out_output;
      out_buffer_q <= out_buffer;
    end
  end

  abj_turbo_ctrl_out u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (out_start),
      .output_i       (out_start ? out_output : out_output_q),
      .buffer_i       (out_start ? out_buffer : out_buffer_q),
      .m_i            (out_output_q ? post_m_q : m_o),
      .crc_sel_i      (out_output_q ? post_crc_sel_q : desc.crc_sel),
      .out_addr_i     (post_addr_q),
      .job_i          (post_job_q),
      .busy_o         (out_busy),
      .done_o         (out_done),
      .crc_zero_o     (out_crc_zero),
      .wr_resp_o      (out_wr_resp),
      .wr_killed_o    (out_wr_killed),
      .hard_re_o      (hard_re_o),
      .hard_rgroup_o  (hard_rgroup_o),
      .hard_rdata_i   (hard_rdata_i),
      .out_req_valid_o(out_req_valid_o),
      .out_req_ready_i(out_req_ready_i),
      .out_req_o      (out_req_o),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_o          (out_o),
      .out_rsp_valid_i(out_rsp_valid_i),
      .out_rsp_ready_o(out_rsp_ready_o),
      .out_rsp_i      (out_rsp_i)
  );

  // RESULT
  // The output stage holds the older job, so its result goes first.
  logic post_ok;
  logic post_killed;

  assign post_killed = job_kill_i[post_job_q] || out_wr_killed;
  assign post_ok = out_wr_resp[1] == 1'b0 && !post_killed;
  assign result_valid_o = post_done || seq_result;

  always_comb begin
    result_o = '0;
    if (post_q) begin
      result_o.id = post_job_q;
      if (out_wr_resp == AxiRespSlvErr) begin
        result_o.status = StSlvErr;
      end else if (out_wr_resp == AxiRespDecErr) begin
        result_o.status = StDecErr;
      end else if (post_killed) begin
        result_o.status = StAborted;
      end else begin
        result_o.status = StOk;
      end
      result_o.tb_crc_ok        = post_ok && post_crc_sel_q != 2'd0 && out_crc_zero;
      result_o.cb_crc_all       = result_o.tb_crc_ok;
      result_o.cb_done          = post_ok ? 16'd1 : 16'd0;
      result_o.total_iterations = post_ok ? 16'(post_iter_q) : 16'd0;
      result_o.max_iterations   = post_ok ? 8'(post_iter_q) : 8'd0;
      result_o.decode_cycles    = post_ok ? post_sum_q : 32'd0;
      result_o.hazard_stalls    = post_ok ? post_cycles_q : 32'd0;  // HALF_ITERATION_MAX
    end else begin
      result_o.id     = job_q;
      result_o.status = status_q;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  seq_result_queued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_result |-> !jobs_empty && !recs_empty)
  else $error("abj_turbo_ctrl: result without a queued job");

  copy_running_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == SeqCopy |-> copy_busy || copy_done)
  else $error("abj_turbo_ctrl: waiting for a copy that does not run");

  hard_buffer_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) half_start_o && decoder_q |-> !post_q)
  else $error("abj_turbo_ctrl: decoder 2 started while the previous block is written out");

  copy_only_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_done |-> land_full_q)
  else $error("abj_turbo_ctrl: copy of an empty landing buffer");

  land_write_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_we_o |-> !land_full_q)
  else $error("abj_turbo_ctrl: landing write over a landed block");

  out_start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_start |-> !out_busy)
  else $error("abj_turbo_ctrl: hard decision pass started while one runs");

  maxit_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == SeqCopy |-> desc.maxit != '0 && desc.crc_sel != 2'd3)
  else $error("abj_turbo_ctrl: descriptor with MAXIT 0 or reserved CRC_SEL reached the decoder");
`endif

endmodule
