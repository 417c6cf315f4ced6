// Read-after-write proof harness for the HARQ combiner.
module abj_harq_check
  import abj_pkg::*;
  import abj_harq_pkg::*;
#(
    parameter int unsigned OpenWrites = 4,
    parameter bit HeldRequests = 1'b1,  // also check requests held on offer
    parameter bit PositionAids = 1'b0,  // walker position aids, with Z and Ncb in range
    parameter bit SmallBlocks = 1'b0,  // cover only: smallest legal block, narrowed environment
    localparam int unsigned Slots = AbjDefaultCfg.JobSlots,
    localparam int unsigned Lanes = AbjDefaultCfg.Lanes,
    localparam int unsigned LlrBits = AbjDefaultCfg.LlrWidth,
    localparam int unsigned OpenBits = $clog2(OpenWrites + 1),
    localparam int unsigned PtrBits = $clog2(OpenWrites)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 cb_valid_i,
    input harq_cb_t                             cb_i,
    input logic                                 land_done_i,
    input logic                                 abort_i,
    input logic                                 job_clear_i,
    input job_id_t                              job_clear_id_i,
    input logic                                 rd_req_ready_i,
    input logic                                 rd_valid_i,
    input dma_rd_t                              rd_i,
    input logic                                 wr_req_ready_i,
    input logic                                 wr_ready_i,
    input logic                                 wr_rsp_valid_i,
    input dma_wr_rsp_t                          wr_rsp_i,
    input logic        [Lanes-1:0][LlrBits-1:0] lb_rdata_i
);

  // DESIGN
  logic                 cb_ready;
  logic     [Slots-1:0] wr_open;
  logic                 rd_req_valid;
  dma_req_t             rd_req;
  logic                 rd_ready;
  logic                 wr_req_valid;
  dma_req_t             wr_req;
  logic                 wr_valid;
  logic                 wr_rsp_ready;

  abj_harq #(
      .OpenWrites(OpenWrites)
  ) u_harq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cb_valid_i    (cb_valid_i),
      .cb_ready_o    (cb_ready),
      .cb_i          (cb_i),
      .land_done_i   (land_done_i),
      .cb_done_o     (),
      .abort_i       (abort_i),
      .job_clear_i   (job_clear_i),
      .job_clear_id_i(job_clear_id_i),
      .wr_open_o     (wr_open),
      .blocks_ok_o   (),
      .rd_err_valid_o(),
      .rd_err_resp_o (),
      .wr_err_valid_o(),
      .wr_err_job_o  (),
      .wr_err_resp_o (),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req),
      .rd_valid_i    (rd_valid_i),
      .rd_ready_o    (rd_ready),
      .rd_i          (rd_i),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o      (wr_req),
      .wr_valid_o    (wr_valid),
      .wr_ready_i    (wr_ready_i),
      .wr_o          (),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_ready_o(wr_rsp_ready),
      .wr_rsp_i      (wr_rsp_i),
      .lb_en_o       (),
      .lb_we_o       (),
      .lb_addr_o     (),
      .lb_wdata_o    (),
      .lb_rdata_i    (lb_rdata_i)
  );

  // RESET FIRST
  // Formal only: the first cycle is a reset, taken from an initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // READS IN FLIGHT
  logic       rd_req_fire;
  logic [7:0] reads_open_q;

  assign rd_req_fire = rd_req_valid && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + 8'(rd_req_fire) - 8'(rd_valid_i && rd_ready && rd_i.last);
    end
  end

  // WRITES AWAITING A RESPONSE
  // Write responses return in request order, so the job of each response is the job of the
  // oldest write request without one.
  logic                                   wr_req_fire;
  logic                                   rsp_fire;
  job_id_t [OpenWrites-1:0]               pending_job_q;
  logic    [   PtrBits-1:0]               pending_head_q;
  logic    [  OpenBits-1:0]               pending_count_q;
  logic    [     Slots-1:0][OpenBits-1:0] per_job;
  logic    [     Slots-1:0]               other_open;
  logic    [     Slots-1:0]               job_open;
  logic    [   PtrBits-1:0]               pending_tail;

  assign wr_req_fire  = wr_req_valid && wr_req_ready_i;
  assign rsp_fire     = wr_rsp_valid_i && wr_rsp_ready;
  assign pending_tail = pending_head_q + PtrBits'(pending_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_head_q  <= '0;
      pending_count_q <= '0;
    end else begin
      if (rsp_fire) pending_head_q <= pending_head_q + 1'b1;
      pending_count_q <= pending_count_q + OpenBits'(wr_req_fire) - OpenBits'(rsp_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_req_fire) pending_job_q[pending_tail] <= wr_req.job;
  end

  always_comb begin
    per_job = '0;
    for (int k = 0; k < OpenWrites; k++) begin
      logic [PtrBits-1:0] position;
      position = pending_head_q + PtrBits'(k);
      if (k < 32'(pending_count_q)) per_job[pending_job_q[position]] += 1'b1;
    end
    for (int s = 0; s < Slots; s++) begin
      job_open[s]   = per_job[s] != '0;
      other_open[s] = job_open[s] && job_id_t'(s) != rd_req.job;
    end
  end

  // ENVIRONMENT
  // Read beats come only for open reads, and a write response only for an open write.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!rd_valid_i || reads_open_q != '0);
      assume (!wr_rsp_valid_i || pending_count_q != '0);
    end
  end

  // READ AFTER WRITE
  // A request that was not on offer in the previous cycle is new. Once on offer it stays until
  // taken, which the held-request form covers.
  logic offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) offered_q <= 1'b0;
    else offered_q <= rd_req_valid && !rd_req_ready_i;
  end

  always_comb begin
    if (rst_ni) begin
      new_request_c : assert (!(rd_req_valid && !offered_q) || other_open == '0);
      open_flags_c : assert (wr_open == job_open);
    end
  end

  if (HeldRequests) begin : g_held
    dma_req_t held_req_q;

    always_ff @(posedge clk_i) begin
      held_req_q <= rd_req;
    end

    always_comb begin
      if (rst_ni) begin
        read_after_writes_c : assert (!rd_req_fire || other_open == '0);
        held_fields_c : assert (!offered_q || (rd_req_valid && rd_req == held_req_q));
      end
    end
  end

  // REACHABILITY
  logic waited_q;  // the block held started while another job had writes open

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= 1'b0;
    end else if (cb_valid_i && cb_ready) begin
      waited_q <= 1'b0;
      for (int s = 0; s < Slots; s++) begin
        if (job_open[s] && job_id_t'(s) != cb_i.job) waited_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      read_k : cover (rd_req_fire);
      read_with_own_writes_k : cover (rd_req_fire && per_job[rd_req.job] != '0);
      read_held_k : cover (rd_req_valid && !rd_req_ready_i && per_job[rd_req.job] != '0);
      read_after_wait_k : cover (rd_req_fire && waited_q);
    end
  end

  // INDUCTION STRENGTHENING
  // These tie the record of open writes to the tag FIFO and the per-slot counters of the
  // combiner, keep the packer's column inside the block held, count the combine stage's chunks
  // and column records, and keep every stage behind the last column of a block empty. They are
  // proof aids only.
  typedef logic [2:0] harq_state_t;
  localparam harq_state_t StIdle = 3'd0;
  localparam harq_state_t StStride = 3'd2;
  localparam harq_state_t StOffset = 3'd3;
  localparam harq_state_t StBase = 3'd4;
  localparam harq_state_t StRun = 3'd5;
  localparam harq_state_t StAbort = 3'd6;

  logic [Slots-1:0] counts_match;
  logic             walk_valid;
  logic             walk_next;
  logic             walk_empty;
  logic             gather_empty;
  logic             records_empty;
  logic             record_last;  // a column record in the combine stage is the block's last

  assign walk_valid    = u_harq.u_walk.valid_q;
  assign walk_next     = u_harq.u_walk.next_valid_q;
  assign walk_empty    = !walk_valid && !walk_next;
  assign gather_empty  = !u_harq.u_gather.next_valid_q && !u_harq.u_gather.hold_q
                         && !u_harq.u_gather.done_q;
  assign records_empty = u_harq.u_comb.record_count_q == '0;

  // Chunks in flight between issue and retirement, counted from both ends. A chunk count of 0
  // wraps the 3-bit counters and acts as 8.
  logic [3:0] chunks;
  logic [5:0] chunks_issued;
  logic [5:0] chunks_retired;

  assign chunks = u_harq.cb_q.chunks == '0 ? 4'd8 : 4'(u_harq.cb_q.chunks);
  assign chunks_issued = 6'(u_harq.u_comb.issued_q)
      + (u_harq.u_comb.record_count_q == 2'd0 ? 6'd0
         : u_harq.u_comb.record_count_q == 2'd1 ? 6'(chunks) : 6'(chunks) << 1);
  assign chunks_retired = 6'(u_harq.u_comb.retired_q) + 6'(u_harq.u_comb.inflight_q)
      + 6'(u_harq.u_comb.count_q);

  always_comb begin
    record_last = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (k < 32'(u_harq.u_comb.record_count_q)
          && u_harq.u_comb.records_q[u_harq.u_comb.record_head_q ^ 1'(k)].last) begin
        record_last = 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      counts_match[s] = 32'(u_harq.open_q[s]) == 32'(per_job[s]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      counts_c : assert (&counts_match);
      tag_count_c : assert (32'(u_harq.u_tags.count_q) == 32'(pending_count_q));
      tag_head_c : assert (u_harq.u_tags.read_ptr_q == pending_head_q);
      tag_tail_c : assert (u_harq.u_tags.write_ptr_q == pending_tail);
      tag_bound_c : assert (32'(pending_count_q) <= OpenWrites);
      pack_in_block_c : assert (u_harq.u_pack.idle_o || u_harq.state_q inside {StRun, StAbort});
      pack_job_c :
      assert (!(u_harq.u_pack.open_q || u_harq.u_pack.committed)
              || u_harq.u_pack.req_q.job == u_harq.cb_q.job);
      stages_in_block_c :
      assert (u_harq.state_q inside {StRun, StAbort}
              || (gather_empty && !u_harq.u_gather.old_valid_o && records_empty
                  && !u_harq.u_comb.staged_q && !u_harq.u_comb.full_q));
      combine_idle_c :
      assert (u_harq.state_q inside {StRun, StAbort}
              || (u_harq.u_comb.issued_q == '0 && u_harq.u_comb.retired_q == '0
                  && u_harq.u_comb.count_q == '0 && !u_harq.u_comb.inflight_q));
      combine_rows_c :
      assert (4'(u_harq.u_comb.inflight_q) + 4'(u_harq.u_comb.count_q) <= 4'd2
              && u_harq.u_comb.record_count_q <= 2'd2
              && 4'(u_harq.u_comb.issued_q) < chunks && 4'(u_harq.u_comb.retired_q) < chunks
              && chunks_retired == chunks_issued);
      combine_issue_c : assert (u_harq.u_comb.issued_q == '0 || u_harq.u_gather.old_valid_o);
      walk_in_block_c :
      assert (u_harq.state_q inside {StBase, StRun, StAbort} || walk_empty);
      walk_after_last_c : assert (!(walk_valid && u_harq.u_walk.col_o.last) || !walk_next);
      next_after_last_c :
      assert (!(u_harq.u_gather.next_valid_q && u_harq.u_gather.next_q.last) || walk_empty);
      gather_after_last_c :
      assert (!(u_harq.u_gather.hold_q && u_harq.u_gather.col_q.last)
              || (!u_harq.u_gather.next_valid_q && walk_empty));
      collected_after_last_c :
      assert (!(u_harq.u_gather.done_q && u_harq.u_gather.done_col_q.last)
              || (!u_harq.u_gather.next_valid_q && !u_harq.u_gather.hold_q && walk_empty));
      combine_after_last_c :
      assert (!(u_harq.u_gather.old_valid_o && u_harq.u_gather.old_col_o.last)
              || (gather_empty && walk_empty));
      record_after_last_c :
      assert (!record_last || (!u_harq.u_gather.old_valid_o && gather_empty && walk_empty));
      record_order_c :
      assert (u_harq.u_comb.record_count_q != 2'd2
              || !u_harq.u_comb.records_q[u_harq.u_comb.record_head_q].last);
      staged_after_last_c :
      assert (!(u_harq.u_comb.staged_q && u_harq.u_comb.staged_col_q.last)
              || (records_empty && !u_harq.u_gather.old_valid_o && gather_empty && walk_empty));
      new_after_last_c :
      assert (!(u_harq.u_comb.full_q && u_harq.u_comb.new_col_o.last)
              || (!u_harq.u_comb.staged_q && records_empty && !u_harq.u_gather.old_valid_o
                  && gather_empty && walk_empty));
      pack_after_last_c :
      assert (!(u_harq.u_pack.last_group_q
                && (u_harq.u_pack.committed || u_harq.u_pack.sendable_q != '0))
              || (!u_harq.u_comb.staged_q && records_empty && !u_harq.u_gather.old_valid_o
                  && gather_empty && walk_empty));
      pack_last_done_c :
      assert (!(u_harq.u_pack.last_group_q && (u_harq.u_pack.flush_q || !u_harq.u_pack.open_q))
              || (!u_harq.u_comb.full_q && !u_harq.u_comb.staged_q && records_empty
                  && !u_harq.u_gather.old_valid_o && gather_empty && walk_empty));
      pack_last_column_c :
      assert (!(u_harq.u_pack.last_group_q && u_harq.u_pack.committed && u_harq.u_comb.full_q)
              || u_harq.u_comb.new_col_o.last);
      pack_last_group_c :
      assert (!u_harq.u_pack.last_group_q || u_harq.u_pack.committed || !u_harq.u_pack.open_q);
      pack_flush_c :
      assert (!u_harq.u_pack.flush_q
              || (u_harq.u_pack.open_q && u_harq.u_pack.committed && u_harq.u_pack.beat_q == '0));
      pack_accepted_c :
      assert (!u_harq.u_pack.accepted_q
              || (u_harq.u_pack.open_q && !u_harq.u_pack.pending_q
                  && u_harq.u_pack.group_beats_q == '0));
      pack_open_c :
      assert (u_harq.u_pack.open_q || (u_harq.u_pack.beat_q == '0 && u_harq.u_pack.fill_q == '0));
      pack_uncommitted_c :
      assert (u_harq.u_pack.open_q || u_harq.u_pack.committed || u_harq.u_pack.group_beats_q == '0);
      pack_column_c :
      assert (u_harq.u_pack.beat_q == '0 || u_harq.u_pack.committed || u_harq.state_q == StAbort
              || (u_harq.u_comb.full_q && !u_harq.u_comb.new_col_o.write_last));
      pack_store_c :
      assert (32'(u_harq.u_pack.count_q) == 32'(u_harq.u_pack.sendable_q)
                                            + 32'(u_harq.u_pack.group_beats_q)
              && 32'(u_harq.u_pack.count_q) <= StoreBeats);
    end
  end

  for (genvar k = 0; k < OpenWrites; k++) begin : g_tag
    logic [PtrBits-1:0] position;

    assign position = pending_head_q + PtrBits'(k);

    always_comb begin
      if (rst_ni && k < 32'(pending_count_q)) begin
        tag_job_c : assert (u_harq.u_tags.store_q[position].job == pending_job_q[position]);
      end
    end
  end

  // LIFTING SIZES AND NCB
  // Every task takes the ranges that the descriptor checks allow. The request groups are sized
  // for Z up to 384, and a larger Z, which no descriptor can carry, leaves the group count at 0.
  always_comb begin
    if (rst_ni && cb_valid_i && cb_ready) begin
      assume (cb_i.z >= 9'd2 && cb_i.z <= 9'd384);
      assume (32'(cb_i.ncb) <= 66 * 32'(cb_i.z));
    end
  end

  // SMALL BLOCKS
  // The cover task takes the smallest block that the descriptor checks allow: Z = 2 with BG2,
  // Ncb = 8Z = 16, K' of 8 or 16 (2Z + 1 to 10Z in whole bytes), and the chunk, lane and M values
  // that the loader gives for that Z. K' stays below the 25 that several code blocks need, so r is
  // 0. A read of a second block is then first reached at step 55, because every block spends 13
  // cycles in setup and the gather stage takes 2 cycles per column. The environment is narrowed
  // as well, to keep that depth within the task limit: after the reset cycle there is no reset,
  // abort or job clear, a block is always offered, the buffer addresses are 0, landing rows are
  // final at once, write requests and beats are taken at once, and no read beat arrives.
  if (SmallBlocks) begin : g_small
    always_comb begin
      if (rst_ni && cb_valid_i && cb_ready) begin
        assume (cb_i.z == 9'd2 && cb_i.bg2 && cb_i.ncb == 16'd16 && cb_i.index == '0);
        assume (cb_i.kprime == 14'd8 || cb_i.kprime == 14'd16);
        assume (cb_i.chunks == 3'd1 && cb_i.lanes == 8'd2 && cb_i.active == 8'd128);
        assume (cb_i.rd_addr == '0 && cb_i.wr_addr == '0);
      end
      if (started_q) begin
        assume (rst_ni && !abort_i && !job_clear_i && cb_valid_i && land_done_i);
        assume (wr_req_ready_i && wr_ready_i && !rd_valid_i);
      end
    end
  end

  // HELD REQUESTS
  // A request held on offer is taken only while its block runs, so no other job can open writes
  // meanwhile. The aids below show that the last column of a block cannot pass the gather stage
  // while the issuing walker still has a request group. Both walkers are followed as positions,
  // counted down from Ncb, with the remainder past the end decoded as negative. The issuing
  // walker steps by whole groups (GZ positions), and the gather stage passes a group when it
  // collects the group's last column. No aid yet ties a group of filler only to its position, so
  // in the induction step the gather stage can pass such a group that the issuing walker never
  // passed over, and skipped_q wraps.
  if (HeldRequests && PositionAids) begin : g_order
    typedef logic signed [17:0] pos_t;

    // A group of up to 640 positions takes the issuing walker up to 639 past the end.
    function automatic pos_t decode(input logic [PosBits-1:0] rem);
      return rem >= PosBits'(31744) ? $signed({3'b000, rem}) - pos_t'(32768)
                                    : $signed({3'b000, rem});
    endfunction

    logic running;
    logic combining;
    logic issue_valid;
    logic issue_pending;
    logic walk_pending;
    logic gather_next;
    logic holding;
    logic fresh;  // walkers started, nothing loaded yet
    pos_t z;
    pos_t gz;
    pos_t ncb;
    pos_t issue_rem;
    pos_t walk_rem;
    pos_t issue_first;  // first group not yet issued or passed over
    pos_t walk_pos;  // first position of the walker's last column loaded
    pos_t next_pos;  // of the column waiting in the gather stage
    pos_t hold_pos;  // of the column being collected
    pos_t walk_group_q;  // first position of the group of each of these columns
    pos_t next_group_q;
    pos_t hold_group_q;
    pos_t load_group;
    pos_t current;  // group of the oldest column not yet collected
    pos_t span_q;  // GZ for every group issued or passed over and not yet passed by the gather
    logic [7:0] closed_q;  // groups whose read has returned and that the gather has not passed
    logic [7:0] skipped_q;  // groups of filler only passed over and not yet passed by the gather
    logic group_pass;
    logic read_pass;
    logic rd_last_beat;

    assign running       = u_harq.state_q == StRun;
    assign combining     = u_harq.cb_q.mode == HarqCombine;
    assign issue_valid   = u_harq.u_issue_walk.valid_q;
    assign issue_pending = u_harq.u_issue_walk.next_valid_q;
    assign walk_pending  = u_harq.u_walk.next_valid_q;
    assign gather_next   = u_harq.u_gather.next_valid_q;
    assign holding       = u_harq.u_gather.hold_q;
    assign fresh         = walk_pending && !walk_valid && u_harq.u_walk.rem_q == u_harq.ncb_q;
    assign z             = $signed({9'd0, u_harq.cb_q.z});
    assign gz            = $signed({8'd0, u_harq.group_z_q});
    assign ncb           = $signed({3'b000, u_harq.ncb_q});
    assign issue_rem     = decode(u_harq.u_issue_walk.rem_q);
    assign walk_rem      = decode(u_harq.u_walk.rem_q);
    assign issue_first   = issue_rem + (issue_valid ? gz : pos_t'(0));
    assign walk_pos      = walk_rem + z;
    assign next_pos      = walk_pos + (walk_valid ? z : pos_t'(0));
    assign hold_pos      = next_pos + (gather_next ? z : pos_t'(0));
    assign load_group    = u_harq.u_walk.group_first_q ? walk_rem : walk_group_q;

    always_comb begin
      if (holding) current = hold_group_q;
      else if (gather_next) current = next_group_q;
      else if (walk_valid) current = walk_group_q;
      else if (walk_pending) current = load_group;
      else current = walk_group_q - gz;
    end

    always_ff @(posedge clk_i) begin
      if (u_harq.u_walk.load) walk_group_q <= load_group;
      if (u_harq.u_gather.col_valid_i && u_harq.u_gather.col_ready_o) next_group_q <= walk_group_q;
      if (u_harq.u_gather.take_next) hold_group_q <= next_group_q;
    end

    // Groups in flight
    assign rd_last_beat = rd_valid_i && rd_ready && rd_i.last;
    assign group_pass = running && combining && u_harq.u_gather.collected
                        && u_harq.u_gather.col_q.group_last;
    assign read_pass = group_pass && !u_harq.u_gather.col_q.filler_group;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        span_q    <= '0;
        closed_q  <= '0;
        skipped_q <= '0;
      end else if (u_harq.state_q == StBase) begin
        span_q    <= '0;
        closed_q  <= '0;
        skipped_q <= '0;
      end else begin
        span_q <= span_q + (rd_req_fire || u_harq.issue_skip ? gz : pos_t'(0))
                  - (group_pass ? gz : pos_t'(0));
        closed_q <= closed_q + 8'(running && rd_last_beat) - 8'(read_pass);
        skipped_q <= skipped_q + 8'(u_harq.issue_skip) - 8'(group_pass && !read_pass);
      end
    end

    always_comb begin
      if (rst_ni) begin
        held_state_c :
        assert (offered_q == u_harq.offer_q && 32'(reads_open_q) == 32'(u_harq.u_reads.count_q));
        live_c : assert (u_harq.state_q == StIdle || u_harq.live_q);
        held_block_c :
        assert (!offered_q || (u_harq.state_q inside {StRun, StAbort} && combining && issue_valid
                               && other_open == '0));
        idle_reads_c :
        assert (u_harq.state_q inside {StRun, StAbort} || (reads_open_q == '0 && !offered_q));
        plain_reads_c :
        assert (!running || combining
                || (reads_open_q == '0 && !offered_q && !u_harq.u_gather.window_valid_q
                    && !u_harq.u_gather.drain_q));
        drain_c :
        assert (!u_harq.u_gather.drain_q
                || (holding && !u_harq.u_gather.full_q && !u_harq.u_gather.window_valid_q
                    && reads_open_q != '0));
        gather_full_c : assert (!u_harq.u_gather.full_q || holding);
        window_open_c :
        assert (!u_harq.u_gather.window_valid_q || u_harq.u_gather.window_last_q
                || reads_open_q != '0);
        idle_window_c :
        assert (u_harq.state_q inside {StRun, StAbort}
                || (!u_harq.u_gather.window_valid_q && !u_harq.u_gather.drain_q));
        sizes_c :
        assert (u_harq.state_q == StIdle
                || (u_harq.cb_q.z inside {[9'd2 : 9'd384]}
                    && 32'(u_harq.cb_q.ncb) <= 66 * 32'(u_harq.cb_q.z)));
        ncb_c :
        assert (!(u_harq.state_q inside {StStride, StOffset, StBase, StRun})
                || (ncb >= 1 && ncb <= 66 * z));
        // A request is offered only while the FIFO of read costs has room.
        reads_bound_c : assert (reads_open_q <= 8'd16 && (!offered_q || reads_open_q <= 8'd15));
      end

      // The group search keeps GZ = G Z and leaves less than Z of the 640 positions unused.
      if (rst_ni && u_harq.state_q inside {StStride, StOffset, StBase, StRun}) begin
        group_c :
        assert (gz == z * $signed({9'd0, u_harq.group_q}) && gz <= 640
                && 32'(640 - gz) < 32'(u_harq.cb_q.z) << u_harq.search_q
                && (32'(u_harq.group_q) & ((32'd1 << u_harq.search_q) - 1)) == 0
                && (!(u_harq.state_q inside {StBase, StRun}) || u_harq.search_q == '0));
      end

      if (rst_ni && running) begin
        issue_next_c : assert (!issue_pending || (issue_rem >= 1 && issue_rem <= ncb));
        issue_col_c :
        assert (!issue_valid || (issue_first >= 1 && issue_first <= ncb
                                 && u_harq.u_issue_walk.col_o.last == (issue_first <= gz)
                                 && u_harq.u_issue_walk.col_o.last == !issue_pending));
        issue_end_c :
        assert (issue_valid || issue_pending || (issue_rem + gz >= 1 && issue_rem + gz <= gz));
        issue_fresh_c :
        assert (issue_valid || !issue_pending
                || (u_harq.u_issue_walk.rem_q == u_harq.ncb_q && fresh));
        walk_next_c : assert (!walk_pending || (walk_rem >= 1 && walk_rem <= ncb));
        walk_col_c :
        assert (!walk_valid || (walk_pos >= 1 && walk_pos <= ncb
                                && u_harq.u_walk.col_o.last == (walk_pos <= z)
                                && u_harq.u_walk.col_o.last == !walk_pending));
        walk_end_c : assert (walk_valid || walk_pending || (walk_pos >= 1 && walk_pos <= z));
        walk_fresh_c :
        assert (!fresh || (u_harq.u_walk.group_first_q && !gather_next && !holding
                           && issue_pending && !issue_valid && span_q == 0 && closed_q == 0));
        walk_fresh_only_c : assert (walk_valid || !walk_pending || fresh);
      end

      if (rst_ni && running && combining) begin
        // Each column lies inside its group, and is the last of it exactly when the next column
        // starts the next group.
        walk_group_c :
        assert (fresh || (walk_group_q - gz + z <= walk_pos && walk_pos <= walk_group_q
                          && walk_group_q <= ncb
                          && u_harq.u_walk.col_o.group_last
                             == (u_harq.u_walk.col_o.last || walk_rem == walk_group_q - gz)
                          && u_harq.u_walk.group_first_q == u_harq.u_walk.col_o.group_last));
        walk_left_c :
        assert (!walk_pending
                || (z * $signed({9'd0, u_harq.u_walk.group_left_q} + 1'b1)
                    == walk_rem - load_group + gz
                    && load_group <= ncb && load_group - gz < walk_rem));
        next_group_c :
        assert (!gather_next
                || (next_group_q - gz + z <= next_pos && next_pos <= next_group_q
                    && next_group_q <= ncb
                    && u_harq.u_gather.next_q.last == (next_pos <= z)
                    && u_harq.u_gather.next_q.group_last
                       == (u_harq.u_gather.next_q.last || next_pos - z == next_group_q - gz)));
        hold_group_c :
        assert (!holding
                || (hold_group_q - gz + z <= hold_pos && hold_pos <= hold_group_q
                    && hold_group_q <= ncb
                    && u_harq.u_gather.col_q.last == (hold_pos <= z)
                    && u_harq.u_gather.col_q.group_last
                       == (u_harq.u_gather.col_q.last || hold_pos - z == hold_group_q - gz)));
        // Groups of neighbouring columns
        hold_next_c :
        assert (!(holding && gather_next)
                || next_group_q == (u_harq.u_gather.col_q.group_last ? hold_group_q - gz
                                                                   : hold_group_q));
        next_walk_c :
        assert (!(gather_next && walk_valid)
                || walk_group_q == (u_harq.u_gather.next_q.group_last ? next_group_q - gz
                                                                    : next_group_q));
        hold_walk_c :
        assert (!(holding && !gather_next && walk_valid)
                || walk_group_q == (u_harq.u_gather.col_q.group_last ? hold_group_q - gz
                                                                   : hold_group_q));
        newest_next_c : assert (!(gather_next && !walk_valid) || next_group_q == walk_group_q);
        newest_hold_c :
        assert (!(holding && !gather_next && !walk_valid) || hold_group_q == walk_group_q);
        // Groups between the gather stage and the issuing walker. The product stays out of
        // in_flight_c, because the induction step did not finish with it there.
        in_flight_c : assert (current - issue_first == span_q);
        span_c :
        assert (span_q == gz * $signed({10'd0, reads_open_q} + {10'd0, closed_q}
                                       + {10'd0, skipped_q})
                && 32'(reads_open_q) + 32'(closed_q) + 32'(skipped_q) <= 66);
        closed_c :
        assert (32'(closed_q) >= 32'(u_harq.u_gather.window_valid_q
                                     && u_harq.u_gather.window_last_q)
                                 + 32'(holding && u_harq.u_gather.full_q));
        full_last_c :
        assert (!(holding && u_harq.u_gather.full_q && u_harq.u_gather.col_q.last)
                || (!issue_valid && !issue_pending));
        old_last_c :
        assert (!(u_harq.u_gather.old_valid_o && u_harq.u_gather.old_col_o.last)
                || (!issue_valid && !issue_pending));
        pack_last_c :
        assert (!(u_harq.u_pack.committed && u_harq.u_pack.last_group_q)
                || (!issue_valid && !issue_pending));
      end
    end
  end

endmodule
