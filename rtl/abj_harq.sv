// HARQ combiner that adds stored soft values to the landing rows and fills the write buffer.
module abj_harq
  import abj_pkg::*;
  import abj_harq_pkg::*;
#(
    parameter abj_cfg_t Cfg = AbjDefaultCfg,
    parameter type dma_req_t = abj_pkg::dma_req_t,
    parameter type dma_rd_t = abj_pkg::dma_rd_t,
    parameter type dma_wr_t = abj_pkg::dma_wr_t,
    parameter type dma_wr_rsp_t = abj_pkg::dma_wr_rsp_t,
    parameter int unsigned PrefetchBeats = 16,  // read reservation while rate recovery runs
    parameter int unsigned ReadBeats = 112,  // read reservation afterwards
    parameter int unsigned OpenWrites = 16,  // write requests awaiting their response
    parameter int unsigned OpenReads = 16,  // read requests awaiting their last beat
    localparam int unsigned Slots = Cfg.JobSlots,
    localparam int unsigned Lanes = Cfg.Lanes,
    localparam int unsigned LlrBits = Cfg.LlrWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // CODE BLOCK
    input  logic     cb_valid_i,
    output logic     cb_ready_o,
    input  harq_cb_t cb_i,
    input  logic     land_done_i,  // rate recovery has written every landing row of the block
    output logic     cb_done_o,    // every landing row combined, every write request sent
    input  logic     abort_i,

    // JOB BOOKKEEPING
    input  logic                     job_clear_i,     // a job starts in this slot
    input  job_id_t                  job_clear_id_i,
    output logic    [Slots-1:0]      wr_open_o,       // HARQ writes of the slot await a response
    output logic    [Slots-1:0][7:0] blocks_ok_o,     // blocks whose writes all returned OKAY
    output logic                     rd_err_valid_o,  // error on a read of the current block
    output logic    [      1:0]      rd_err_resp_o,
    output logic                     wr_err_valid_o,
    output job_id_t                  wr_err_job_o,
    output logic    [      1:0]      wr_err_resp_o,

    // HARQ READ CLIENT
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    output dma_req_t rd_req_o,
    input  logic     rd_valid_i,
    output logic     rd_ready_o,
    input  dma_rd_t  rd_i,

    // HARQ WRITE CLIENT
    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output dma_req_t    wr_req_o,
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output dma_wr_t     wr_o,
    input  logic        wr_rsp_valid_i,
    output logic        wr_rsp_ready_o,
    input  dma_wr_rsp_t wr_rsp_i,

    // LANDING BUFFER, READ DATA ONE CYCLE AFTER A READ
    output logic                                lb_en_o,
    output logic                                lb_we_o,
    output logic [RowAddrBits-1:0]              lb_addr_o,
    output logic [      Lanes-1:0][LlrBits-1:0] lb_wdata_o,
    input  logic [      Lanes-1:0][LlrBits-1:0] lb_rdata_i
);

  localparam int unsigned BudgetBits = $clog2(ReadBeats + 1);
  localparam int unsigned OpenBits = $clog2(OpenWrites + 1);
  localparam int unsigned StrideBits = 24;  // r * S stays below 255 * 19,040

  typedef enum logic [2:0] {
    StIdle,
    StSizes,
    StStride,
    StOffset,
    StBase,
    StRun,
    StAbort
  } state_e;

  state_e   state_q;
  harq_cb_t cb_q;
  logic     live_q;  // low in reset, so that no port takes a transfer then

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (cb_valid_i && cb_ready_o) cb_q <= cb_i;
  end

  // BLOCK SIZES
  // Ncb, the filler range and the buffer stride S = ceil(6 Ncb / 8) rounded up to 32 bytes.
  // The offset r * S takes one shift-and-add step per bit of r.
  logic      [   PosBits-1:0] ncb_q;
  logic      [   PosBits-1:0] fill_lo_q;
  logic      [   PosBits-1:0] fill_hi_q;
  logic      [  ElemBits+2:0] six_z_q;
  logic      [BitPosBits-1:0] six_ncb_q;
  logic      [  ByteBits-1:0] total_q;
  logic      [StrideBits-1:0] stride_q;
  logic      [StrideBits-1:0] offset_q;
  logic      [ IndexBits-1:0] index_left_q;
  axi_addr_t                  rd_base_q;
  axi_addr_t                  wr_base_q;
  logic      [   PosBits-1:0] zpos;
  logic      [ GroupBits-1:0] group_q;  // columns per group
  logic      [       ZBits:0] group_z_q;  // positions per group
  logic      [ GroupBits-1:0] write_group;  // columns per write group
  logic      [  ElemBits+2:0] six_group_z_q;
  logic      [           3:0] search_q;  // group search steps left

  assign zpos = PosBits'(cb_q.z);

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      StSizes: begin
        if (cb_q.ncb != '0) ncb_q <= PosBits'(cb_q.ncb);
        else if (cb_q.bg2) ncb_q <= (zpos << 5) + (zpos << 4) + (zpos << 1);
        else ncb_q <= (zpos << 6) + (zpos << 1);
        fill_lo_q <= PosBits'(cb_q.kprime) - (zpos << 1);
        fill_hi_q <= cb_q.bg2 ? (zpos << 3) : (zpos << 4) + (zpos << 2);
        six_z_q   <= ((ElemBits + 3)'(cb_q.z) << 2) + ((ElemBits + 3)'(cb_q.z) << 1);
        offset_q  <= '0;
      end
      StStride: begin
        six_ncb_q <= (BitPosBits'(ncb_q) << 2) + (BitPosBits'(ncb_q) << 1);
      end
      StOffset: begin
        if (stride_q == '0) total_q <= ByteBits'((six_ncb_q + BitPosBits'(7)) >> 3);
        else if (index_left_q[0]) offset_q <= offset_q + stride_q;
      end
      default: ;
    endcase
  end

  // REQUEST GROUPS
  // A group is the most columns that hold at most 640 positions, so that a group read fits the
  // 16 beats of the prefetch reservation and a group write is one burst. It is read with one
  // request and written with another. Above Z = 320 that is a single column, and writes of
  // single columns, bursts of 9 or 10 beats, would keep the 8 open write bursts of the DMA
  // waiting on the write latency for most of their time, so there a write group takes three
  // columns (two bursts). The packer holds every column of a write group but the last, at most
  // 18 beats. The count is found bit by bit, from 256 columns down.
  localparam int unsigned GroupLimit = 640;

  logic [ElemBits+9:0] group_trial;

  assign group_trial = (ElemBits + 10)'(group_z_q) +
      ((ElemBits + 10)'(cb_q.z) << (search_q - 1'b1));
  assign write_group = group_q == GroupBits'(1) ? GroupBits'(3) : group_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StSizes) begin
      group_q   <= '0;
      group_z_q <= '0;
    end else if (search_q != '0 && group_trial <= (ElemBits + 10)'(GroupLimit)) begin
      group_q   <= group_q | (GroupBits'(1) << (search_q - 1'b1));
      group_z_q <= (ZBits + 1)'(group_trial);
    end
    six_group_z_q <= ((ElemBits + 3)'(group_z_q) << 2) + ((ElemBits + 3)'(group_z_q) << 1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) search_q <= '0;
    else if (state_q == StSizes) search_q <= 4'd9;
    else if (search_q != '0) search_q <= search_q - 1'b1;
  end

  // The stride and the bits of r left steer the state machine, so they are reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stride_q     <= '0;
      index_left_q <= '0;
    end else begin
      unique case (state_q)
        StSizes: index_left_q <= cb_q.index;
        StOffset: begin
          if (stride_q == '0) begin
            stride_q <= StrideBits'(BitPosBits'((six_ncb_q + BitPosBits'(255)) >> 8)) << 5;
          end else begin
            stride_q     <= stride_q << 1;
            index_left_q <= index_left_q >> 1;
          end
        end
        default: stride_q <= '0;
      endcase
    end
  end

  // The bases are added every cycle. They are final at the end of StBase, before the walkers
  // first use them, and stay so while the block runs.
  always_ff @(posedge clk_i) begin
    rd_base_q <= cb_q.rd_addr + axi_addr_t'(offset_q);
    wr_base_q <= cb_q.wr_addr + axi_addr_t'(offset_q);
  end

  // MODES
  logic reads;  // stored values come from the read buffer
  logic land_read;
  logic land_write;

  assign reads      = cb_q.mode == HarqCombine;
  assign land_read  = !cb_q.e_zero;
  assign land_write = cb_q.e_zero || cb_q.mode == HarqCombine;

  // CONTROL
  logic walk_start;
  logic clear;
  logic go_q;  // landing rows final
  logic land_next_q;  // rows of the next block already final
  logic land_own;  // the pulse belongs to the block held
  logic drained;
  logic pack_idle;
  logic sent_last;

  assign walk_start = state_q == StBase;
  assign clear      = (state_q == StIdle) || (state_q == StAbort && drained);
  assign cb_ready_o = live_q && state_q == StIdle;

  // A pulse that arrives while the block held is already final, or while none is held, is kept
  // for the next block. Folding it into go_q would lose it when that block starts.
  assign land_own   = state_q != StIdle && !go_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      go_q        <= 1'b0;
      land_next_q <= 1'b0;
      cb_done_o   <= 1'b0;
    end else begin
      cb_done_o <= 1'b0;
      if (land_done_i && land_own) go_q <= 1'b1;
      if (land_done_i && !land_own) land_next_q <= 1'b1;

      if (abort_i && state_q != StIdle && state_q != StAbort) begin
        state_q <= StAbort;
      end else begin
        unique case (state_q)
          StIdle: begin
            if (cb_valid_i && live_q) begin
              state_q     <= StSizes;
              go_q        <= cb_i.e_zero || land_next_q || land_done_i;
              land_next_q <= 1'b0;
            end
          end
          StSizes:  state_q <= StStride;
          StStride: state_q <= StOffset;
          StOffset: begin
            if (stride_q != '0 && index_left_q == '0 && search_q == '0) state_q <= StBase;
          end
          StBase:   state_q <= StRun;
          StRun: begin
            if (sent_last) begin
              state_q   <= StIdle;
              cb_done_o <= 1'b1;
            end
          end
          default:  if (drained) state_q <= StIdle;
        endcase
      end
    end
  end

  // READ REQUESTS
  // Reads are held back while an earlier job has HARQ writes without a response. While rate
  // recovery runs they keep to a small share of the DMA read buffer, because the LLR reads need it.
  logic                       issue_valid;
  // The issuing walker only supplies the read range of each column.
  // verilator lint_off UNUSEDSIGNAL
  harq_col_t                  issue_col;
  // verilator lint_on UNUSEDSIGNAL
  logic                       issue_step;
  logic                       issue_skip;  // a group of filler only is passed over
  logic      [BudgetBits-1:0] budget_q;  // bus beats reserved in the DMA read buffer
  logic      [  BudgetBits:0] budget_limit;
  logic      [  BudgetBits:0] budget_after;  // one bit more, so that it cannot wrap
  logic                       order_ok;
  logic                       offer_q;  // a request was on offer and not taken
  logic                       rd_pop;
  logic                       rd_last_beat;
  logic      [  CostBits-1:0] head_cost;  // bus beats of the oldest open read
  logic      [  CostBits-1:0] head_taken_q;  // its beats taken so far
  logic      [  CostBits-1:0] rd_release;
  logic                       reads_empty;
  logic                       reads_full;

  assign budget_limit = go_q ? (BudgetBits + 1)'(ReadBeats) : (BudgetBits + 1)'(PrefetchBeats);
  assign budget_after = (BudgetBits + 1)'(budget_q) + (BudgetBits + 1)'(issue_col.rd_cost);
  assign order_ok = (wr_open_o & ~(Slots'(1) << cb_q.job)) == '0;
  assign rd_req_valid_o = offer_q || (state_q == StRun && reads && issue_valid &&
                                      !issue_col.filler_group && order_ok &&
                                      budget_after <= budget_limit && !reads_full);
  assign rd_req_o = '{
          addr: issue_col.rd_addr,
          len: DmaLenWidth'(issue_col.rd_len),
          job: cb_q.job
      };
  assign issue_step = rd_req_valid_o && rd_req_ready_i;
  assign issue_skip = state_q == StRun && reads && issue_valid && issue_col.filler_group &&
      !offer_q;
  assign rd_pop = rd_valid_i && rd_ready_o;
  assign rd_last_beat = rd_pop && rd_i.last;

  // The reservation follows the DMA's own. Each beat taken returns one bus beat, and the last
  // beat of a read returns the rest, which covers the extra bus beat of a read off a beat
  // boundary. A group thus holds its share only while its beats are in flight or wait in the
  // DMA, not while its columns wait in the gather stage.
  assign rd_release = rd_last_beat ? head_cost - head_taken_q : CostBits'(rd_pop);

  abj_fifo #(
      .data_t(logic [CostBits-1:0]),
      .Depth (OpenReads)
  ) u_reads (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue_step),
      .data_i (issue_col.rd_cost),
      .pop_i  (rd_last_beat),
      .data_o (head_cost),
      .empty_o(reads_empty),
      .full_o (reads_full)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q      <= 1'b0;
      budget_q     <= '0;
      head_taken_q <= '0;
    end else begin
      offer_q <= rd_req_valid_o && !rd_req_ready_i;
      if (rd_last_beat) head_taken_q <= '0;
      else if (rd_pop) head_taken_q <= head_taken_q + 1'b1;
      budget_q <= budget_q + (issue_step ? BudgetBits'(issue_col.rd_cost) : '0) -
          BudgetBits'(rd_release);
    end
  end

  // The issuing walker steps through the block one request group at a time.
  abj_harq_walk u_issue_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (walk_start),
      .clear_i      (clear),
      .z_i          (group_z_q),
      .group_z_i    (group_z_q),
      .chunks_i     (cb_q.chunks),
      .group_i      (GroupBits'(1)),
      .write_group_i(GroupBits'(1)),
      .ncb_i        (ncb_q),
      .fill_lo_i    (fill_lo_q),
      .fill_hi_i    (fill_hi_q),
      .six_z_i      (six_group_z_q),
      .six_ncb_i    (six_ncb_q),
      .total_bytes_i(total_q),
      .rd_base_i    (rd_base_q),
      .wr_base_i    (wr_base_q),
      .valid_o      (issue_valid),
      .step_i       (issue_step || issue_skip),
      .col_o        (issue_col)
  );

  // STORED VALUES
  logic                     col_valid;
  logic                     col_ready;
  harq_col_t                col;
  logic                     gather_ready;
  logic                     old_valid;
  logic                     old_ready;
  harq_col_t                old_col;
  logic      [SoftBits-1:0] old_values   [Elements];

  abj_harq_walk u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (walk_start),
      .clear_i      (clear),
      .z_i          ((ZBits + 1)'(cb_q.z)),
      .group_z_i    (group_z_q),
      .chunks_i     (cb_q.chunks),
      .group_i      (group_q),
      .write_group_i(write_group),
      .ncb_i        (ncb_q),
      .fill_lo_i    (fill_lo_q),
      .fill_hi_i    (fill_hi_q),
      .six_z_i      (six_z_q),
      .six_ncb_i    (six_ncb_q),
      .total_bytes_i(total_q),
      .rd_base_i    (rd_base_q),
      .wr_base_i    (wr_base_q),
      .valid_o      (col_valid),
      .step_i       (col_valid && col_ready),
      .col_o        (col)
  );

  // During an abort the beats of issued reads are taken and dropped.
  abj_harq_gather #(
      .dma_rd_t(dma_rd_t)
  ) u_gather (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear || state_q == StAbort),
      .read_i        (reads),
      .col_valid_i   (col_valid && state_q == StRun),
      .col_ready_o   (col_ready),
      .col_i         (col),
      .rd_valid_i    (rd_valid_i && state_q == StRun),
      .rd_ready_o    (gather_ready),
      .rd_i          (rd_i),
      .old_valid_o   (old_valid),
      .old_ready_i   (old_ready),
      .old_col_o     (old_col),
      .old_o         (old_values)
  );

  assign rd_ready_o = live_q && (state_q == StAbort || (state_q == StRun && gather_ready));
  assign rd_err_valid_o = rd_valid_i && rd_ready_o && !rd_i.killed && rd_i.resp[1];
  assign rd_err_resp_o = rd_i.resp;

  // COMBINING
  logic                     new_valid;
  logic                     new_ready;
  harq_col_t                new_col;
  logic      [SoftBits-1:0] new_values[Elements];

  abj_harq_comb #(
      .Lanes  (Lanes),
      .LlrBits(LlrBits)
  ) u_comb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear || state_q == StAbort),
      .chunks_i    (cb_q.chunks),
      .lanes_i     (cb_q.lanes),
      .active_i    (cb_q.active),
      .land_read_i (land_read),
      .land_write_i(land_write),
      .go_i        (go_q && state_q == StRun),
      .old_valid_i (old_valid),
      .old_ready_o (old_ready),
      .old_col_i   (old_col),
      .old_i       (old_values),
      .new_valid_o (new_valid),
      .new_ready_i (new_ready),
      .new_col_o   (new_col),
      .new_o       (new_values),
      .lb_en_o     (lb_en_o),
      .lb_we_o     (lb_we_o),
      .lb_addr_o   (lb_addr_o),
      .lb_wdata_o  (lb_wdata_o),
      .lb_rdata_i  (lb_rdata_i)
  );

  // WRITE-BACK
  // A request already on offer, or accepted with beats still to send, is finished after an
  // abort, because the DMA consumes the beats of every accepted request.
  logic pack_req_valid;
  logic pack_req_last;
  logic tags_full;

  abj_harq_pack #(
      .dma_req_t(dma_req_t),
      .dma_wr_t (dma_wr_t)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (walk_start),
      .stop_i     (state_q != StRun),
      .job_i      (cb_q.job),
      .new_valid_i(new_valid),
      .new_ready_o(new_ready),
      .new_col_i  (new_col),
      .new_i      (new_values),
      .req_valid_o(pack_req_valid),
      .req_ready_i(wr_req_ready_i && !tags_full),
      .req_o      (wr_req_o),
      .req_last_o (pack_req_last),
      .wr_valid_o (wr_valid_o),
      .wr_ready_i (wr_ready_i),
      .wr_o       (wr_o),
      .sent_last_o(sent_last),
      .idle_o     (pack_idle)
  );

  assign wr_req_valid_o = pack_req_valid && !tags_full;
  assign drained = reads_empty && pack_idle && !offer_q;

  // WRITE RESPONSES
  // Responses return in request order. A block counts as written when every one of its
  // requests returned OKAY without a kill.
  typedef struct packed {
    job_id_t job;
    logic    last;
  } tag_t;

  tag_t                     tag_head;
  logic                     tags_empty;
  logic                     wr_req_fire;
  logic                     rsp_fire;
  logic                     rsp_ok;
  logic [OpenBits-1:0]      open_q                                                  [Slots];
  logic [   Slots-1:0]      bad_q;  // a response of the slot's current block failed
  logic [   Slots-1:0][7:0] ok_q;

  assign wr_req_fire    = wr_req_valid_o && wr_req_ready_i;
  assign wr_rsp_ready_o = live_q;
  assign rsp_fire       = wr_rsp_valid_i && wr_rsp_ready_o;
  assign rsp_ok         = !wr_rsp_i.killed && !wr_rsp_i.resp[1];

  abj_fifo #(
      .data_t(tag_t),
      .Depth (OpenWrites)
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wr_req_fire),
      .data_i ('{job: cb_q.job, last: pack_req_last}),
      .pop_i  (rsp_fire),
      .data_o (tag_head),
      .empty_o(tags_empty),
      .full_o (tags_full)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q <= '0;
      ok_q  <= '0;
      for (int unsigned s = 0; s < Slots; s++) open_q[s] <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        logic push_here;
        logic pop_here;
        push_here = wr_req_fire && cb_q.job == job_id_t'(s);
        pop_here  = rsp_fire && tag_head.job == job_id_t'(s);
        open_q[s] <= open_q[s] + OpenBits'(push_here) - OpenBits'(pop_here);
        if (job_clear_i && job_clear_id_i == job_id_t'(s)) begin
          bad_q[s] <= 1'b0;
          ok_q[s]  <= '0;
        end else if (pop_here) begin
          if (tag_head.last) begin
            bad_q[s] <= 1'b0;
            if (!bad_q[s] && rsp_ok) ok_q[s] <= ok_q[s] + 8'd1;
          end else if (!rsp_ok) begin
            bad_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) wr_open_o[s] = open_q[s] != '0;
  end

  assign blocks_ok_o    = ok_q;
  assign wr_err_valid_o = rsp_fire && !wr_rsp_i.killed && wr_rsp_i.resp[1];
  assign wr_err_job_o   = tag_head.job;
  assign wr_err_resp_o  = wr_rsp_i.resp;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (ReadBeats >= PrefetchBeats && PrefetchBeats >= 16)
    else $fatal(1, "abj_harq: a group read needs up to 16 bus beats of reservation");
  end
  read_req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("abj_harq: read request changed before it was accepted");
  write_req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("abj_harq: write request changed before it was accepted");
  beat_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> !reads_empty)
  else $error("abj_harq: read beat with no read open");
  beat_within_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_pop && !rd_i.last |-> head_taken_q + 1'b1 < head_cost)
  else $error("abj_harq: read of %0d bus beats gave more beats", head_cost);
  response_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> !tags_empty)
  else $error("abj_harq: write response with no write open");
  budget_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(budget_q) <= ReadBeats)
  else $error("abj_harq: %0d read beats reserved", budget_q);

  // Write requests and responses are numbered at the ports. Responses return in order, so every
  // write of another job has its response once the response count reaches that job's last
  // request number.
  longint unsigned wr_sent_count;
  longint unsigned wr_rsp_count;
  longint unsigned wr_last_seq   [Slots];
  logic            other_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_sent_count <= 0;
      wr_rsp_count  <= 0;
      for (int unsigned s = 0; s < Slots; s++) wr_last_seq[s] <= 0;
    end else begin
      if (wr_req_valid_o && wr_req_ready_i) begin
        wr_sent_count         <= wr_sent_count + 1;
        wr_last_seq[cb_q.job] <= wr_sent_count + 1;
      end
      if (wr_rsp_valid_i && wr_rsp_ready_o) wr_rsp_count <= wr_rsp_count + 1;
    end
  end

  always_comb begin
    other_open = 1'b0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (job_id_t'(s) != cb_q.job && wr_last_seq[s] > wr_rsp_count) other_open = 1'b1;
    end
  end

  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && rd_req_ready_i |-> !other_open)
  else $error("abj_harq: read issued while an earlier job has HARQ writes open");

  // The rows of a block are final once its land_done_i pulse has arrived, counted at the ports.
  // Every block that reads landing rows takes one pulse in order, and an abort gives up the
  // pulse of the block held when that pulse has not arrived.
  longint unsigned land_pulses;
  longint unsigned land_needed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_pulses <= 0;
      land_needed <= 0;
    end else begin
      land_pulses <= land_pulses + longint'(land_done_i) +
          longint'(abort_i && state_q != StIdle && state_q != StAbort && !cb_q.e_zero &&
                   land_pulses + longint'(land_done_i) < land_needed);
      if (cb_valid_i && cb_ready_o && !cb_i.e_zero) land_needed <= land_needed + 1;
    end
  end

  rows_final_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lb_en_o && !lb_we_o && state_q == StRun |-> land_pulses >= land_needed)
  else $error("abj_harq: landing row read before rate recovery finished");
  land_pulse_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_done_i && !land_own |-> !land_next_q)
  else $error("abj_harq: land_done_i for a block after the next one");
  clear_closed_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_clear_i |-> open_q[job_clear_id_i] == '0)
  else $error("abj_harq: slot %0d reused with HARQ writes open", job_clear_id_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
