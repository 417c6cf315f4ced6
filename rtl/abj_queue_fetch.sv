// Descriptor prefetch of the submission rings through the descriptor DMA client.
module abj_queue_fetch
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg      = AbjDefaultCfg,
    localparam int unsigned Queues   = Cfg.Queues,
    localparam int unsigned Depth    = Cfg.PrefetchDepth,
    localparam int unsigned JobSlots = Cfg.JobSlots,
    localparam int unsigned RingBits = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int unsigned SlotBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CONTROL
    input  logic                                 quiesce_i,
    input  logic                                 fatal_i,
    input  logic [  Queues-1:0][AxiAddrBits-1:0] base_i,
    input  logic [  Queues-1:0][            3:0] size_i,
    input  logic [  Queues-1:0][           15:0] head_i,
    input  logic [  Queues-1:0]                  enable_i,
    input  logic [  Queues-1:0]                  abort_i,
    input  logic [  Queues-1:0]                  enable_set_i,
    input  logic [  Queues-1:0]                  jobs_open_i,
    input  logic [JobSlots-1:0]                  job_kill_i,
    output logic [  Queues-1:0][           15:0] tail_o,
    output logic [  Queues-1:0]                  aborting_o,
    output logic [  Queues-1:0]                  fetch_stopped_o,
    output logic [  Queues-1:0]                  fetch_error_o,

    // DESCRIPTOR DMA CLIENT
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    output dma_req_t rd_req_o,
    input  logic     rd_valid_i,
    output logic     rd_ready_o,
    // Descriptors arrive as two full beats, so the byte count is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rd_t  rd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // OLDEST DESCRIPTOR OF EACH RING
    output logic      [Queues-1:0]       ready_o,
    output desc_raw_t [Queues-1:0]       desc_o,
    output logic      [Queues-1:0][15:0] index_o,
    output status_e   [Queues-1:0]       verdict_o,
    output job_kind_t [Queues-1:0]       kind_o,
    input  logic      [Queues-1:0]       pop_i
);

  localparam int unsigned InFlight = Queues * Depth;
  localparam int unsigned FifoBits = $clog2(InFlight);
  localparam int unsigned BeatBits = AxiDataBits;
  localparam int unsigned TagBits = RingBits + SlotBits;

  typedef enum logic [1:0] {
    SlotEmpty,
    SlotFetch,
    SlotCheck,
    SlotReady
  } slot_state_e;

  typedef struct packed {
    logic [RingBits-1:0] ring;
    logic [SlotBits-1:0] slot;
    logic                gen;
  } fetch_tag_t;

  // The first failing response of the two beats is kept.
  function automatic logic [1:0] first_resp(logic [1:0] earlier, logic [1:0] later);
    return earlier[1] ? earlier : (later[1] ? later : 2'(AxiRespOkay));
  endfunction

  // RING STATE
  logic        [  Queues-1:0][        15:0]       ptr_q;  // next index to fetch
  logic        [  Queues-1:0][        15:0]       tail_q;  // next index whose data has not arrived
  logic        [  Queues-1:0][        15:0]       abort_head_q;
  logic        [  Queues-1:0]                     aborting_q;
  logic        [  Queues-1:0]                     stopped_q;
  logic        [  Queues-1:0]                     gen_q;
  logic        [  Queues-1:0][SlotBits-1:0]       rd_ptr_q;
  logic        [  Queues-1:0][SlotBits-1:0]       wr_ptr_q;
  slot_state_e [  Queues-1:0][   Depth-1:0]       slot_state_q;
  logic        [  Queues-1:0][   Depth-1:0][15:0] slot_index_q;
  status_e     [  Queues-1:0][   Depth-1:0]       slot_verdict_q;
  job_kind_t   [  Queues-1:0][   Depth-1:0]       slot_kind_q;
  desc_raw_t   [  Queues-1:0][   Depth-1:0]       slot_desc_q;

  // PICK
  logic        [  Queues-1:0]                     eligible;
  logic                                           pick_allowed;
  logic                                           pick_fire;
  logic        [RingBits-1:0]                     pick_ring;
  logic        [RingBits-1:0]                     rr_q;
  logic                                           pick_valid_q;
  logic        [RingBits-1:0]                     pick_ring_q;
  logic        [        11:0]                     pick_index_q;
  logic                                           return_last;
  logic                                           fifo_full;

  for (genvar q = 0; q < Queues; q++) begin : gen_eligible
    logic want_normal;
    logic want_abort;
    assign want_normal = enable_i[q] && !stopped_q[q] && !aborting_q[q] && head_i[q] != ptr_q[q];
    assign want_abort  = aborting_q[q] && abort_head_q[q] != ptr_q[q];
    assign eligible[q] = (want_normal || want_abort) && slot_state_q[q][wr_ptr_q[q]] == SlotEmpty;
  end

  // A pick waits while a descriptor return updates the ring pointers.
  // It also waits for room in the return-order FIFO, which keeps entries of reads whose ring
  // was stopped until their data returns.
  assign pick_allowed = !quiesce_i && !fatal_i && !pick_valid_q && !return_last && !fifo_full;

  always_comb begin
    pick_ring = rr_q;
    for (int k = Queues; k >= 1; k--) begin
      if (eligible[RingBits'(32'(rr_q)+k)]) begin
        pick_ring = RingBits'(32'(rr_q) + k);
      end
    end
  end

  assign pick_fire = pick_allowed && |eligible;

  // REQUEST
  logic            req_valid_q;
  dma_req_t        req_q;
  logic            req_load;
  job_id_t         fetch_job;
  logic     [17:0] ring_offset;
  logic     [11:0] index_mask;

  // The fetch is tagged with a job slot whose kill is low, because a kill also
  // drops the descriptor reads tagged with that slot.
  always_comb begin
    fetch_job = '0;
    for (int j = JobSlots - 1; j >= 0; j--) begin
      if (!job_kill_i[j]) begin
        fetch_job = job_id_t'(j);
      end
    end
  end

  assign index_mask  = 12'((13'd1 << size_i[pick_ring_q]) - 13'd1);
  assign ring_offset = {pick_index_q & index_mask, 6'd0};
  assign req_load    = pick_valid_q && (!req_valid_q || rd_req_ready_i);

  // DESCRIPTOR ADDRESS
  // Only the low bits wait for the ring offset. Their carry picks the upper base bits or
  // their increment.
  localparam int unsigned OffsetBits = $bits(ring_offset);

  logic [AxiAddrBits-1:0] pick_base;
  logic [   OffsetBits:0] addr_low;
  logic [AxiAddrBits-1:OffsetBits] addr_high_step;
  logic [AxiAddrBits-1:0] desc_addr;

  assign pick_base = base_i[pick_ring_q];
  assign addr_low = {1'b0, pick_base[OffsetBits-1:0]} + {1'b0, ring_offset};
  assign addr_high_step = pick_base[AxiAddrBits-1:OffsetBits] + 1'b1;
  assign desc_addr = addr_low[OffsetBits] ? {addr_high_step, addr_low[OffsetBits-1:0]} :
                     {pick_base[AxiAddrBits-1:OffsetBits], addr_low[OffsetBits-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q.addr <= desc_addr;
      req_q.len  <= DmaLenWidth'(DescBytes);
      req_q.job  <= fetch_job;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o       = req_q;

  // RETURN ORDER
  fetch_tag_t [InFlight-1:0] fifo_q;
  logic       [FifoBits-1:0] fifo_wr_q;
  logic       [FifoBits-1:0] fifo_rd_q;
  logic       [  FifoBits:0] fifo_count_q;

  assign fifo_full = 32'(fifo_count_q) >= InFlight;
  fetch_tag_t return_tag;
  logic       return_current;

  function automatic logic [FifoBits-1:0] fifo_next(logic [FifoBits-1:0] ptr);
    return (32'(ptr) == InFlight - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign return_tag     = fifo_q[fifo_rd_q];
  assign return_current = return_tag.gen == gen_q[return_tag.ring];
  assign return_last    = rd_valid_i && rd_i.last;
  assign rd_ready_o     = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      if (pick_fire) begin
        fifo_wr_q <= fifo_next(fifo_wr_q);
      end
      if (return_last) begin
        fifo_rd_q <= fifo_next(fifo_rd_q);
      end
      fifo_count_q <= fifo_count_q + (FifoBits + 1)'(pick_fire) - (FifoBits + 1)'(return_last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_fire) begin
      fifo_q[fifo_wr_q] <= '{ring: pick_ring, slot: wr_ptr_q[pick_ring], gen: gen_q[pick_ring]};
    end
  end

  // RETURNED BEATS
  logic       beat_q;
  logic [1:0] first_resp_q;
  logic       any_killed_q;
  logic [1:0] return_resp;
  logic       return_killed;

  assign return_resp   = first_resp(first_resp_q, rd_i.resp);
  assign return_killed = any_killed_q || rd_i.killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= 1'b0;
      first_resp_q <= AxiRespOkay;
      any_killed_q <= 1'b0;
    end else if (rd_valid_i) begin
      beat_q       <= !rd_i.last;
      first_resp_q <= rd_i.last ? 2'(AxiRespOkay) : return_resp;
      any_killed_q <= !rd_i.last && return_killed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i && return_current) begin
      slot_desc_q[return_tag.ring][return_tag.slot][BeatBits*beat_q+:BeatBits] <= rd_i.data;
    end
  end

  // CHECK
  logic                    chk_valid_q;
  logic      [TagBits-1:0] chk_tag_q;
  desc_raw_t               chk_desc_q;
  logic                    chk_out_valid;
  logic      [TagBits-1:0] chk_out_tag;
  status_e                 chk_out_verdict;
  job_kind_t               chk_out_kind;
  logic                    return_good;
  logic                    return_error;
  logic                    return_retry;
  status_e                 return_status;

  assign return_good   = return_last && return_current && !return_killed && !return_resp[1];
  assign return_error  = return_last && return_current && !return_killed && return_resp[1];
  assign return_retry  = return_last && return_current && return_killed;
  assign return_status = (return_resp == 2'(AxiRespDecErr)) ? StDecErr : StSlvErr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
    end else begin
      chk_valid_q <= return_good;
    end
  end

  always_ff @(posedge clk_i) begin
    if (return_good) begin
      chk_tag_q  <= {return_tag.ring, return_tag.slot};
      chk_desc_q <= {rd_i.data, slot_desc_q[return_tag.ring][return_tag.slot][BeatBits-1:0]};
    end
  end

  abj_desc_check #(
      .TagBits(TagBits)
  ) u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (chk_valid_q),
      .tag_i    (chk_tag_q),
      .desc_i   (chk_desc_q),
      .valid_o  (chk_out_valid),
      .tag_o    (chk_out_tag),
      .verdict_o(chk_out_verdict),
      .kind_o   (chk_out_kind)
  );

  // RING UPDATE
  for (genvar q = 0; q < Queues; q++) begin : gen_ring
    logic                returning;
    logic [SlotBits-1:0] return_age;
    logic                abort_done;
    logic                all_empty;

    assign returning  = (return_error || return_retry) && 32'(return_tag.ring) == q;
    assign return_age = return_tag.slot - rd_ptr_q[q];

    always_comb begin
      all_empty = 1'b1;
      for (int d = 0; d < Depth; d++) begin
        all_empty &= slot_state_q[q][d] == SlotEmpty;
      end
    end

    assign abort_done = aborting_q[q] && ptr_q[q] == abort_head_q[q] && all_empty
                        && !jobs_open_i[q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ptr_q[q]         <= '0;
        tail_q[q]        <= '0;
        abort_head_q[q]  <= '0;
        aborting_q[q]    <= 1'b0;
        stopped_q[q]     <= 1'b0;
        gen_q[q]         <= 1'b0;
        rd_ptr_q[q]      <= '0;
        wr_ptr_q[q]      <= '0;
        slot_state_q[q]  <= {Depth{SlotEmpty}};
        fetch_error_o[q] <= 1'b0;
      end else begin
        fetch_error_o[q] <= 1'b0;

        // abort
        if (abort_i[q] && !aborting_q[q]) begin
          aborting_q[q]   <= 1'b1;
          abort_head_q[q] <= head_i[q];
        end else if (abort_done) begin
          aborting_q[q] <= 1'b0;
        end

        // fetch issue
        if (pick_fire && 32'(pick_ring) == q) begin
          ptr_q[q]                     <= ptr_q[q] + 16'd1;
          wr_ptr_q[q]                  <= wr_ptr_q[q] + 1'b1;
          slot_state_q[q][wr_ptr_q[q]] <= SlotFetch;
        end

        // job start
        if (pop_i[q]) begin
          slot_state_q[q][rd_ptr_q[q]] <= SlotEmpty;
          rd_ptr_q[q]                  <= rd_ptr_q[q] + 1'b1;
        end

        // check done
        if (chk_out_valid && 32'(chk_out_tag[TagBits-1:SlotBits]) == q) begin
          slot_state_q[q][chk_out_tag[SlotBits-1:0]] <= SlotReady;
        end

        // Q_TAIL passes a descriptor only once its data has arrived, because
        // software may then rewrite that ring slot.
        if (return_good && 32'(return_tag.ring) == q) begin
          slot_state_q[q][return_tag.slot] <= SlotCheck;
          tail_q[q]                        <= slot_index_q[q][return_tag.slot] + 16'd1;
        end

        // Descriptors fetched after an error or a killed read are dropped. Their
        // returns still arrive and are recognised by the old generation bit.
        if (returning) begin
          gen_q[q] <= !gen_q[q];
          for (int d = 0; d < Depth; d++) begin
            if (SlotBits'(SlotBits'(d) - rd_ptr_q[q]) > return_age
                || (return_retry && SlotBits'(d) == return_tag.slot)) begin
              slot_state_q[q][d] <= SlotEmpty;
            end
          end
          if (return_retry) begin
            ptr_q[q]    <= slot_index_q[q][return_tag.slot];
            wr_ptr_q[q] <= return_tag.slot;
          end else begin
            ptr_q[q]                         <= slot_index_q[q][return_tag.slot] + 16'd1;
            tail_q[q]                        <= slot_index_q[q][return_tag.slot] + 16'd1;
            wr_ptr_q[q]                      <= return_tag.slot + 1'b1;
            slot_state_q[q][return_tag.slot] <= SlotReady;
            stopped_q[q]                     <= 1'b1;
            fetch_error_o[q]                 <= 1'b1;
          end
        end else if (enable_set_i[q]) begin
          stopped_q[q] <= 1'b0;
        end
      end
    end

    // SLOT RECORD
    always_ff @(posedge clk_i) begin
      if (pick_fire && 32'(pick_ring) == q) begin
        slot_index_q[q][wr_ptr_q[q]] <= ptr_q[q];
      end
      if (chk_out_valid && 32'(chk_out_tag[TagBits-1:SlotBits]) == q) begin
        slot_verdict_q[q][chk_out_tag[SlotBits-1:0]] <= chk_out_verdict;
        slot_kind_q[q][chk_out_tag[SlotBits-1:0]]    <= chk_out_kind;
      end
      if (returning && !return_retry) begin
        slot_verdict_q[q][return_tag.slot] <= return_status;
        slot_kind_q[q][return_tag.slot]    <= '0;
      end
    end

    assign tail_o[q]          = tail_q[q];
    assign aborting_o[q]      = aborting_q[q];
    assign fetch_stopped_o[q] = stopped_q[q];
    assign ready_o[q]         = slot_state_q[q][rd_ptr_q[q]] == SlotReady;
    assign desc_o[q]          = slot_desc_q[q][rd_ptr_q[q]];
    assign index_o[q]         = slot_index_q[q][rd_ptr_q[q]];
    assign verdict_o[q]       = slot_verdict_q[q][rd_ptr_q[q]];
    assign kind_o[q]          = slot_kind_q[q][rd_ptr_q[q]];
  end

  // PICK PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q         <= RingBits'(Queues - 1);
      pick_valid_q <= 1'b0;
      pick_ring_q  <= '0;
      pick_index_q <= '0;
    end else begin
      if (pick_fire) begin
        rr_q         <= pick_ring;
        pick_valid_q <= 1'b1;
        pick_ring_q  <= pick_ring;
        pick_index_q <= ptr_q[pick_ring][11:0];
      end else if (req_load) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  req_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("abj_queue_fetch: descriptor request changed before it was taken");

  fifo_no_overflow_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    32'(fifo_count_q) <= InFlight && !(pick_fire && !return_last && 32'(fifo_count_q) == InFlight)
  )
  else $error("abj_queue_fetch: return order FIFO overflow");

  fifo_no_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> fifo_count_q != '0)
  else $error("abj_queue_fetch: descriptor data with no fetch outstanding");

  two_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i && beat_q |-> rd_i.last)
  else $error("abj_queue_fetch: descriptor longer than two beats");

  check_slot_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    chk_out_valid |-> slot_state_q[chk_out_tag[TagBits-1:SlotBits]][chk_out_tag[SlotBits-1:0]]
                      == SlotCheck
  )
  else $error("abj_queue_fetch: check result for a slot that is not being checked");

  pop_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_i & ~ready_o) == '0)
  else $error("abj_queue_fetch: start of a descriptor that is not ready");

  for (genvar q = 0; q < Queues; q++) begin : gen_ring_assert
    tail_behind_fetch_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(16'(ptr_q[q] - tail_q[q])) <= Depth)
    else $error("abj_queue_fetch: Q_TAIL of ring %0d is not within the prefetch window", q);
  end

  no_fetch_quiesced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_i |-> !pick_fire)
  else $error("abj_queue_fetch: fetch picked while quiesced");
`endif

endmodule
