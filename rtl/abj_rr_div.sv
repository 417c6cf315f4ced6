// Restoring divider for the rate-recovery setup, one quotient bit per cycle.
module abj_rr_div #(
    parameter int unsigned NumBits = 24,
    parameter int unsigned DenBits = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic [NumBits-1:0] num_i,
    input  logic [DenBits-1:0] den_i,
    input  logic [        4:0] steps_i,  // quotient bits, num_i must be below den_i << steps_i
    output logic               done_o,
    output logic [NumBits-1:0] quot_o,
    output logic [NumBits-1:0] rem_o
);

  localparam int unsigned WideBits = NumBits + DenBits;

  typedef logic [WideBits-1:0] wide_t;

  logic                busy_q;
  logic                done_q;
  logic  [        4:0] count_q;
  wide_t               divisor_q;
  wide_t               rem_q;
  logic  [NumBits-1:0] quot_q;
  wide_t               trial;
  logic                fits;

  assign fits  = (rem_q >= divisor_q);
  assign trial = rem_q - divisor_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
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
      rem_q     <= WideBits'(num_i);
      divisor_q <= WideBits'(den_i) << (steps_i - 5'd1);
      quot_q    <= '0;
    end else if (busy_q) begin
      if (fits) rem_q <= trial;
      quot_q    <= {quot_q[NumBits-2:0], fits};
      divisor_q <= divisor_q >> 1;
    end
  end

  assign done_o = done_q;
  assign quot_o = quot_q;
  assign rem_o  = rem_q[NumBits-1:0];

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
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
