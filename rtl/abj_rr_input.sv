// Input stage of rate recovery: LLR saturation, de-interleave into streams and the beat FIFO.
module abj_rr_input
  import abj_rr_pkg::*;
#(
    parameter int unsigned LlrBits   = 6,
    parameter int unsigned FifoDepth = 4   // a power of two
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,  // low in reset, so that no transfer is taken
    input logic idle_i,  // no block, the FIFO and the lane layout restart
    input logic drain_i,  // beats are taken and dropped
    input logic [3:0] qm_i,

    // LLR BEATS
    input logic llr_valid_i,
    output logic llr_ready_o,
    // Beats of a killed or failed read are taken like any other, and the job reports the error.
    // verilator lint_off UNUSEDSIGNAL
    input abj_pkg::dma_rd_t llr_i,
    // verilator lint_on UNUSEDSIGNAL

    // HEAD BEAT
    input logic pop_i,
    output logic head_valid_o,
    output head_t head_o,
    output logic [RunTotal-1:0][LlrBits-1:0] head_run_o
);

  import abj_pkg::*;

  localparam logic signed [LlrBits-1:0] LlrLimit = LlrBits'(LlrMax);
  localparam int unsigned FifoPtrBits = $clog2(FifoDepth);

  // Lane layouts of a beat: Qm 1, 2 and 4, Qm 6 at byte-0 phases 0, 2 and 4, and Qm 8.
  localparam int unsigned Modes = 7;

  typedef logic [BeatBytes-1:0][LlrBits-1:0] beat_t;
  typedef logic [RunTotal-1:0][LlrBits-1:0] runs_t;
  typedef logic [FifoPtrBits-1:0] fifo_ptr_t;
  typedef logic [FifoPtrBits:0] fifo_count_t;

  typedef struct packed {
    runs_t                           run;
    logic [Slots-1:0][CountBits-1:0] count;  // values of each stream in the beat
    logic                            last;
  } entry_t;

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

  entry_t                      fifo_q                                [FifoDepth];
  fifo_count_t                 fifo_count_q;
  fifo_ptr_t                   fifo_rd_q;
  fifo_ptr_t                   fifo_wr_q;
  entry_t                      entry_in;
  logic                        take;
  logic        [          2:0] phase_q;  // lane of byte 0 for Qm = 6
  logic        [          2:0] phase_next;
  logic        [    Modes-1:0] mode_q;
  beat_t                       beat_in;
  logic        [BeatBytes-1:0] byte_valid;

  assign llr_ready_o = live_i && ((fifo_count_q < fifo_count_t'(FifoDepth)) || drain_i);
  assign take        = llr_valid_i && llr_ready_o;

  // SATURATION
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

  // DE-INTERLEAVE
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

  // LANE LAYOUT
  always_comb begin
    phase_next = phase_q;
    if (idle_i) phase_next = '0;
    else if (take) begin
      if (llr_i.last || qm_i != 4'd6) phase_next = '0;
      else phase_next = (phase_q == 3'd4) ? 3'd0 : phase_q + 3'd2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      mode_q  <= '0;
    end else begin
      phase_q <= phase_next;
      mode_q  <= mode_of(qm_i, phase_next);
    end
  end

  // FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_count_q <= '0;
      fifo_rd_q    <= '0;
      fifo_wr_q    <= '0;
    end else if (drain_i || idle_i) begin
      fifo_count_q <= '0;
      fifo_rd_q    <= '0;
      fifo_wr_q    <= '0;
    end else begin
      if (take) fifo_wr_q <= fifo_wr_q + 1'b1;
      if (pop_i) fifo_rd_q <= fifo_rd_q + 1'b1;
      fifo_count_q <= fifo_count_q + fifo_count_t'(take) - fifo_count_t'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !drain_i) fifo_q[fifo_wr_q] <= entry_in;
  end

  assign head_valid_o = (fifo_count_q != '0);
  assign head_run_o   = fifo_q[fifo_rd_q].run;

  // HEAD COUNTS
  // The pass loop reads the head's counts and last flag from registers that follow the head, so
  // the read pointer does not start its paths. Both candidates are ready before pop is known.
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
    head_q <= pop_i ? head_popped : head_stay;
  end

  assign head_o = head_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  fifo_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_q <= fifo_count_t'(FifoDepth))
  else $error("abj_rr_input: input FIFO overflow");
  pop_from_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o)
  else $error("abj_rr_input: pop from an empty FIFO");
  head_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_o |-> head_q.count == fifo_q[fifo_rd_q].count &&
      head_q.last == fifo_q[fifo_rd_q].last)
  else $error("abj_rr_input: head registers differ from the FIFO head");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
