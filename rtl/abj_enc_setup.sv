// Per-job arithmetic of the LDPC encoder, with one shift-add multiplier and one serial divider.
module abj_enc_setup
  import abj_pkg::*;
  import abj_enc_pkg::*;
#(
    parameter int unsigned PayloadBits = 22,  // A below 255 x 8,448
    parameter int unsigned OutBytes    = 30   // ceil(G / 8) below 2^29
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // JOB FIELDS (held from start to done)
    input logic             start_i,
    input logic             bg2_i,
    input logic [      1:0] rv_i,
    input logic [      3:0] qm_i,
    input logic             crc16_i,
    input logic [      8:0] z_i,
    input logic [     13:0] kprime_i,
    input logic [     15:0] ncb_i,      // descriptor field, 0 for N
    input logic [      7:0] num_cb_i,
    input logic [EBits-1:0] e0_i,
    input logic [EBits-1:0] e1_i,
    input logic [      7:0] e_switch_i,

    // RESULTS (with done_o and after it)
    output logic                   done_o,
    output pos_t                   ncb_o,
    output pos_t                   k0_o,
    output logic [      EBits-1:0] e0_per_qm_o,
    output logic [      EBits-1:0] e1_per_qm_o,
    output logic [    ColBits-1:0] last_col0_o,
    output logic [    ColBits-1:0] last_col1_o,
    output logic [PayloadBits-1:0] payload_bits_o,  // A
    output logic [   OutBytes-1:0] out_bytes_o      // ceil(G / 8)
);

  typedef enum logic [4:0] {
    StIdle,
    StSizes,
    StK0Mul,
    StK0Div,
    StK0Scale,
    StE0Div,
    StE1Div,
    StColSpan,
    StColEnd,
    StColDiv,
    StPayload,
    StCw0,
    StCw1,
    StDone
  } state_e;

  localparam int unsigned MulBits = 32;
  localparam int unsigned DivNum = EBits;
  localparam int unsigned DivDen = 16;

  state_e       state_q;
  logic         col_second_q;  // the E1 pass of the column steps

  // SIZES
  pos_t         n_q;  // N
  pos_t         fill_start_q;
  pos_t         fill_end_q;
  logic   [5:0] k0_coef;

  always_comb begin
    unique case ({
      bg2_i, rv_i
    })
      3'b001:  k0_coef = 6'd17;
      3'b010:  k0_coef = 6'd33;
      3'b011:  k0_coef = 6'd56;
      3'b101:  k0_coef = 6'd13;
      3'b110:  k0_coef = 6'd25;
      3'b111:  k0_coef = 6'd43;
      default: k0_coef = 6'd0;
    endcase
  end

  // SHIFT-ADD MULTIPLIER
  // The multiplicand doubles and the multiplier halves each cycle, so a product of an 8-bit
  // multiplier takes at most eight cycles and ends early on a small one.
  logic [MulBits-1:0] mul_a_q;
  logic [        7:0] mul_b_q;
  logic [MulBits-1:0] acc_q;
  logic               mul_busy;

  assign mul_busy = mul_b_q != '0;

  // DIVIDER
  logic              div_start;
  logic [DivNum-1:0] div_num;
  logic [DivDen-1:0] div_den;
  logic [       4:0] div_steps;
  logic              div_done;
  logic [DivNum-1:0] div_quot;
  // The remainders are not needed.
  // verilator lint_off UNUSEDSIGNAL
  logic [DivNum-1:0] div_rem;
  // verilator lint_on UNUSEDSIGNAL
  logic              div_sent_q;

  abj_rr_div #(
      .NumBits(DivNum),
      .DenBits(DivDen)
  ) u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(div_start),
      .clear_i(1'b0),
      .num_i  (div_num),
      .den_i  (div_den),
      .steps_i(div_steps),
      .done_o (div_done),
      .quot_o (div_quot),
      .rem_o  (div_rem)
  );

  // LAST COLUMN
  // With E above the non-filler positions from k0 to Ncb the selection wraps and reads the
  // whole buffer. Otherwise it ends at p_end, past the filler when it crosses it.
  logic [ EBits-1:0] col_e;
  pos_t              span_q;
  pos_t              overlap_q;
  logic              below_fill_q;
  pos_t              avail;
  logic              wrap;
  pos_t              base;
  pos_t              p_end;
  logic [DivDen-1:0] col_num_q;
  logic              col_zero_q;

  assign col_e = col_second_q ? e1_i : e0_i;
  assign avail = span_q - overlap_q;
  assign wrap  = col_e > EBits'(avail);
  assign base  = k0_o + pos_t'(col_e);

  always_comb begin
    if (below_fill_q) begin
      p_end = (base > fill_start_q) ? base + (fill_end_q - fill_start_q) : base;
    end else begin
      p_end = ((k0_o > fill_end_q) ? k0_o : fill_end_q) + pos_t'(col_e);
    end
  end

  // DIVIDER OPERANDS
  always_comb begin
    div_start = 1'b0;
    div_num   = '0;
    div_den   = DivDen'(z_i);
    div_steps = 5'd7;
    unique case (state_q)
      StK0Div: begin
        div_start = !div_sent_q;
        div_num   = DivNum'(acc_q);
        div_den   = DivDen'(n_q);
        div_steps = 5'd6;
      end
      StE0Div, StE1Div: begin
        div_start = !div_sent_q;
        div_num   = (state_q == StE0Div) ? e0_i : e1_i;
        div_den   = DivDen'(qm_i);
        div_steps = 5'(DivNum);
      end
      StColDiv: begin
        div_start = !div_sent_q && !col_zero_q;
        div_num   = DivNum'(col_num_q);
      end
      default: ;
    endcase
  end

  // SEQUENCE
  logic [7:0] cw1_blocks;

  assign cw1_blocks = num_cb_i - e_switch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      col_second_q <= 1'b0;
      div_sent_q   <= 1'b0;
      mul_b_q      <= '0;
      done_o       <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (div_start) div_sent_q <= 1'b1;
      if (div_done) div_sent_q <= 1'b0;
      if (mul_busy) mul_b_q <= mul_b_q >> 1;
      unique case (state_q)
        StIdle: begin
          if (start_i) state_q <= StSizes;
        end

        StSizes: begin
          mul_b_q <= 8'(k0_coef);
          state_q <= StK0Mul;
        end

        StK0Mul: begin
          if (!mul_busy) state_q <= StK0Div;
        end

        StK0Div: begin
          if (div_done) begin
            mul_b_q <= 8'(div_quot);
            state_q <= StK0Scale;
          end
        end

        StK0Scale: begin
          if (!mul_busy) state_q <= StE0Div;
        end

        StE0Div: begin
          if (div_done) state_q <= StE1Div;
        end

        StE1Div: begin
          if (div_done) begin
            col_second_q <= 1'b0;
            state_q      <= StColSpan;
          end
        end

        StColSpan: state_q <= StColEnd;

        StColEnd: state_q <= StColDiv;

        StColDiv: begin
          if (col_zero_q || div_done) begin
            col_second_q <= 1'b1;
            if (col_second_q) begin
              mul_b_q <= num_cb_i;
              state_q <= StPayload;
            end else begin
              state_q <= StColSpan;
            end
          end
        end

        StPayload: begin
          if (!mul_busy) begin
            mul_b_q <= e_switch_i;
            state_q <= StCw0;
          end
        end

        StCw0: begin
          if (!mul_busy) begin
            mul_b_q <= cw1_blocks;
            state_q <= StCw1;
          end
        end

        StCw1: begin
          if (!mul_busy) state_q <= StDone;
        end

        default: begin
          done_o  <= 1'b1;
          state_q <= StIdle;
        end
      endcase
    end
  end

  // DATAPATH
  logic [MulBits-1:0] mul_sum;
  logic [       13:0] kr;
  logic [  MulBits:0] g_round;

  assign mul_sum = acc_q + (mul_b_q[0] ? mul_a_q : '0);
  assign kr      = (num_cb_i > 8'd1) ? kprime_i - 14'd24 : kprime_i;
  assign g_round = {1'b0, acc_q} + (MulBits + 1)'(7);

  always_ff @(posedge clk_i) begin
    if (mul_busy) begin
      acc_q   <= mul_sum;
      mul_a_q <= mul_a_q << 1;
    end

    unique case (state_q)
      StIdle: begin
        // N is 66Z or 50Z, and the filler ends at K - 2Z, which is 20Z or 8Z.
        if (bg2_i) begin
          n_q        <= pos_t'({z_i, 5'd0}) + pos_t'({z_i, 4'd0}) + pos_t'({z_i, 1'b0});
          fill_end_q <= pos_t'({z_i, 3'd0});
        end else begin
          n_q        <= pos_t'({z_i, 6'd0}) + pos_t'({z_i, 1'b0});
          fill_end_q <= pos_t'({z_i, 4'd0}) + pos_t'({z_i, 2'd0});
        end
        fill_start_q <= pos_t'(kprime_i) - pos_t'({z_i, 1'b0});
      end

      StSizes: begin
        ncb_o   <= (ncb_i == '0) ? n_q : pos_t'(ncb_i);
        mul_a_q <= MulBits'((ncb_i == '0) ? n_q : pos_t'(ncb_i));
        acc_q   <= '0;
      end

      StK0Div: begin
        if (div_done) begin
          mul_a_q <= MulBits'(z_i);
          acc_q   <= '0;
        end
      end

      StK0Scale: begin
        if (!mul_busy) k0_o <= pos_t'(acc_q);
      end

      StE0Div: begin
        if (div_done) e0_per_qm_o <= div_quot;
      end

      StE1Div: begin
        if (div_done) e1_per_qm_o <= div_quot;
      end

      StColSpan: begin
        span_q       <= ncb_o - k0_o;
        below_fill_q <= k0_o < fill_start_q;
        if (k0_o < fill_start_q) begin
          overlap_q <= fill_end_q - fill_start_q;
        end else if (k0_o < fill_end_q) begin
          overlap_q <= fill_end_q - k0_o;
        end else begin
          overlap_q <= '0;
        end
      end

      StColEnd: begin
        col_zero_q <= col_e == '0;
        col_num_q  <= DivDen'(wrap ? ncb_o - pos_t'(1) : p_end - pos_t'(1));
      end

      StColDiv: begin
        if (col_zero_q || div_done) begin
          if (col_second_q) begin
            last_col1_o <= col_zero_q ? '0 : ColBits'(div_quot) + ColBits'(2);
            mul_a_q     <= MulBits'(kr);
            acc_q       <= '0;
          end else begin
            last_col0_o <= col_zero_q ? '0 : ColBits'(div_quot) + ColBits'(2);
          end
        end
      end

      StPayload: begin
        if (!mul_busy) begin
          payload_bits_o <= PayloadBits'(acc_q) - (crc16_i ? PayloadBits'(16) : PayloadBits'(24));
          mul_a_q        <= MulBits'(e0_i);
          acc_q          <= '0;
        end
      end

      StCw0: begin
        if (!mul_busy) mul_a_q <= MulBits'(e1_i);
      end

      StCw1: begin
        if (!mul_busy) out_bytes_o <= OutBytes'(g_round >> 3);
      end

      default: ;
    endcase
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle)
  else $error("abj_enc_setup: start while busy");

  k0_in_buffer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StColSpan |-> k0_o < ncb_o)
  else $error("abj_enc_setup: k0 %0d not below Ncb %0d", k0_o, ncb_o);

  filler_in_buffer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StColSpan |-> fill_start_q <= fill_end_q && fill_end_q <= ncb_o)
  else $error("abj_enc_setup: filler %0d to %0d outside Ncb %0d", fill_start_q, fill_end_q, ncb_o);

  end_in_buffer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StColEnd && !wrap && col_e != '0 |-> p_end <= ncb_o)
  else $error("abj_enc_setup: selection end %0d past Ncb %0d", p_end, ncb_o);

  multiplier_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q inside {StK0Div, StE0Div, StE1Div, StColSpan, StColEnd, StColDiv}
                   |-> !mul_busy)
  else $error("abj_enc_setup: multiplier busy outside its steps");
`endif

endmodule
