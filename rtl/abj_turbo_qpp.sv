// Recursive QPP addresses of the turbo fetch and write schedules, as memory row and lane control.
module abj_turbo_qpp
  import abj_turbo_il_pkg::*;
#(
    localparam int unsigned KBits = abj_pkg::TurboKBits,
    localparam int unsigned StepBits = abj_pkg::TurboStepBits,
    localparam int unsigned CoefBits = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // JOB SETUP
    input  logic                start_i,
    input  logic [   KBits-1:0] k_i,
    input  logic [StepBits-1:0] m_i,            // K/8
    input  logic [CoefBits-1:0] f1_i,
    input  logic [CoefBits-1:0] f2_i,
    input  logic                interleaved_i,  // decoder 2
    output logic                ready_o,

    // FETCH SIDE (windows in order, each from its highest step down)
    input  logic                      fetch_valid_i,
    input  logic       [StepBits-1:0] fetch_step_i,
    input  logic                      fetch_first_i,
    output logic                      rd_valid_o,
    output logic       [StepBits-1:0] rd_row_o,
    output lane_ctrl_t                rd_ctrl_o,

    // WRITE SIDE (steps in forward order)
    input  logic                      wr_valid_i,
    input  logic       [StepBits-1:0] wr_step_i,
    output logic                      wr_valid_o,
    output logic       [StepBits-1:0] wr_row_o,
    output lane_ctrl_t                wr_ctrl_o
);

  localparam int unsigned Window = abj_pkg::TurboWindow;
  localparam int unsigned WindowBits = $clog2(Window);
  localparam int unsigned MinSteps = 5;  // K = 40

  typedef logic [StepBits-1:0] step_t;
  typedef logic [KBits-1:0] value_t;

  // Positions are mixed radix (pi = lane * M + row, row below M), so K = 8M needs no divide.
  typedef struct packed {
    lane_t lane;
    step_t row;
  } pos_t;

  typedef enum logic [2:0] {
    Idle,
    Convert,
    Prime,
    Walk,
    Ready
  } state_e;

  // MIXED-RADIX ARITHMETIC MODULO K
  function automatic pos_t pos_add(pos_t x, pos_t y, step_t m);
    logic [StepBits:0] sum;
    logic [StepBits:0] wrap;
    logic              carry;
    pos_t              result;
    sum         = {1'b0, x.row} + {1'b0, y.row};
    wrap        = sum - {1'b0, m};
    carry       = !wrap[StepBits];
    result.row  = carry ? wrap[StepBits-1:0] : sum[StepBits-1:0];
    result.lane = x.lane + y.lane + lane_t'(carry);
    return result;
  endfunction

  function automatic pos_t pos_sub(pos_t x, pos_t y, step_t m);
    logic  [StepBits:0] diff;
    step_t              wrap;
    logic               borrow;
    pos_t               result;
    diff        = {1'b0, x.row} - {1'b0, y.row};
    wrap        = diff[StepBits-1:0] + m;
    borrow      = diff[StepBits];
    result.row  = borrow ? wrap : diff[StepBits-1:0];
    result.lane = x.lane - y.lane - lane_t'(borrow);
    return result;
  endfunction

  // JOB PARAMETERS
  state_e                state_q;
  step_t                 m_q;
  step_t                 last_q;  // M - 1
  step_t                 first_high_q;  // highest step of window 0
  logic   [CoefBits-1:0] f1_q;
  logic   [CoefBits-1:0] f2_q;
  logic                  interleaved_q;
  logic                  cached_q;  // decoder-2 start values belong to m_q, f1_q, f2_q
  logic                  same_job;
  step_t                 start_high;
  lane_t                 lane_step;  // 2*f2 mod 8

  assign same_job   = cached_q && m_i == m_q && f1_i == f1_q && f2_i == f2_q;
  assign start_high = (m_i > step_t'(Window)) ? step_t'(Window - 1) : m_i - 1'b1;
  assign lane_step  = {f2_q[1:0], 1'b0};

  function automatic step_t next_high(step_t high, step_t last);
    logic [StepBits:0] sum;
    sum = {1'b0, high} + (StepBits + 1)'(Window);
    return (sum > {1'b0, last}) ? last : sum[StepBits-1:0];
  endfunction

  // SETUP CONSTANTS
  // f1 and f2 go to mixed radix by three restoring subtracts of 4M, 2M and M.
  logic   [1:0] convert_bit_q;
  value_t       f1_rest_q;
  value_t       f2_rest_q;
  lane_t        f1_lane_q;
  lane_t        f2_lane_q;
  value_t       convert_limit;
  pos_t         f1_pos;
  pos_t         f2_pos;
  pos_t         step_q;  // 2*f2 mod K
  pos_t         first_gap_q;  // pi(1) - pi(0)
  lane_t        b_q;  // f2*M mod 8
  lane_t        b_sum;

  assign convert_limit = value_t'(m_q) << convert_bit_q;
  assign f1_pos = '{lane: f1_lane_q, row: f1_rest_q[StepBits-1:0]};
  assign f2_pos = '{lane: f2_lane_q, row: f2_rest_q[StepBits-1:0]};
  // f2 is even, so bit 2 of M adds nothing.
  assign b_sum = (m_q[0] ? f2_q[2:0] : 3'd0) + (m_q[1] ? {f2_q[1:0], 1'b0} : 3'd0);

  // WALKER
  // The walker runs forward one step per cycle to the highest step of the next window, so
  // it reaches it after at most 32 cycles, when the current window has been fetched.
  pos_t  walk_pi_q;
  pos_t  walk_gap_q;  // pi(t+1) - pi(t)
  pos_t  walk_back_q;  // pi(t) - pi(t-1)
  lane_t walk_a_q;
  step_t walk_t_q;
  step_t walk_target_q;

  // PASS START VALUES
  pos_t  init_pi_q;
  pos_t  init_gap_q;
  pos_t  init_back_q;
  lane_t init_a_q;

  // FETCH POINTER
  pos_t  cur_pi_q;
  pos_t  cur_back_q;
  lane_t cur_a_q;
  step_t cur_t_q;
  step_t cur_high_q;

  logic  fetch;
  logic  window_end;
  logic  pass_end;
  logic  boundary;
  logic  setup_done;
  logic  rewind;
  logic  walking;
  step_t high_after;
  step_t target_now;

  assign fetch = fetch_valid_i && state_q == Ready;
  assign window_end = fetch && cur_t_q[WindowBits-1:0] == '0;
  assign pass_end = window_end && cur_high_q == last_q;
  assign boundary = window_end && !pass_end;
  assign setup_done = state_q == Walk && walk_t_q == walk_target_q;
  assign rewind = pass_end || (start_i && interleaved_i && same_job);
  assign high_after = next_high(cur_high_q, last_q);
  assign target_now = (boundary || setup_done) ? next_high(walk_target_q, last_q) : walk_target_q;
  assign walking = interleaved_q && (state_q == Walk || state_q == Ready) && walk_t_q != target_now;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= Idle;
      m_q           <= '0;
      last_q        <= '0;
      first_high_q  <= '0;
      f1_q          <= '0;
      f2_q          <= '0;
      interleaved_q <= 1'b0;
      cached_q      <= 1'b0;
      convert_bit_q <= '0;
      cur_t_q       <= '0;
      cur_high_q    <= '0;
      walk_t_q      <= '0;
      walk_target_q <= '0;
    end else begin
      if (start_i) begin
        m_q           <= m_i;
        last_q        <= m_i - 1'b1;
        first_high_q  <= start_high;
        f1_q          <= f1_i;
        f2_q          <= f2_i;
        interleaved_q <= interleaved_i;
        cached_q      <= same_job;
        convert_bit_q <= 2'd2;
        cur_t_q       <= start_high;
        cur_high_q    <= start_high;
        state_q       <= (interleaved_i && !same_job) ? Convert : Ready;
      end else begin
        unique case (state_q)
          Convert: begin
            convert_bit_q <= convert_bit_q - 1'b1;
            if (convert_bit_q == '0) begin
              state_q <= Prime;
            end
          end
          Prime: begin
            walk_t_q      <= '0;
            walk_target_q <= first_high_q;
            state_q       <= Walk;
          end
          Walk: begin
            if (setup_done) begin
              cached_q <= 1'b1;
              state_q  <= Ready;
            end
          end
          default: ;
        endcase

        if (pass_end) begin
          cur_t_q    <= first_high_q;
          cur_high_q <= first_high_q;
        end else if (boundary) begin
          cur_t_q    <= high_after;
          cur_high_q <= high_after;
        end else if (fetch) begin
          cur_t_q <= cur_t_q - 1'b1;
        end
      end

      if (rewind) begin
        walk_t_q      <= first_high_q;
        walk_target_q <= next_high(first_high_q, last_q);
      end else if (state_q != Prime) begin
        if (walking) begin
          walk_t_q <= walk_t_q + 1'b1;
        end
        walk_target_q <= target_now;
      end
    end
  end

  assign ready_o = state_q == Ready;

  // SETUP DATAPATH
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      f1_rest_q <= value_t'(f1_i);
      f2_rest_q <= value_t'(f2_i);
      f1_lane_q <= '0;
      f2_lane_q <= '0;
    end else if (state_q == Convert) begin
      if (f1_rest_q >= convert_limit) begin
        f1_rest_q                <= f1_rest_q - convert_limit;
        f1_lane_q[convert_bit_q] <= 1'b1;
      end
      if (f2_rest_q >= convert_limit) begin
        f2_rest_q                <= f2_rest_q - convert_limit;
        f2_lane_q[convert_bit_q] <= 1'b1;
      end
    end

    if (state_q == Prime) begin
      step_q      <= pos_add(f2_pos, f2_pos, m_q);
      first_gap_q <= pos_add(f1_pos, f2_pos, m_q);
      b_q         <= b_sum;
    end

    if (setup_done) begin
      init_pi_q   <= walk_pi_q;
      init_gap_q  <= walk_gap_q;
      init_back_q <= walk_back_q;
      init_a_q    <= walk_a_q;
    end
  end

  // WALKER DATAPATH
  always_ff @(posedge clk_i) begin
    if (state_q == Prime) begin
      walk_pi_q  <= '0;
      walk_gap_q <= pos_add(f1_pos, f2_pos, m_q);
      walk_a_q   <= f1_q[2:0];
    end else if (rewind) begin
      walk_pi_q   <= init_pi_q;
      walk_gap_q  <= init_gap_q;
      walk_back_q <= init_back_q;
      walk_a_q    <= init_a_q;
    end else if (walking) begin
      walk_pi_q   <= pos_add(walk_pi_q, walk_gap_q, m_q);
      walk_gap_q  <= pos_add(walk_gap_q, step_q, m_q);
      walk_back_q <= walk_gap_q;
      walk_a_q    <= walk_a_q + lane_step;
    end
  end

  // FETCH DATAPATH
  // pi(t-1) = pi(t) - back(t) and back(t-1) = back(t) - 2*f2, all modulo K.
  always_ff @(posedge clk_i) begin
    if (rewind) begin
      cur_pi_q   <= init_pi_q;
      cur_back_q <= init_back_q;
      cur_a_q    <= init_a_q;
    end else if (boundary || setup_done) begin
      cur_pi_q   <= walk_pi_q;
      cur_back_q <= walk_back_q;
      cur_a_q    <= walk_a_q;
    end else if (fetch) begin
      cur_pi_q   <= pos_sub(cur_pi_q, cur_back_q, m_q);
      cur_back_q <= pos_sub(cur_back_q, step_q, m_q);
      cur_a_q    <= cur_a_q - lane_step;
    end
  end

  // WRITE POINTER
  // Writes come in forward order over the whole pass, so a forward recursion from step 0
  // follows them without a buffer.
  pos_t  wr_pi_q;
  pos_t  wr_gap_q;
  lane_t wr_a_q;
  step_t wr_t_q;
  logic  write;
  logic  write_restart;

  assign write = wr_valid_i && state_q == Ready;
  assign write_restart = state_q == Prime || (start_i && interleaved_i && same_job)
                       || (write && wr_t_q == last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_t_q <= '0;
    end else if (write_restart) begin
      wr_t_q <= '0;
    end else if (write) begin
      wr_t_q <= wr_t_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == Prime) begin
      wr_pi_q  <= '0;
      wr_gap_q <= pos_add(f1_pos, f2_pos, m_q);
      wr_a_q   <= f1_q[2:0];
    end else if (write_restart) begin
      wr_pi_q  <= '0;
      wr_gap_q <= first_gap_q;
      wr_a_q   <= f1_q[2:0];
    end else if (write) begin
      wr_pi_q  <= pos_add(wr_pi_q, wr_gap_q, m_q);
      wr_gap_q <= pos_add(wr_gap_q, step_q, m_q);
      wr_a_q   <= wr_a_q + lane_step;
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_o <= 1'b0;
      wr_valid_o <= 1'b0;
    end else begin
      rd_valid_o <= fetch;
      wr_valid_o <= write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      rd_row_o  <= interleaved_q ? cur_pi_q.row : fetch_step_i;
      rd_ctrl_o <= interleaved_q ? '{q0: cur_pi_q.lane, a: cur_a_q, b: b_q} : LaneIdentity;
    end
    if (write) begin
      wr_row_o  <= interleaved_q ? wr_pi_q.row : wr_step_i;
      wr_ctrl_o <= interleaved_q ? '{q0: wr_pi_q.lane, a: wr_a_q, b: b_q} : LaneIdentity;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  // The control state must hold its reset values from the second clock edge of a reset on.
  // The flag starts at 0 in simulation, so that the first edge, which applies the reset, is
  // not checked.
  // verilator lint_off PROCASSINIT
  bit reset_edge_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk_i) reset_edge_seen <= !rst_ni;

  reset_state_a :
  assert property (@(posedge clk_i) !rst_ni && reset_edge_seen |->
    state_q == Idle && wr_t_q == '0 && cur_t_q == '0 && walk_t_q == '0 && !cached_q
    && !rd_valid_o && !wr_valid_o)
  else $error("abj_turbo_qpp: control state not at its reset value during reset");

  start_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> k_i == {m_i, 3'b000} && m_i >= step_t'(MinSteps))
  else $error("abj_turbo_qpp: K = %0d with M = %0d", k_i, m_i);

  start_coefficients_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> f1_i[0] && !f2_i[0] && KBits'(f1_i) < k_i && KBits'(f2_i) < k_i)
  else $error("abj_turbo_qpp: f1 = %0d, f2 = %0d for K = %0d", f1_i, f2_i, k_i);

  fetch_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid_i |-> ready_o && !start_i)
  else $error("abj_turbo_qpp: fetch before setup ended");

  write_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> ready_o && !start_i)
  else $error("abj_turbo_qpp: write before setup ended");

  fetch_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch |-> fetch_step_i == cur_t_q && fetch_first_i == (cur_t_q == cur_high_q))
  else
    $error(
        "abj_turbo_qpp: fetch of step %0d (first %0b), expected %0d",
        fetch_step_i,
        fetch_first_i,
        cur_t_q
    );

  write_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write && interleaved_q |-> wr_step_i == wr_t_q)
  else $error("abj_turbo_qpp: write of step %0d, expected %0d", wr_step_i, wr_t_q);

  write_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> wr_step_i <= last_q)
  else $error("abj_turbo_qpp: write of step %0d with M = %0d", wr_step_i, m_q);

  walker_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    boundary && interleaved_q |-> walk_t_q == high_after)
  else $error("abj_turbo_qpp: walker at step %0d when window %0d starts", walk_t_q, high_after);

  walker_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    interleaved_q && state_q == Ready |-> walk_t_q <= walk_target_q && walk_target_q <= last_q)
  else $error("abj_turbo_qpp: walker at step %0d past its target %0d", walk_t_q, walk_target_q);

  rows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_valid_o |-> rd_row_o <= last_q) and (wr_valid_o |-> wr_row_o <= last_q))
  else $error("abj_turbo_qpp: row beyond M - 1");

  read_lanes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> lanes_unique(rd_ctrl_o))
  else $error("abj_turbo_qpp: two SISOs read one bank, control %h", rd_ctrl_o);

  write_lanes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> lanes_unique(wr_ctrl_o))
  else $error("abj_turbo_qpp: two SISOs write one bank, control %h", wr_ctrl_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
