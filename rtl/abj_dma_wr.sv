// DMA write path, from request splitting to one response per request.
module abj_dma_wr
  import abj_dma_pkg::*;
#(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    parameter logic [abj_pkg::DmaClients-1:0] Clients = 12'hAF0,
    parameter logic [abj_pkg::DmaClients-1:0] KillClients = 12'hF7E,
    localparam int unsigned NumClients = abj_pkg::DmaClients,
    localparam int unsigned ClientBits = $clog2(NumClients)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  run_i,
    input  logic                                  quiesce_i,
    output logic                                  idle_o,
    input  logic                 [           3:0] job_kill_i,
    // CLIENTS
    input  logic                 [NumClients-1:0] wr_req_valid_i,
    output logic                 [NumClients-1:0] wr_req_ready_o,
    input  abj_pkg::dma_req_t    [NumClients-1:0] wr_req_i,
    input  logic                 [NumClients-1:0] wr_valid_i,
    output logic                 [NumClients-1:0] wr_ready_o,
    input  abj_pkg::dma_wr_t     [NumClients-1:0] wr_i,
    output logic                 [NumClients-1:0] wr_rsp_valid_o,
    input  logic                 [NumClients-1:0] wr_rsp_ready_i,
    output abj_pkg::dma_wr_rsp_t [NumClients-1:0] wr_rsp_o,
    // BUS
    output abj_pkg::axi_ax_t                      aw_o,
    output logic                                  aw_valid_o,
    input  logic                                  aw_ready_i,
    output abj_pkg::axi_w_t                       w_o,
    output logic                                  w_valid_o,
    input  logic                                  w_ready_i,
    input  abj_pkg::axi_b_t                       b_i,
    input  logic                                  b_valid_i,
    output logic                                  b_ready_o,
    // FAILING B RESPONSE OF A JOB, in the cycle it is taken
    output logic                                  fail_valid_o,
    output abj_pkg::job_id_t                      fail_job_o,
    output logic                 [           1:0] fail_resp_o
);

  localparam int unsigned MaxWrites = Cfg.MaxWrites;
  localparam int unsigned WriteBits = $clog2(MaxWrites + 1);
  localparam int unsigned RecordDepth = Cfg.MaxWrites;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  typedef struct packed {
    logic last;
    logic killed;
  } b_record_t;

  // SPLITTERS
  logic   [NumClients-1:0] burst_valid;
  burst_t [NumClients-1:0] burst;
  // The job of a client that serves no job is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  abj_pkg::job_id_t [NumClients-1:0] burst_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [NumClients-1:0] burst_take;
  logic   [NumClients-1:0] candidate;
  logic   [NumClients-1:0] record_full;
  logic                    order_full;
  logic                    aw_room;

  for (genvar c = 0; c < NumClients; c++) begin : g_split
    if (Clients[c]) begin : g_on
      abj_dma_split #(
          .Killable(KillClients[c])
      ) u_split (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .run_i        (run_i),
          .job_kill_i   (job_kill_i),
          .req_valid_i  (wr_req_valid_i[c]),
          .req_ready_o  (wr_req_ready_o[c]),
          .req_i        (wr_req_i[c]),
          .burst_valid_o(burst_valid[c]),
          .burst_o      (burst[c]),
          .job_o        (burst_job[c]),
          .take_i       (burst_take[c]),
          .take_beats_i (burst[c].shape.beats)
      );
    end else begin : g_off
      logic unused_port;

      assign unused_port = ^{wr_req_valid_i[c], wr_req_i[c], wr_rsp_ready_i[c], burst_take[c]};
      assign wr_req_ready_o[c] = 1'b0;
      assign burst_valid[c] = 1'b0;
      assign burst[c] = '0;
      assign burst_job[c] = '0;
    end

    // Killed bursts pass the arbiter too, because they keep their place in the W order.
    assign candidate[c] = burst_valid[c] && !record_full[c] && !order_full &&
                          (burst[c].shape.killed || aw_room);
  end

  // AW ARBITRATION
  logic                              aw_q_valid;
  logic                              aw_shown_q;
  abj_pkg::axi_ax_t                  aw_q;
  logic                              aw_next_valid_q;
  abj_pkg::axi_ax_t                  aw_next_q;
  abj_pkg::axi_ax_t                  aw_new;
  logic                              aw_head_free;
  logic             [ WriteBits-1:0] inflight_q;  // AW loaded and B not yet received
  logic                              aw_accept;
  logic                              arb_valid;
  logic             [ClientBits-1:0] arb_index;
  logic             [NumClients-1:0] arb_grant;
  logic                              aw_load;
  burst_t                            arb_burst;
  shape_t                            arb_shape;
  logic                              b_take;

  // A burst is loaded whenever the second AW entry is free, so AWREADY, which arrives late
  // from the bus, stays out of the arbitration.
  assign aw_room = run_i && !quiesce_i && (32'(inflight_q) < MaxWrites) && !aw_next_valid_q;

  abj_dma_arb #(
      .Ports(NumClients)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(candidate),
      .take_i   (arb_valid),
      .valid_o  (arb_valid),
      .index_o  (arb_index),
      .grant_o  (arb_grant)
  );

  always_comb begin
    arb_burst = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      arb_burst |= burst[c] & {$bits(burst_t) {arb_grant[c]}};
    end
  end

  assign arb_shape = arb_burst.shape;
  assign aw_load   = arb_valid && !arb_shape.killed;

  for (genvar c = 0; c < NumClients; c++) begin : g_take
    assign burst_take[c] = arb_grant[c];
  end

  // AW REGISTERS
  // An AW loaded just before quiesce_i rises and not yet shown is held back until quiesce_i
  // falls.
  assign aw_valid_o   = aw_q_valid && (aw_shown_q || !quiesce_i);
  assign aw_accept    = aw_valid_o && aw_ready_i;
  assign aw_o         = aw_q;
  assign aw_head_free = !aw_q_valid || aw_accept;

  always_comb begin
    aw_new       = '0;
    aw_new.id    = abj_pkg::axi_id_t'(arb_index);
    aw_new.addr  = {arb_burst.beat_addr, OffsetBits'(0)};
    aw_new.len   = 8'(arb_shape.beats - 1'b1);
    aw_new.size  = 3'(OffsetBits);
    aw_new.burst = abj_pkg::AxiBurstIncr;
    aw_new.cache = CacheModifiable;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q_valid      <= 1'b0;
      aw_next_valid_q <= 1'b0;
      aw_shown_q      <= 1'b0;
    end else begin
      if (aw_head_free) begin
        aw_q_valid      <= aw_next_valid_q || aw_load;
        aw_next_valid_q <= 1'b0;
      end else if (aw_load) begin
        aw_next_valid_q <= 1'b1;
      end
      aw_shown_q <= aw_valid_o && !aw_ready_i;
    end
  end

  // The entries take the arbiter's burst whenever they are free, and only the valid flags
  // wait on the grant, so the late grant drives two flops rather than the whole address.
  always_ff @(posedge clk_i) begin
    if (aw_head_free) begin
      aw_q <= aw_next_valid_q ? aw_next_q : aw_new;
    end
    if (!aw_next_valid_q) begin
      aw_next_q <= aw_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + WriteBits'(aw_load) - WriteBits'(b_take);
    end
  end

  // W DATA
  abj_dma_wr_data #(
      .Cfg    (Cfg),
      .Clients(Clients)
  ) u_data (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run_i),
      .order_push_i (arb_valid),
      .order_shape_i(arb_shape),
      .order_grant_i(arb_grant),
      .order_full_o (order_full),
      .aw_accept_i  (aw_accept),
      .wr_valid_i   (wr_valid_i),
      .wr_ready_o   (wr_ready_o),
      .wr_i         (wr_i),
      .w_o          (w_o),
      .w_valid_o    (w_valid_o),
      .w_ready_i    (w_ready_i)
  );

  // W data of an accepted AW always precedes its B, so the AW count covers it. Addresses that
  // quiesce keeps off the bus do not count as outstanding.
  logic [WriteBits-1:0] held_off;

  assign held_off = aw_valid_o ? '0 : WriteBits'(aw_q_valid) + WriteBits'(aw_next_valid_q);
  assign idle_o   = (inflight_q == held_off);

  // B CAPTURE
  logic                  b0_valid;
  logic [NumClients-1:0] b0_hit;  // one-hot client of the captured response
  logic [           1:0] b0_resp;

  assign b_ready_o = run_i && (!b0_valid || b_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b0_valid <= 1'b0;
    end else if (b_valid_i && b_ready_o) begin
      b0_valid <= 1'b1;
    end else if (b_take) begin
      b0_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i && b_ready_o) begin
      for (int unsigned c = 0; c < NumClients; c++) begin
        b0_hit[c] <= Clients[c] && (b_i.id == abj_pkg::axi_id_t'(c));
      end
      b0_resp <= plain_resp(b_i.resp);
    end
  end

  // JOBS ON THE BUS
  // Each client that serves jobs keeps the job slots of its bursts in AW order, so the job of a
  // B response is known in the cycle it is taken.
  localparam int unsigned JobPtrBits = (MaxWrites > 1) ? $clog2(MaxWrites) : 1;

  logic             [NumClients-1:0] b_id_hit;
  abj_pkg::job_id_t [NumClients-1:0] oldest_job;
  abj_pkg::job_id_t                  b_job;

  for (genvar c = 0; c < NumClients; c++) begin : g_jobs
    assign b_id_hit[c] = b_i.id == abj_pkg::axi_id_t'(c);

    if (Clients[c] && KillClients[c]) begin : g_on
      abj_pkg::job_id_t [(1 << JobPtrBits)-1:0] jobs_q;
      logic             [        JobPtrBits-1:0] wr_q;
      logic             [        JobPtrBits-1:0] rd_q;

      // The entries are reset, because the oldest is read in every cycle.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          jobs_q <= '0;
          wr_q   <= '0;
          rd_q   <= '0;
        end else begin
          if (aw_load && arb_grant[c]) begin
            jobs_q[wr_q] <= burst_job[c];
            wr_q         <= wr_q + 1'b1;
          end
          if (b_valid_i && b_ready_o && b_id_hit[c]) begin
            rd_q <= rd_q + 1'b1;
          end
        end
      end

      assign oldest_job[c] = jobs_q[rd_q];
    end else begin : g_off
      assign oldest_job[c] = '0;
    end
  end

  always_comb begin
    b_job = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      b_job |= oldest_job[c] & {abj_pkg::JobIdWidth{b_id_hit[c]}};
    end
  end

  assign fail_valid_o = b_valid_i && b_ready_o && b_i.resp[1] &&
                        ((b_id_hit & Clients & KillClients) != '0);
  assign fail_job_o   = b_job;
  assign fail_resp_o  = b_i.resp;

  // RESPONSES
  logic [NumClients-1:0] b_taken;

  for (genvar c = 0; c < NumClients; c++) begin : g_rsp
    if (Clients[c]) begin : g_on
      b_record_t                  head;
      logic                       empty;
      logic                       step;
      logic                       has_b;
      logic                 [1:0] first_resp_q;
      logic                       rsp_valid_q;
      abj_pkg::dma_wr_rsp_t       rsp_q;

      abj_fifo #(
          .data_t(b_record_t),
          .Depth (RecordDepth)
      ) u_records (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (burst_take[c]),
          .data_i ('{last: burst[c].shape.last, killed: burst[c].shape.killed}),
          .pop_i  (step),
          .data_o (head),
          .empty_o(empty),
          .full_o (record_full[c])
      );

      assign has_b      = b0_valid && b0_hit[c];
      assign step       = !empty && (head.killed || has_b) && (!head.last || !rsp_valid_q);
      assign b_taken[c] = step && !head.killed;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          first_resp_q <= abj_pkg::AxiRespOkay;
          rsp_valid_q  <= 1'b0;
        end else begin
          if (step && head.last) begin
            first_resp_q <= abj_pkg::AxiRespOkay;
            rsp_valid_q  <= 1'b1;
          end else begin
            if (step) begin
              first_resp_q <= head.killed ? first_resp_q : first_resp(first_resp_q, b0_resp);
            end
            if (wr_rsp_ready_i[c]) begin
              rsp_valid_q <= 1'b0;
            end
          end
        end
      end

      // A kill holds for the rest of its request, so a request with a killed
      // burst always ends with one.
      always_ff @(posedge clk_i) begin
        if (step && head.last) begin
          rsp_q.resp   <= head.killed ? first_resp_q : first_resp(first_resp_q, b0_resp);
          rsp_q.killed <= head.killed;
        end
      end

      assign wr_rsp_valid_o[c] = rsp_valid_q;
      assign wr_rsp_o[c]       = rsp_q;
    end else begin : g_off
      assign record_full[c]    = 1'b1;
      assign b_taken[c]        = 1'b0;
      assign wr_rsp_valid_o[c] = 1'b0;
      assign wr_rsp_o[c]       = '0;
    end
  end

  assign b_take = b0_valid && ((b_taken & b0_hit) != '0);

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ))
  else $error("abj_dma_wr: AW changed before it was accepted");
  aw_entries_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_next_valid_q |-> aw_q_valid)
  else $error("abj_dma_wr: second AW entry filled before the first");
  aw_not_quiesced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o && !$past(
      aw_valid_o && !aw_ready_i
  ) |-> !quiesce_i)
  else $error("abj_dma_wr: new AW while quiesced");
  aw_in_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> (32'(aw_o.addr[11:OffsetBits]) + 32'(aw_o.len) < PageBeats))
  else $error("abj_dma_wr: AW crosses 4 KB");
  aw_len_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> 32'(aw_o.len) < MaxBurstBeats)
  else $error("abj_dma_wr: AW longer than 16 beats");
  inflight_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(inflight_q) <= MaxWrites)
  else $error("abj_dma_wr: %0d writes outstanding", inflight_q);
  b_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i && b_ready_o |-> ((Clients & (NumClients'(1) << b_i.id)) != '0) && (inflight_q != '0))
  else $error("abj_dma_wr: unexpected B for ID %0d", b_i.id);
  b_matches_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b0_valid |-> $onehot(b0_hit))
  else $error("abj_dma_wr: B for a client without a write port");
  unused_clients_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((wr_req_valid_i | wr_valid_i) & ~Clients) == '0)
  else $error("abj_dma_wr: write traffic on a client without a write port");

  for (genvar c = 0; c < NumClients; c++) begin : g_assert
    rsp_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid_o[c] && !wr_rsp_ready_i[c] |=> wr_rsp_valid_o[c] && $stable(
        wr_rsp_o[c]
    ))
    else $error("abj_dma_wr: client %0d response changed before it was taken", c);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
