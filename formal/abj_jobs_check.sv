// Per-ring completion order and exactly-once completion proof harness for the job slots.
module abj_jobs_check
  import abj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // JOB CONTROL
    input logic          quiesce_i,
    input logic    [2:0] job_timeout_i,
    input logic    [2:0] drain_timeout_i,
    input logic    [3:0] aborting_i,
    input logic          start_valid_i,
    input logic    [1:0] start_queue_i,
    input logic    [7:0] start_opcode_i,
    input logic          start_bg2_i,
    input status_e       start_verdict_i,
    input logic          dec_start_ready_i,
    input logic          dec_result_valid_i,
    input job_id_t       dec_result_id_i,
    input logic    [7:0] dec_result_status_i,
    input logic          enc_start_ready_i,
    input logic          enc_result_valid_i,
    input job_id_t       enc_result_id_i,
    input logic    [7:0] enc_result_status_i,
    input logic          table_req_ready_i,
    input logic          table_valid_i,
    input logic    [1:0] table_resp_i,
    input logic          table_killed_i,
    input logic          table_header_ok_i,
    input logic    [3:0][1:0] job_error_i,

    // COMPLETION RING
    input logic [ 3:0] cpl_size_i,
    input logic [15:0] cpl_cons_i,
    input logic        cpl_enable_i,
    input logic        cpl_restart_i,
    input logic        cpl_req_ready_i,
    input logic        cpl_data_ready_i,
    input logic        cpl_rsp_valid_i,
    input logic [ 1:0] cpl_rsp_resp_i
);

  localparam int unsigned Slots = AbjDefaultCfg.JobSlots;

  typedef logic [2:0] seq_t;  // start and ready numbers, wide enough for twice the slots
  typedef logic [1:0] ring_t;

  // DESIGN
  logic                    start_ready;
  desc_raw_t               start_desc;
  job_kind_t               start_kind;
  logic        [      1:0] slot_free;
  logic                    enc_room;
  logic                    load_idle;
  logic        [      3:0] ring_held;
  logic                    dec_start_valid;
  job_t                    dec_start;
  job_result_t             dec_result;
  logic                    enc_start_valid;
  job_t                    enc_start;
  job_result_t             enc_result;
  logic        [Slots-1:0] job_kill;
  logic                    table_req_valid;
  dma_req_t                table_req;
  logic                    table_ready;
  dma_rd_t                 table_beat;
  job_id_t     [Slots-1:0] order_job;
  logic        [      2:0] order_end;
  cpl_entry_t  [Slots-1:0] entry;
  logic                    free_valid;
  job_id_t                 free_job;
  logic                    fatal;
  logic                    busy;
  logic        [      3:0] jobs_open;
  logic                    err_drain_timeout;
  logic        [      3:0] err_axi_job;
  logic        [      1:0] table_loaded;
  axi_addr_t   [      1:0] table_addr;
  logic                    cpl_req_valid;
  dma_req_t                cpl_req;
  logic                    cpl_data_valid;
  dma_wr_t                 cpl_data;
  logic                    cpl_rsp_ready;
  dma_wr_rsp_t             cpl_rsp;
  logic        [     15:0] cpl_prod;
  logic                    cpl_stopped;
  logic                    err_cpl_write;
  logic                    irq_cpl;

  // The header check passes or fails as the free input says.
  always_comb begin
    start_desc        = '0;
    start_desc[7:0]   = start_opcode_i;
    start_desc[8]     = start_bg2_i;
    dec_result        = '0;
    dec_result.id     = dec_result_id_i;
    dec_result.status = dec_result_status_i;
    enc_result        = '0;
    enc_result.id     = enc_result_id_i;
    enc_result.status = enc_result_status_i;
    table_beat        = '0;
    table_beat.last   = 1'b1;
    table_beat.resp   = table_resp_i;
    table_beat.killed = table_killed_i;
    table_beat.bytes  = 6'd32;
    if (table_header_ok_i) begin
      table_beat.data[31:0]    = CodeTableMagic;
      table_beat.data[39:32]   = u_job_ctrl.u_code_load.bg2_q ? 8'd2 : 8'd1;
      table_beat.data[79:64]   = u_job_ctrl.u_code_load.bg2_q ? 16'(Bg2Edges) : 16'(Bg1Edges);
      table_beat.data[103:96]  = u_job_ctrl.u_code_load.bg2_q ? 8'(Bg2Rows) : 8'(Bg1Rows);
      table_beat.data[119:112] = u_job_ctrl.u_code_load.bg2_q ? 8'(Bg2Cols) : 8'(Bg1Cols);
    end
    cpl_rsp.resp      = cpl_rsp_resp_i;
    cpl_rsp.killed    = 1'b0;
  end

  abj_job_ctrl u_job_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .quiesce_i          (quiesce_i),
      .job_timeout_i      (32'(job_timeout_i)),
      .drain_timeout_i    (32'(drain_timeout_i)),
      .aborting_i         (aborting_i),
      .start_valid_i      (start_valid_i),
      .start_ready_o      (start_ready),
      .start_queue_i      (start_queue_i),
      .start_index_i      (16'd0),
      .start_desc_i       (start_desc),
      .start_verdict_i    (start_verdict_i),
      .start_kind_i       (start_kind),
      .slot_free_o        (slot_free),
      .enc_room_o         (enc_room),
      .load_idle_o        (load_idle),
      .ring_held_o        (ring_held),
      .dec_start_valid_o  (dec_start_valid),
      .dec_start_ready_i  (dec_start_ready_i),
      .dec_start_o        (dec_start),
      .dec_result_valid_i (dec_result_valid_i),
      .dec_result_i       (dec_result),
      .enc_start_valid_o  (enc_start_valid),
      .enc_start_ready_i  (enc_start_ready_i),
      .enc_start_o        (enc_start),
      .enc_result_valid_i (enc_result_valid_i),
      .enc_result_i       (enc_result),
      .job_kill_o         (job_kill),
      .job_error_i        (job_error_i),
      .table_req_valid_o  (table_req_valid),
      .table_req_ready_i  (table_req_ready_i),
      .table_req_o        (table_req),
      .table_valid_i      (table_valid_i),
      .table_ready_o      (table_ready),
      .table_i            (table_beat),
      .order_job_o        (order_job),
      .order_end_o        (order_end),
      .entry_o            (entry),
      .free_valid_i       (free_valid),
      .free_job_i         (free_job),
      .fatal_o            (fatal),
      .busy_o             (busy),
      .jobs_open_o        (jobs_open),
      .err_drain_timeout_o(err_drain_timeout),
      .err_axi_job_o      (err_axi_job),
      .table_loaded_o     (table_loaded),
      .table_addr_o       (table_addr)
  );

  abj_cpl u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fatal_i        (fatal),
      .base_i         ('0),
      .size_i         (cpl_size_i),
      .cons_i         (cpl_cons_i),
      .cons_write_i   (1'b0),
      .enable_i       (cpl_enable_i),
      .restart_i      (cpl_restart_i),
      .irq_threshold_i(16'd0),
      .irq_timer_i    (32'd0),
      .bus_b_valid_i  (1'b0),
      .bus_b_error_i  (1'b0),
      .order_job_i    (order_job),
      .order_end_i    (order_end),
      .entry_i        (entry),
      .free_valid_o   (free_valid),
      .free_job_o     (free_job),
      .wr_req_valid_o (cpl_req_valid),
      .wr_req_ready_i (cpl_req_ready_i),
      .wr_req_o       (cpl_req),
      .wr_valid_o     (cpl_data_valid),
      .wr_ready_i     (cpl_data_ready_i),
      .wr_o           (cpl_data),
      .wr_rsp_valid_i (cpl_rsp_valid_i),
      .wr_rsp_ready_o (cpl_rsp_ready),
      .wr_rsp_i       (cpl_rsp),
      .prod_o         (cpl_prod),
      .stopped_o      (cpl_stopped),
      .err_write_o    (err_cpl_write),
      .irq_cpl_o      (irq_cpl)
  );

  // RESET FIRST
  // Formal only: the first cycle is a reset, taken from an initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ENVIRONMENT
  // The engines answer their open jobs in any order, each slot once.
  logic             start_fire;
  logic             dec_fire;
  logic             enc_fire;
  logic             table_req_fire;
  logic             cpl_data_fire;
  logic [Slots-1:0] dec_open_q;
  logic [Slots-1:0] enc_open_q;
  logic             table_open_q;  // table read accepted, beat not returned
  logic [      2:0] cpl_owed_q;  // completion writes with data taken and no response
  logic             start_encode;
  logic             start_runs;
  logic             start_room;

  assign start_fire     = start_valid_i && start_ready;
  assign dec_fire       = dec_start_valid && dec_start_ready_i;
  assign enc_fire       = enc_start_valid && enc_start_ready_i;
  assign table_req_fire = table_req_valid && table_req_ready_i;
  assign cpl_data_fire  = cpl_data_valid && cpl_data_ready_i;

  // The opcode class of the descriptor checks, and the start conditions of abj_queue

  assign start_encode = !(start_verdict_i inside {StSlvErr, StDecErr})
                        && start_opcode_i == 8'(OpLdpcEnc);
  assign start_kind   = (start_verdict_i inside {StSlvErr, StDecErr}) ? '0 : job_kind_t'{
      code_load: start_opcode_i == 8'(OpCodeLoad),
      encode: start_opcode_i == 8'(OpLdpcEnc),
      table_job: start_opcode_i inside {8'(OpLdpc), 8'(OpLdpcEnc)}
  };
  assign start_runs   = start_verdict_i == StOk && !aborting_i[start_queue_i];
  assign start_room   = !start_runs
                        || (start_opcode_i == 8'(OpCodeLoad) ? load_idle : !start_encode || enc_room);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_open_q   <= '0;
      enc_open_q   <= '0;
      table_open_q <= 1'b0;
      cpl_owed_q   <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (dec_fire && 32'(dec_start.id) == s) begin
          dec_open_q[s] <= 1'b1;
        end else if (dec_result_valid_i && 32'(dec_result_id_i) == s) begin
          dec_open_q[s] <= 1'b0;
        end
        if (enc_fire && 32'(enc_start.id) == s) begin
          enc_open_q[s] <= 1'b1;
        end else if (enc_result_valid_i && 32'(enc_result_id_i) == s) begin
          enc_open_q[s] <= 1'b0;
        end
      end
      if (table_req_fire) begin
        table_open_q <= 1'b1;
      end else if (table_valid_i) begin
        table_open_q <= 1'b0;
      end
      cpl_owed_q <= cpl_owed_q + 3'(cpl_data_fire) - 3'(cpl_rsp_valid_i);
    end
  end

  // A ring starts only while it is eligible, and the opcode of a start that passed its checks is
  // one of the four. A killed table read is reported only for a slot that is being stopped.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!start_valid_i
              || (!ring_held[start_queue_i] && slot_free[start_encode] && start_room));
      assume (start_verdict_i inside {StOk, StDescError, StSlvErr, StDecErr});
      assume (start_verdict_i != StOk
              || start_opcode_i inside {8'(OpLdpc), 8'(OpTurbo), 8'(OpCodeLoad), 8'(OpLdpcEnc)});
      assume (!dec_result_valid_i || dec_open_q[dec_result_id_i]);
      assume (!enc_result_valid_i || enc_open_q[enc_result_id_i]);
      assume (!table_valid_i || (table_open_q && !table_req_fire));
      assume (!table_valid_i || !table_killed_i || job_kill[table_req.job]);
      assume (!cpl_rsp_valid_i || cpl_owed_q != '0);
    end
  end

  // JOB RECORDS
  // Each start takes a number. A job is older than another of its ring when it started first.
  // The record marks a job ended when its slot is done and out of the dispatch queue, and ready
  // when it has ended and every older job of its ring is ready. Ready jobs are numbered in ready
  // order, the lower ring first within one cycle.
  logic [Slots-1:0]            open_q;
  ring_t [Slots-1:0]           ring_q;
  logic [Slots-1:0]            encode_q;
  logic [Slots-1:0][Slots-1:0] older_q;
  logic [Slots-1:0]            ready_q;
  seq_t [Slots-1:0]            ready_number_q;
  seq_t                        started_count_q;
  seq_t                        freed_count_q;
  seq_t                        ready_count_q;
  logic [Slots-1:0]            ended;
  logic [Slots-1:0]            ready_now;
  seq_t [Slots-1:0]            ready_rank;
  seq_t                        ready_step;
  logic [Slots-1:0]            same_ring;

  for (genvar s = 0; s < Slots; s++) begin : g_ended
    assign ended[s]     = open_q[s] && u_job_ctrl.state_q[s] == 2'd3 && !u_job_ctrl.queued_q[s];
    assign ready_now[s] = ended[s] && !ready_q[s] && (older_q[s] & ~ready_q) == '0;
    assign same_ring[s] = open_q[s] && ring_q[s] == start_queue_i;
  end

  always_comb begin
    ready_step = '0;
    for (int s = 0; s < Slots; s++) begin
      ready_step = ready_step + seq_t'(ready_now[s]);
      ready_rank[s] = '0;
      for (int t = 0; t < Slots; t++) begin
        if (ready_now[t] && ring_q[t] < ring_q[s]) begin
          ready_rank[s] = ready_rank[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= '0;
      ring_q          <= '0;
      encode_q        <= '0;
      older_q         <= '0;
      ready_q         <= '0;
      ready_number_q  <= '0;
      started_count_q <= '0;
      freed_count_q   <= '0;
      ready_count_q   <= '0;
    end else begin
      if (start_fire) begin
        started_count_q <= started_count_q + 1'b1;
      end
      if (free_valid) begin
        freed_count_q <= freed_count_q + 1'b1;
      end
      ready_count_q <= ready_count_q + ready_step;
      for (int s = 0; s < Slots; s++) begin
        if (ready_now[s]) begin
          ready_q[s]        <= 1'b1;
          ready_number_q[s] <= ready_count_q + ready_rank[s];
        end
        if (start_fire && u_job_ctrl.alloc == job_id_t'(s)) begin
          open_q[s]   <= 1'b1;
          ring_q[s]   <= start_queue_i;
          encode_q[s] <= start_encode;
          older_q[s]  <= same_ring;
          ready_q[s]  <= 1'b0;
        end else if (free_valid && free_job == job_id_t'(s)) begin
          open_q[s]  <= 1'b0;
          ready_q[s] <= 1'b0;
        end
        if (free_valid) begin
          older_q[s][free_job] <= 1'b0;
        end
      end
    end
  end

  // ENGINE RECORD
  // The slot in the table loader, and the engine whose dispatch queue holds each slot.
  job_id_t          load_job_q;
  logic [Slots-1:0] path_enc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_job_q <= '0;
      path_enc_q <= '0;
    end else begin
      if (start_fire && start_runs && start_opcode_i == 8'(OpCodeLoad)) begin
        load_job_q <= u_job_ctrl.alloc;
      end
      for (int s = 0; s < Slots; s++) begin
        if (start_fire && u_job_ctrl.alloc == job_id_t'(s)) begin
          path_enc_q[s] <= start_runs && start_opcode_i == 8'(OpLdpcEnc);
        end
      end
    end
  end

  // CODE TABLE RECORD
  // A job that takes a code table and starts while a CODE_LOAD is in the loader waits for it,
  // unless the CODE_LOAD commits in that cycle.
  logic             load_open_q;
  logic [Slots-1:0] table_wait_q;
  logic             start_table_job;

  assign start_table_job = start_fire && start_runs
                           && start_opcode_i inside {8'(OpLdpc), 8'(OpLdpcEnc)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_open_q  <= 1'b0;
      table_wait_q <= '0;
    end else begin
      if (start_fire && start_runs && start_opcode_i == 8'(OpCodeLoad)) begin
        load_open_q <= 1'b1;
      end else if (u_job_ctrl.load_done_valid) begin
        load_open_q <= 1'b0;
      end
      for (int s = 0; s < Slots; s++) begin
        if (u_job_ctrl.load_done_valid) begin
          table_wait_q[s] <= 1'b0;
        end
        if (start_fire && u_job_ctrl.alloc == job_id_t'(s)) begin
          table_wait_q[s] <= start_table_job && load_open_q && !u_job_ctrl.load_done_valid;
        end
      end
    end
  end

  // A failing response is reported only for a job whose engine has it open, because only then
  // can the job have transactions on the bus.
  for (genvar s = 0; s < Slots; s++) begin : g_error_env
    always_comb begin
      if (rst_ni) begin
        assume (!job_error_i[s][1] || dec_open_q[s] || enc_open_q[s]
                || (load_open_q && load_job_q == job_id_t'(s)));
      end
    end
  end

  // PROPERTIES
  seq_t open_count;
  logic [2:0] enc_count;
  logic [2:0] other_count;
  logic free_older_open;
  logic table_taken;
  job_id_t table_job;

  assign open_count = started_count_q - freed_count_q;

  always_comb begin
    enc_count   = '0;
    other_count = '0;
    for (int s = 0; s < Slots; s++) begin
      enc_count   = enc_count + 3'(open_q[s] && encode_q[s]);
      other_count = other_count + 3'(open_q[s] && !encode_q[s]);
    end
  end

  assign free_older_open = (older_q[free_job] & open_q) != '0;

  // A table is taken by a dispatch of an LDPC or LDPC_ENC job, or by a NO_CODE_TABLE verdict.
  always_comb begin
    table_taken = 1'b0;
    table_job   = '0;
    if (dec_fire && dec_start.desc[7:0] == 8'(OpLdpc)) begin
      table_taken = 1'b1;
      table_job   = dec_start.id;
    end else if (enc_fire) begin
      table_taken = 1'b1;
      table_job   = enc_start.id;
    end else if (u_job_ctrl.no_table_q[0]) begin
      table_taken = 1'b1;
      table_job   = u_job_ctrl.no_table_job_q[0];
    end else if (u_job_ctrl.no_table_q[1]) begin
      table_taken = 1'b1;
      table_job   = u_job_ctrl.no_table_job_q[1];
    end
  end

  always_comb begin
    if (rst_ni) begin
      slot_not_reused_c : assert (!start_fire || !open_q[u_job_ctrl.alloc]);
      free_only_open_c : assert (!free_valid || open_q[free_job]);
      free_only_ended_c : assert (!free_valid || ended[free_job]);
      free_in_ring_order_c : assert (!free_valid || !free_older_open);
      free_in_ready_order_c :
      assert (!free_valid || (ready_q[free_job] && ready_number_q[free_job] == freed_count_q));
      entry_only_ready_c :
      assert (!u_cpl.data_load || (ready_q[u_cpl.order_job_i[u_cpl.data_ptr_q[1:0]]]
                                   && open_q[u_cpl.order_job_i[u_cpl.data_ptr_q[1:0]]]));
      open_count_c : assert (32'(open_count) <= Slots);
      side_slots_c : assert (enc_count <= 3'd3 && other_count <= 3'd3);
      table_after_load_c : assert (!table_taken || !table_wait_q[table_job]);
      dec_no_encode_c : assert (!dec_fire || !encode_q[dec_start.id]);
      enc_only_encode_c :
      assert (!enc_fire || (encode_q[enc_start.id] && enc_start.desc[7:0] == 8'(OpLdpcEnc)));
    end
  end

  // STOP ON A FAILING RESPONSE
  // A running job with a failing response stops in the next cycle with the code of that response
  // as its status, and a stopped or ended job keeps its status until its slot is freed.
  logic [Slots-1:0]            fail_stop_q;
  logic [Slots-1:0][7:0]       fail_status_q;
  logic [Slots-1:0][1:0]       state_past_q;
  logic [Slots-1:0][7:0]       status_past_q;
  logic [Slots-1:0]            fail_seen_q;  // stopped by a failing response since its start

  for (genvar s = 0; s < Slots; s++) begin : g_fail
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fail_stop_q[s]   <= 1'b0;
        fail_status_q[s] <= '0;
        state_past_q[s]  <= '0;
        status_past_q[s] <= '0;
      end else begin
        fail_stop_q[s]   <= u_job_ctrl.state_q[s] == 2'd1 && job_error_i[s][1];
        fail_status_q[s] <= job_error_i[s] == 2'(AxiRespDecErr) ? 8'(StDecErr) : 8'(StSlvErr);
        state_past_q[s]  <= u_job_ctrl.state_q[s];
        status_past_q[s] <= u_job_ctrl.status_q[s];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fail_seen_q[s] <= 1'b0;
      end else if (start_fire && u_job_ctrl.alloc == job_id_t'(s)) begin
        fail_seen_q[s] <= 1'b0;
      end else if (fail_stop_q[s] && job_kill[s]) begin
        fail_seen_q[s] <= 1'b1;
      end
    end

    always_comb begin
      if (rst_ni) begin
        fail_stops_c :
        assert (!fail_stop_q[s] || (u_job_ctrl.status_q[s] == fail_status_q[s]
                                    && (job_kill[s] || u_job_ctrl.state_q[s] == 2'd3)));
        status_kept_c :
        assert (!(state_past_q[s] inside {2'd2, 2'd3}) || u_job_ctrl.state_q[s] == 2'd0
                || u_job_ctrl.status_q[s] == status_past_q[s]);
      end
    end
  end

  // A ring is held exactly while one of its ended jobs waits for an older one, and a slot of
  // each side is offered exactly while that side holds fewer than three and one is free.
  for (genvar q = 0; q < 4; q++) begin : g_ring
    logic waiting;
    always_comb begin
      waiting = 1'b0;
      for (int s = 0; s < Slots; s++) begin
        waiting |= open_q[s] && ring_q[s] == ring_t'(q) && u_job_ctrl.state_q[s] == 2'd3
                   && (older_q[s] & ~ready_q & open_q) != '0;
      end
      if (rst_ni) begin
        held_rule_c : assert (ring_held[q] == waiting);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      slot_rule_c :
      assert (slot_free == {open_count != 3'd4 && enc_count != 3'd3,
                            open_count != 3'd4 && other_count != 3'd3});
    end
  end

  // INDUCTION STRENGTHENING
  // These tie the job records to registers inside both units so that k-induction closes. They
  // are proof aids, not part of either unit's contract.
  typedef logic [2:0] order_ptr_t;

  seq_t       issued_q;  // entry writes issued since the oldest open job
  order_ptr_t ack_ptr;
  seq_t       ready_open;

  assign ack_ptr    = u_cpl.ack_ptr_q;
  assign ready_open = ready_count_q - freed_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else if (u_cpl.err_mode_q && u_cpl.drained) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q + seq_t'(u_cpl.req_load) - seq_t'(free_valid);
    end
  end

  always_comb begin
    if (rst_ni) begin
      order_end_c : assert (order_end == order_ptr_t'(ack_ptr + order_ptr_t'(ready_open)));
      ready_bound_c : assert (ready_open <= open_count);
      issued_bound_c : assert (issued_q <= ready_open);
      issued_req_c : assert (u_cpl.req_ptr_q == order_ptr_t'(ack_ptr + order_ptr_t'(issued_q)));
      issued_inflight_c : assert (32'(u_cpl.inflight_q) <= 32'(issued_q));
      issued_normal_c : assert (u_cpl.err_mode_q || 32'(u_cpl.inflight_q) == 32'(issued_q));
      inflight_parts_c :
      assert (32'(u_cpl.inflight_q) == 32'(cpl_owed_q) + 32'(u_cpl.data_valid_q)
              + 32'(u_cpl.data_credit_q) + 32'(u_cpl.req_valid_q));
      data_ptr_c :
      assert (u_cpl.data_ptr_q == order_ptr_t'(u_cpl.req_ptr_q - order_ptr_t'(u_cpl.data_credit_q)
                                                - order_ptr_t'(u_cpl.req_valid_q)));
      load_open_c : assert (load_open_q == (!load_idle || u_job_ctrl.load_done_valid));
      load_done_idle_c : assert (!u_job_ctrl.load_done_valid || load_idle);
      load_job_c : assert (load_idle || u_job_ctrl.u_code_load.job_q == load_job_q);
      load_done_job_c :
      assert (!u_job_ctrl.load_done_valid || u_job_ctrl.load_done_job == load_job_q);
      load_open_slot_c :
      assert (!load_open_q || (open_q[load_job_q] && !dec_open_q[load_job_q]
                               && !enc_open_q[load_job_q] && !u_job_ctrl.queued_q[load_job_q]
                               && u_job_ctrl.opcode_q[load_job_q] == 8'(OpCodeLoad)));
      table_open_load_c :
      assert (!table_open_q || (load_open_q && u_job_ctrl.u_code_load.state_q == 2'd2));
      table_req_load_c : assert (!table_req_valid || u_job_ctrl.u_code_load.state_q == 2'd1);
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    seq_t place;  // place of the slot in the ready order behind the oldest entry
    assign place = ready_number_q[s] - freed_count_q;

    always_comb begin
      if (rst_ni) begin
        slot_state_c : assert (open_q[s] == (u_job_ctrl.state_q[s] != 2'd0));
        slot_ring_c : assert (!open_q[s] || u_job_ctrl.queue_q[s] == ring_q[s]);
        slot_side_c : assert (!open_q[s] || u_job_ctrl.enc_q[s] == encode_q[s]);
        slot_ready_c : assert (ready_q[s] == u_job_ctrl.ordered_q[s]);
        slot_ready_open_c : assert (!ready_q[s] || open_q[s]);
        slot_ready_older_c : assert (!ready_q[s] || (older_q[s] & open_q & ~ready_q) == '0);
        slot_ready_ended_c : assert (!ready_q[s] || ended[s]);
        slot_older_c :
        assert (!open_q[s] || u_job_ctrl.older_q[s] == (older_q[s] & ~ready_q & open_q));
        slot_older_open_c : assert (!open_q[s] || (older_q[s] & ~open_q) == '0);
        slot_older_ring_c :
        assert (!open_q[s] || (older_q[s] & open_q & ~same_ring_of(ring_q[s])) == '0);
        slot_not_own_c : assert (!open_q[s] || !older_q[s][s]);
        slot_table_wait_c : assert (!open_q[s] || u_job_ctrl.table_wait_q[s] == table_wait_q[s]);
        slot_place_c : assert (!ready_q[s] || place < ready_open);
        slot_order_c :
        assert (!ready_q[s] || order_job[2'(ack_ptr + order_ptr_t'(place))] == job_id_t'(s));
        slot_dec_open_c :
        assert (!dec_open_q[s] || (open_q[s] && !encode_q[s] && !path_enc_q[s]
                                   && u_job_ctrl.opcode_q[s] inside {8'(OpLdpc), 8'(OpTurbo)}));
        slot_enc_open_c : assert (!enc_open_q[s] || (open_q[s] && encode_q[s] && path_enc_q[s]));
        slot_engine_c :
        assert (!open_q[s] || u_job_ctrl.engine_open_q[s]
                              == (dec_open_q[s] || enc_open_q[s]
                                  || (load_open_q && load_job_q == job_id_t'(s))));
        slot_engine_state_c :
        assert (!u_job_ctrl.engine_open_q[s] || u_job_ctrl.state_q[s] inside {2'd1, 2'd2});
        slot_queued_state_c :
        assert (!u_job_ctrl.queued_q[s] || (open_q[s] && !u_job_ctrl.engine_open_q[s]));
        slot_queued_path_c :
        assert (!u_job_ctrl.queued_q[s]
                || (path_enc_q[s] ? u_job_ctrl.opcode_q[s] == 8'(OpLdpcEnc)
                                  : u_job_ctrl.opcode_q[s] inside {8'(OpLdpc), 8'(OpTurbo)}));
        slot_path_side_c : assert (!open_q[s] || !path_enc_q[s] || encode_q[s]);
        slot_queued_side_c : assert (!u_job_ctrl.queued_q[s] || encode_q[s] == path_enc_q[s]);
        slot_run_queued_c :
        assert (!(open_q[s] && u_job_ctrl.state_q[s] == 2'd1) || u_job_ctrl.queued_q[s]
                || u_job_ctrl.engine_open_q[s]
                || (u_job_ctrl.no_table_q[path_enc_q[s]]
                    && u_job_ctrl.no_table_job_q[path_enc_q[s]] == job_id_t'(s)));
      end
    end
  end

  function automatic logic [Slots-1:0] same_ring_of(ring_t ring);
    logic [Slots-1:0] mask;
    for (int t = 0; t < Slots; t++) begin
      mask[t] = ring_q[t] == ring;
    end
    return mask;
  endfunction

  // Each dispatch queue holds its queued slots once each, from its read pointer on.
  for (genvar p = 0; p < 2; p++) begin : g_path
    seq_t queued_jobs;
    always_comb begin
      queued_jobs = '0;
      for (int s = 0; s < Slots; s++) begin
        queued_jobs = queued_jobs + seq_t'(u_job_ctrl.queued_q[s] && path_enc_q[s] == 1'(p));
      end
      if (rst_ni) begin
        path_count_c : assert (32'(u_job_ctrl.gen_path[p].count_q) == 32'(queued_jobs));
        path_write_c :
        assert (u_job_ctrl.gen_path[p].wr_q
                == 2'(u_job_ctrl.gen_path[p].rd_q + 2'(u_job_ctrl.gen_path[p].count_q)));
      end
    end
    for (genvar i = 0; i < Slots; i++) begin : g_entry
      job_id_t entry_job;
      assign entry_job = u_job_ctrl.gen_path[p].fifo_q[2'(u_job_ctrl.gen_path[p].rd_q + 2'(i))];
      always_comb begin
        if (rst_ni) begin
          path_entry_c :
          assert (32'(u_job_ctrl.gen_path[p].count_q) <= i
                  || (u_job_ctrl.queued_q[entry_job] && path_enc_q[entry_job] == 1'(p)));
        end
      end
      for (genvar j = i + 1; j < Slots; j++) begin : g_later
        always_comb begin
          if (rst_ni) begin
            path_distinct_c : assert (32'(u_job_ctrl.gen_path[p].count_q) <= j
                                      || entry_job != g_entry[j].entry_job);
          end
        end
      end
    end
  end

  // Two ready jobs take different places, and the counts cover the open and the ready jobs.
  seq_t ready_jobs;
  seq_t open_jobs;

  always_comb begin
    ready_jobs = '0;
    open_jobs  = '0;
    for (int s = 0; s < Slots; s++) begin
      ready_jobs = ready_jobs + seq_t'(ready_q[s]);
      open_jobs  = open_jobs + seq_t'(open_q[s]);
    end
    if (rst_ni) begin
      ready_count_c : assert (ready_jobs == ready_open);
      open_jobs_c : assert (open_jobs == open_count);
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_pair
    for (genvar t = s + 1; t < Slots; t++) begin : g_other
      always_comb begin
        if (rst_ni) begin
          ready_places_differ_c :
          assert (!(ready_q[s] && ready_q[t]) || ready_number_q[s] != ready_number_q[t]);
          ring_order_c :
          assert (!(ready_q[s] && ready_q[t] && ring_q[s] == ring_q[t])
                  || (older_q[s][t] ? g_slot[t].place < g_slot[s].place
                                    : g_slot[s].place < g_slot[t].place));
          older_one_way_c : assert (!(open_q[s] && open_q[t]) || !(older_q[s][t] && older_q[t][s]));
          older_same_ring_c :
          assert (!(open_q[s] && open_q[t] && ring_q[s] == ring_q[t])
                  || (older_q[s][t] != older_q[t][s]));
        end
      end
    end
  end

  // REACHABILITY
  // Proved properties mean little if the assumptions block these, so each must be reached.
  logic recovered_q;  // completion writes restarted after a failed entry

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovered_q <= 1'b0;
    end else if (u_cpl.err_mode_q && u_cpl.drained) begin
      recovered_q <= 1'b1;
    end
  end

  logic [Slots-1:0] waited_q;  // jobs that waited for a CODE_LOAD

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (start_table_job && u_job_ctrl.alloc == job_id_t'(s)) begin
          waited_q[s] <= load_open_q && !u_job_ctrl.load_done_valid;
        end
      end
    end
  end

  // E2 of the design review: D1 (ring 0, decode), E2 (ring 0, encode) and E3 (ring 1, encode)
  // start in that order and end E2, E3, D1. The entries go E3, D1, E2.
  logic [2:0] e2_step_q;
  job_id_t d1_q;
  job_id_t e2_q;
  job_id_t e3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_step_q <= '0;
      d1_q      <= '0;
      e2_q      <= '0;
      e3_q      <= '0;
    end else begin
      unique case (e2_step_q)
        3'd0: if (start_fire && start_queue_i == 2'd0 && start_runs
                  && start_opcode_i inside {8'(OpLdpc), 8'(OpTurbo)}) begin
          e2_step_q <= 3'd1;
          d1_q      <= u_job_ctrl.alloc;
        end
        3'd1: if (start_fire && start_queue_i == 2'd0 && start_runs && start_encode) begin
          e2_step_q <= 3'd2;
          e2_q      <= u_job_ctrl.alloc;
        end
        3'd2: if (start_fire && start_queue_i == 2'd1 && start_runs && start_encode) begin
          e2_step_q <= 3'd3;
          e3_q      <= u_job_ctrl.alloc;
        end
        3'd3: if (ended[e2_q] && !ended[d1_q] && !ended[e3_q]) begin
          e2_step_q <= 3'd4;
        end
        3'd4: if (ended[e3_q] && !ended[d1_q]) begin
          e2_step_q <= 3'd5;
        end
        3'd5: if (free_valid && free_job == e3_q && open_q[d1_q] && open_q[e2_q]) begin
          e2_step_q <= 3'd6;
        end
        3'd6: if (free_valid && free_job == d1_q && open_q[e2_q]) begin
          e2_step_q <= 3'd7;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    if (rst_ni) begin
      wrap_free_k : cover (free_valid && freed_count_q == 3'd5);
      full_slots_k : cover (open_count == 3'd4 && free_valid);
      retry_free_k : cover (free_valid && recovered_q);
      stopped_free_k : cover (free_valid && u_job_ctrl.status_q[free_job] == 8'd3);
      code_load_free_k :
      cover (free_valid && u_job_ctrl.opcode_q[free_job] == 8'd3
             && u_job_ctrl.status_q[free_job] == 8'd8);
      held_start_k : cover (start_valid_i && ring_held != '0 && start_fire);
      encode_side_k : cover (start_fire && start_encode && !slot_free[0]);
      two_ready_k : cover (ready_step == 3'd2);
      load_passes_k :
      cover (start_fire && start_runs && start_opcode_i == 8'(OpCodeLoad) && dec_open_q != '0);
      table_wait_k : cover (table_taken && waited_q[table_job] && u_job_ctrl.loaded_q != '0);
      e2_order_k : cover (e2_step_q == 3'd6 && free_valid && free_job == e2_q);
      fail_free_k : cover (free_valid && fail_seen_q[free_job]);
      fail_drain_k : cover ((u_job_ctrl.drain_expired & fail_seen_q) != '0);
    end
  end

endmodule
