// Per-block setup of rate recovery: buffer geometry, k0, read plan and the start of every stream.
module abj_rr_setup #(
    parameter int unsigned Slots = 8,
    parameter int unsigned PosBits = 15,
    parameter int unsigned EBits = 24,
    parameter int unsigned ElemBits = 9
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,              // parameters hold from the next cycle on
    input  logic                abort_i,
    input  logic                bg2_i,
    input  logic [         8:0] z_i,
    input  logic [        13:0] kprime_i,
    input  logic [        15:0] ncb_i,                // 0 means the full N
    input  logic [   EBits-1:0] e_i,
    input  logic [         3:0] qm_i,
    input  logic [         1:0] rv_i,
    output logic                plan_valid_o,         // read plan below is set, one cycle
    output logic [   EBits-1:0] read_len_o,           // E / Qm * Qm
    output logic                repeat_o,             // one read per stream
    output logic [         3:0] passes_o,
    output logic                done_o,               // stream starts below are set, one cycle
    output logic [ PosBits-1:0] ncb_o,
    output logic [ PosBits-1:0] fill_lo_o,            // first filler position
    output logic [ PosBits-1:0] fill_hi_o,            // first position after the filler
    output logic [         6:0] fill_col_o,           // block column at fill_hi_o
    output logic [         6:0] start_col_o [Slots],
    output logic [ PosBits-1:0] start_base_o[Slots],
    output logic [ElemBits-1:0] start_x_o   [Slots],
    output logic [  ElemBits:0] start_left_o[Slots]
);

  typedef enum logic [2:0] {
    SuIdle,
    SuDivE,
    SuDivK0,
    SuDivStep,
    SuStream,
    SuStreamWait
  } setup_e;

  typedef logic [PosBits-1:0] pos_t;

  setup_e state_q;
  logic   go_q;  // first cycle of a divide state
  pos_t   zpos;

  assign zpos = PosBits'(z_i);

  // GEOMETRY
  pos_t full_n;
  pos_t sys_k;
  pos_t fillers_q;
  pos_t lap_q;  // non-filler positions per lap

  assign full_n = bg2_i ? (zpos << 5) + (zpos << 4) + (zpos << 1) : (zpos << 6) + (zpos << 1);
  assign sys_k  = bg2_i ? (zpos << 3) + (zpos << 1) : (zpos << 4) + (zpos << 2) + (zpos << 1);

  always_ff @(posedge clk_i) begin
    if (state_q == SuDivE) begin
      ncb_o      <= (ncb_i == '0) ? full_n : PosBits'(ncb_i);
      fill_lo_o  <= PosBits'(kprime_i) - (zpos << 1);
      fill_hi_o  <= sys_k - (zpos << 1);
      fillers_q  <= sys_k - PosBits'(kprime_i);
      fill_col_o <= bg2_i ? 7'd10 : 7'd22;
    end
    if (state_q == SuDivK0) begin
      lap_q <= ncb_o - fillers_q;
    end
  end

  // SERIAL DIVIDER
  logic             div_start;
  logic [EBits-1:0] div_num;
  logic [     15:0] div_den;
  logic [      4:0] div_steps;
  logic             div_done;
  logic [EBits-1:0] div_quot;
  // Remainders of the setup divides are positions, so only the low bits are read.
  // verilator lint_off UNUSEDSIGNAL
  logic [EBits-1:0] div_rem;
  // verilator lint_on UNUSEDSIGNAL

  abj_rr_div #(
      .NumBits(EBits),
      .DenBits(16)
  ) u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(div_start),
      .clear_i(abort_i),
      .num_i  (div_num),
      .den_i  (div_den),
      .steps_i(div_steps),
      .done_o (div_done),
      .quot_o (div_quot),
      .rem_o  (div_rem)
  );

  // STREAM STARTS
  logic [EBits-1:0] per_stream_q;  // E / Qm
  pos_t             step_q;  // E / Qm modulo the lap
  pos_t             cursor_q;  // non-filler index of the stream start
  pos_t             start_pos_q;
  logic [      2:0] stream_q;
  logic [     21:0] k0_num;
  logic [     21:0] k0_num_q;
  pos_t             k0_pos_q;
  pos_t             first_pos;
  pos_t             to_limit_q;  // from the stream start to the end of its region
  pos_t             cursor_next;
  logic [PosBits:0] cursor_sum;
  pos_t             stream_pos;
  logic             repeats;

  // Factor of 38.212 Table 5.4.2.1-2 times Ncb
  always_comb begin
    case ({
      bg2_i, rv_i
    })
      3'b001:  k0_num = 22'((22'(ncb_o) << 4) + 22'(ncb_o));
      3'b010:  k0_num = 22'((22'(ncb_o) << 5) + 22'(ncb_o));
      3'b011:  k0_num = 22'((22'(ncb_o) << 6) - (22'(ncb_o) << 3));
      3'b101:  k0_num = 22'((22'(ncb_o) << 3) + (22'(ncb_o) << 2) + 22'(ncb_o));
      3'b110:  k0_num = 22'((22'(ncb_o) << 4) + (22'(ncb_o) << 3) + 22'(ncb_o));
      3'b111:  k0_num = 22'((22'(ncb_o) << 5) + (22'(ncb_o) << 3) + (22'(ncb_o) << 1) + 22'(ncb_o));
      default: k0_num = '0;
    endcase
  end

  assign first_pos = (k0_pos_q >= fill_lo_o && k0_pos_q < fill_hi_o) ?
                     ((fill_hi_o >= ncb_o) ? '0 : fill_hi_o) : k0_pos_q;
  assign stream_pos = (cursor_q < fill_lo_o) ? cursor_q : cursor_q + fillers_q;
  // Both terms are below the lap, so the sum needs one bit more than a position.
  assign cursor_sum = {1'b0, cursor_q} + {1'b0, step_q};
  assign cursor_next = (cursor_sum >= {1'b0, lap_q}) ? pos_t'(cursor_sum - {1'b0, lap_q})
                                                     : pos_t'(cursor_sum);
  // A position that takes two values holds sat6(a + b) in either order, because every value is
  // already saturated. Only a third value makes the order matter, so one pass serves two laps.
  assign repeats = (qm_i != 4'd1) && (read_len_o > EBits'({lap_q, 1'b0}));

  always_comb begin
    div_start = 1'b0;
    div_num   = '0;
    div_den   = '0;
    div_steps = '0;
    case (state_q)
      SuDivE: begin
        div_start = go_q;
        div_num   = e_i;
        div_den   = 16'(qm_i);
        div_steps = 5'(EBits);
      end
      SuDivK0: begin
        div_start = go_q;
        div_num   = EBits'(k0_num_q);
        div_den   = 16'(full_n);
        div_steps = (rv_i == 2'd0) ? 5'd0 : 5'd6;
      end
      SuDivStep: begin
        div_start = go_q;
        div_num   = per_stream_q;
        div_den   = 16'(lap_q);
        div_steps = 5'(EBits);
      end
      SuStream: begin
        div_start = 1'b1;
        div_num   = EBits'(stream_pos);
        div_den   = 16'(z_i);
        div_steps = 5'd7;
      end
      default: ;
    endcase
  end

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SuIdle;
      go_q         <= 1'b0;
      stream_q     <= '0;
      plan_valid_o <= 1'b0;
      done_o       <= 1'b0;
      repeat_o     <= 1'b0;
      passes_o     <= '0;
    end else begin
      go_q         <= 1'b0;
      plan_valid_o <= 1'b0;
      done_o       <= 1'b0;
      if (abort_i) begin
        state_q <= SuIdle;
      end else begin
        case (state_q)
          SuIdle: begin
            if (start_i) begin
              state_q <= SuDivE;
              go_q    <= 1'b1;
            end
          end
          SuDivE: begin
            if (div_done) begin
              state_q <= SuDivK0;
              go_q    <= 1'b1;
            end
          end
          SuDivK0: begin
            if (div_done) begin
              state_q      <= SuDivStep;
              go_q         <= 1'b1;
              repeat_o     <= repeats;
              passes_o     <= repeats ? qm_i : 4'd1;
              plan_valid_o <= 1'b1;
            end
          end
          SuDivStep: begin
            if (div_done) begin
              state_q  <= SuStream;
              stream_q <= '0;
            end
          end
          SuStream: state_q <= SuStreamWait;
          SuStreamWait: begin
            if (div_done) begin
              stream_q <= stream_q + 3'd1;
              if (4'(stream_q) + 4'd1 == qm_i) begin
                state_q <= SuIdle;
                done_o  <= 1'b1;
              end else begin
                state_q <= SuStream;
              end
            end
          end
          default:  state_q <= SuIdle;
        endcase
      end
    end
  end

  // DATAPATH
  // The k0 numerator is registered while E is divided, which takes more than one cycle after
  // Ncb is set, so the divider start does not follow the shift-and-add.
  always_ff @(posedge clk_i) begin
    if (state_q == SuDivE) begin
      k0_num_q <= k0_num;
    end
    if (state_q == SuDivE && div_done) begin
      per_stream_q <= div_quot;
    end
    if (state_q == SuDivK0) begin
      case (qm_i)
        4'd2:    read_len_o <= per_stream_q << 1;
        4'd4:    read_len_o <= per_stream_q << 2;
        4'd6:    read_len_o <= (per_stream_q << 2) + (per_stream_q << 1);
        4'd8:    read_len_o <= per_stream_q << 3;
        default: read_len_o <= per_stream_q;
      endcase
    end
    // k0 is registered first and turned into a cursor in the first cycle of the next divide.
    if (state_q == SuDivK0 && div_done) begin
      k0_pos_q <= PosBits'(div_quot[5:0] * z_i);
    end
    if (state_q == SuDivStep && go_q) begin
      cursor_q <= (first_pos < fill_lo_o) ? first_pos : first_pos - fillers_q;
    end
    if (state_q == SuDivStep && div_done) begin
      step_q <= PosBits'(div_rem);
    end
    if (state_q == SuStream) begin
      start_pos_q <= stream_pos;
    end

    // The segment of a start ends at its column end, Z - x on, or at the end of its region
    // (filler start or Ncb). A start is never a filler position, so its region is the one of
    // its column base.
    if (state_q == SuStreamWait) begin
      to_limit_q <= ((start_pos_q < fill_lo_o) ? fill_lo_o : ncb_o) - start_pos_q;
    end
    if (state_q == SuStreamWait && div_done) begin
      start_col_o[stream_q] <= 7'(div_quot) + 7'd2;
      start_x_o[stream_q] <= ElemBits'(div_rem);
      start_base_o[stream_q] <= start_pos_q - PosBits'(div_rem);
      start_left_o[stream_q] <= (zpos - PosBits'(div_rem) < to_limit_q) ?
          (ElemBits + 1)'(zpos - PosBits'(div_rem)) : (ElemBits + 1)'(to_limit_q);
      cursor_q <= cursor_next;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == SuIdle)
  else $error("abj_rr_setup: start while busy");
  limit_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SuStreamWait && div_done |-> $past(
      state_q
  ) == SuStreamWait)
  else $error("abj_rr_setup: stream start divide ended before its region end was registered");
  k0_settled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SuDivK0 && go_q |-> k0_num_q == k0_num)
  else $error("abj_rr_setup: k0 numerator not settled when its divide starts");
  qm_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SuDivE |-> qm_i inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8})
  else $error("abj_rr_setup: modulation order %0d", qm_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
