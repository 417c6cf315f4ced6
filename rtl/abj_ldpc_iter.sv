// Iteration control of the LDPC scheduler with syndrome and CRC stop and the counters.
module abj_ldpc_iter #(
    parameter int unsigned SubBits = 8
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // code block
    input  logic               start_i,
    input  logic [SubBits-1:0] subs_i,         // sub-layers per iteration
    input  logic [        4:0] maxit_i,
    input  logic               stop_syn_i,
    input  logic               stop_crc_i,
    output logic               idle_o,
    output logic               resume_o,       // fetch the next iteration
    output logic               out_allowed_o,  // output-pass reads may use the read path
    output logic               running_o,      // between the first read and the last write
    output logic               done_o,
    output logic [        4:0] iterations_o,
    output logic [       15:0] weight_o,

    // pipeline state
    input logic [4:0] fetch_it_i,  // iterations fetched
    input logic       empty_i,     // no edge, write or record in flight
    input logic       issue_i,
    input logic       stall_i,
    input logic       hazard_i,

    // write phase
    input logic       wr_take_i,
    input logic       wr_last_i,
    input logic       wr_changed_i,
    input logic       syn_valid_i,
    input logic [7:0] syn_unsat_i,

    // CRC stop
    output logic crc_req_o,
    input  logic crc_done_i,
    input  logic crc_pass_i,

    // performance
    output logic [31:0] decode_cycles_o,
    output logic [31:0] edge_cycles_o,
    output logic [31:0] hazard_stalls_o,
    output logic [31:0] bank_stalls_o
);

  typedef enum logic [2:0] {
    StIdle,
    StRun,
    StDrain,
    StCrc,
    StFinish
  } state_e;

  state_e state_q;
  logic   running_q;

  assign idle_o = state_q == StIdle;
  assign out_allowed_o = state_q == StIdle || state_q == StCrc;
  assign running_o = running_q;
  assign crc_req_o = state_q == StCrc;

  // ITERATION ACCOUNTING
  logic [SubBits-1:0] syn_subs_q;
  logic [SubBits-1:0] wr_subs_q;
  logic [       15:0] weight_acc_q;
  logic               changed_acc_q;
  logic               changed_q;
  logic [        4:0] it_done_q;
  logic               iter_written;
  logic               syn_wrap;
  logic               settled;

  assign iter_written = wr_take_i && wr_last_i && wr_subs_q == subs_i - 1'b1;
  assign syn_wrap = syn_valid_i && syn_subs_q == subs_i - 1'b1;
  assign settled = it_done_q == fetch_it_i && empty_i && syn_subs_q == '0;

  // STOP DECISION
  logic syn_stop;
  logic at_maxit;
  logic crc_fail;

  assign syn_stop = stop_syn_i && weight_o == '0 && !changed_q;
  assign at_maxit = it_done_q == maxit_i;
  assign crc_fail = state_q == StCrc && crc_done_i && !crc_pass_i && !at_maxit;
  assign resume_o = crc_fail || (state_q == StDrain && !syn_stop && !stop_crc_i && !at_maxit);

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      running_q       <= 1'b0;
      done_o          <= 1'b0;
      iterations_o    <= '0;
      weight_o        <= '0;
      decode_cycles_o <= '0;
      edge_cycles_o   <= '0;
      hazard_stalls_o <= '0;
      bank_stalls_o   <= '0;
      syn_subs_q      <= '0;
      wr_subs_q       <= '0;
      it_done_q       <= '0;
    end else begin
      done_o <= 1'b0;

      // iteration results
      if (syn_valid_i) begin
        syn_subs_q   <= syn_wrap ? '0 : syn_subs_q + 1'b1;
        weight_acc_q <= syn_wrap ? '0 : weight_acc_q + 16'(syn_unsat_i);
        if (syn_wrap) weight_o <= weight_acc_q + 16'(syn_unsat_i);
      end
      if (wr_take_i) begin
        if (wr_last_i) wr_subs_q <= iter_written ? '0 : wr_subs_q + 1'b1;
        changed_acc_q <= iter_written ? 1'b0 : changed_acc_q || wr_changed_i;
        if (iter_written) begin
          changed_q <= changed_acc_q || wr_changed_i;
          it_done_q <= it_done_q + 5'd1;
        end
      end

      // counters
      if (issue_i) running_q <= 1'b1;
      if (running_q || issue_i) decode_cycles_o <= decode_cycles_o + 1'b1;
      if (issue_i) edge_cycles_o <= edge_cycles_o + 1'b1;
      if (stall_i && hazard_i && running_q) hazard_stalls_o <= hazard_stalls_o + 1'b1;
      if (stall_i && !hazard_i && running_q) bank_stalls_o <= bank_stalls_o + 1'b1;

      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q         <= StRun;
            weight_acc_q    <= '0;
            changed_acc_q   <= 1'b0;
            it_done_q       <= '0;
            decode_cycles_o <= '0;
            edge_cycles_o   <= '0;
            hazard_stalls_o <= '0;
            bank_stalls_o   <= '0;
          end
        end
        StRun: begin
          if (settled && running_q) state_q <= StDrain;
        end
        StDrain: begin
          // every write of the iteration has committed
          if (resume_o) state_q <= StRun;
          else if (syn_stop || !stop_crc_i) state_q <= StFinish;
          else state_q <= StCrc;
        end
        StCrc: begin
          if (resume_o) state_q <= StRun;
          else if (crc_done_i) state_q <= StFinish;
        end
        default: begin
          state_q      <= StIdle;
          running_q    <= 1'b0;
          done_o       <= 1'b1;
          iterations_o <= it_done_q;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  crc_answer_when_asked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crc_done_i |-> crc_req_o)
  else $error("abj_ldpc_iter: CRC answer without a request");

  iterations_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) it_done_q <= maxit_i || idle_o)
  else $error("abj_ldpc_iter: more iterations than MAXIT");
`endif

endmodule
