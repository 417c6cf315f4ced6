// Macro ownership proof harness for the job dispatcher.
module abj_dispatch_check
  import abj_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              start_valid_i,
    input logic        [7:0] opcode_i,
    input job_id_t           start_id_i,
    input logic              ldpc_ready_i,
    input logic              ldpc_result_valid_i,
    input logic              turbo_ready_i,
    input logic              turbo_result_valid_i,
    input job_result_t       ldpc_result_i,
    input job_result_t       turbo_result_i
);

  localparam int unsigned Slots = AbjDefaultCfg.JobSlots;
  localparam int unsigned CountBits = $clog2(Slots + 1);

  // DESIGN
  job_t        start_job;
  logic        start_ready;
  logic        result_valid;
  job_result_t result;
  logic        ldpc_start_valid;
  job_t        ldpc_start;
  logic        turbo_start_valid;
  job_t        turbo_start;
  logic        turbo_sel;

  always_comb begin
    start_job           = '0;
    start_job.id        = start_id_i;
    start_job.desc[7:0] = opcode_i;
  end

  abj_dispatch u_dispatch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dec_start_valid_i   (start_valid_i),
      .dec_start_ready_o   (start_ready),
      .dec_start_i         (start_job),
      .dec_result_valid_o  (result_valid),
      .dec_result_o        (result),
      .ldpc_start_valid_o  (ldpc_start_valid),
      .ldpc_start_ready_i  (ldpc_ready_i),
      .ldpc_start_o        (ldpc_start),
      .ldpc_result_valid_i (ldpc_result_valid_i),
      .ldpc_result_i       (ldpc_result_i),
      .turbo_start_valid_o (turbo_start_valid),
      .turbo_start_ready_i (turbo_ready_i),
      .turbo_start_o       (turbo_start),
      .turbo_result_valid_i(turbo_result_valid_i),
      .turbo_result_i      (turbo_result_i),
      .turbo_sel_o         (turbo_sel)
  );

  // RESET FIRST
  // Formal only: the first cycle is a reset, taken from an initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // OPEN JOBS PER ENGINE
  logic                 start_fire;
  logic                 ldpc_start_fire;
  logic                 turbo_start_fire;
  logic [CountBits-1:0] ldpc_open_q;
  logic [CountBits-1:0] turbo_open_q;
  logic                 sel_q;  // owner in the previous cycle
  logic                 idle_q;  // no open job and no start in the previous cycle

  assign start_fire       = start_valid_i && start_ready;
  assign ldpc_start_fire  = ldpc_start_valid && ldpc_ready_i;
  assign turbo_start_fire = turbo_start_valid && turbo_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldpc_open_q  <= '0;
      turbo_open_q <= '0;
      sel_q        <= 1'b0;
      idle_q       <= 1'b1;
    end else begin
      ldpc_open_q <= ldpc_open_q + CountBits'(ldpc_start_fire) - CountBits'(ldpc_result_valid_i);
      turbo_open_q <= turbo_open_q + CountBits'(turbo_start_fire)
                      - CountBits'(turbo_result_valid_i);
      sel_q <= turbo_sel;
      idle_q <= ldpc_open_q == '0 && turbo_open_q == '0 && !start_fire;
    end
  end

  // ENVIRONMENT
  // The front end holds at most one job per slot, and an engine answers only its own open jobs.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!start_valid_i || 32'(ldpc_open_q) + 32'(turbo_open_q) < Slots);
      assume (!ldpc_result_valid_i || ldpc_open_q != '0);
      assume (!turbo_result_valid_i || turbo_open_q != '0);
    end
  end

  // OWNERSHIP
  always_comb begin
    if (rst_ni) begin
      ldpc_owns_c : assert (ldpc_open_q == '0 || !turbo_sel);
      turbo_owns_c : assert (turbo_open_q == '0 || turbo_sel);
      handover_idle_c : assert (turbo_sel == sel_q || idle_q);
    end
  end

  // ROUTING
  always_comb begin
    if (rst_ni) begin
      one_engine_c : assert (!(ldpc_start_valid && turbo_start_valid));
      start_taken_c : assert (start_fire == (ldpc_start_fire || turbo_start_fire));
      ldpc_route_c : assert (!ldpc_start_valid || (opcode_i != 8'(OpTurbo) && !turbo_sel));
      turbo_route_c : assert (!turbo_start_valid || (opcode_i == 8'(OpTurbo) && turbo_sel));
      ldpc_job_c : assert (!ldpc_start_valid || ldpc_start == start_job);
      turbo_job_c : assert (!turbo_start_valid || turbo_start == start_job);
      result_kept_c : assert (result_valid == (ldpc_result_valid_i || turbo_result_valid_i));
      result_source_c :
      assert (!result_valid || result == (ldpc_result_valid_i ? ldpc_result_i : turbo_result_i));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      full_ldpc_k : cover (ldpc_open_q == 3'(Slots));
      back_to_ldpc_k : cover (!turbo_sel && sel_q);
      turbo_back_to_back_k : cover (turbo_start_fire && turbo_open_q != '0);
    end
  end

endmodule
