// Code-block loader: reads E of each code block and runs rate recovery into the landing buffer.
module abj_cb_load
  import abj_pkg::*;
(
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // JOB
    input  logic    job_valid_i,
    output logic    job_ready_o,
    // Only the descriptor and the slot of a job are read.
    // verilator lint_off UNUSEDSIGNAL
    input  job_t    job_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic    busy_o,
    output job_id_t job_o,
    input  logic    stop_i,       // the job of job_o was killed or saw an AXI error

    // ORDER TABLE VERDICT OF THE DECODER SIDE
    input logic    verdict_valid_i,
    input job_id_t verdict_job_i,
    input logic    verdict_ok_i,

    // CODE-BLOCK TABLE READS
    output logic           tbl_req_valid_o,
    input  logic           tbl_req_ready_i,
    output dma_req_t       tbl_req_o,
    input  logic           tbl_valid_i,
    output logic           tbl_ready_o,
    // An E read is one beat of four bytes, so the byte count is not needed.
    // verilator lint_off UNUSEDSIGNAL
    input  dma_rd_t        tbl_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           err_valid_o,
    output logic     [1:0] err_resp_o,

    // RATE RECOVERY
    output logic             rr_valid_o,
    input  logic             rr_ready_i,
    output logic             rr_bg2_o,
    output logic      [ 8:0] rr_z_o,
    output logic      [ 2:0] rr_chunks_o,
    output logic      [ 7:0] rr_lanes_o,
    output logic      [ 7:0] rr_active_o,
    output logic      [13:0] rr_kprime_o,
    output logic      [15:0] rr_ncb_o,
    output logic      [23:0] rr_e_o,
    output logic      [ 3:0] rr_qm_o,
    output logic      [ 1:0] rr_rv_o,
    output axi_addr_t        rr_addr_o,
    input  logic             rr_done_i,
    output logic             rr_abort_o,

    // HARQ COMBINER
    output logic                   harq_valid_o,
    input  logic                   harq_ready_i,
    output abj_harq_pkg::harq_cb_t harq_o,
    input  logic                   harq_done_i,
    output logic                   harq_abort_o,

    // LANDING BUFFER
    input  logic land_empty_i,
    output logic land_commit_o,

    // CODE-BLOCK RECORDS, IN ORDER, ONE END RECORD PER JOB
    output logic       rec_valid_o,
    input  logic       rec_ready_i,
    output logic       rec_end_o,
    output logic       rec_skip_o,   // E = 0, nothing landed
    output logic [6:0] rec_landed_o  // landed columns from column 2
);

  localparam int unsigned CountBits = 8;
  localparam int unsigned EBits = 24;

  typedef enum logic [3:0] {
    LdIdle,
    LdChunks,
    LdActive,
    LdLanded,
    LdVerdict,
    LdEReq,
    LdEWait,
    LdSkip,
    LdLand,
    LdRun,
    LdCommit,
    LdPush,
    LdAbort,
    LdEnd
  } state_e;

  state_e     state_q;
  // The output and result fields belong to the decoder side.
  // verilator lint_off UNUSEDSIGNAL
  ldpc_desc_t desc;
  // verilator lint_on UNUSEDSIGNAL
  logic       stop_seen_q;
  logic       stop;

  assign desc = ldpc_desc_t'(job_i.desc);
  assign stop = stop_i || stop_seen_q;

  // JOB FIELDS
  job_id_t                   job_q;
  logic                      bg2_q;
  logic      [          8:0] z_q;
  logic      [         13:0] kprime_q;
  logic      [         15:0] ncb_q;
  logic      [          3:0] qm_q;
  logic      [          1:0] rv_q;
  logic      [CountBits-1:0] num_cb_q;
  logic                      order_q;
  logic      [          1:0] harq_q;
  axi_addr_t                 harq_rd_q;
  axi_addr_t                 harq_wr_q;
  axi_addr_t                 e_addr_q;  // E word of code block cb_q
  axi_addr_t                 llr_addr_q;
  logic                      harq_on;

  assign harq_on = harq_q != 2'(HarqOff);

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      job_q     <= job_i.id;
      bg2_q     <= desc.ctrl.bg2;
      z_q       <= desc.z;
      kprime_q  <= desc.kprime;
      ncb_q     <= desc.ncb;
      qm_q      <= desc.ctrl.qm;
      rv_q      <= desc.ctrl.rv;
      num_cb_q  <= desc.num_cb;
      order_q   <= desc.order_addr != '0;
      harq_q    <= desc.ctrl.harq;
      harq_rd_q <= desc.harq_rd_addr[AxiAddrBits-1:0];
      harq_wr_q <= desc.harq_wr_addr[AxiAddrBits-1:0];
    end
  end

  // LANE LAYOUT
  logic [ 2:0] chunks_q;
  logic [ 7:0] lanes_q;
  logic [ 7:0] period_q;
  logic [ 7:0] active_q;
  logic [ 6:0] landed_q;
  logic [15:0] cover_q;
  logic [ 8:0] active_sum;
  logic [15:0] cover_sum;

  assign active_sum = {1'b0, active_q} + {1'b0, period_q};
  assign cover_sum  = cover_q + 16'(z_q);

  // M is the largest multiple of lcm(L, 8) up to 128.
  function automatic logic [7:0] lcm8(input logic [7:0] lanes);
    if (lanes[0]) return lanes << 3;
    if (lanes[1]) return lanes << 2;
    if (lanes[2]) return lanes << 1;
    return lanes;
  endfunction

  // CODE-BLOCK SEQUENCE
  logic [CountBits-1:0] cb_q;
  logic [    EBits-1:0] e_q;
  logic                 e_zero_q;  // E = 0 with HARQ on: the combiner alone fills the rows
  logic                 last_cb;
  logic                 e_taken;
  logic [          1:0] beat_resp;

  assign last_cb = cb_q == num_cb_q - 1'b1;
  assign e_taken = tbl_valid_i && tbl_ready_o;
  assign beat_resp = tbl_i.resp;

  assign tbl_req_valid_o = state_q == LdEReq && !stop;
  assign tbl_req_o = '{addr: e_addr_q, len: DmaLenWidth'(4), job: job_q};
  assign tbl_ready_o = state_q == LdEWait;
  assign err_valid_o = e_taken && !tbl_i.killed && beat_resp[1];
  assign err_resp_o = beat_resp;

  assign rr_valid_o = state_q == LdRun && !stop && !e_zero_q;
  assign rr_bg2_o = bg2_q;
  assign rr_z_o = z_q;
  assign rr_chunks_o = chunks_q;
  assign rr_lanes_o = lanes_q;
  assign rr_active_o = active_q;
  assign rr_kprime_o = kprime_q;
  assign rr_ncb_o = ncb_q;
  assign rr_e_o = e_q;
  assign rr_qm_o = qm_q;
  assign rr_rv_o = rv_q;
  assign rr_addr_o = llr_addr_q;

  // The LLRs of the next block start E bytes on. The sum takes two steps, the low half with its
  // carry and then the high half, and is ready long before the block is pushed.
  logic      [EBits:0] next_low_q;
  axi_addr_t           next_addr_q;

  always_ff @(posedge clk_i) begin
    next_low_q <= {1'b0, llr_addr_q[EBits-1:0]} + {1'b0, e_q};
    next_addr_q <= {
      llr_addr_q[AxiAddrBits-1:EBits] + (AxiAddrBits - EBits)'(next_low_q[EBits]),
      next_low_q[EBits-1:0]
    };
  end

  assign harq_valid_o = state_q == LdRun && !stop && harq_on;
  assign harq_o = '{
          mode: harq_mode_e'(harq_q),
          e_zero: e_zero_q,
          job: job_q,
          index: cb_q,
          bg2: bg2_q,
          z: z_q,
          chunks: chunks_q,
          lanes: lanes_q,
          active: active_q,
          kprime: kprime_q,
          ncb: ncb_q,
          rd_addr: harq_rd_q,
          wr_addr: harq_wr_q
      };
  assign harq_abort_o = state_q == LdCommit && stop && harq_on && !harq_done_i;

  assign job_ready_o = state_q == LdIdle;
  assign busy_o = state_q != LdIdle;
  assign job_o = job_q;

  assign rec_valid_o = (state_q == LdSkip) || (state_q == LdEnd) || (state_q == LdPush);
  assign rec_end_o = state_q == LdEnd;
  assign rec_skip_o = state_q == LdSkip;
  assign rec_landed_o = landed_q;
  assign land_commit_o = state_q == LdPush && rec_ready_i;
  assign rr_abort_o = state_q == LdCommit && stop && !rr_done_i;

  // A block that finishes on the cycle it is aborted still commits, because
  // its rows are complete and the decoder side empties the landing buffer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= LdIdle;
      stop_seen_q <= 1'b0;
      cb_q        <= '0;
      chunks_q    <= 3'd1;
      lanes_q     <= '0;
      period_q    <= '0;
      active_q    <= '0;
      landed_q    <= '0;
      cover_q     <= '0;
      e_q         <= '0;
      e_zero_q    <= 1'b0;
      e_addr_q    <= '0;
      llr_addr_q  <= '0;
    end else begin
      if (state_q != LdIdle && stop_i) stop_seen_q <= 1'b1;

      unique case (state_q)
        LdIdle: begin
          stop_seen_q <= 1'b0;
          if (job_valid_i) begin
            state_q    <= LdChunks;
            cb_q       <= '0;
            e_addr_q   <= desc.cb_addr[AxiAddrBits-1:0];
            llr_addr_q <= desc.in_addr[AxiAddrBits-1:0];
          end
        end

        LdChunks: begin
          if (z_q <= 9'd128) begin
            chunks_q <= 3'd1;
            lanes_q  <= 8'(z_q);
          end else if (z_q <= 9'd256) begin
            chunks_q <= 3'd2;
            lanes_q  <= 8'(z_q >> 1);
          end else if (z_q == 9'd320 || z_q == 9'd352) begin
            chunks_q <= 3'd4;
            lanes_q  <= 8'(z_q >> 2);
          end else begin
            // Only 288 and 384 take three chunks.
            chunks_q <= 3'd3;
            lanes_q  <= (z_q == 9'd288) ? 8'd96 : 8'd128;
          end
          active_q <= '0;
          period_q <= '0;
          cover_q  <= '0;
          landed_q <= '0;
          state_q  <= LdActive;
        end

        LdActive: begin
          if (period_q == '0) begin
            period_q <= lcm8(lanes_q);
          end else if (active_sum <= 9'd128) begin
            active_q <= active_sum[7:0];
          end else begin
            state_q <= LdLanded;
          end
        end

        // Landed columns are ceil(Ncb / Z), counted by repeated addition.
        LdLanded: begin
          if (ncb_q == '0) begin
            landed_q <= bg2_q ? 7'(Bg2Cols - 2) : 7'(Bg1Cols - 2);
            state_q  <= order_q ? LdVerdict : LdEReq;
          end else if (cover_q < ncb_q) begin
            cover_q  <= cover_sum;
            landed_q <= landed_q + 7'd1;
          end else begin
            state_q <= order_q ? LdVerdict : LdEReq;
          end
        end

        LdVerdict: begin
          if (stop) begin
            state_q <= LdEnd;
          end else if (verdict_valid_i && verdict_job_i == job_q) begin
            state_q <= verdict_ok_i ? LdEReq : LdEnd;
          end
        end

        LdEReq: begin
          if (stop) begin
            state_q <= LdEnd;
          end else if (tbl_req_ready_i) begin
            state_q <= LdEWait;
          end
        end

        LdEWait: begin
          if (e_taken) begin
            e_q      <= tbl_i.data[EBits-1:0];
            e_zero_q <= tbl_i.data[31:0] == '0;
            if (stop || tbl_i.killed || beat_resp[1]) begin
              state_q <= LdEnd;
            end else if (tbl_i.data[31:0] == '0 && !harq_on) begin
              state_q <= LdSkip;
            end else begin
              state_q <= LdLand;
            end
          end
        end

        LdSkip: begin
          if (rec_ready_i) begin
            cb_q     <= cb_q + 1'b1;
            e_addr_q <= e_addr_q + axi_addr_t'(16);
            state_q  <= last_cb ? LdEnd : LdEReq;
          end
        end

        LdLand: begin
          if (stop) begin
            state_q <= LdEnd;
          end else if (land_empty_i && rr_ready_i && (harq_ready_i || !harq_on)) begin
            state_q <= LdRun;
          end
        end

        // Both units are idle here, so both take the block in this cycle.
        LdRun: begin
          if (stop) begin
            state_q <= LdEnd;
          end else if (rr_ready_i && (harq_ready_i || !harq_on)) begin
            state_q <= LdCommit;
          end
        end

        // The combiner finishes after rate recovery, because it waits for its rows.
        LdCommit: begin
          if (harq_on ? harq_done_i : rr_done_i) begin
            state_q <= LdPush;
          end else if (stop) begin
            state_q <= LdAbort;
          end
        end

        LdPush: begin
          if (rec_ready_i) begin
            cb_q       <= cb_q + 1'b1;
            e_addr_q   <= e_addr_q + axi_addr_t'(16);
            llr_addr_q <= next_addr_q;
            state_q    <= (last_cb || stop) ? LdEnd : LdEReq;
          end
        end

        LdAbort: begin
          if (rr_ready_i && (harq_ready_i || !harq_on)) state_q <= LdEnd;
        end

        default: begin
          if (rec_ready_i) state_q <= LdIdle;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  commit_on_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_commit_o |-> land_empty_i)
  else $error("abj_cb_load: commit while the landing buffer is full");

  next_address_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == LdPush |-> next_addr_q == llr_addr_q + axi_addr_t'(e_q))
  else $error("abj_cb_load: next LLR address not settled at the push");

  done_while_running_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rr_done_i |-> state_q == LdCommit)
  else $error("abj_cb_load: rate recovery finished a block that was not started");

  harq_done_while_running_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) harq_done_i |-> state_q == LdCommit)
  else $error("abj_cb_load: the combiner finished a block that was not started");
`endif

endmodule
