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
    // Beats of a killed or failed read are taken like any other, and the job reports the error.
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
  import abj_rr_pkg::*;

  localparam int unsigned EBits = 24;
  localparam int unsigned MaxRows = 264;
  localparam int unsigned FifoDepth = 4;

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
  logic              setup_plan;
  logic              setup_done;
  logic  [EBits-1:0] read_len_q;
  logic              repeat_q;  // some position takes more than one value
  logic  [      3:0] passes_q;
  logic  [      3:0] pass_q;
  logic  [      6:0] start_col_q                                          [Slots];
  pos_t              start_base_q                                         [Slots];
  elem_t             start_x_q                                            [Slots];
  left_t             start_left_q                                         [Slots];

  abj_rr_setup #(
      .Slots   (Slots),
      .PosBits (PosBits),
      .EBits   (EBits),
      .ElemBits(ElemBits)
  ) u_setup (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (cb_valid_i && cb_ready_o),
      .abort_i     (abort_i && state_q != StIdle),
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
      .start_left_o(start_left_q)
  );

  // DMA READ REQUESTS
  // Repetition past two laps with more than one stream reads the block once per stream, so
  // that every position adds its values in increasing k.
  logic [3:0] req_left_q;
  logic [4:0] outstanding_q;  // requests accepted whose last beat has not arrived
  logic       beat_last_in;

  assign llr_req_valid_o = (req_left_q != '0);
  assign llr_req_o.addr  = addr_q;
  assign llr_req_o.len   = DmaLenWidth'(read_len_q);
  assign llr_req_o.job   = job_q;
  assign beat_last_in    = llr_valid_i && llr_ready_o && llr_i.last;

  // INPUT
  logic                              draining;
  logic                              head_valid;
  head_t                             head;
  logic  [RunTotal-1:0][LlrBits-1:0] head_run;
  logic                              pop;

  assign draining = (state_q == StAbort);

  abj_rr_input #(
      .LlrBits  (LlrBits),
      .FifoDepth(FifoDepth)
  ) u_input (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .live_i      (live_q),
      .idle_i      (state_q == StIdle),
      .drain_i     (draining),
      .qm_i        (qm_q),
      .llr_valid_i (llr_valid_i),
      .llr_ready_o (llr_ready_o),
      .llr_i       (llr_i),
      .pop_i       (pop),
      .head_valid_o(head_valid),
      .head_o      (head),
      .head_run_o  (head_run)
  );

  // PASS LOOP
  logic                 pass_end;
  logic                 open_columns;
  logic   [  Slots-1:0] close;
  logic   [  Slots-1:0] spill;
  logic   [ Spares-1:0] spill_target;
  count_t               take          [  Slots];
  count_t               carry         [  Slots];
  count_t               used          [  Slots];
  elem_t                element       [  Slots];
  logic   [        6:0] col           [  Slots];
  pos_t                 base          [  Slots];
  logic   [  Slots-1:0] slot_free;
  logic   [ Spares-1:0] spare_free;
  logic   [Entries-1:0] entry_free;
  logic   [Entries-1:0] entry_release;
  logic   [Entries-1:0] entry_close;
  logic   [        6:0] entry_col     [Entries];
  pos_t                 entry_base    [Entries];
  logic   [LlrBits-1:0] column        [Entries] [Elements];  // the slots, then the spares
  logic                 write_busy;

  abj_rr_pass u_pass (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .idle_i        (state_q == StIdle),
      .start_i       (state_q == StPassInit),
      .run_i         (state_q == StPass),
      .flush_i       (state_q == StFlush),
      .repeat_i      (repeat_q),
      .pass_i        (pass_q),
      .qm_i          (qm_q),
      .end_o         (pass_end),
      .open_o        (open_columns),
      .z_i           (zpos),
      .ncb_i         (ncb_q),
      .fill_lo_i     (fill_lo_q),
      .fill_hi_i     (fill_hi_q),
      .fill_col_i    (fill_col_q),
      .start_col_i   (start_col_q),
      .start_base_i  (start_base_q),
      .start_x_i     (start_x_q),
      .start_left_i  (start_left_q),
      .head_valid_i  (head_valid),
      .head_i        (head),
      .pop_o         (pop),
      .entry_free_i  (entry_free[Slots-1:0]),
      .slot_free_i   (slot_free),
      .spare_free_i  (spare_free),
      .close_o       (close),
      .spill_o       (spill),
      .spill_target_o(spill_target),
      .take_o        (take),
      .carry_o       (carry),
      .used_o        (used),
      .x_o           (element),
      .col_o         (col),
      .base_o        (base)
  );

  // SLOT WRITE
  abj_rr_write #(
      .LlrBits(LlrBits)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_all_i    ((state_q == StPassInit) && (pass_q == '0)),
      .close_i        (close),
      .spill_i        (spill),
      .spill_target_i (spill_target),
      .take_i         (take),
      .carry_i        (carry),
      .used_i         (used),
      .x_i            (element),
      .col_i          (col),
      .base_i         (base),
      .run_i          (head_run),
      .busy_o         (write_busy),
      .slot_free_o    (slot_free),
      .spare_free_o   (spare_free),
      .entry_free_i   (entry_free),
      .entry_release_i(entry_release),
      .entry_close_o  (entry_close),
      .entry_col_o    (entry_col),
      .entry_base_o   (entry_base),
      .columns_o      (column)
  );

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
  assign cb_ready_o = live_q && (state_q == StIdle);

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
            if (pass_end) state_q <= StFlush;
          end
          // The flush closes open columns only, so it is done once none is left.
          StFlush: begin
            if (drained && !write_busy && !open_columns) begin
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
  flush_closes_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StFlush && !open_columns |-> close == '0)
  else $error("abj_rate_rec: column closed in the flush with no open column");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
