// Job slots from start to completion, with abort, timeout and CODE_LOAD execution.
module abj_job_ctrl
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg      = AbjDefaultCfg,
    localparam int unsigned Queues   = Cfg.Queues,
    localparam int unsigned Slots    = Cfg.JobSlots,
    localparam int unsigned RingBits = (Queues > 1) ? $clog2(Queues) : 1
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CONTROL
    input logic              quiesce_i,
    input logic [      31:0] job_timeout_i,
    input logic [      31:0] drain_timeout_i,
    input logic [Queues-1:0] aborting_i,

    // JOB START
    input  logic                     start_valid_i,
    output logic                     start_ready_o,
    input  logic      [RingBits-1:0] start_queue_i,
    input  logic      [        15:0] start_index_i,
    input  desc_raw_t                start_desc_i,
    input  status_e                  start_verdict_i,

    // DECODER PATH (start ready must not depend on start valid)
    output logic                    dec_start_valid_o,
    input  logic                    dec_start_ready_i,
    output job_t                    dec_start_o,
    input  logic                    dec_result_valid_i,
    input  job_result_t             dec_result_i,
    output logic        [Slots-1:0] job_kill_o,

    // TABLE DMA CLIENT
    output logic     table_req_valid_o,
    input  logic     table_req_ready_i,
    output dma_req_t table_req_o,
    input  logic     table_valid_i,
    output logic     table_ready_o,
    input  dma_rd_t  table_i,

    // COMPLETION
    output logic       [Slots-1:0] done_o,
    output cpl_entry_t [Slots-1:0] entry_o,
    input  logic                   free_valid_i,
    input  job_id_t                free_job_i,

    // STATUS
    output logic                   fatal_o,
    output logic                   busy_o,
    output logic      [Queues-1:0] jobs_open_o,
    output logic                   err_drain_timeout_o,
    output logic      [Queues-1:0] err_axi_job_o,
    output logic      [       1:0] table_loaded_o,       // [0] BG1, [1] BG2
    output axi_addr_t [       1:0] table_addr_o
);

  typedef enum logic [1:0] {
    JobFree,
    JobRun,
    JobStop,
    JobDone
  } job_state_e;

  // SLOT STATE
  job_state_e  [Slots-1:0]               state_q;
  logic        [Slots-1:0][RingBits-1:0] queue_q;
  logic        [Slots-1:0]               engine_open_q;
  logic        [Slots-1:0]               queued_q;
  logic        [Slots-1:0]               timer_on_q;
  logic        [Slots-1:0][        31:0] timer_q;
  logic        [Slots-1:0][         7:0] status_q;
  logic        [Slots-1:0][        15:0] index_q;
  logic        [Slots-1:0][        31:0] tag_q;
  logic        [Slots-1:0][         7:0] opcode_q;
  desc_raw_t   [Slots-1:0]               desc_q;
  job_result_t [Slots-1:0]               result_q;
  logic                                  fatal_q;
  job_id_t                               alloc_q;
  logic        [      1:0]               loaded_q;
  axi_addr_t   [      1:0]               table_addr_q;

  // START
  logic                                  start_fire;
  logic                                  start_fetch_error;
  logic                                  start_run;
  status_e                               start_status;

  assign start_ready_o     = state_q[alloc_q] == JobFree && !quiesce_i && !fatal_q;
  assign start_fire        = start_valid_i && start_ready_o;
  assign start_fetch_error = start_verdict_i inside {StSlvErr, StDecErr};

  // A fetch error keeps its status even while its ring aborts.
  always_comb begin
    start_run    = 1'b0;
    start_status = start_verdict_i;
    if (!start_fetch_error && aborting_i[start_queue_i]) begin
      start_status = StAborted;
    end else if (start_verdict_i == StOk) begin
      start_run = 1'b1;
    end
  end

  // DISPATCH ORDER
  job_id_t         [   Slots-1:0] disp_fifo_q;
  job_id_t                        disp_wr_q;
  job_id_t                        disp_rd_q;
  logic            [JobIdWidth:0] disp_count_q;
  job_id_t                        disp_job;
  logic                           disp_any;
  logic                           disp_run;
  logic                           disp_code_load;
  logic                           disp_pop;
  logic                           disp_ldpc;
  logic                           disp_bg2;
  logic                           disp_table_ok;
  logic                           disp_no_table;
  logic                           code_load_open;
  logic                           load_start_valid;
  logic                           load_start_ready;
  // Only the table fields of the descriptor views are read.
  /* verilator lint_off UNUSEDSIGNAL */
  code_load_desc_t                disp_load_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign disp_job = disp_fifo_q[disp_rd_q];
  assign disp_any = disp_count_q != '0;
  assign disp_run = disp_any && state_q[disp_job] == JobRun;
  assign disp_code_load = opcode_q[disp_job] == 8'(OpCodeLoad);
  assign disp_load_desc = code_load_desc_t'(desc_q[disp_job]);

  // An LDPC job takes its code table at dispatch. It waits while a CODE_LOAD runs, so that a
  // table registered by an earlier job is seen, and completes with NO_CODE_TABLE without
  // reaching the decoder when its base graph has none.
  assign disp_ldpc = opcode_q[disp_job] == 8'(OpLdpc);
  assign disp_bg2 = desc_q[disp_job][8];
  assign disp_table_ok = !disp_ldpc || loaded_q[disp_bg2];
  assign disp_no_table = disp_run && !disp_code_load && !code_load_open && !disp_table_ok;

  // Valid is raised only with ready. A job stopped before dispatch then leaves the queue,
  // and a presented start never has to be withdrawn.
  assign load_start_valid = disp_run && disp_code_load && load_start_ready;
  assign dec_start_valid_o = disp_run && !disp_code_load && !code_load_open && disp_table_ok
                             && dec_start_ready_i;
  assign disp_pop = disp_any && (!disp_run || load_start_valid || dec_start_valid_o
                                 || disp_no_table);

  assign dec_start_o = '{
          id: disp_job,
          queue_id: 2'(queue_q[disp_job]),
          index: index_q[disp_job],
          desc: {desc_q[disp_job][8*DescBytes-1:8], opcode_q[disp_job]}
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_wr_q    <= '0;
      disp_rd_q    <= '0;
      disp_count_q <= '0;
    end else begin
      if (start_fire && start_run) begin
        disp_wr_q <= disp_wr_q + 1'b1;
      end
      if (disp_pop) begin
        disp_rd_q <= disp_rd_q + 1'b1;
      end
      disp_count_q <= disp_count_q + (JobIdWidth + 1)'(start_fire && start_run)
                      - (JobIdWidth + 1)'(disp_pop);
    end
  end

  // The entries are reset because the dispatch decode reads the entry at the read pointer
  // while the queue is empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_fifo_q <= '0;
    end else if (start_fire && start_run) begin
      disp_fifo_q[disp_wr_q] <= alloc_q;
    end
  end

  // The completion of a job without a code table is registered, so that the dispatch decode
  // stays out of the slot state and the job timer.
  logic    no_table_q;
  job_id_t no_table_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_table_q     <= 1'b0;
      no_table_job_q <= '0;
    end else begin
      no_table_q <= disp_no_table;
      if (disp_no_table) begin
        no_table_job_q <= disp_job;
      end
    end
  end

  // CODE LOAD ENGINE
  logic    load_done_valid;
  job_id_t load_done_job;
  status_e load_done_status;

  abj_code_load u_code_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_valid_i (load_start_valid),
      .start_ready_o (load_start_ready),
      .start_job_i   (disp_job),
      .start_addr_i  (disp_load_desc.table_addr[AxiAddrBits-1:0]),
      .start_bg2_i   (disp_load_desc.bg2),
      .done_valid_o  (load_done_valid),
      .done_job_o    (load_done_job),
      .done_status_o (load_done_status),
      .rd_req_valid_o(table_req_valid_o),
      .rd_req_ready_i(table_req_ready_i),
      .rd_req_o      (table_req_o),
      .rd_valid_i    (table_valid_i),
      .rd_ready_o    (table_ready_o),
      .rd_i          (table_i)
  );

  // SLOTS
  logic      [Slots-1:0] drain_expired;
  logic      [Slots-1:0] axi_error;
  logic      [Slots-1:0] register_table;
  logic      [Slots-1:0] register_bg2;
  axi_addr_t [Slots-1:0] register_addr;

  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    logic    load_done;
    logic    dec_done;
    logic    no_table;
    logic    engine_done;
    status_e engine_status;
    logic    expired;
    logic    dispatched;
    logic    code_load_ok;

    assign load_done = load_done_valid && 32'(load_done_job) == s;
    assign dec_done = dec_result_valid_i && 32'(dec_result_i.id) == s;
    assign no_table = no_table_q && 32'(no_table_job_q) == s;
    assign engine_done = load_done || dec_done || no_table;
    assign engine_status = load_done ? load_done_status :
                           no_table ? StNoCodeTable : status_e'(dec_result_i.status);
    assign expired = timer_on_q[s] && timer_q[s] == '0;
    assign dispatched = (load_start_valid || dec_start_valid_o) && 32'(disp_job) == s;
    assign code_load_ok = load_done && load_done_status == StOk && state_q[s] == JobRun;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[s]       <= JobFree;
        queue_q[s]       <= '0;
        engine_open_q[s] <= 1'b0;
        queued_q[s]      <= 1'b0;
        timer_on_q[s]    <= 1'b0;
        timer_q[s]       <= '0;
        status_q[s]      <= '0;
        drain_expired[s] <= 1'b0;
        axi_error[s]     <= 1'b0;
      end else begin
        drain_expired[s] <= 1'b0;
        axi_error[s]     <= 1'b0;

        if (timer_on_q[s] && !expired) begin
          timer_q[s] <= timer_q[s] - 32'd1;
        end

        if (dispatched) begin
          engine_open_q[s] <= 1'b1;
        end
        if (disp_pop && 32'(disp_job) == s) begin
          queued_q[s] <= 1'b0;
        end
        if (engine_done) begin
          engine_open_q[s] <= 1'b0;
        end

        unique case (state_q[s])
          JobFree: begin
            if (start_fire && 32'(alloc_q) == s) begin
              state_q[s]    <= start_run ? JobRun : JobDone;
              queue_q[s]    <= start_queue_i;
              status_q[s]   <= start_status;
              queued_q[s]   <= start_run;
              timer_q[s]    <= job_timeout_i;
              timer_on_q[s] <= start_run && job_timeout_i != '0;
            end
          end

          // A commit in the same cycle as an abort or timeout wins.
          JobRun: begin
            if (engine_done) begin
              state_q[s]    <= JobDone;
              status_q[s]   <= engine_status;
              timer_on_q[s] <= 1'b0;
              axi_error[s]  <= engine_status inside {StSlvErr, StDecErr};
            end else if (aborting_i[queue_q[s]] || expired) begin
              state_q[s]    <= JobStop;
              status_q[s]   <= aborting_i[queue_q[s]] ? StAborted : StTimeout;
              timer_q[s]    <= drain_timeout_i;
              timer_on_q[s] <= drain_timeout_i != '0;
            end
          end

          JobStop: begin
            if (engine_done || !engine_open_q[s]) begin
              state_q[s]    <= JobDone;
              timer_on_q[s] <= 1'b0;
            end else if (expired) begin
              drain_expired[s] <= 1'b1;
              timer_on_q[s]    <= 1'b0;
            end
          end

          JobDone: begin
            if (free_valid_i && 32'(free_job_i) == s) begin
              state_q[s] <= JobFree;
            end
          end

          default: state_q[s] <= JobFree;
        endcase
      end
    end

    // JOB RECORD
    always_ff @(posedge clk_i) begin
      if (start_fire && 32'(alloc_q) == s) begin
        index_q[s]  <= start_index_i;
        tag_q[s]    <= start_fetch_error ? '0 : start_desc_i[63:32];
        desc_q[s]   <= start_desc_i;
        result_q[s] <= '0;
      end else if (dec_done) begin
        result_q[s] <= dec_result_i;
      end
    end

    // The opcode is reset, because the dispatcher follows the opcode at the dispatch read
    // pointer also while no job waits there.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        opcode_q[s] <= '0;
      end else if (start_fire && 32'(alloc_q) == s) begin
        opcode_q[s] <= start_fetch_error ? '0 : start_desc_i[7:0];
      end
    end

    // COMPLETION ENTRY
    logic ok;
    assign ok = status_q[s] == 8'(StOk);

    always_comb begin
      entry_o[s]                 = '0;
      entry_o[s].tag             = tag_q[s];
      entry_o[s].status          = status_q[s];
      entry_o[s].queue_id        = 2'(queue_q[s]);
      entry_o[s].opcode          = opcode_q[s];
      entry_o[s].index           = index_q[s];
      entry_o[s].harq_incomplete = result_q[s].harq_incomplete;
      if (ok) begin
        entry_o[s].tb_crc_ok        = result_q[s].tb_crc_ok;
        entry_o[s].cb_crc_all       = result_q[s].cb_crc_all;
        entry_o[s].cb_done          = result_q[s].cb_done;
        entry_o[s].total_iterations = result_q[s].total_iterations;
        entry_o[s].max_iterations   = result_q[s].max_iterations;
        entry_o[s].syndrome_weight  = result_q[s].syndrome_weight;
        entry_o[s].decode_cycles    = result_q[s].decode_cycles;
        entry_o[s].hazard_stalls    = result_q[s].hazard_stalls;
        entry_o[s].bank_stalls      = result_q[s].bank_stalls;
      end
    end

    // A slot still named in the dispatch queue is held back so that it is not
    // reused while that stale entry exists.
    assign done_o[s]     = state_q[s] == JobDone && !queued_q[s];
    assign job_kill_o[s] = state_q[s] == JobStop;

    // CODE TABLE REGISTRATION
    // Only the table fields of the descriptor view are read.
    /* verilator lint_off UNUSEDSIGNAL */
    code_load_desc_t load_desc;
    /* verilator lint_on UNUSEDSIGNAL */
    assign load_desc         = code_load_desc_t'(desc_q[s]);
    assign register_table[s] = code_load_ok;
    assign register_bg2[s]   = load_desc.bg2;
    assign register_addr[s]  = load_desc.table_addr[AxiAddrBits-1:0];
  end

  // ALLOCATION, FATAL STOP, TABLES
  logic [Queues-1:0] axi_error_ring;

  always_comb begin
    axi_error_ring = '0;
    jobs_open_o    = '0;
    code_load_open = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      axi_error_ring[queue_q[s]] |= axi_error[s];
      jobs_open_o[queue_q[s]] |= state_q[s] != JobFree;
      code_load_open |= engine_open_q[s] && opcode_q[s] == 8'(OpCodeLoad);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q      <= '0;
      fatal_q      <= 1'b0;
      loaded_q     <= '0;
      table_addr_q <= '0;
    end else begin
      if (start_fire) begin
        alloc_q <= alloc_q + 1'b1;
      end
      if (|drain_expired) begin
        fatal_q <= 1'b1;
      end
      for (int s = 0; s < Slots; s++) begin
        if (register_table[s]) begin
          loaded_q[register_bg2[s]]     <= 1'b1;
          table_addr_q[register_bg2[s]] <= register_addr[s];
        end
      end
    end
  end

  assign fatal_o             = fatal_q;
  assign busy_o              = |jobs_open_o;
  assign err_drain_timeout_o = |drain_expired;
  assign err_axi_job_o       = axi_error_ring;
  assign table_loaded_o      = loaded_q;
  assign table_addr_o        = table_addr_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  job_id_t retire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= '0;
    end else if (free_valid_i) begin
      retire_q <= retire_q + 1'b1;
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_timer_check
    timer_stops_at_commit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        timer_on_q[s] |-> state_q[s] inside {JobRun, JobStop})
    else $error("abj_job_ctrl: timer of slot %0d runs outside run and stop", s);
  end

  free_in_start_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> free_job_i == retire_q)
  else $error("abj_job_ctrl: completion out of start order");

  free_done_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> done_o[free_job_i])
  else $error("abj_job_ctrl: completion of a job that is not done");

  engine_done_open_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    load_done_valid |-> engine_open_q[load_done_job]
                        && state_q[load_done_job] inside {JobRun, JobStop}
  )
  else $error("abj_job_ctrl: code load result for a slot without a running load");

  dec_done_open_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    dec_result_valid_i |-> engine_open_q[dec_result_i.id]
                           && state_q[dec_result_i.id] inside {JobRun, JobStop}
  )
  else $error("abj_job_ctrl: decoder result for a slot without a running job");

  killed_only_when_stopped_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    load_done_valid && load_done_status == StAborted |-> state_q[load_done_job] == JobStop
  )
  else $error("abj_job_ctrl: table read killed for a running job");

  dispatch_no_overflow_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    32'(disp_count_q) <= Slots && !(start_fire && start_run && !disp_pop && 32'(disp_count_q) == Slots)
  )
  else $error("abj_job_ctrl: dispatch queue overflow");

  dec_start_has_table_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_start_valid_o && disp_ldpc |-> loaded_q[disp_bg2] && !code_load_open)
  else $error("abj_job_ctrl: LDPC job dispatched without a registered code table");

  dec_start_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    dec_start_valid_o && !dec_start_ready_i |=> dec_start_valid_o && $stable(
      dec_start_o
  ))
  else $error("abj_job_ctrl: decoder start changed before it was taken");

  no_start_quiesced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_i || fatal_q |-> !start_fire)
  else $error("abj_job_ctrl: job started while quiesced or stopped");
`endif

endmodule
