// Restoring divider for the rate-recovery setup, one quotient bit per cycle.
module abj_rr_div #(
    parameter int unsigned NumBits = 24,
    parameter int unsigned DenBits = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic               clear_i,  // drop a divide in progress
    input  logic [NumBits-1:0] num_i,
    input  logic [DenBits-1:0] den_i,
    input  logic [        4:0] steps_i,  // quotient bits, num_i must be below den_i << steps_i
    output logic               done_o,
    output logic [NumBits-1:0] quot_o,
    output logic [NumBits-1:0] rem_o
);

  typedef logic [DenBits-1:0] den_t;

  logic               busy_q;
  logic               done_q;
  logic [        4:0] count_q;
  den_t               den_q;
  den_t               rem_q;  // partial remainder, always below the divisor
  logic [NumBits-1:0] num_q;  // dividend bits still to bring down, next one on top
  logic [NumBits-1:0] quot_q;
  logic [  DenBits:0] partial;
  logic [DenBits+1:0] trial;
  logic               fits;

  // The partial remainder is below the divisor, so one bit brought down keeps the trial
  // subtraction at the divisor's width plus one.
  assign partial = {rem_q, num_q[NumBits-1]};
  assign trial   = {1'b0, partial} - {2'b00, den_q};
  assign fits    = !trial[DenBits+1];

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q  <= (steps_i != '0);
        done_q  <= (steps_i == '0);
        count_q <= steps_i;
      end else if (busy_q) begin
        count_q <= count_q - 5'd1;
        if (count_q == 5'd1) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      den_q  <= den_i;
      rem_q  <= den_t'(num_i >> steps_i);
      num_q  <= num_i << (5'(NumBits) - steps_i);
      quot_q <= '0;
    end else if (busy_q) begin
      rem_q  <= fits ? trial[DenBits-1:0] : partial[DenBits-1:0];
      num_q  <= num_q << 1;
      quot_q <= {quot_q[NumBits-2:0], fits};
    end
  end

  assign done_o = done_q;
  assign quot_o = quot_q;
  assign rem_o  = NumBits'(rem_q);

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  no_restart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> !start_i)
  else $error("abj_rr_div: start while busy");
  no_zero_divisor_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> den_i != '0)
  else $error("abj_rr_div: division by zero");
  quotient_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (32'(num_i) >> steps_i) < 32'(den_i))
  else $error("abj_rr_div: %0d / %0d needs more than %0d quotient bits", num_i, den_i, steps_i);
  remainder_below_divisor_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> rem_q < den_q)
  else $error("abj_rr_div: partial remainder %0d not below the divisor %0d", rem_q, den_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
