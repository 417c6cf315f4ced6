// Routes started jobs to the LDPC or the turbo engine and owns the shared macros.
module abj_dispatch
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg       = AbjDefaultCfg,
    localparam int unsigned Slots     = Cfg.JobSlots,
    localparam int unsigned CountBits = $clog2(Slots + 1)
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // QUEUE SIDE (start ready does not depend on start valid)
    input  logic        dec_start_valid_i,
    output logic        dec_start_ready_o,
    input  job_t        dec_start_i,
    output logic        dec_result_valid_o,
    output job_result_t dec_result_o,

    // LDPC ENGINE
    output logic        ldpc_start_valid_o,
    input  logic        ldpc_start_ready_i,
    output job_t        ldpc_start_o,
    input  logic        ldpc_result_valid_i,
    input  job_result_t ldpc_result_i,

    // TURBO ENGINE
    output logic        turbo_start_valid_o,
    input  logic        turbo_start_ready_i,
    output job_t        turbo_start_o,
    input  logic        turbo_result_valid_i,
    input  job_result_t turbo_result_i,

    // SHARED MACROS (1: turbo engine)
    output logic turbo_sel_o
);

  // ROUTING
  logic want_turbo;
  logic owner_match;
  logic engine_ready;
  logic start_fire;

  assign want_turbo          = dec_start_i.desc[7:0] == 8'(OpTurbo);
  assign owner_match         = want_turbo == turbo_sel_o;
  assign engine_ready        = turbo_sel_o ? turbo_start_ready_i : ldpc_start_ready_i;

  assign dec_start_ready_o   = owner_match && engine_ready;
  assign start_fire          = dec_start_valid_i && dec_start_ready_o;
  assign ldpc_start_valid_o  = start_fire && !turbo_sel_o;
  assign turbo_start_valid_o = start_fire && turbo_sel_o;
  assign ldpc_start_o        = dec_start_i;
  assign turbo_start_o       = dec_start_i;

  // OPEN JOBS AND HAND-OVER
  // The macros change owner only while the owning engine has no open job. The hand-over follows
  // the presented opcode, because the front end presents its next job before it raises valid.
  logic [CountBits-1:0] open_q;
  logic                 result_valid;

  assign result_valid = turbo_sel_o ? turbo_result_valid_i : ldpc_result_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      turbo_sel_o <= 1'b0;
    end else begin
      open_q <= open_q + CountBits'(start_fire) - CountBits'(result_valid);
      if (!owner_match && open_q == '0) begin
        turbo_sel_o <= want_turbo;
      end
    end
  end

  // RESULTS
  // Only the owning engine can have open jobs, so its results are already in start order.
  assign dec_result_valid_o = result_valid;
  assign dec_result_o       = turbo_sel_o ? turbo_result_i : ldpc_result_i;

`ifndef SYNTHESIS
  // ASSERTIONS
  result_from_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(turbo_sel_o ? ldpc_result_valid_i : turbo_result_valid_i))
  else $error("abj_dispatch: result from the engine that does not own the macros");

  result_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid |-> open_q != '0)
  else $error("abj_dispatch: result without an open job");

  open_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(open_q) <= Slots && !(start_fire && !result_valid && 32'(open_q) == Slots))
  else $error("abj_dispatch: more open jobs than slots");

  // The hand-over follows the presented opcode while no start is valid, so that opcode must
  // be known from reset on. An unknown opcode would make the owner unknown in the netlist.
  presented_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(want_turbo))
  else $error("abj_dispatch: presented opcode is unknown");

  handover_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      turbo_sel_o
  ) |-> $past(
      open_q == '0 && !start_fire
  ))
  else $error("abj_dispatch: macros handed over with an open job");
`endif

endmodule
