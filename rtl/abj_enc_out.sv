// Codeword writer of the LDPC encoder: beat buffer and DMA write requests of whole beats.
module abj_enc_out
  import abj_pkg::*;
#(
    parameter int unsigned OutBytes = 30  // ceil(G / 8) below 2^29
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // JOB (fields held from start to done)
    input logic start_i,
    input job_id_t job_i,
    input axi_addr_t out_addr_i,
    input logic [OutBytes-1:0] out_bytes_i,
    input logic stop_i,  // job killed or failed
    input logic beats_end_i,  // the job will push no further beat
    output logic busy_o,
    output logic done_o,  // every request of the job issued, or its beats dropped

    // CODEWORD BEATS
    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  axi_data_t beat_i,

    // DMA WRITE
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output dma_req_t req_o,
    output logic     wr_valid_o,
    input  logic     wr_ready_i,
    output dma_wr_t  wr_o
);

  localparam int unsigned BeatBytes = AxiDataBits / 8;
  localparam int unsigned BufBeats = 32;
  localparam int unsigned ReqBeats = 16;
  localparam int unsigned ReqBytes = ReqBeats * BeatBytes;
  localparam int unsigned PtrBits = $clog2(BufBeats);
  localparam int unsigned CountBits = $clog2(BufBeats + 1);
  localparam int unsigned ReqBeatBits = $clog2(ReqBeats + 1);
  localparam int unsigned PendReqs = 4;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [ReqBeatBits-1:0] req_beats_t;

  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StDone
  } state_e;

  // JOB
  state_e                   state_q;
  job_id_t                  job_q;
  axi_addr_t                addr_q;
  logic      [OutBytes-1:0] bytes_left_q;

  // BUFFER
  logic      [ PtrBits-1:0] head_q;
  logic      [ PtrBits-1:0] tail_q;
  count_t                   count_q;  // beats held
  count_t                   unreq_q;  // beats held that no request covers yet
  logic                     push;
  logic                     pop;
  logic                     send;
  logic                     drop;
  logic      [ PtrBits-1:0] head_next;
  logic                     read;
  logic                     rdata_valid_q;
  axi_data_t                rdata;

  assign beat_ready_o = count_q != count_t'(BufBeats);
  assign push = beat_valid_i && beat_ready_o;
  assign pop = send || drop;
  assign head_next = head_q + PtrBits'(pop);

  // The register file returns X in a cycle without a read, so the head is read again every
  // cycle. A read only goes to a beat written in an earlier cycle, so it never meets the write.
  assign read = count_q - count_t'(pop) != '0;

  abj_ram_1r1w #(
      .Words(BufBeats),
      .Bits (AxiDataBits)
  ) u_buf (
      .clk_i  (clk_i),
      .re_i   (read),
      .raddr_i(head_next),
      .rdata_o(rdata),
      .we_i   (push),
      .waddr_i(tail_q),
      .wdata_i(beat_i)
  );

  // REQUESTS
  // A request is raised only when all its beats are held, so that its data never waits and
  // a stop never leaves an accepted request without data.
  logic       raise;
  logic       req_valid_q;
  dma_req_t   req_q;
  req_beats_t req_beats_q;
  req_beats_t want_beats;
  logic       last_req;

  assign last_req = bytes_left_q <= OutBytes'(ReqBytes);
  assign want_beats = last_req ? req_beats_t'((bytes_left_q + OutBytes'(BeatBytes - 1)) >> 5) :
      req_beats_t'(ReqBeats);
  assign raise = state_q == StRun && !req_valid_q && !stop_i && bytes_left_q != '0 &&
      unreq_q >= count_t'(want_beats);
  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // SENDING
  req_beats_t pend_beats;
  logic       pend_empty;
  logic       pend_full;
  req_beats_t sent_q;
  logic       send_last;

  abj_fifo #(
      .data_t(req_beats_t),
      .Depth (PendReqs)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (req_valid_o && req_ready_i),
      .data_i (req_beats_q),
      .pop_i  (send && send_last),
      .data_o (pend_beats),
      .empty_o(pend_empty),
      .full_o (pend_full)
  );

  assign send_last = sent_q + req_beats_t'(1) == pend_beats;
  assign wr_valid_o = rdata_valid_q && !pend_empty;
  assign wr_o = '{data: rdata, last: send_last};
  assign send = wr_valid_o && wr_ready_i;

  // The beats of a stopped job that no request covers leave the buffer unsent.
  assign drop = state_q == StRun && stop_i && !req_valid_q && pend_empty && unreq_q != '0;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      unreq_q       <= '0;
      rdata_valid_q <= 1'b0;
      req_valid_q   <= 1'b0;
      sent_q        <= '0;
    end else begin
      head_q <= head_next;
      tail_q <= tail_q + PtrBits'(push);
      count_q <= count_q + count_t'(push) - count_t'(pop);
      unreq_q <= unreq_q + count_t'(push) - (raise ? count_t'(want_beats) : '0) - count_t'(drop);
      rdata_valid_q <= read;
      if (raise) req_valid_q <= 1'b1;
      else if (req_ready_i) req_valid_q <= 1'b0;
      if (send) sent_q <= send_last ? '0 : sent_q + req_beats_t'(1);

      unique case (state_q)
        StIdle: begin
          if (start_i) state_q <= StRun;
        end

        StRun: begin
          if (!req_valid_q && (bytes_left_q == '0 ||
                               (stop_i && beats_end_i && unreq_q == '0))) begin
            state_q <= StDone;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign busy_o = state_q != StIdle;
  assign done_o = state_q == StDone;

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      job_q        <= job_i;
      addr_q       <= out_addr_i;
      bytes_left_q <= out_bytes_i;
    end
    if (raise) begin
      req_q.addr   <= addr_q;
      req_q.len    <= last_req ? DmaLenWidth'(bytes_left_q) : DmaLenWidth'(ReqBytes);
      req_q.job    <= job_q;
      req_beats_q  <= want_beats;
      addr_q       <= addr_q + (last_req ? axi_addr_t'(bytes_left_q) : axi_addr_t'(ReqBytes));
      bytes_left_q <= last_req ? '0 : bytes_left_q - OutBytes'(ReqBytes);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("abj_enc_out: request withdrawn or changed");

  beat_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("abj_enc_out: write beat withdrawn or changed");

  pending_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o && req_ready_i |-> !pend_full)
  else $error("abj_enc_out: pending request queue overflow");

  beats_counted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unreq_q <= count_q)
  else $error("abj_enc_out: %0d beats without request but %0d held", unreq_q, count_q);

  beats_for_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push && state_q == StRun && !stop_i |-> 32'(unreq_q) + 1 <=
                   (32'(bytes_left_q) + BeatBytes - 1) / BeatBytes)
  else $error("abj_enc_out: beat beyond the codeword of the job");

  request_bytes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o |-> req_q.len != '0 && 32'(req_q.len) <= ReqBytes)
  else $error("abj_enc_out: request of %0d bytes", req_q.len);
`endif

endmodule
