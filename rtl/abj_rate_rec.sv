// NR rate recovery of one code block into landing-buffer rows.
module abj_rate_rec #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    localparam int unsigned LlrBits = Cfg.LlrWidth,
    localparam int unsigned Lanes = Cfg.Lanes,
    localparam int unsigned RowAddrBits = 9
) (
    input logic clk_i,
    input logic rst_ni,

    // CODE-BLOCK PARAMETERS
    input  logic                      cb_valid_i,
    output logic                      cb_ready_o,
    input  logic                      cb_bg2_i,
    input  logic               [ 8:0] cb_z_i,
    input  logic               [ 2:0] cb_chunks_i,  // C
    input  logic               [ 7:0] cb_lanes_i,   // L
    input  logic               [ 7:0] cb_active_i,  // M
    input  logic               [13:0] cb_kprime_i,
    input  logic               [15:0] cb_ncb_i,     // 0 means the full N
    input  logic               [23:0] cb_e_i,
    input  logic               [ 3:0] cb_qm_i,
    input  logic               [ 1:0] cb_rv_i,
    input  abj_pkg::axi_addr_t        cb_addr_i,    // first LLR byte of the block
    input  abj_pkg::job_id_t          cb_job_i,
    output logic                      cb_done_o,    // every landing row written
    input  logic                      abort_i,

    // LLR READS
    output logic              llr_req_valid_o,
    input  logic              llr_req_ready_i,
    output abj_pkg::dma_req_t llr_req_o,
    input  logic              llr_valid_i,
    output logic              llr_ready_o,
    // Beats of a killed or failed read are consumed like any other, the job reports the error.
    // verilator lint_off UNUSEDSIGNAL
    input  abj_pkg::dma_rd_t  llr_i,
    // verilator lint_on UNUSEDSIGNAL

    // LANDING BUFFER, READ DATA ONE CYCLE AFTER A READ
    output logic                                lb_en_o,
    output logic                                lb_we_o,
    output logic [RowAddrBits-1:0]              lb_addr_o,
    output logic [      Lanes-1:0][LlrBits-1:0] lb_wdata_o,
    input  logic [      Lanes-1:0][LlrBits-1:0] lb_rdata_i
);

  import abj_pkg::*;

  localparam int unsigned Slots = 8;
  localparam int unsigned BeatBytes = AxiDataBits / 8;
  localparam int unsigned Elements = 384;
  localparam int unsigned ElemBits = $clog2(Elements);
  localparam int unsigned PosBits = 15;
  localparam int unsigned EBits = 24;
  localparam int unsigned MaxRows = 264;
  localparam int unsigned CountBits = $clog2(BeatBytes + 1);
  localparam int unsigned FifoDepth = 4;  // a power of two
  localparam logic signed [LlrBits-1:0] LlrLimit = LlrBits'(LlrMax);

  typedef logic [PosBits-1:0] pos_t;
  typedef logic [ElemBits-1:0] elem_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [BeatBytes-1:0][LlrBits-1:0] beat_t;

  function automatic int unsigned run_lanes(input int unsigned slot);
    if (slot == 0) return 32;
    if (slot == 1) return 16;
    if (slot < 6) return 8;
    return 4;
  endfunction

  // A closed column has at most Qm - 1 columns of C rows ahead of it, so its last row is read
  // within Qm * C + 1 cycles. The save takes what the stream writes meanwhile, which is at most
  // 160, 144, 136, 134 and 132 values for Qm = 1, 2, 4, 6 and 8 at C = 4.
  function automatic int unsigned save_elements(input int unsigned slot);
    if (slot == 0) return 160;
    if (slot == 1) return 144;
    if (slot < 6) return 136;
    return 132;
  endfunction

  // Beat lane of value r of stream s, or 63 when there is none.
  function automatic logic [5:0] lane_of(input int unsigned slot, input int unsigned r,
                                         input logic [3:0] qm, input logic [2:0] phase);
    int unsigned lane = 63;
    case (qm)
      4'd1: if (slot == 0) lane = r;
      4'd2: if (slot < 2) lane = slot + 2 * r;
      4'd4: if (slot < 4) lane = slot + 4 * r;
      4'd6: begin
        if (slot < 6) begin
          case (phase)
            3'd2:    lane = (slot + 4) % 6 + 6 * r;
            3'd4:    lane = (slot + 2) % 6 + 6 * r;
            default: lane = slot + 6 * r;
          endcase
        end
      end
      4'd8: lane = slot + 8 * r;
      default: ;
    endcase
    return (lane < 32) ? 6'(lane) : 6'd63;
  endfunction

  // Lane layouts of a beat: Qm 1, 2 and 4, Qm 6 at byte-0 phases 0, 2 and 4, and Qm 8.
  localparam int unsigned Modes = 7;

  function automatic logic [3:0] mode_qm(input int unsigned mode);
    if (mode == 0) return 4'd1;
    if (mode == 1) return 4'd2;
    if (mode == 2) return 4'd4;
    if (mode == 6) return 4'd8;
    return 4'd6;
  endfunction

  function automatic logic [2:0] mode_phase(input int unsigned mode);
    if (mode == 4) return 3'd2;
    if (mode == 5) return 3'd4;
    return 3'd0;
  endfunction

  function automatic logic [Modes-1:0] mode_of(input logic [3:0] qm, input logic [2:0] phase);
    logic [Modes-1:0] mode;
    for (int unsigned m = 0; m < Modes; m++) begin
      mode[m] = (qm == mode_qm(m)) && (qm != 4'd6 || phase == mode_phase(m));
    end
    return mode;
  endfunction

  // Runs of all slots side by side in a FIFO entry.
  function automatic int unsigned run_offset(input int unsigned slot);
    int unsigned offset = 0;
    for (int unsigned s = 0; s < slot; s++) offset += run_lanes(s);
    return offset;
  endfunction

  // CONTROL STATES
  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StPassInit,
    StPass,
    StFlush,
    StDefault,
    StDefaultWait,
    StAbort
  } state_e;


  state_e state_q;
  logic   live_q;  // low in reset, so that no port takes a transfer then

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // BLOCK PARAMETERS
  logic                  bg2_q;
  logic      [      8:0] z_q;
  logic      [      2:0] chunks_q;
  logic      [      7:0] lanes_q;
  logic      [      7:0] active_q;
  logic      [     13:0] kprime_q;
  logic      [     15:0] ncb_field_q;
  logic      [EBits-1:0] e_q;
  logic      [      3:0] qm_q;
  logic      [      1:0] rv_q;
  axi_addr_t             addr_q;
  job_id_t               job_q;

  pos_t                  zpos;
  pos_t                  ncb_q;
  pos_t                  fill_lo_q;  // first filler position
  pos_t                  fill_hi_q;  // first position after the filler
  logic      [      6:0] fill_col_q;  // block column at fill_hi_q

  assign zpos = PosBits'(z_q);

  always_ff @(posedge clk_i) begin
    if (cb_valid_i && cb_ready_o) begin
      bg2_q       <= cb_bg2_i;
      z_q         <= cb_z_i;
      chunks_q    <= cb_chunks_i;
      lanes_q     <= cb_lanes_i;
      active_q    <= cb_active_i;
      kprime_q    <= cb_kprime_i;
      ncb_field_q <= cb_ncb_i;
      e_q         <= cb_e_i;
      qm_q        <= cb_qm_i;
      rv_q        <= cb_rv_i;
      addr_q      <= cb_addr_i;
      job_q       <= cb_job_i;
    end
  end

  // SETUP
  logic               setup_plan;
  logic               setup_done;
  logic  [ EBits-1:0] read_len_q;
  logic               repeat_q;  // some position takes more than one value
  logic  [       3:0] passes_q;
  logic  [       3:0] pass_q;
  logic  [       6:0] start_col_q                                          [Slots];
  pos_t               start_base_q                                         [Slots];
  elem_t              start_x_q                                            [Slots];
  logic  [ElemBits:0] start_rem_q                                          [Slots];

  abj_rr_setup #(
      .Slots   (Slots),
      .PosBits (PosBits),
      .EBits   (EBits),
      .ElemBits(ElemBits)
  ) u_setup (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (cb_valid_i && cb_ready_o),
      .abort_i     (abort_i),
      .bg2_i       (bg2_q),
      .z_i         (z_q),
      .kprime_i    (kprime_q),
      .ncb_i       (ncb_field_q),
      .e_i         (e_q),
      .qm_i        (qm_q),
      .rv_i        (rv_q),
      .plan_valid_o(setup_plan),
      .read_len_o  (read_len_q),
      .repeat_o    (repeat_q),
      .passes_o    (passes_q),
      .done_o      (setup_done),
      .ncb_o       (ncb_q),
      .fill_lo_o   (fill_lo_q),
      .fill_hi_o   (fill_hi_q),
      .fill_col_o  (fill_col_q),
      .start_col_o (start_col_q),
      .start_base_o(start_base_q),
      .start_x_o   (start_x_q),
      .start_left_o(start_rem_q)
  );

  // DMA READ REQUESTS
  // Repetition past two laps with more than one stream reads the block once per stream, so
  // that every position adds its values in increasing k.
  logic [3:0] req_left_q;
  logic [4:0] outstanding_q;  // requests accepted whose last beat has not arrived
  logic       llr_take;
  logic       beat_last_in;

  assign llr_req_valid_o = (req_left_q != '0);
  assign llr_req_o.addr  = addr_q;
  assign llr_req_o.len   = DmaLenWidth'(read_len_q);
  assign llr_req_o.job   = job_q;

  // INPUT FIFO
  // The beat is de-interleaved and counted before it enters the FIFO, under a registered lane
  // layout, so the pass loop starts from registers.
  localparam int unsigned RunTotal = run_offset(Slots);
  localparam int unsigned FifoPtrBits = $clog2(FifoDepth);

  typedef logic [RunTotal-1:0][LlrBits-1:0] runs_t;
  typedef logic [FifoPtrBits-1:0] fifo_ptr_t;
  typedef logic [FifoPtrBits:0] fifo_count_t;

  typedef struct packed {
    runs_t                           run;
    logic [Slots-1:0][CountBits-1:0] count;  // values of each stream in the beat
    logic                            last;
  } entry_t;

  entry_t                      fifo_q       [FifoDepth];
  fifo_count_t                 fifo_count_q;
  fifo_ptr_t                   fifo_rd_q;
  fifo_ptr_t                   fifo_wr_q;
  entry_t                      entry_in;
  logic                        head_valid;
  logic                        pop;
  logic        [          2:0] phase_in_q;
  logic        [          2:0] phase_next;
  logic        [    Modes-1:0] mode_q;
  logic                        draining;
  beat_t                       beat_in;
  logic        [BeatBytes-1:0] byte_valid;

  assign draining     = (state_q == StAbort);
  assign llr_ready_o  = live_q && ((fifo_count_q < fifo_count_t'(FifoDepth)) || draining);
  assign llr_take     = llr_valid_i && llr_ready_o;
  assign beat_last_in = llr_take && llr_i.last;

  always_comb begin
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      logic signed [7:0] byte_value;
      byte_value = llr_i.data[8*b+:8];
      if (byte_value > 8'(LlrMax)) beat_in[b] = LlrLimit;
      else if (byte_value < -8'(LlrMax)) beat_in[b] = -LlrLimit;
      else beat_in[b] = byte_value[LlrBits-1:0];
      byte_valid[b] = 6'(b) < llr_i.bytes;
    end
  end

  // A stream's lanes rise with its value index, so its valid values form a prefix and the
  // count is the index after the last one.
  always_comb begin
    entry_in.last = llr_i.last;
    entry_in.run  = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      logic [31:0] member;
      count_t count;
      member = '0;
      count  = '0;
      for (int unsigned r = 0; r < run_lanes(s); r++) begin
        for (int unsigned m = 0; m < Modes; m++) begin
          if (lane_of(s, r, mode_qm(m), mode_phase(m)) < 6'(BeatBytes)) begin
            if (mode_q[m]) begin
              entry_in.run[run_offset(s)+r] |=
                  beat_in[5'(lane_of(s, r, mode_qm(m), mode_phase(m)))];
            end
            member[r] |= mode_q[m] && byte_valid[5'(lane_of(s, r, mode_qm(m), mode_phase(m)))];
          end
        end
      end
      for (int unsigned r = 0; r < run_lanes(s); r++) begin
        if (member[r] && (r + 1 == run_lanes(s) || !member[r+1])) count |= count_t'(r + 1);
      end
      entry_in.count[s] = count;
    end
  end

  always_comb begin
    phase_next = phase_in_q;
    if (state_q == StIdle) phase_next = '0;
    else if (llr_take) begin
      if (llr_i.last || qm_q != 4'd6) phase_next = '0;
      else phase_next = (phase_in_q == 3'd4) ? 3'd0 : phase_in_q + 3'd2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_in_q <= '0;
      mode_q     <= '0;
    end else begin
      phase_in_q <= phase_next;
      mode_q     <= mode_of(qm_q, phase_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_count_q <= '0;
      fifo_rd_q    <= '0;
      fifo_wr_q    <= '0;
    end else if (draining || state_q == StIdle) begin
      fifo_count_q <= '0;
      fifo_rd_q    <= '0;
      fifo_wr_q    <= '0;
    end else begin
      if (llr_take) fifo_wr_q <= fifo_wr_q + 1'b1;
      if (pop) fifo_rd_q <= fifo_rd_q + 1'b1;
      fifo_count_q <= fifo_count_q + fifo_count_t'(llr_take) - fifo_count_t'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (llr_take && !draining) fifo_q[fifo_wr_q] <= entry_in;
  end

  assign head_valid = (fifo_count_q != '0);

  // HEAD COUNTS
  // The pass loop reads the head's counts and last flag from registers that follow the head, so
  // the read pointer does not start its paths. Both candidates are ready before pop is known.
  typedef struct packed {
    logic [Slots-1:0][CountBits-1:0] count;
    logic                            last;
  } head_t;

  head_t head_q;
  head_t head_stay;
  head_t head_popped;

  always_comb begin
    fifo_ptr_t after;
    after             = fifo_rd_q + 1'b1;
    head_stay.count   = (fifo_count_q == '0) ? entry_in.count : head_q.count;
    head_stay.last    = (fifo_count_q == '0) ? entry_in.last : head_q.last;
    head_popped.count = (fifo_count_q == fifo_count_t'(1)) ? entry_in.count : fifo_q[after].count;
    head_popped.last  = (fifo_count_q == fifo_count_t'(1)) ? entry_in.last : fifo_q[after].last;
  end

  always_ff @(posedge clk_i) begin
    head_q <= pop ? head_popped : head_stay;
  end

  // STREAM STATE
  localparam int unsigned Spares = 2;  // columns closed while their slot is still queued
  localparam int unsigned Entries = Slots + Spares;  // queue entries of the row engine

  logic [6:0] col_q[Slots];
  pos_t base_q[Slots];  // position of element 0 of the column
  elem_t x_q[Slots];
  logic [ElemBits:0] left_q[Slots];  // positions left in the segment
  count_t used_q[Slots];  // values of the head beat already written
  logic [ElemBits:0] need_q[Slots];  // used_q + left_q, the head count that reaches the segment end
  logic [Slots-1:0] dirty_q;
  logic [Slots-1:0] stale_q;  // first cycle of a pass, which closes nothing

  logic [Slots-1:0] active;
  count_t avail[Slots];
  logic [Slots-1:0] wants;
  logic [Slots-1:0] ends;
  logic [Slots-1:0] room;  // the run stays below the save while the last column is queued
  logic [Slots-1:0] below_save;  // the segment ends at or below the save size
  logic [Slots-1:0] grant;
  logic [Slots-1:0] spill;  // the column goes to the spare, because the slot is still queued
  logic [Slots-1:0] advance;  // the stream moves to its next segment
  logic [Slots-1:0] flush_grant;
  logic [Slots-1:0] close;
  logic [Slots-1:0] slot_free;  // registered, the slot's save and high words are free
  logic [Slots-1:0] slot_release;
  logic [Spares-1:0] spare_free;  // registered, like slot_free
  logic [Entries-1:0] entry_free;  // from the row engine
  logic [Spares-1:0] spill_target;  // the lowest free spare
  count_t take[Slots];
  count_t carry[Slots];  // values that start the next column in the same cycle
  logic beat_done;
  logic pass_fire;
  logic [6:0] next_col[Slots];
  pos_t next_base[Slots];
  logic [ElemBits:0] next_left[Slots];
  logic [LlrBits-1:0] column[Slots+2][Elements];  // the slots, then the spares

  assign pass_fire = (state_q == StPass) && head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= '0;
    end else if (state_q == StPassInit) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        active[s] <= repeat_q ? (4'(s) == pass_q) : (4'(s) < qm_q);
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      avail[s] = head_q.count[s] - used_q[s];
      wants[s] = pass_fire && active[s] && (avail[s] != '0);
      ends[s] = wants[s] && ((ElemBits + 1)'(head_q.count[s]) >= need_q[s]);
      room[s] = entry_free[s] || (32'(x_q[s]) + 32'(avail[s]) <= save_elements(s));
      below_save[s] = 32'(x_q[s]) + 32'(left_q[s]) <= save_elements(s);
    end
  end

  // A stream closes a column into its save once the row engine has let go of the previous one.
  // Until then one stream per cycle may close into a free spare instead, if the segment ends
  // below the save size. The save interlock has then held the whole column below it.
  always_comb begin
    logic [Slots-1:0] spill_want;
    logic [Slots-1:0] spill_before;  // a lower stream wants a spare
    spill_target = '0;
    for (int k = Spares - 1; k >= 0; k--) begin
      if (spare_free[k]) spill_target = Spares'(1) << k;
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      grant[s] = ends[s] && !stale_q[s] && slot_free[s];
      spill_want[s] = ends[s] && !stale_q[s] && !slot_free[s] && below_save[s];
      flush_grant[s] = (state_q == StFlush) && dirty_q[s] && active[s] && slot_free[s];
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      spill_before[s] = (spill_want & ((Slots'(1) << s) - Slots'(1))) != '0;
    end
    spill   = spill_want & ~spill_before & {Slots{spare_free != '0}};
    advance = grant | spill;
    close   = advance | flush_grant;
  end

  // An advance adds the next segment and a finished beat takes its count away. The four sums are
  // formed from registers and the decisions only pick one.
  function automatic logic [ElemBits:0] need_step(
      input logic [ElemBits:0] need, input logic [ElemBits:0] following, input count_t count,
      input logic advanced, input logic done);
    logic [ElemBits:0] stay_kept = need;
    logic [ElemBits:0] stay_done = need - (ElemBits + 1)'(count);
    logic [ElemBits:0] next_kept = need + following;
    logic [ElemBits:0] next_done = need + following - (ElemBits + 1)'(count);
    case ({
      advanced, done
    })
      2'b01:   return stay_done;
      2'b10:   return next_kept;
      2'b11:   return next_done;
      default: return stay_kept;
    endcase
  endfunction

  // The beat is done for a stream when it takes every value left in it, which is decided from
  // the compares above, not from the sum of take and carry.
  always_comb begin
    beat_done = 1'b1;
    for (int unsigned s = 0; s < Slots; s++) begin
      count_t beyond;
      logic   fits_next;  // the values after the segment end stay short of the next one's end
      beyond    = count_t'((ElemBits + 1)'(head_q.count[s]) - need_q[s]);
      fits_next = (ElemBits + 1)'(beyond) < next_left[s];
      if (!wants[s]) take[s] = '0;
      else if (advance[s]) take[s] = count_t'(left_q[s]);
      else if (!room[s]) take[s] = '0;
      else if (!ends[s]) take[s] = avail[s];
      else take[s] = count_t'(left_q[s] - 1'b1);

      // The carry stops short of the next column end, which needs a grant of its own.
      carry[s] = '0;
      if (advance[s] && avail[s] > count_t'(left_q[s])) begin
        carry[s] = fits_next ? beyond : count_t'(next_left[s] - 1'b1);
      end
      if (active[s] && avail[s] != '0 && !(room[s] && !ends[s]) && !(advance[s] && fits_next)) begin
        beat_done = 1'b0;
      end
    end
  end

  assign pop = pass_fire && beat_done;

  // NEXT SEGMENT
  // Each stream keeps a segment in a register, with the distances from its base, and from one
  // column on, to the first filler position and to Ncb. The segment after it takes compares and
  // one add, from the register alone. The register holds the next segment, or the one before it
  // while step_q is set, and an advance only sets step_q. A stream can therefore advance again
  // in the following cycle, as short segments at the filler and at Ncb need, and no advance
  // drives a wide enable. A segment ends at the column end, at the filler (the stream goes on
  // after it) or at Ncb (the stream goes on at position 0). The last two are the same for every
  // stream.
  typedef logic signed [PosBits:0] dist_t;
  typedef logic [ElemBits:0] left_t;

  function automatic left_t seg_left(input dist_t to_fill, input dist_t to_ncb);
    dist_t limit;
    limit = (to_fill > 0) ? to_fill : to_ncb;
    return (limit > dist_t'(zpos)) ? left_t'(zpos) : left_t'(limit);
  endfunction


  // Block constants, settled three cycles after the setup has set the geometry.
  pos_t  skip_base_q;  // after the filler: its end, or 0 when that is Ncb
  dist_t skip_lo_q;
  dist_t skip_ncb_q;
  dist_t skip_ahead_lo_q;
  dist_t skip_ahead_ncb_q;
  left_t skip_left_q;
  dist_t wrap_ahead_lo_q;
  dist_t wrap_ahead_ncb_q;
  left_t wrap_left_q;
  dist_t skip_ahead2_lo_q;
  dist_t skip_ahead2_ncb_q;
  dist_t wrap_ahead2_lo_q;
  dist_t wrap_ahead2_ncb_q;

  always_ff @(posedge clk_i) begin
    wrap_ahead2_lo_q  <= wrap_ahead_lo_q - dist_t'(zpos);
    wrap_ahead2_ncb_q <= wrap_ahead_ncb_q - dist_t'(zpos);
    skip_ahead2_lo_q  <= skip_ahead_lo_q - dist_t'(zpos);
    skip_ahead2_ncb_q <= skip_ahead_ncb_q - dist_t'(zpos);
    skip_base_q       <= (fill_hi_q >= ncb_q) ? '0 : fill_hi_q;
    wrap_ahead_lo_q   <= dist_t'(fill_lo_q) - dist_t'(zpos);
    wrap_ahead_ncb_q  <= dist_t'(ncb_q) - dist_t'(zpos);
    wrap_left_q       <= seg_left(dist_t'(fill_lo_q), dist_t'(ncb_q));
    skip_lo_q         <= dist_t'(fill_lo_q) - dist_t'(skip_base_q);
    skip_ncb_q        <= dist_t'(ncb_q) - dist_t'(skip_base_q);
    skip_ahead_lo_q   <= wrap_ahead_lo_q - dist_t'(skip_base_q);
    skip_ahead_ncb_q  <= wrap_ahead_ncb_q - dist_t'(skip_base_q);
    skip_left_q       <= seg_left(skip_lo_q, skip_ncb_q);
  end

  typedef struct packed {
    logic [6:0] col;
    pos_t       base;
    left_t      left;
    dist_t      lo;
    dist_t      ncb;
    dist_t      ahead_lo;
    dist_t      ahead_ncb;
    dist_t      ahead2_lo;   // two columns on
    dist_t      ahead2_ncb;
  } segment_t;

  function automatic logic ends_full(input dist_t lo, input dist_t ncb);
    return ((lo > 0) ? lo : ncb) > dist_t'(zpos);
  endfunction

  // The segment functions read only the fields they need.
  // verilator lint_off UNUSEDSIGNAL
  // The segment after this one.
  function automatic segment_t segment_after(input segment_t seg);
    segment_t next;
    if (ends_full(seg.lo, seg.ncb)) begin
      next.base       = seg.base + zpos;
      next.left       = seg_left(seg.ahead_lo, seg.ahead_ncb);
      next.col        = seg.col + 7'd1;
      next.lo         = seg.ahead_lo;
      next.ncb        = seg.ahead_ncb;
      next.ahead_lo   = seg.ahead2_lo;
      next.ahead_ncb  = seg.ahead2_ncb;
      next.ahead2_lo  = seg.ahead2_lo - dist_t'(zpos);
      next.ahead2_ncb = seg.ahead2_ncb - dist_t'(zpos);
    end else if (seg.lo > 0 && skip_base_q != '0) begin
      next.base       = skip_base_q;
      next.left       = skip_left_q;
      next.col        = fill_col_q;
      next.lo         = skip_lo_q;
      next.ncb        = skip_ncb_q;
      next.ahead_lo   = skip_ahead_lo_q;
      next.ahead_ncb  = skip_ahead_ncb_q;
      next.ahead2_lo  = skip_ahead2_lo_q;
      next.ahead2_ncb = skip_ahead2_ncb_q;
    end else begin
      next.base       = '0;
      next.left       = wrap_left_q;
      next.col        = 7'd2;
      next.lo         = dist_t'(fill_lo_q);
      next.ncb        = dist_t'(ncb_q);
      next.ahead_lo   = wrap_ahead_lo_q;
      next.ahead_ncb  = wrap_ahead_ncb_q;
      next.ahead2_lo  = wrap_ahead2_lo_q;
      next.ahead2_ncb = wrap_ahead2_ncb_q;
    end
    return next;
  endfunction

  // Lengths of the segments after the skip and the wrap segments, block constants like them.
  left_t skip_after_left_q;
  left_t wrap_after_left_q;

  always_ff @(posedge clk_i) begin
    if (ends_full(skip_lo_q, skip_ncb_q))
      skip_after_left_q <= seg_left(skip_ahead_lo_q, skip_ahead_ncb_q);
    else skip_after_left_q <= wrap_left_q;
    if (ends_full(dist_t'(fill_lo_q), dist_t'(ncb_q))) begin
      wrap_after_left_q <= seg_left(wrap_ahead_lo_q, wrap_ahead_ncb_q);
    end else if (skip_base_q != '0 && fill_lo_q > '0) begin
      wrap_after_left_q <= skip_left_q;
    end else begin
      wrap_after_left_q <= wrap_left_q;
    end
  end

  // Length of the segment after the next one, read from distances only.
  function automatic left_t length_after_next(input segment_t seg);
    if (!ends_full(seg.lo, seg.ncb)) begin
      return (seg.lo > 0 && skip_base_q != '0) ? skip_after_left_q : wrap_after_left_q;
    end
    if (ends_full(seg.ahead_lo, seg.ahead_ncb)) return seg_left(seg.ahead2_lo, seg.ahead2_ncb);
    return (seg.ahead_lo > 0 && skip_base_q != '0) ? skip_left_q : wrap_left_q;
  endfunction

  // Length of the segment after this one.
  function automatic left_t length_after(input segment_t seg);
    if (ends_full(seg.lo, seg.ncb)) return seg_left(seg.ahead_lo, seg.ahead_ncb);
    return (seg.lo > 0 && skip_base_q != '0) ? skip_left_q : wrap_left_q;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  segment_t             seg_q                                              [Slots];
  logic     [Slots-1:0] step_q;  // the next segment is the one after seg_q
  segment_t             next_seg                                           [Slots];

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      next_seg[s] = step_q[s] ? segment_after(seg_q[s]) : seg_q[s];
    end
  end

  // A pass starts from the segment of the stream start, which steps once in the first cycle.
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      if (state_q == StPassInit) begin
        seg_q[s].col        <= start_col_q[s];
        seg_q[s].base       <= start_base_q[s];
        seg_q[s].left       <= start_rem_q[s];
        seg_q[s].lo         <= dist_t'(fill_lo_q) - dist_t'(start_base_q[s]);
        seg_q[s].ncb        <= dist_t'(ncb_q) - dist_t'(start_base_q[s]);
        seg_q[s].ahead_lo   <= wrap_ahead_lo_q - dist_t'(start_base_q[s]);
        seg_q[s].ahead_ncb  <= wrap_ahead_ncb_q - dist_t'(start_base_q[s]);
        seg_q[s].ahead2_lo  <= wrap_ahead2_lo_q - dist_t'(start_base_q[s]);
        seg_q[s].ahead2_ncb <= wrap_ahead2_ncb_q - dist_t'(start_base_q[s]);
      end else begin
        seg_q[s] <= next_seg[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) step_q <= '0;
    else if (state_q == StPassInit) step_q <= '1;
    else step_q <= advance;
  end

  // The pass loop reads the length of the next segment early, so the length of the segment
  // after the one in seg_q is registered beside it, formed from seg_q's distances alone. It is
  // off in the first cycle of a pass, which grants nothing.
  left_t after_left_q[Slots];

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      after_left_q[s] <= step_q[s] ? length_after_next(seg_q[s]) : length_after(seg_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '1;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        stale_q[s] <= (state_q == StPassInit) || (state_q == StIdle);
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      next_col[s]  = next_seg[s].col;
      next_base[s] = next_seg[s].base;
      next_left[s] = step_q[s] ? after_left_q[s] : seg_q[s].left;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        used_q[s] <= '0;
        need_q[s] <= '0;
      end
    end else if (state_q == StPassInit || state_q == StIdle) begin
      dirty_q <= '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        used_q[s] <= '0;
        need_q[s] <= start_rem_q[s];
      end
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (close[s]) dirty_q[s] <= (carry[s] != '0);
        else if (take[s] != '0) dirty_q[s] <= 1'b1;
        if (pass_fire) begin
          used_q[s] <= beat_done ? '0 : used_q[s] + take[s] + carry[s];
          need_q[s] <= need_step(need_q[s], next_left[s], head_q.count[s], advance[s], beat_done);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      if (state_q == StPassInit) begin
        col_q[s]  <= start_col_q[s];
        base_q[s] <= start_base_q[s];
        x_q[s]    <= start_x_q[s];
        left_q[s] <= start_rem_q[s];
      end else if (advance[s]) begin
        col_q[s]  <= next_col[s];
        base_q[s] <= next_base[s];
        x_q[s]    <= elem_t'(carry[s]);
        left_q[s] <= next_left[s] - (ElemBits + 1)'(carry[s]);
      end else if (take[s] != '0) begin
        x_q[s]    <= x_q[s] + elem_t'(take[s]);
        left_q[s] <= left_q[s] - (ElemBits + 1)'(take[s]);
      end
    end
  end

  // SLOT WRITE STAGE
  // The slots write what the pass loop decided in the previous cycle, so the loop ends in narrow
  // registers. The row engine queues a column in the cycle of its close and reads it
  // from the second cycle on, when the slot has taken the last write.
  logic   [Slots-1:0] close_q;
  logic   [Slots-1:0] spill_q;
  count_t             write_first_q[Slots];
  count_t             write_count_q[Slots];
  count_t             write_carry_q[Slots];
  elem_t              write_start_q[Slots];
  runs_t              write_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= '0;
      spill_q <= '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        write_count_q[s] <= '0;
        write_carry_q[s] <= '0;
      end
    end else begin
      close_q <= close;
      spill_q <= spill;
      for (int unsigned s = 0; s < Slots; s++) begin
        write_count_q[s] <= take[s];
        write_carry_q[s] <= carry[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_run_q <= fifo_q[fifo_rd_q].run;
    for (int unsigned s = 0; s < Slots; s++) begin
      write_first_q[s] <= used_q[s];
      write_start_q[s] <= x_q[s];
    end
  end

  // COLUMN BUFFERS
  // The row engine serves the slots first in its entries, then the spares.
  localparam int unsigned SpareElements = save_elements(0);

  logic               clear_all;
  logic [ Spares-1:0] spill_target_q;
  logic [LlrBits-1:0] closing        [  Slots] [SpareElements];
  logic [LlrBits-1:0] spare_q        [ Spares] [SpareElements];
  logic [Entries-1:0] entry_close;
  // A spill overwrites the whole spare, so a spare's release clears nothing.
  // verilator lint_off UNUSEDSIGNAL
  logic [Entries-1:0] entry_release;
  // verilator lint_on UNUSEDSIGNAL
  logic [        6:0] entry_col      [Entries];
  pos_t               entry_base     [Entries];

  assign clear_all = (state_q == StPassInit) && (pass_q == '0);

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    localparam int unsigned RunLanes = run_lanes(s);
    localparam int unsigned RunBits = $clog2(RunLanes + 1);

    abj_rr_slot #(
        .RunLanes    (RunLanes),
        .SaveElements(save_elements(s)),
        .Elements    (Elements),
        .LlrBits     (LlrBits)
    ) u_slot (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .run_i      (write_run_q[run_offset(s)+:RunLanes]),
        .first_i    (RunBits'(write_first_q[s])),
        .count_i    (RunBits'(write_count_q[s])),
        .start_i    (write_start_q[s]),
        .carry_i    (RunBits'(write_carry_q[s])),
        .close_i    (close_q[s]),
        .spill_i    (spill_q[s]),
        .release_i  (slot_release[s]),
        .clear_all_i(clear_all),
        .column_o   (column[s]),
        .closing_o  (closing[s])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) spill_target_q <= '0;
    else spill_target_q <= (spill != '0) ? spill_target : '0;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < SpareElements; x++) begin
      logic [LlrBits-1:0] value;
      value = '0;
      for (int unsigned s = 0; s < Slots; s++) value |= spill_q[s] ? closing[s][x] : '0;
      for (int unsigned k = 0; k < Spares; k++) begin
        if (spill_target_q[k]) spare_q[k][x] <= value;
      end
    end
  end

  always_comb begin
    logic [6:0] spill_col;
    pos_t       spill_base;
    spill_col  = '0;
    spill_base = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      entry_col[s]  = col_q[s];
      entry_base[s] = base_q[s];
      spill_col |= spill[s] ? col_q[s] : '0;
      spill_base |= spill[s] ? base_q[s] : '0;
    end
    for (int unsigned k = 0; k < Spares; k++) begin
      entry_col[Slots+k]  = spill_col;
      entry_base[Slots+k] = spill_base;
      for (int unsigned x = 0; x < Elements; x++) begin
        column[Slots+k][x] = (x < SpareElements) ? spare_q[k][x] : '0;
      end
    end
    entry_close  = {spill_target & {Spares{spill != '0}}, close & ~spill};
    slot_release = entry_release[Slots-1:0];
  end

  // Closes see a slot or spare free one cycle after the row engine lets it go, which keeps the
  // row engine out of the advance path. A close in this cycle takes the entry at once. The save
  // interlock reads the engine directly, because the save sizes leave no cycle to spare.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free  <= '0;
      spare_free <= '0;
    end else begin
      slot_free  <= entry_free[Slots-1:0] & ~entry_close[Slots-1:0];
      spare_free <= entry_free[Entries-1:Slots] & ~entry_close[Entries-1:Slots];
    end
  end

  // WRITE-OUT
  logic       drained;
  logic       default_ready;
  logic [6:0] default_col_q;
  pos_t       default_base_q;

  abj_rr_rows #(
      .Slots      (Entries),
      .Lanes      (Lanes),
      .Elements   (Elements),
      .LlrBits    (LlrBits),
      .RowAddrBits(RowAddrBits),
      .PosBits    (PosBits)
  ) u_rows (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (state_q == StIdle || draining),
      .chunks_i       (chunks_q),
      .lanes_i        (lanes_q),
      .active_i       (active_q),
      .z_i            (zpos),
      .fill_lo_i      (fill_lo_q),
      .fill_hi_i      (fill_hi_q),
      .close_i        (entry_close),
      .close_col_i    (entry_col),
      .close_base_i   (entry_base),
      .free_o         (entry_free),
      .release_o      (entry_release),
      .columns_i      (column),
      .default_i      (state_q == StDefault),
      .default_col_i  (default_col_q),
      .default_base_i (default_base_q),
      .default_ready_o(default_ready),
      .drained_o      (drained),
      .lb_en_o        (lb_en_o),
      .lb_we_o        (lb_we_o),
      .lb_addr_o      (lb_addr_o),
      .lb_wdata_o     (lb_wdata_o),
      .lb_rdata_i     (lb_rdata_i)
  );

  // MAIN SEQUENCE
  logic last_popped;

  assign last_popped = pop && head_q.last;
  assign cb_ready_o  = live_q && (state_q == StIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      cb_done_o      <= 1'b0;
      req_left_q     <= '0;
      outstanding_q  <= '0;
      pass_q         <= '0;
      default_col_q  <= '0;
      default_base_q <= '0;
    end else begin
      cb_done_o <= 1'b0;

      if (llr_req_valid_o && llr_req_ready_i) req_left_q <= req_left_q - 4'd1;
      outstanding_q <= outstanding_q + 5'(llr_req_valid_o && llr_req_ready_i) - 5'(beat_last_in);

      if (abort_i && state_q != StIdle && state_q != StAbort) begin
        // A request on offer stays until it is taken, and its beats are then dropped.
        state_q    <= StAbort;
        req_left_q <= (llr_req_valid_o && !llr_req_ready_i) ? 4'd1 : 4'd0;
      end else begin
        case (state_q)
          StIdle: begin
            if (cb_valid_i && live_q) begin
              state_q <= StSetup;
              pass_q  <= '0;
            end
          end
          StSetup: begin
            if (setup_plan) req_left_q <= passes_q;
            if (setup_done) state_q <= StPassInit;
          end
          StPassInit: state_q <= StPass;
          StPass: begin
            if (last_popped) state_q <= StFlush;
          end
          StFlush: begin
            if (drained && close == '0 && close_q == '0 && (dirty_q & active) == '0) begin
              if (pass_q + 4'd1 < passes_q) begin
                pass_q  <= pass_q + 4'd1;
                state_q <= StPassInit;
              end else begin
                state_q        <= StDefault;
                default_col_q  <= 7'd2;
                default_base_q <= '0;
              end
            end
          end
          StDefault: begin
            if (default_ready) begin
              if (default_base_q + zpos >= ncb_q) begin
                state_q <= StDefaultWait;
              end else begin
                default_col_q  <= default_col_q + 7'd1;
                default_base_q <= default_base_q + zpos;
              end
            end
          end
          StDefaultWait: begin
            if (drained) begin
              state_q   <= StIdle;
              cb_done_o <= 1'b1;
            end
          end
          StAbort: begin
            if (outstanding_q == '0 && !llr_valid_i && req_left_q == '0) state_q <= StIdle;
          end
          default:    state_q <= StIdle;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  close_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((close & ~spill) & ~slot_free) == '0)
  else $error("abj_rate_rec: column closed while the previous one of its slot is queued");
  fifo_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_q <= fifo_count_t'(FifoDepth))
  else $error("abj_rate_rec: input FIFO overflow");
  row_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_en_o |-> 32'(lb_addr_o) < MaxRows)
  else $error("abj_rate_rec: landing row %0d out of range", lb_addr_o);
  no_beat_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) llr_valid_i |-> outstanding_q != '0)
  else $error("abj_rate_rec: LLR beat with no read outstanding");
  req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    llr_req_valid_o && !llr_req_ready_i |=> llr_req_valid_o && $stable(
      llr_req_o
  ))
  else $error("abj_rate_rec: request changed before it was accepted");
  for (genvar s = 0; s < Slots; s++) begin : g_save_check
    save_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      take[s] != '0 && !entry_free[s] |-> 32'(x_q[s]) + 32'(take[s]) <= save_elements(
        s
    ))
    else $error("abj_rate_rec: stream %0d wrote past its save while its column was queued", s);
  end

  // The segment of a column base, in positions, against which the distance registers are checked.
  function automatic pos_t segment_end(input pos_t start);
    pos_t limit = (start < fill_lo_q) ? fill_lo_q : ncb_q;
    return (start + zpos < limit) ? start + zpos : limit;
  endfunction

  function automatic pos_t jump_of(input pos_t start);
    pos_t stop = segment_end(start);
    pos_t jump = (stop == fill_lo_q) ? fill_hi_q : stop;
    return (jump >= ncb_q) ? '0 : jump;
  endfunction

  function automatic pos_t left_after(input pos_t start);
    pos_t jump = jump_of(start);
    return segment_end(jump) - jump;
  endfunction

  logic       settled_q;  // geometry unchanged for three cycles
  logic [1:0] steady_q;
  pos_t       fill_lo_d_q;
  pos_t       fill_hi_d_q;
  pos_t       ncb_d_q;
  pos_t       z_d_q;

  always_ff @(posedge clk_i) begin
    fill_lo_d_q <= fill_lo_q;
    fill_hi_d_q <= fill_hi_q;
    ncb_d_q     <= ncb_q;
    z_d_q       <= zpos;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_q  <= '0;
      settled_q <= 1'b0;
    end else begin
      if (fill_lo_d_q != fill_lo_q || fill_hi_d_q != fill_hi_q || ncb_d_q != ncb_q
          || z_d_q != zpos) begin
        steady_q <= '0;
      end else if (steady_q != 2'd3) begin
        steady_q <= steady_q + 2'd1;
      end
      settled_q <= steady_q == 2'd3;
    end
  end

  logic [Slots-1:0] dist_ok;
  logic [Slots-1:0] next_ok;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      dist_ok[s] = next_seg[s].lo == dist_t'(fill_lo_q) - dist_t'(next_seg[s].base) &&
          next_seg[s].ncb == dist_t'(ncb_q) - dist_t'(next_seg[s].base) &&
          next_seg[s].ahead_lo == next_seg[s].lo - dist_t'(zpos) &&
          next_seg[s].ahead_ncb == next_seg[s].ncb - dist_t'(zpos);
      next_ok[s] = next_seg[s].base == jump_of(base_q[s]) &&
          pos_t'(next_seg[s].left) == left_after(base_q[s]);
    end
  end

  constants_settled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StPassInit |-> settled_q)
  else $error("abj_rate_rec: pass started before the segment constants settled");

  for (genvar s = 0; s < Slots; s++) begin : g_segment_check
    distances_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StPass, StFlush} && active[s] && !stale_q[s] |-> dist_ok[s])
    else $error("abj_rate_rec: distance registers of stream %0d off its next column base", s);

    need_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StPass, StFlush} && active[s] |-> need_q[s] == (ElemBits + 1)'(used_q[s]) + left_q[s])
    else
      $error("abj_rate_rec: need of stream %0d is not its used count plus the positions left", s);

    next_left_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StPass, StFlush} && active[s] && !stale_q[s] |-> next_left[s] == next_seg[s].left)
    else $error("abj_rate_rec: early next length of stream %0d differs from its next segment", s);

    next_segment_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StPass, StFlush} && active[s] && !stale_q[s] |-> next_ok[s])
    else $error("abj_rate_rec: next segment of stream %0d differs from its positions", s);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
