// Eight max-log-MAP SISO units in lockstep on sliding windows of 32 steps.
module abj_turbo_siso
  import abj_pkg::*;
#(
    parameter abj_cfg_t Cfg = AbjDefaultCfg,
    parameter int unsigned FetchLatency = 3,  // fetch request to in_valid_i
    localparam int unsigned Sisos = Cfg.Sisos,
    localparam int unsigned StepBits = TurboStepBits,
    localparam int unsigned InBits = 2 * TurboInBits + TurboExtBits,
    localparam int unsigned TailSteps = 3,
    localparam int unsigned NiiRelBits = 11,
    localparam int unsigned NiiBits = Sisos * TurboStates * NiiRelBits,
    localparam int unsigned NiiAddrBits = 6,
    localparam int unsigned WbAddrBits = $clog2(QFifoWords)
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // HALF-ITERATION SETUP
    input logic                                       start_i,
    input logic [ StepBits-1:0]                       m_i,
    input logic [          3:0]                       ext_scale_i,  // 0 means 16
    input logic                                       decoder_i,    // 1 for decoder 2
    input logic                                       first_run_i,
    input logic [TailSteps-1:0][1:0][TurboInBits-1:0] tail_i,       // steps K to K + 2, {sys, par}

    // FETCH
    output logic                            fetch_valid_o,
    output logic [StepBits-1:0]             fetch_step_o,
    output logic                            fetch_first_o,
    input  logic                            in_valid_i,
    input  logic [   Sisos-1:0][InBits-1:0] in_i,           // {ls, lp, la} per SISO

    // OUTPUTS
    output logic                                  out_valid_o,
    output logic [StepBits-1:0]                   out_step_o,
    output logic [   Sisos-1:0][TurboExtBits-1:0] out_le_o,
    output logic [   Sisos-1:0]                   out_hard_o,
    output logic                                  done_o,

    // WINDOW BUFFER
    output logic                  wb_re_o,
    output logic [WbAddrBits-1:0] wb_raddr_o,
    // The word holds eight SISO slices of 121 bits, the rest of the 1152 bits is unused.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ QFifoBits-1:0] wb_rdata_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  wb_we_o,
    output logic [WbAddrBits-1:0] wb_waddr_o,
    output logic [ QFifoBits-1:0] wb_wdata_o,

    // NEXT-ITERATION BETA START VECTORS
    output logic                   nii_re_o,
    output logic [NiiAddrBits-1:0] nii_raddr_o,
    input  logic [    NiiBits-1:0] nii_rdata_i,
    output logic                   nii_we_o,
    output logic [NiiAddrBits-1:0] nii_waddr_o,
    output logic [    NiiBits-1:0] nii_wdata_o
);

  localparam int unsigned States = TurboStates;
  localparam int unsigned MetricBits = TurboMetricBits;
  localparam int unsigned OffBits = $clog2(TurboWindow);
  localparam int unsigned WinBits = StepBits - OffBits;
  localparam int unsigned NiiSlots = TurboMaxK / Sisos / TurboWindow;  // windows per decoder
  // window-buffer slice of one SISO: beta, Ls + La + Lp, Ls + La, Lp
  localparam int unsigned WordBits = States * MetricBits + 2 * TurboExtBits + 3 + TurboInBits;
  localparam int unsigned LoadStage = FetchLatency;
  localparam int unsigned BetaStage = FetchLatency + 1;
  localparam int unsigned ExtStages = 6;
  localparam int unsigned MinM = 5;
  localparam int unsigned MaxM = TurboMaxK / Sisos;
  localparam int unsigned Budget = 80;  // cycles over M per half-iteration

  typedef logic [States-1:0][MetricBits-1:0] vector_t;
  typedef logic [Sisos-1:0][States-1:0][NiiRelBits-1:0] nii_t;

  typedef struct packed {
    logic               valid;
    logic               first;      // highest step of its window
    logic               close;      // lowest step of its window
    logic               final_win;  // last window of the segment
    logic [WinBits-1:0] win;
  } fetch_meta_t;

  typedef struct packed {
    logic                valid;
    logic                last;
    logic [StepBits-1:0] step;
  } fwd_meta_t;

  if (FetchLatency < 1) begin : gen_latency_check
    $error("abj_turbo_siso: FetchLatency must be 1 or more");
  end

  // HALF-ITERATION SETUP
  logic                                         busy_q;
  logic [   StepBits-1:0]                       last_step_q;  // M - 1
  logic [            4:0]                       scale_q;
  logic                                         decoder_q;
  logic                                         first_run_q;
  logic [NiiAddrBits-1:0]                       nii_base_q;
  logic [  TailSteps-1:0][1:0][TurboInBits-1:0] tail_q;
  logic [   StepBits-1:0]                       m_last;
  logic [    WinBits-1:0]                       last_win;
  logic [    OffBits-1:0]                       last_off;
  logic                                         multi_win;

  assign m_last    = m_i - StepBits'(1);
  assign last_win  = last_step_q[StepBits-1:OffBits];
  assign last_off  = last_step_q[OffBits-1:0];
  assign multi_win = last_win != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      last_step_q <= '0;
      scale_q     <= '0;
      decoder_q   <= 1'b0;
      first_run_q <= 1'b0;
      nii_base_q  <= '0;
    end else if (start_i) begin
      busy_q      <= 1'b1;
      last_step_q <= m_last;
      scale_q     <= (ext_scale_i == '0) ? 5'd16 : {1'b0, ext_scale_i};
      decoder_q   <= decoder_i;
      first_run_q <= first_run_i;
      nii_base_q  <= decoder_i ? NiiAddrBits'(NiiSlots) : '0;
    end else if (done_o) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      tail_q <= tail_i;
    end
  end

  // TAIL
  // Segment 7 ends on the three tail steps, run backward from zero. One branch per state.
  vector_t tail_beta_q;

  always_ff @(posedge clk_i) begin
    vector_t beta;
    beta = '0;
    for (int i = TailSteps - 1; i >= 0; i--) begin
      vector_t prev;
      for (int s = 0; s < States; s++) begin
        logic                  u;
        logic                  p;
        logic [           2:0] next;
        logic [MetricBits-1:0] gamma;
        u = s[1] ^ s[2];
        p = s[0] ^ s[2];
        next = {s[1], s[0], 1'b0};
        gamma = (u ? '0 : MetricBits'($signed(tail_q[i][1]))) +
            (p ? '0 : MetricBits'($signed(tail_q[i][0])));
        prev[s] = gamma + beta[next];
      end
      beta = prev;
    end
    tail_beta_q <= beta;
  end

  // FETCH
  // Windows are fetched in turn, each from its highest step down, one step per cycle.
  logic               fetch_q;
  logic [WinBits-1:0] fetch_win_q;
  logic [OffBits-1:0] fetch_off_q;
  logic               fetch_first_q;
  logic               fetch_close;
  logic               fetch_final;

  assign fetch_close = fetch_off_q == '0;
  assign fetch_final = fetch_win_q == last_win;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q       <= 1'b0;
      fetch_win_q   <= '0;
      fetch_off_q   <= '0;
      fetch_first_q <= 1'b0;
    end else if (start_i) begin
      fetch_q       <= 1'b1;
      fetch_win_q   <= '0;
      fetch_off_q   <= (m_last[StepBits-1:OffBits] == '0) ? m_last[OffBits-1:0] : '1;
      fetch_first_q <= 1'b1;
    end else if (fetch_q) begin
      if (fetch_close && fetch_final) begin
        fetch_q <= 1'b0;
      end else if (fetch_close) begin
        fetch_win_q   <= fetch_win_q + WinBits'(1);
        fetch_off_q   <= (fetch_win_q + WinBits'(1) == last_win) ? last_off : '1;
        fetch_first_q <= 1'b1;
      end else begin
        fetch_off_q   <= fetch_off_q - OffBits'(1);
        fetch_first_q <= 1'b0;
      end
    end
  end

  assign fetch_valid_o = fetch_q;
  assign fetch_step_o  = {fetch_win_q, fetch_off_q};
  assign fetch_first_o = fetch_q && fetch_first_q;

  // FETCH PIPELINE
  // Stage 0 is the request, LoadStage the cycle of in_valid_i and BetaStage the backward step.
  fetch_meta_t [BetaStage:0] meta;

  assign meta[0] = '{
          valid: fetch_q,
          first: fetch_first_q,
          close: fetch_close,
          final_win: fetch_final,
          win: fetch_win_q
      };

  for (genvar i = 1; i <= BetaStage; i++) begin : gen_meta
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta[i] <= '0;
      end else begin
        meta[i] <= meta[i-1];
      end
    end
  end

  // Each stage uses part of the fields.
  // verilator lint_off UNUSEDSIGNAL
  fetch_meta_t read_meta;
  fetch_meta_t load_meta;
  fetch_meta_t beta_meta;
  // verilator lint_on UNUSEDSIGNAL

  assign read_meta = meta[LoadStage-1];
  assign load_meta = meta[LoadStage];
  assign beta_meta = meta[BetaStage];

  // NII READS
  // The end vector of a window is read one cycle before the load. The last window of
  // segment j ends on window 0 of segment j + 1, whose old vector is held in the seam
  // register, because the new one replaces it in the memory before the last window runs.
  logic end_read;
  logic seam_read;
  logic seam_read_q;
  logic [Sisos-1:1][States-1:0][NiiRelBits-1:0] seam_q;  // lane 0 never follows a segment
  nii_t nii_rdata;
  logic [WinBits-1:0] end_slot;

  assign nii_rdata = nii_rdata_i;
  assign end_read = read_meta.valid && read_meta.first && !first_run_q &&
      !(read_meta.final_win && multi_win);
  assign end_slot = read_meta.final_win ? '0 : read_meta.win + WinBits'(1);
  assign seam_read = load_meta.valid && load_meta.first && load_meta.win == '0 && multi_win &&
      !first_run_q;

  assign nii_re_o = end_read || seam_read;
  assign nii_raddr_o = nii_base_q + (seam_read ? '0 : NiiAddrBits'(end_slot));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seam_read_q <= 1'b0;
    end else begin
      seam_read_q <= seam_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seam_read_q) begin
      seam_q <= nii_rdata[Sisos-1:1];
    end
  end

  // WINDOW END VECTORS
  logic                beta_load;
  vector_t [Sisos-1:0] beta_end;

  function automatic vector_t widen(input logic [States-1:0][NiiRelBits-1:0] rel);
    for (int s = 0; s < States; s++) widen[s] = MetricBits'($signed(rel[s]));
  endfunction

  assign beta_load = load_meta.valid && load_meta.first;

  for (genvar j = 0; j < Sisos; j++) begin : gen_end
    if (j == Sisos - 1) begin : gen_tail
      assign beta_end[j] = load_meta.final_win ? tail_beta_q : first_run_q ? '0 : widen(
          nii_rdata[j]
      );
    end else begin : gen_inner
      assign beta_end[j] = first_run_q ? '0 : !load_meta.final_win ? widen(
          nii_rdata[j]
      ) : multi_win ? widen(
          seam_q[j+1]
      ) : widen(
          nii_rdata[j+1]
      );
    end
  end

  // WINDOW BUFFER WRITES
  // Even windows fill the buffer from word 31 down, odd windows from word 0 up. A window's
  // writes then land on the words that the forward pass of the window before reads in the
  // same cycle, which returns the old data.
  logic [WbAddrBits-1:0] wr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
    end else if (load_meta.valid) begin
      if (load_meta.first) begin
        wr_addr_q <= load_meta.win[0] ? '0 : '1;
      end else begin
        wr_addr_q <= load_meta.win[0] ? wr_addr_q + WbAddrBits'(1) : wr_addr_q - WbAddrBits'(1);
      end
    end
  end

  logic [Sisos-1:0][WordBits-1:0] wb_words;
  logic [Sisos-1:0][WordBits-1:0] rd_words;

  assign wb_we_o    = beta_meta.valid;
  assign wb_waddr_o = wr_addr_q;
  assign wb_wdata_o = QFifoBits'(wb_words);
  assign rd_words   = wb_rdata_i[Sisos*WordBits-1:0];

  // NII WRITES
  logic                      beta_capture;
  logic                      nii_we_q;
  logic    [NiiAddrBits-1:0] nii_waddr_q;
  vector_t [      Sisos-1:0] beta_start;
  nii_t                      nii_wdata;

  assign beta_capture = beta_meta.valid && beta_meta.close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nii_we_q    <= 1'b0;
      nii_waddr_q <= '0;
    end else begin
      nii_we_q    <= beta_capture;
      nii_waddr_q <= nii_base_q + NiiAddrBits'(beta_meta.win);
    end
  end

  always_comb begin
    for (int j = 0; j < Sisos; j++) begin
      for (int s = 0; s < States; s++) begin
        nii_wdata[j][s] = NiiRelBits'(beta_start[j][s] - beta_start[j][0]);
      end
    end
  end

  assign nii_we_o    = nii_we_q;
  assign nii_waddr_o = nii_waddr_q;
  assign nii_wdata_o = nii_wdata;

  // FORWARD PASS
  // A window is read forward once all its steps are written. Only the last window can find
  // the pass still busy, when it is shorter than 32 steps, and then waits in pend.
  logic                  fwd_active_q;
  logic [WbAddrBits-1:0] fwd_addr_q;
  logic                  fwd_up_q;
  logic [   OffBits-1:0] fwd_off_q;
  logic [   OffBits-1:0] fwd_top_q;
  logic [  StepBits-1:0] fwd_step_q;
  logic                  pend_q;
  logic [   WinBits-1:0] pend_win_q;
  logic                  pend_final_q;
  logic                  fwd_last;
  logic                  fwd_free;
  logic                  win_closed;
  logic                  fwd_start;
  logic [   WinBits-1:0] start_win;
  logic                  start_final;
  logic [   OffBits-1:0] start_top;

  assign win_closed  = beta_meta.valid && beta_meta.close;
  assign fwd_last    = fwd_active_q && fwd_off_q == fwd_top_q;
  assign fwd_free    = !fwd_active_q || fwd_last;
  assign fwd_start   = fwd_free && (win_closed || pend_q);
  assign start_win   = win_closed ? beta_meta.win : pend_win_q;
  assign start_final = win_closed ? beta_meta.final_win : pend_final_q;
  assign start_top   = start_final ? last_off : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_active_q <= 1'b0;
      fwd_addr_q   <= '0;
      fwd_up_q     <= 1'b0;
      fwd_off_q    <= '0;
      fwd_top_q    <= '0;
      fwd_step_q   <= '0;
      pend_q       <= 1'b0;
      pend_win_q   <= '0;
      pend_final_q <= 1'b0;
    end else begin
      if (fwd_start) begin
        fwd_active_q <= 1'b1;
        fwd_addr_q   <= start_win[0] ? start_top : ~start_top;
        fwd_up_q     <= !start_win[0];
        fwd_off_q    <= '0;
        fwd_top_q    <= start_top;
        fwd_step_q   <= {start_win, OffBits'(0)};
      end else if (fwd_active_q) begin
        fwd_active_q <= !fwd_last;
        fwd_addr_q   <= fwd_up_q ? fwd_addr_q + WbAddrBits'(1) : fwd_addr_q - WbAddrBits'(1);
        fwd_off_q    <= fwd_off_q + OffBits'(1);
        fwd_step_q   <= fwd_step_q + StepBits'(1);
      end

      if (win_closed && !fwd_free) begin
        pend_q       <= 1'b1;
        pend_win_q   <= beta_meta.win;
        pend_final_q <= beta_meta.final_win;
      end else if (fwd_start && !win_closed) begin
        pend_q <= 1'b0;
      end
    end
  end

  assign wb_re_o    = fwd_active_q;
  assign wb_raddr_o = fwd_addr_q;

  // Read, read data, then the forward step with the extrinsic pipeline behind it.
  fwd_meta_t                 fwd_meta;
  fwd_meta_t [ExtStages+2:1] fwd_q;

  assign fwd_meta = '{valid: fwd_active_q, last: fwd_step_q == last_step_q, step: fwd_step_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_q <= '0;
    end else begin
      fwd_q <= {fwd_q[ExtStages+1:1], fwd_meta};
    end
  end

  // SEGMENT START VECTORS
  // Segment j > 0 starts from the vector that segment j - 1 reached in the previous run of
  // the same decoder. Segment 0 starts from state 0.
  vector_t [      1:0][Sisos-2:0] keep_q;
  // Segment 7 ends on the tail, so the vector of the last SISO is never kept.
  // verilator lint_off UNUSEDSIGNAL
  vector_t [Sisos-1:0]            alpha;
  // verilator lint_on UNUSEDSIGNAL
  vector_t [Sisos-1:0]            alpha_init;
  logic                           keep_now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_now_q <= 1'b0;
    end else begin
      keep_now_q <= fwd_q[2].valid && fwd_q[2].last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep_now_q) begin
      keep_q[decoder_q] <= alpha[Sisos-2:0];
    end
  end

  always_comb begin
    for (int j = 0; j < Sisos; j++) begin
      if (j == 0) begin
        for (int s = 0; s < States; s++) begin
          alpha_init[j][s] = (s == 0) ? '0 : MetricBits'(-TurboMetricInf);
        end
      end else begin
        alpha_init[j] = first_run_i ? '0 : keep_q[decoder_i][j-1];
      end
    end
  end

  // SISO UNITS
  logic [Sisos-1:0][TurboExtBits-1:0] le;
  logic [Sisos-1:0]                   hard;

  for (genvar j = 0; j < Sisos; j++) begin : gen_siso
    abj_turbo_siso_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .in_valid_i    (in_valid_i),
        .in_i          (in_i[j]),
        .beta_step_i   (beta_meta.valid),
        .beta_load_i   (beta_load),
        .beta_end_i    (beta_end[j]),
        .beta_capture_i(beta_capture),
        .beta_start_o  (beta_start[j]),
        .wb_wdata_o    (wb_words[j]),
        .alpha_load_i  (start_i),
        .alpha_init_i  (alpha_init[j]),
        .rd_valid_i    (fwd_q[1].valid),
        .wb_rdata_i    (rd_words[j]),
        .alpha_step_i  (fwd_q[2].valid),
        .alpha_o       (alpha[j]),
        .scale_i       (scale_q),
        .le_o          (le[j]),
        .hard_o        (hard[j])
    );
  end

  // OUTPUTS
  assign out_valid_o = fwd_q[ExtStages+2].valid;
  assign out_step_o  = fwd_q[ExtStages+2].step;
  assign out_le_o    = le;
  assign out_hard_o  = hard;
  assign done_o      = fwd_q[ExtStages+2].valid && fwd_q[ExtStages+2].last;

`ifndef SYNTHESIS
  // ASSERTIONS
  // From the second clock edge of a reset on, the control state holds its reset values.
  // The flag exists in simulation only and starts at 0, so that the first edge, which applies
  // the reset, is not checked.
  // verilator lint_off PROCASSINIT
  bit reset_edge_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk_i) reset_edge_seen <= !rst_ni;

  reset_state_a :
  assert property (@(posedge clk_i) !rst_ni && reset_edge_seen |->
    !busy_q && !fetch_q && !fwd_active_q && !pend_q && !keep_now_q && !nii_we_q && !seam_read_q)
  else $error("abj_turbo_siso: control state not at its reset value during reset");

  logic [QFifoWords-1:0] wb_full_q;  // written and not yet read
  logic [          15:0] cycles_q;  // since the first fetch

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_full_q <= '0;
      cycles_q  <= '0;
    end else begin
      wb_full_q <= (wb_full_q & ~(QFifoWords'(wb_re_o) << wb_raddr_o)) |
          (QFifoWords'(wb_we_o) << wb_waddr_o);
      cycles_q <= start_i ? '0 : cycles_q + 16'(busy_q);
    end
  end

  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q)
  else $error("abj_turbo_siso: start while a half-iteration runs");

  start_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> m_i >= StepBits'(MinM) && m_i <= StepBits'(MaxM))
  else $error("abj_turbo_siso: M = %0d out of range", m_i);

  fetch_gapless_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_valid_o && !(fetch_close && fetch_final) |=> fetch_valid_o)
  else $error("abj_turbo_siso: gap in the fetch requests");

  fetch_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i == load_meta.valid)
  else $error("abj_turbo_siso: in_valid_i is not %0d cycles after its fetch", FetchLatency);

  nii_one_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(nii_re_o && nii_we_o))
  else $error("abj_turbo_siso: NII read and write in one cycle");

  nii_one_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(end_read && seam_read))
  else $error("abj_turbo_siso: two NII reads in one cycle");

  for (genvar j = 0; j < Sisos; j++) begin : gen_nii_check
    for (genvar s = 0; s < States; s++) begin : gen_state
      logic signed [MetricBits-1:0] rel;
      assign rel = beta_start[j][s] - beta_start[j][0];
      nii_range_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       nii_we_o |-> rel >= -(1 <<< (NiiRelBits - 1)) &&
                                    rel < (1 <<< (NiiRelBits - 1)))
      else $error("abj_turbo_siso: beta start of SISO %0d state %0d does not fit", j, s);
    end
  end

  wb_no_overwrite_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_we_o |-> !wb_full_q[wb_waddr_o] || (wb_re_o && wb_raddr_o == wb_waddr_o))
  else $error("abj_turbo_siso: window buffer word %0d written before it was read", wb_waddr_o);

  wb_no_stale_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_re_o |-> wb_full_q[wb_raddr_o])
  else $error("abj_turbo_siso: window buffer word %0d read before it was written", wb_raddr_o);

  wb_empty_at_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> wb_full_q == '0)
  else $error("abj_turbo_siso: window buffer holds words at the start");

  pend_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   win_closed |-> !pend_q && (fwd_free || beta_meta.final_win))
  else $error("abj_turbo_siso: forward pass behind by more than the last window");

  budget_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o |-> 32'(cycles_q) <= 32'(last_step_q) + Budget)
  else
    $error("abj_turbo_siso: half-iteration took %0d cycles for M = %0d", cycles_q, last_step_q + 1);

  done_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_valid_o || fetch_valid_o) |-> busy_q)
  else $error("abj_turbo_siso: activity outside a half-iteration");
`endif

endmodule
