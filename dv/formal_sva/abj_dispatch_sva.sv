// Concurrent forms of the dispatcher's macro ownership and routing properties.
module abj_dispatch_sva
  import abj_pkg::*;
#(
    parameter int unsigned Slots = 4,
    localparam int unsigned CountBits = $clog2(Slots + 1)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        start_valid_i,
    input logic        start_ready_i,
    input job_t        start_i,
    input logic        result_valid_i,
    input job_result_t result_i,
    input logic        ldpc_start_valid_i,
    input logic        ldpc_start_ready_i,
    input job_t        ldpc_start_i,
    input logic        ldpc_result_valid_i,
    input job_result_t ldpc_result_i,
    input logic        turbo_start_valid_i,
    input logic        turbo_start_ready_i,
    input job_t        turbo_start_i,
    input logic        turbo_result_valid_i,
    input job_result_t turbo_result_i,
    input logic        turbo_sel_i
);

  // OPEN JOBS PER ENGINE
  logic                 start_fire;
  logic [CountBits-1:0] ldpc_open_q;
  logic [CountBits-1:0] turbo_open_q;
  logic                 idle;

  assign start_fire = start_valid_i && start_ready_i;
  assign idle       = ldpc_open_q == '0 && turbo_open_q == '0 && !start_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldpc_open_q  <= '0;
      turbo_open_q <= '0;
    end else begin
      ldpc_open_q <= ldpc_open_q + CountBits'(ldpc_start_valid_i && ldpc_start_ready_i)
                     - CountBits'(ldpc_result_valid_i);
      turbo_open_q <= turbo_open_q + CountBits'(turbo_start_valid_i && turbo_start_ready_i)
                      - CountBits'(turbo_result_valid_i);
    end
  end

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  slots_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i |-> 32'(ldpc_open_q) + 32'(turbo_open_q) < Slots)
  else $error("abj_dispatch_sva: job presented with every slot open");
  ldpc_result_open_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) ldpc_result_valid_i |-> ldpc_open_q != '0)
  else $error("abj_dispatch_sva: LDPC result with no LDPC job open");
  turbo_result_open_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) turbo_result_valid_i |-> turbo_open_q != '0)
  else $error("abj_dispatch_sva: turbo result with no turbo job open");

  ldpc_owns_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ldpc_open_q != '0 |-> !turbo_sel_i)
  else
    $error(
        "abj_dispatch_sva: %0d LDPC jobs open while the turbo engine owns the macros", ldpc_open_q
    );
  turbo_owns_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) turbo_open_q != '0 |-> turbo_sel_i)
  else
    $error(
        "abj_dispatch_sva: %0d turbo jobs open while the LDPC engine owns the macros", turbo_open_q
    );
  handover_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(turbo_sel_i) |-> $past(idle))
  else $error("abj_dispatch_sva: macros handed over with a job open or starting");

  one_engine_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ldpc_start_valid_i && turbo_start_valid_i))
  else $error("abj_dispatch_sva: a job offered to both engines");
  start_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_fire == (ldpc_start_valid_i && ldpc_start_ready_i
                                  || turbo_start_valid_i && turbo_start_ready_i))
  else $error("abj_dispatch_sva: a start taken by the queue is not the start of one engine");
  ldpc_route_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ldpc_start_valid_i |-> start_i.desc[7:0] != 8'(OpTurbo) && !turbo_sel_i
                                          && ldpc_start_i == start_i)
  else $error("abj_dispatch_sva: LDPC engine offered opcode %0d", start_i.desc[7:0]);
  turbo_route_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   turbo_start_valid_i |-> start_i.desc[7:0] == 8'(OpTurbo) && turbo_sel_i
                                           && turbo_start_i == start_i)
  else $error("abj_dispatch_sva: turbo engine offered opcode %0d", start_i.desc[7:0]);
  result_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_i == (ldpc_result_valid_i || turbo_result_valid_i))
  else $error("abj_dispatch_sva: an engine result was dropped or invented");
  result_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_i |-> result_i == (ldpc_result_valid_i ? ldpc_result_i : turbo_result_i))
  else $error("abj_dispatch_sva: result taken from the wrong engine");
  // verilator lint_on SYNCASYNCNET

endmodule
