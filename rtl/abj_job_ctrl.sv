// Job slots from start to completion, dispatch to both engines, abort, timeout and CODE_LOAD.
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

    // JOB START (start ready does not depend on start valid)
    input  logic                     start_valid_i,
    output logic                     start_ready_o,
    input  logic      [RingBits-1:0] start_queue_i,
    input  logic      [        15:0] start_index_i,
    input  desc_raw_t                start_desc_i,
    input  status_e                  start_verdict_i,
    input  job_kind_t                start_kind_i,

    // START CONDITIONS
    output logic [       1:0] slot_free_o,  // [0] other jobs, [1] LDPC_ENC jobs
    output logic              enc_room_o,
    output logic              load_idle_o,
    output logic [Queues-1:0] ring_held_o,

    // DECODER PATH (start ready must not depend on start valid)
    output logic        dec_start_valid_o,
    input  logic        dec_start_ready_i,
    output job_t        dec_start_o,
    input  logic        dec_result_valid_i,
    input  job_result_t dec_result_i,

    // ENCODER PATH (start ready must not depend on start valid)
    output logic        enc_start_valid_o,
    input  logic        enc_start_ready_i,
    output job_t        enc_start_o,
    input  logic        enc_result_valid_i,
    input  job_result_t enc_result_i,

    output logic [Slots-1:0]      job_kill_o,
    input  logic [Slots-1:0][1:0] job_error_i,  // failing AXI response of each slot, from the DMA

    // TABLE DMA CLIENT
    output logic     table_req_valid_o,
    input  logic     table_req_ready_i,
    output dma_req_t table_req_o,
    input  logic     table_valid_i,
    output logic     table_ready_o,
    input  dma_rd_t  table_i,

    // COMPLETION
    output job_id_t    [     Slots-1:0] order_job_o,  // jobs in the order their entries are ready
    output logic       [JobIdWidth:0]   order_end_o,
    output cpl_entry_t [     Slots-1:0] entry_o,
    input  logic                        free_valid_i,
    input  job_id_t                     free_job_i,

    // STATUS
    output logic                   fatal_o,
    output logic                   busy_o,
    output logic      [Queues-1:0] jobs_open_o,
    output logic                   err_drain_timeout_o,
    output logic      [Queues-1:0] err_axi_job_o,
    output logic      [       1:0] table_loaded_o,       // [0] BG1, [1] BG2
    output axi_addr_t [       1:0] table_addr_o
);

  localparam int unsigned SideSlots = Slots - 1;  // slots one side may hold
  localparam int unsigned EncPlaces = 2;          // encoder jobs, one encoding and one waiting
  localparam int unsigned CountBits = $clog2(Slots + 1);
  localparam int unsigned Paths     = 2;
  localparam int unsigned PathDec   = 0;
  localparam int unsigned PathEnc   = 1;

  typedef enum logic [1:0] {
    JobFree,
    JobRun,
    JobStop,
    JobDone
  } job_state_e;

  typedef logic [JobIdWidth:0] order_ptr_t;

  // SLOT STATE
  job_state_e  [Slots-1:0]               state_q;
  logic        [Slots-1:0][RingBits-1:0] queue_q;
  logic        [Slots-1:0]               enc_q;  // LDPC_ENC side of the slot rule
  logic        [Slots-1:0]               engine_open_q;
  logic        [Slots-1:0]               queued_q;
  logic        [Slots-1:0]               table_wait_q;  // started behind a running CODE_LOAD
  logic        [Slots-1:0][   Slots-1:0] older_q;  // older jobs of the ring not yet ready
  logic        [Slots-1:0]               ordered_q;
  logic        [Slots-1:0]               timer_on_q;
  logic        [Slots-1:0][        31:0] timer_q;
  logic        [Slots-1:0][         7:0] status_q;
  logic        [Slots-1:0][        15:0] index_q;
  logic        [Slots-1:0][        31:0] tag_q;
  logic        [Slots-1:0][         7:0] opcode_q;
  desc_raw_t   [Slots-1:0]               desc_q;
  job_result_t [Slots-1:0]               result_q;
  logic                                  fatal_q;
  logic        [      1:0]               loaded_q;
  axi_addr_t   [      1:0]               table_addr_q;

  // SLOT COUNTS
  logic                                  any_free;
  job_id_t                               alloc;
  logic        [CountBits-1:0]           enc_held;
  logic        [CountBits-1:0]           other_held;
  logic        [CountBits-1:0]           enc_open;

  always_comb begin
    any_free   = 1'b0;
    alloc      = '0;
    enc_held   = '0;
    other_held = '0;
    enc_open   = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (state_q[s] == JobFree) begin
        any_free = 1'b1;
        alloc    = job_id_t'(s);
      end else if (enc_q[s]) begin
        enc_held = enc_held + 1'b1;
      end else begin
        other_held = other_held + 1'b1;
      end
      if (enc_q[s] && state_q[s] inside {JobRun, JobStop}) begin
        enc_open = enc_open + 1'b1;
      end
    end
  end

  // START
  logic        start_fire;
  logic        start_fetch_error;
  logic        start_run;
  status_e     start_status;
  logic  [7:0] start_opcode;
  logic        start_code_load;
  logic        start_needs_table;
  logic  [1:0] path_push;
  logic        load_start_ready;

  // Only the HARQ field of the descriptor view is read.
  /* verilator lint_off UNUSEDSIGNAL */
  ldpc_desc_t start_ldpc_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       start_harq_on;

  assign start_ldpc_desc   = ldpc_desc_t'(start_desc_i);
  assign start_harq_on     = !start_fetch_error && start_opcode == 8'(OpLdpc)
                             && start_ldpc_desc.ctrl.harq != 2'(HarqOff);

  assign start_ready_o     = any_free && !quiesce_i && !fatal_q;
  assign start_fire        = start_valid_i && start_ready_o;
  assign start_fetch_error = start_verdict_i inside {StSlvErr, StDecErr};
  assign start_opcode      = start_desc_i[7:0];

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

  // The opcode class comes decoded from the descriptor checks, which keeps the wide descriptor
  // multiplexer out of the start decisions.
  assign start_code_load      = start_run && start_kind_i.code_load;
  assign start_needs_table    = start_run && start_kind_i.table_job;
  assign path_push[PathDec]   = start_fire && start_run && !start_kind_i.code_load
                                && !start_kind_i.encode;
  assign path_push[PathEnc]   = start_fire && start_run && start_kind_i.encode;

  // START CONDITIONS
  for (genvar q = 0; q < Queues; q++) begin : gen_held
    always_comb begin
      ring_held_o[q] = 1'b0;
      for (int s = 0; s < Slots; s++) begin
        ring_held_o[q] |= 32'(queue_q[s]) == q && state_q[s] == JobDone && older_q[s] != '0;
      end
    end
  end

  assign slot_free_o[0] = any_free && 32'(other_held) < SideSlots;
  assign slot_free_o[1] = any_free && 32'(enc_held) < SideSlots;
  assign enc_room_o     = 32'(enc_open) < EncPlaces;
  assign load_idle_o    = load_start_ready;

  // CODE LOAD ENGINE
  // A CODE_LOAD goes to the loader at its start, which the start conditions hold back until the
  // loader is idle.
  logic    load_start_valid;
  logic    load_done_valid;
  job_id_t load_done_job;
  status_e load_done_status;
  // Only the table fields of the descriptor view are read.
  /* verilator lint_off UNUSEDSIGNAL */
  code_load_desc_t start_load_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_load_desc  = code_load_desc_t'(start_desc_i);
  assign load_start_valid = start_fire && start_code_load;

  abj_code_load u_code_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_valid_i (load_start_valid),
      .start_ready_o (load_start_ready),
      .start_job_i   (alloc),
      .start_addr_i  (start_load_desc.table_addr[AxiAddrBits-1:0]),
      .start_bg2_i   (start_load_desc.bg2),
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

  // DISPATCH
  // Each engine takes its jobs in start order from a queue of slot numbers. An LDPC or LDPC_ENC
  // job takes its code table at dispatch. It waits while a CODE_LOAD that started before it
  // runs, and completes with NO_CODE_TABLE without reaching its engine when its base graph has
  // none. Valid is raised only with ready, so a job stopped before dispatch leaves the queue
  // and a presented start never has to be withdrawn.
  logic    [Paths-1:0] path_ready;
  logic    [Paths-1:0] path_start;
  logic    [Paths-1:0] path_pop;
  job_id_t [Paths-1:0] path_job;
  logic    [Paths-1:0] no_table_q;
  job_id_t [Paths-1:0] no_table_job_q;

  assign path_ready[PathDec] = dec_start_ready_i;
  assign path_ready[PathEnc] = enc_start_ready_i;

  for (genvar p = 0; p < Paths; p++) begin : gen_path
    job_id_t [Slots-1:0] fifo_q;
    job_id_t             wr_q;
    job_id_t             rd_q;
    logic    [JobIdWidth:0] count_q;
    logic                any;
    logic                run;
    logic                needs_table;
    logic                table_ok;
    logic                no_table;

    assign path_job[p]  = fifo_q[rd_q];
    assign any          = count_q != '0;
    assign run          = any && state_q[path_job[p]] == JobRun;
    assign needs_table  = p == PathEnc || opcode_q[path_job[p]] == 8'(OpLdpc);
    assign table_ok     = loaded_q[desc_q[path_job[p]][8]];
    assign no_table     = run && needs_table && !table_wait_q[path_job[p]] && !table_ok;
    assign path_start[p] = run && !(needs_table && (table_wait_q[path_job[p]] || !table_ok))
                           && path_ready[p];
    assign path_pop[p]  = any && (!run || path_start[p] || no_table);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_q    <= '0;
        rd_q    <= '0;
        count_q <= '0;
      end else begin
        if (path_push[p]) begin
          wr_q <= wr_q + 1'b1;
        end
        if (path_pop[p]) begin
          rd_q <= rd_q + 1'b1;
        end
        count_q <= count_q + (JobIdWidth + 1)'(path_push[p]) - (JobIdWidth + 1)'(path_pop[p]);
      end
    end

    // The entries are reset because the dispatch decode reads the entry at the read pointer
    // while the queue is empty.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fifo_q <= '0;
      end else if (path_push[p]) begin
        fifo_q[wr_q] <= alloc;
      end
    end

    // The completion of a job without a code table is registered, so that the dispatch decode
    // stays out of the slot state and the job timer.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        no_table_q[p]     <= 1'b0;
        no_table_job_q[p] <= '0;
      end else begin
        no_table_q[p] <= no_table;
        if (no_table) begin
          no_table_job_q[p] <= path_job[p];
        end
      end
    end
  end

  // The opcode comes from the slot record, which holds 0 after a fetch error.
  function automatic job_t job_view(job_id_t id, logic [RingBits-1:0] queue, logic [15:0] index,
                                    logic [8*DescBytes-1:8] desc, logic [7:0] opcode);
    return '{id: id, queue_id: 2'(queue), index: index, desc: {desc, opcode}};
  endfunction

  job_id_t dec_job;
  job_id_t enc_job;

  assign dec_start_valid_o = path_start[PathDec];
  assign enc_start_valid_o = path_start[PathEnc];
  assign dec_job     = path_job[PathDec];
  assign enc_job     = path_job[PathEnc];
  assign dec_start_o = job_view(dec_job, queue_q[dec_job], index_q[dec_job],
                                desc_q[dec_job][8*DescBytes-1:8], opcode_q[dec_job]);
  assign enc_start_o = job_view(enc_job, queue_q[enc_job], index_q[enc_job],
                                desc_q[enc_job][8*DescBytes-1:8], opcode_q[enc_job]);

  // READY ORDER
  // An entry is ready once its job has ended and every older job of its ring is ready. Entries
  // that become ready in one cycle enter the order lowest ring first.
  logic       [Slots-1:0]                 ready_now;
  logic       [Slots-1:0][JobIdWidth-1:0] ready_rank;
  logic       [CountBits-1:0]             ready_count;
  job_id_t    [Slots-1:0]                 order_q;
  order_ptr_t                             order_end_q;
  logic       [Slots-1:0]                 start_older;

  for (genvar s = 0; s < Slots; s++) begin : gen_ready
    assign ready_now[s] = state_q[s] == JobDone && !queued_q[s] && !ordered_q[s]
                          && older_q[s] == '0;
  end

  always_comb begin
    ready_count = '0;
    for (int s = 0; s < Slots; s++) begin
      ready_count   = ready_count + CountBits'(ready_now[s]);
      ready_rank[s] = '0;
      for (int t = 0; t < Slots; t++) begin
        if (ready_now[t] && queue_q[t] < queue_q[s]) begin
          ready_rank[s] = ready_rank[s] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < Slots; t++) begin : gen_start_older
    assign start_older[t] = state_q[t] != JobFree && queue_q[t] == start_queue_i && !ordered_q[t]
                            && !ready_now[t];
  end

  // Each place of the order list takes the ready slot whose rank lands on it.
  logic    [Slots-1:0] order_load;
  job_id_t [Slots-1:0] order_next;

  always_comb begin
    order_load = '0;
    order_next = order_q;
    for (int e = 0; e < Slots; e++) begin
      for (int s = 0; s < Slots; s++) begin
        if (ready_now[s]
            && job_id_t'(order_end_q[JobIdWidth-1:0] + ready_rank[s]) == job_id_t'(e)) begin
          order_load[e] = 1'b1;
          order_next[e] = job_id_t'(s);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q     <= '0;
      order_end_q <= '0;
    end else begin
      for (int e = 0; e < Slots; e++) begin
        if (order_load[e]) begin
          order_q[e] <= order_next[e];
        end
      end
      order_end_q <= order_end_q + order_ptr_t'(ready_count);
    end
  end

  assign order_job_o = order_q;
  assign order_end_o = order_end_q;

  // SLOTS
  logic      [Slots-1:0] drain_expired;
  logic      [Slots-1:0] axi_error;
  logic      [Slots-1:0] register_table;
  logic      [Slots-1:0] register_bg2;
  axi_addr_t [Slots-1:0] register_addr;

  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    logic    load_done;
    logic    dec_done;
    logic    enc_done;
    logic    no_table;
    logic    engine_done;
    status_e engine_status;
    logic    expired;
    logic    dispatched;
    logic    popped;
    logic    code_load_ok;
    logic    starting;
    logic    failed;
    status_e fail_status;

    assign starting = start_fire && alloc == job_id_t'(s);
    assign load_done = load_done_valid && load_done_job == job_id_t'(s);
    assign dec_done = dec_result_valid_i && dec_result_i.id == job_id_t'(s);
    assign enc_done = enc_result_valid_i && enc_result_i.id == job_id_t'(s);
    assign no_table = (no_table_q[PathDec] && no_table_job_q[PathDec] == job_id_t'(s))
                      || (no_table_q[PathEnc] && no_table_job_q[PathEnc] == job_id_t'(s));
    assign engine_done = load_done || dec_done || enc_done || no_table;
    assign engine_status = load_done ? load_done_status :
                           no_table ? StNoCodeTable :
                           dec_done ? status_e'(dec_result_i.status)
                                    : status_e'(enc_result_i.status);
    assign expired = timer_on_q[s] && timer_q[s] == '0;
    assign dispatched = (path_start[PathDec] && path_job[PathDec] == job_id_t'(s))
                        || (path_start[PathEnc] && path_job[PathEnc] == job_id_t'(s));
    assign popped = (path_pop[PathDec] && path_job[PathDec] == job_id_t'(s))
                    || (path_pop[PathEnc] && path_job[PathEnc] == job_id_t'(s));
    assign failed = job_error_i[s][1];
    assign code_load_ok = load_done && load_done_status == StOk && state_q[s] == JobRun && !failed;
    assign fail_status = job_error_i[s] == 2'(AxiRespDecErr) ? StDecErr : StSlvErr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[s]       <= JobFree;
        queue_q[s]       <= '0;
        enc_q[s]         <= 1'b0;
        engine_open_q[s] <= 1'b0;
        queued_q[s]      <= 1'b0;
        table_wait_q[s]  <= 1'b0;
        older_q[s]       <= '0;
        ordered_q[s]     <= 1'b0;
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
        if (popped) begin
          queued_q[s] <= 1'b0;
        end
        if (engine_done) begin
          engine_open_q[s] <= 1'b0;
        end
        if (load_done_valid) begin
          table_wait_q[s] <= 1'b0;
        end
        older_q[s] <= older_q[s] & ~ready_now;
        if (ready_now[s]) begin
          ordered_q[s] <= 1'b1;
        end

        unique case (state_q[s])
          JobFree: begin
            if (starting) begin
              state_q[s]      <= start_run ? JobRun : JobDone;
              queue_q[s]      <= start_queue_i;
              enc_q[s]        <= start_kind_i.encode;
              engine_open_q[s] <= start_code_load;
              queued_q[s]     <= start_run && !start_code_load;
              table_wait_q[s] <= start_needs_table && !load_start_ready;
              older_q[s]      <= start_older;
              ordered_q[s]    <= 1'b0;
              status_q[s]     <= start_status;
              timer_q[s]      <= job_timeout_i;
              timer_on_q[s]   <= start_run && job_timeout_i != '0;
            end
          end

          // A failing response stops the job as an abort does, and its code is the status. The
          // response reaches job control ahead of the engine, so an engine result in the same
          // cycle can only close a job that failed. A commit in the same cycle as an abort or
          // timeout wins.
          JobRun: begin
            if (failed) begin
              state_q[s]    <= engine_done ? JobDone : JobStop;
              status_q[s]   <= fail_status;
              axi_error[s]  <= 1'b1;
              timer_q[s]    <= drain_timeout_i;
              timer_on_q[s] <= !engine_done && drain_timeout_i != '0;
            end else if (engine_done) begin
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
            if (free_valid_i && free_job_i == job_id_t'(s)) begin
              state_q[s]   <= JobFree;
              ordered_q[s] <= 1'b0;
            end
          end

          default: state_q[s] <= JobFree;
        endcase
      end
    end

    // JOB RECORD
    always_ff @(posedge clk_i) begin
      if (starting) begin
        index_q[s]  <= start_index_i;
        tag_q[s]    <= start_fetch_error ? '0 : start_desc_i[63:32];
        desc_q[s]   <= start_desc_i;
        // A HARQ job that never reaches its engine has written nothing of its buffer.
        result_q[s] <= '0;
        result_q[s].harq_incomplete <= start_harq_on;
      end else if (dec_done) begin
        result_q[s] <= dec_result_i;
      end else if (enc_done) begin
        result_q[s] <= enc_result_i;
      end
    end

    // The opcode is reset, because the dispatchers follow the opcode at their read pointers
    // also while no job waits there.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        opcode_q[s] <= '0;
      end else if (starting) begin
        opcode_q[s] <= start_fetch_error ? '0 : start_opcode;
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
      entry_o[s].harq_incomplete = result_q[s].harq_incomplete
                                   && !(status_q[s] inside {8'(StDescError), 8'(StNoCodeTable)});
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

  // FATAL STOP, TABLES
  logic [Queues-1:0] axi_error_ring;

  always_comb begin
    axi_error_ring = '0;
    jobs_open_o    = '0;
    for (int s = 0; s < Slots; s++) begin
      axi_error_ring[queue_q[s]] |= axi_error[s];
      jobs_open_o[queue_q[s]] |= state_q[s] != JobFree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q      <= 1'b0;
      loaded_q     <= '0;
      table_addr_q <= '0;
    end else begin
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
  for (genvar s = 0; s < Slots; s++) begin : g_slot_check
    timer_stops_at_commit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        timer_on_q[s] |-> state_q[s] inside {JobRun, JobStop})
    else $error("abj_job_ctrl: timer of slot %0d runs outside run and stop", s);

    logic [Slots-1:0] ring_open;
    for (genvar t = 0; t < Slots; t++) begin : g_ring_open
      assign ring_open[t] = state_q[t] != JobFree && queue_q[t] == queue_q[s] && !ordered_q[t]
                            && t != s;
    end

    older_same_ring_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[s] != JobFree |-> (older_q[s] & ~ring_open) == '0)
    else $error("abj_job_ctrl: slot %0d waits for a slot that is no older job of its ring", s);

    ready_one_per_ring_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ready_now[s] |-> (ready_now & ring_open) == '0)
    else $error("abj_job_ctrl: two entries of the ring of slot %0d ready in one cycle", s);

    ordered_done_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ordered_q[s] |-> state_q[s] == JobDone)
    else $error("abj_job_ctrl: slot %0d in the completion order before its job ended", s);

    one_engine_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $onehot0({load_done_valid && load_done_job == job_id_t'(s),
                  dec_result_valid_i && dec_result_i.id == job_id_t'(s),
                  enc_result_valid_i && enc_result_i.id == job_id_t'(s)}))
    else $error("abj_job_ctrl: two engines report slot %0d in one cycle", s);
  end

  free_ordered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid_i |-> state_q[free_job_i] == JobDone && ordered_q[free_job_i])
  else $error("abj_job_ctrl: completion of slot %0d before its entry was ready", free_job_i);

  start_side_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_fire |-> slot_free_o[start_kind_i.encode])
  else $error("abj_job_ctrl: job started past the slots of its side");

  job_kind_t start_kind_seen;
  assign start_kind_seen = start_fetch_error ? '0 : job_kind_t'{
      code_load: start_opcode == 8'(OpCodeLoad),
      encode: start_opcode == 8'(OpLdpcEnc),
      table_job: start_opcode inside {8'(OpLdpc), 8'(OpLdpcEnc)}
  };

  start_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_fire |-> start_kind_i == start_kind_seen)
  else $error("abj_job_ctrl: opcode class differs from the opcode");

  start_engine_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_fire && start_run |-> (start_opcode != 8'(OpCodeLoad) || load_start_ready)
                                               && (start_opcode != 8'(OpLdpcEnc) || enc_room_o))
  else $error("abj_job_ctrl: job started with no room in its engine");

  start_not_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_fire |-> !ring_held_o[start_queue_i])
  else $error("abj_job_ctrl: job started on a ring that waits for an older entry");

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
    dec_result_valid_i |-> engine_open_q[dec_result_i.id] && !enc_q[dec_result_i.id]
                           && state_q[dec_result_i.id] inside {JobRun, JobStop}
  )
  else $error("abj_job_ctrl: decoder result for a slot without a running job");

  enc_done_open_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    enc_result_valid_i |-> engine_open_q[enc_result_i.id] && enc_q[enc_result_i.id]
                           && state_q[enc_result_i.id] inside {JobRun, JobStop}
  )
  else $error("abj_job_ctrl: encoder result for a slot without a running encode job");

  killed_only_when_stopped_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    load_done_valid && load_done_status == StAborted |-> state_q[load_done_job] == JobStop
  )
  else $error("abj_job_ctrl: table read killed for a running job");

  for (genvar p = 0; p < Paths; p++) begin : g_path_check
    dispatch_no_overflow_a :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      32'(gen_path[p].count_q) <= Slots
      && !(path_push[p] && !path_pop[p] && 32'(gen_path[p].count_q) == Slots)
    )
    else $error("abj_job_ctrl: dispatch queue %0d overflow", p);

    start_has_table_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     path_start[p] && gen_path[p].needs_table
                     |-> loaded_q[desc_q[path_job[p]][8]] && !table_wait_q[path_job[p]])
    else $error("abj_job_ctrl: job dispatched without a registered code table");
  end

  dec_start_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    dec_start_valid_o && !dec_start_ready_i |=> dec_start_valid_o && $stable(
      dec_start_o
  ))
  else $error("abj_job_ctrl: decoder start changed before it was taken");

  enc_start_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    enc_start_valid_o && !enc_start_ready_i |=> enc_start_valid_o && $stable(
      enc_start_o
  ))
  else $error("abj_job_ctrl: encoder start changed before it was taken");

  no_start_quiesced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_i || fatal_q |-> !start_fire)
  else $error("abj_job_ctrl: job started while quiesced or stopped");
`endif

endmodule
