// DMA read path, from request splitting to the landing of R beats in the read buffer.
module abj_dma_rd
  import abj_dma_pkg::*;
#(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    parameter logic [abj_pkg::DmaClients-1:0] Clients = 12'h50F,
    parameter logic [abj_pkg::DmaClients-1:0] KillClients = 12'hF7E,
    localparam int unsigned NumClients = abj_pkg::DmaClients,
    localparam int unsigned ClientBits = $clog2(NumClients)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               run_i,
    input  logic                               quiesce_i,
    output logic                               idle_o,
    input  logic              [           3:0] job_kill_i,
    // CLIENTS
    input  logic              [NumClients-1:0] rd_req_valid_i,
    output logic              [NumClients-1:0] rd_req_ready_o,
    input  abj_pkg::dma_req_t [NumClients-1:0] rd_req_i,
    output logic              [NumClients-1:0] rd_valid_o,
    input  logic              [NumClients-1:0] rd_ready_i,
    output abj_pkg::dma_rd_t  [NumClients-1:0] rd_o,
    // BUS
    output abj_pkg::axi_ax_t                   ar_o,
    output logic                               ar_valid_o,
    input  logic                               ar_ready_i,
    input  abj_pkg::axi_r_t                    r_i,
    input  logic                               r_valid_i,
    output logic                               r_ready_o,
    // FAILING R BEAT OF A JOB, in the cycle it is taken
    output logic                               fail_valid_o,
    output abj_pkg::job_id_t                   fail_job_o,
    output logic              [           1:0] fail_resp_o
);

  localparam int unsigned BufBeats = Cfg.ReadBufBeats;
  localparam int unsigned SlotBits = $clog2(BufBeats);
  localparam int unsigned FillBits = $clog2(BufBeats + 1);
  localparam int unsigned MaxReads = Cfg.MaxReads;
  localparam int unsigned ReadBits = $clog2(MaxReads + 1);
  // One client never holds the last burst's worth of buffer, so a client whose
  // consumer waits on another client cannot lock that client out. A buffer of under two
  // bursts, as in the small proof configuration, gives each client half of it.
  localparam int unsigned ClientCap = (BufBeats >= 2 * MaxBurstBeats) ? BufBeats - MaxBurstBeats :
                                      BufBeats / 2;
  // A burst is cut short to fit the room left, but not below this length.
  localparam int unsigned MinCutBeats = 8;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [FillBits-1:0] fill_t;

  // SPLITTERS
  logic       [NumClients-1:0] burst_valid;
  burst_t     [NumClients-1:0] burst;
  // The job of a client that serves no job is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  abj_pkg::job_id_t [NumClients-1:0] burst_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NumClients-1:0] burst_take;
  logic       [NumClients-1:0] kill_take;
  logic       [NumClients-1:0] ar_candidate;
  logic       [NumClients-1:0] record_full;
  burst_len_t [NumClients-1:0] take_beats;
  fill_t      [NumClients-1:0] quota_q;  // buffer beats a client may still reserve
  fill_t                       unreserved_q;  // buffer beats not reserved by any client
  fill_t      [NumClients-1:0] unreserved_taken;  // room left after a grant to each client

  for (genvar c = 0; c < NumClients; c++) begin : g_split
    if (Clients[c]) begin : g_on
      abj_dma_split #(
          .Killable(KillClients[c])
      ) u_split (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .run_i        (run_i),
          .job_kill_i   (job_kill_i),
          .req_valid_i  (rd_req_valid_i[c]),
          .req_ready_o  (rd_req_ready_o[c]),
          .req_i        (rd_req_i[c]),
          .burst_valid_o(burst_valid[c]),
          .burst_o      (burst[c]),
          .job_o        (burst_job[c]),
          .take_i       (burst_take[c]),
          .take_beats_i (take_beats[c])
      );
    end else begin : g_off
      logic unused_port;

      assign unused_port       = ^{rd_req_valid_i[c], rd_req_i[c]};
      assign rd_req_ready_o[c] = 1'b0;
      assign burst_valid[c]    = 1'b0;
      assign burst[c]          = '0;
      assign burst_job[c]      = '0;
    end

    // ROOM IN THE READ BUFFER
    // The counters are compared from their registers. Their minimum only sets the length of
    // a cut burst.
    fill_t want;
    logic fits;
    logic cut_fits;
    burst_len_t room;

    assign want = fill_t'(burst[c].shape.beats);
    assign fits = (unreserved_q >= want) && (quota_q[c] >= want);
    assign cut_fits = (unreserved_q >= fill_t'(MinCutBeats)) &&
                      (quota_q[c] >= fill_t'(MinCutBeats));
    assign room = (unreserved_q < quota_q[c]) ? burst_len_t'(unreserved_q) :
                  burst_len_t'(quota_q[c]);
    assign take_beats[c] = (burst[c].shape.killed || fits) ? burst[c].shape.beats : room;

    assign kill_take[c] = burst_valid[c] && burst[c].shape.killed && !record_full[c];
    assign ar_candidate[c] = burst_valid[c] && !burst[c].shape.killed && !record_full[c] &&
                             (fits || cut_fits);
  end

  // AR ARBITRATION
  logic                              ar_q_valid;
  logic                              ar_shown_q;
  abj_pkg::axi_ax_t                  ar_q;
  logic                              ar_next_valid_q;
  abj_pkg::axi_ax_t                  ar_next_q;
  abj_pkg::axi_ax_t                  ar_new;
  logic                              ar_head_free;
  logic             [  ReadBits-1:0] inflight_q;  // AR loaded and last R not yet received
  logic                              ar_accept;
  logic                              ar_room;
  logic                              arb_valid;
  logic             [ClientBits-1:0] arb_index;
  logic             [NumClients-1:0] arb_grant;
  logic                              ar_load;
  beat_addr_t                        ar_beat_addr;
  burst_len_t                        ar_beats;

  // A burst is loaded whenever the second AR entry is free, so ARREADY, which arrives late
  // from the bus, stays out of the arbitration and the buffer reservation.
  assign ar_room = run_i && !quiesce_i && (32'(inflight_q) < MaxReads) && !ar_next_valid_q;

  abj_dma_arb #(
      .Ports(NumClients)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ar_candidate),
      .take_i   (ar_load),
      .valid_o  (arb_valid),
      .index_o  (arb_index),
      .grant_o  (arb_grant)
  );

  assign ar_load = ar_room && arb_valid;

  // Granted burst
  fill_t unreserved_granted;
  fill_t unreserved_granted_back;  // the same with a beat popped in this cycle

  always_comb begin
    ar_beat_addr            = '0;
    ar_beats                = '0;
    unreserved_granted      = '0;
    unreserved_granted_back = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      ar_beat_addr |= burst[c].beat_addr & {BeatAddrBits{arb_grant[c]}};
      ar_beats |= take_beats[c] & {BurstBits{arb_grant[c]}};
      unreserved_granted |= unreserved_taken[c] & {FillBits{arb_grant[c]}};
      unreserved_granted_back |= (unreserved_taken[c] + 1'b1) & {FillBits{arb_grant[c]}};
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_take
    assign burst_take[c] = kill_take[c] || (ar_load && arb_grant[c]);
  end

  // AR REGISTERS
  // An AR loaded before quiesce_i rises and not yet shown is held back until quiesce_i falls,
  // because no new address may appear on the bus while quiesced.
  assign ar_valid_o   = ar_q_valid && (ar_shown_q || !quiesce_i);
  assign ar_accept    = ar_valid_o && ar_ready_i;
  assign ar_o         = ar_q;
  assign ar_head_free = !ar_q_valid || ar_accept;

  always_comb begin
    ar_new       = '0;
    ar_new.id    = abj_pkg::axi_id_t'(arb_index);
    ar_new.addr  = {ar_beat_addr, OffsetBits'(0)};
    ar_new.len   = 8'(ar_beats - 1'b1);
    ar_new.size  = 3'(OffsetBits);
    ar_new.burst = abj_pkg::AxiBurstIncr;
    ar_new.cache = CacheModifiable;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q_valid      <= 1'b0;
      ar_next_valid_q <= 1'b0;
      ar_shown_q      <= 1'b0;
    end else begin
      if (ar_head_free) begin
        ar_q_valid      <= ar_next_valid_q || ar_load;
        ar_next_valid_q <= 1'b0;
      end else if (ar_load) begin
        ar_next_valid_q <= 1'b1;
      end
      ar_shown_q <= ar_valid_o && !ar_ready_i;
    end
  end

  // The entries take the arbiter's burst whenever they are free, and only the valid flags
  // wait on the grant, so the late grant drives two flops rather than the whole address.
  always_ff @(posedge clk_i) begin
    if (ar_head_free) begin
      ar_q <= ar_next_valid_q ? ar_next_q : ar_new;
    end
    if (!ar_next_valid_q) begin
      ar_next_q <= ar_new;
    end
  end

  // R CAPTURE
  logic                                r0_valid;
  logic               [NumClients-1:0] r0_hit;  // one-hot client of the captured beat
  abj_pkg::axi_data_t                  r0_data;
  logic               [           1:0] r0_resp;
  logic                                r0_last;

  // Room for every beat was reserved when its AR was issued.
  assign r_ready_o = run_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid <= 1'b0;
    end else begin
      r0_valid <= r_valid_i && r_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_ready_o) begin
      for (int unsigned c = 0; c < NumClients; c++) begin
        r0_hit[c] <= Clients[c] && (r_i.id == abj_pkg::axi_id_t'(c));
      end
      r0_data <= r_i.data;
      r0_resp <= plain_resp(r_i.resp);
      r0_last <= r_i.last;
    end
  end

  // JOBS ON THE BUS
  // Each client that serves jobs keeps the job slots of its bursts in AR order, so the job of an
  // R beat is known in the cycle it is taken.
  localparam int unsigned JobPtrBits = (MaxReads > 1) ? $clog2(MaxReads) : 1;

  logic             [NumClients-1:0] r_id_hit;
  abj_pkg::job_id_t [NumClients-1:0] oldest_job;
  abj_pkg::job_id_t                  r_job;

  for (genvar c = 0; c < NumClients; c++) begin : g_jobs
    assign r_id_hit[c] = r_i.id == abj_pkg::axi_id_t'(c);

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
          if (ar_load && arb_grant[c]) begin
            jobs_q[wr_q] <= burst_job[c];
            wr_q         <= wr_q + 1'b1;
          end
          if (r_valid_i && r_ready_o && r_i.last && r_id_hit[c]) begin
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
    r_job = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      r_job |= oldest_job[c] & {abj_pkg::JobIdWidth{r_id_hit[c]}};
    end
  end

  assign fail_valid_o = r_valid_i && r_ready_o && r_i.resp[1] &&
                        ((r_id_hit & Clients & KillClients) != '0);
  assign fail_job_o   = r_job;
  assign fail_resp_o  = r_i.resp;

  // OUTSTANDING BURSTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + ReadBits'(ar_load) - ReadBits'(r0_valid && r0_last);
    end
  end

  // Addresses that quiesce keeps off the bus do not count as outstanding.
  logic [ReadBits-1:0] held_off;

  assign held_off = ar_valid_o ? '0 : ReadBits'(ar_q_valid) + ReadBits'(ar_next_valid_q);
  assign idle_o   = (inflight_q == held_off);

  // SLOT ALLOCATION
  logic  [BufBeats-1:0] free_q;
  slot_t                alloc_slot;
  logic                 alloc_found;

  // The lowest free slot comes from a tree of pairwise picks, because a linear search of
  // 128 slots leaves no time for the slot decode behind it.
  logic  [BufBeats-1:0] pick_found  [SlotBits+1];
  slot_t [BufBeats-1:0] pick_slot   [SlotBits+1];

  always_comb begin
    pick_found[0] = free_q;
    pick_slot[0]  = '0;
    for (int unsigned level = 0; level < SlotBits; level++) begin
      pick_found[level+1] = '0;
      pick_slot[level+1]  = '0;
      for (int unsigned node = 0; node < (BufBeats >> (level + 1)); node++) begin
        pick_found[level+1][node] = pick_found[level][2*node] || pick_found[level][2*node+1];
        pick_slot[level+1][node]  = pick_found[level][2*node] ? pick_slot[level][2*node] :
                                    (pick_slot[level][2*node+1] | slot_t'(1 << level));
      end
    end
  end

  assign alloc_found = pick_found[SlotBits][0];
  assign alloc_slot  = pick_slot[SlotBits][0];

  // LANDED BEAT LISTS
  // Each client keeps its landed beats as a linked list through next_q, in
  // arrival order, which is issue order because each client has its own ID.
  logic                   pop_valid;
  logic  [NumClients-1:0] pop_hit;  // one-hot client of the popped beat
  slot_t                  pop_slot;
  logic                   r0_linked;
  slot_t                  r0_tail;
  slot_t [NumClients-1:0] head_q;
  slot_t [NumClients-1:0] tail_q;
  fill_t [NumClients-1:0] count_q;
  slot_t                  next_q                                        [BufBeats];
  logic  [           1:0] resp_q                                        [BufBeats];
  logic  [NumClients-1:0] landed;

  always_comb begin
    pop_slot  = '0;
    r0_tail   = '0;
    r0_linked = 1'b0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      pop_slot |= head_q[c] & {SlotBits{pop_hit[c]}};
      r0_tail |= tail_q[c] & {SlotBits{r0_hit[c]}};
      r0_linked |= landed[c] && r0_hit[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      if (r0_valid) begin
        free_q[alloc_slot] <= 1'b0;
      end
      if (pop_valid) begin
        free_q[pop_slot] <= 1'b1;
      end
    end
  end

  // The tail of an empty list is stale and may sit inside another client's list,
  // so a link is written only behind a live tail.
  always_ff @(posedge clk_i) begin
    if (r0_valid && r0_linked) begin
      next_q[r0_tail] <= alloc_slot;
    end
    if (r0_valid) begin
      resp_q[alloc_slot] <= r0_resp;
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_list
    logic push;
    logic pop;

    assign push      = r0_valid && r0_hit[c];
    assign pop       = pop_valid && pop_hit[c];
    assign landed[c] = (count_q[c] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[c] <= '0;
      end else begin
        count_q[c] <= count_q[c] + fill_t'(push) - fill_t'(pop);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        tail_q[c] <= alloc_slot;
      end
      if (push && ((count_q[c] == '0) || ((count_q[c] == fill_t'(1)) && pop))) begin
        head_q[c] <= alloc_slot;
      end else if (pop) begin
        head_q[c] <= next_q[head_q[c]];
      end
    end
  end

  // BUFFER RESERVATION
  // Every outcome of each counter is built from registers, and the AR grant and the pop,
  // which both come late, only drive the final selects.
  for (genvar c = 0; c < NumClients; c++) begin : g_quota
    logic  reserve;
    logic  release_beat;
    fill_t quota_taken;

    assign reserve             = ar_load && arb_grant[c];
    assign release_beat        = pop_valid && pop_hit[c];
    assign quota_taken         = quota_q[c] - fill_t'(take_beats[c]);
    assign unreserved_taken[c] = unreserved_q - fill_t'(take_beats[c]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quota_q[c] <= fill_t'(ClientCap);
      end else begin
        case ({
          reserve, release_beat
        })
          2'b10:   quota_q[c] <= quota_taken;
          2'b11:   quota_q[c] <= quota_taken + 1'b1;
          2'b01:   quota_q[c] <= quota_q[c] + 1'b1;
          default: quota_q[c] <= quota_q[c];
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreserved_q <= fill_t'(BufBeats);
    end else begin
      case ({
        ar_load, pop_valid
      })
        2'b10:   unreserved_q <= unreserved_granted;
        2'b11:   unreserved_q <= unreserved_granted_back;
        2'b01:   unreserved_q <= unreserved_q + 1'b1;
        default: unreserved_q <= unreserved_q;
      endcase
    end
  end

  // READ BUFFER
  abj_pkg::axi_data_t       ram_data;
  logic               [1:0] ram_resp;
  slot_t                    read_slot_q;

  abj_ram_1r1w #(
      .Words(BufBeats),
      .Bits (abj_pkg::AxiDataBits)
  ) u_buffer (
      .clk_i  (clk_i),
      .re_i   (pop_valid),
      .raddr_i(pop_slot),
      .rdata_o(ram_data),
      .we_i   (r0_valid),
      .waddr_i(alloc_slot),
      .wdata_i(r0_data)
  );

  // The response is read a cycle later, beside the data. The slot cannot be written again
  // before then, because it is freed only at the end of the pop cycle.
  always_ff @(posedge clk_i) begin
    if (pop_valid) begin
      read_slot_q <= pop_slot;
    end
  end

  assign ram_resp = resp_q[read_slot_q];

  // DELIVERY
  shape_t [NumClients-1:0] record;

  for (genvar c = 0; c < NumClients; c++) begin : g_record
    always_comb begin
      record[c]       = burst[c].shape;
      record[c].beats = take_beats[c];
      record[c].last  = burst[c].shape.last && (take_beats[c] == burst[c].shape.beats);
    end
  end

  abj_dma_rd_out #(
      .Cfg    (Cfg),
      .Clients(Clients)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .record_push_i(burst_take),
      .record_i     (record),
      .record_full_o(record_full),
      .landed_i     (landed),
      .pop_valid_o  (pop_valid),
      .pop_hit_o    (pop_hit),
      .ram_data_i   (ram_data),
      .ram_resp_i   (ram_resp),
      .rd_valid_o   (rd_valid_o),
      .rd_ready_i   (rd_ready_i),
      .rd_o         (rd_o)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  if (BufBeats != (1 << SlotBits)) begin : g_buffer_size
    $error("abj_dma_rd: the slot tree needs a power-of-two read buffer");
  end
  if (BufBeats < MaxBurstBeats) begin : g_buffer_burst
    $error("abj_dma_rd: the read buffer must hold one burst of %0d beats", MaxBurstBeats);
  end

  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ))
  else $error("abj_dma_rd: AR changed before it was accepted");
  ar_entries_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_next_valid_q |-> ar_q_valid)
  else $error("abj_dma_rd: second AR entry filled before the first");
  ar_not_quiesced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o && !$past(
      ar_valid_o && !ar_ready_i
  ) |-> !quiesce_i)
  else $error("abj_dma_rd: new AR while quiesced");
  ar_in_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> (32'(ar_o.addr[11:OffsetBits]) + 32'(ar_o.len) < PageBeats))
  else $error("abj_dma_rd: AR crosses 4 KB");
  ar_len_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> 32'(ar_o.len) < MaxBurstBeats)
  else $error("abj_dma_rd: AR longer than 16 beats");
  inflight_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(inflight_q) <= MaxReads)
  else $error("abj_dma_rd: %0d reads outstanding", inflight_q);
  r_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i && r_ready_o |-> inflight_q != '0)
  else $error("abj_dma_rd: R beat with no read outstanding");
  r0_client_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r0_valid |-> $onehot(r0_hit))
  else $error("abj_dma_rd: landed beat without a client");
  r_client_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i && r_ready_o |-> (Clients & (NumClients'(1) << r_i.id)) != '0)
  else $error("abj_dma_rd: R beat for ID %0d", r_i.id);
  reserve_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(unreserved_q) <= BufBeats)
  else $error("abj_dma_rd: read buffer over-reserved");
  for (genvar c = 0; c < NumClients; c++) begin : g_quota_assert
    quota_limit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(quota_q[c]) <= ClientCap)
    else $error("abj_dma_rd: client %0d over its share of the read buffer", c);
  end
  buffer_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r0_valid |-> alloc_found)
  else $error("abj_dma_rd: read buffer overflow");
  pop_landed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid |-> $onehot(pop_hit & landed))
  else $error("abj_dma_rd: pop from an empty list");
  unused_clients_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_req_valid_i & ~Clients) == '0)
  else $error("abj_dma_rd: read request on a client without a read port");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
