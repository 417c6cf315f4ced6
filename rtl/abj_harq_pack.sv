// Packs one block column of combined soft values into write beats of the HARQ write buffer.
module abj_harq_pack
  import abj_harq_pkg::*;
#(
    parameter type dma_req_t = abj_pkg::dma_req_t,
    parameter type dma_wr_t  = abj_pkg::dma_wr_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,  // new block, no tail bits carried
    input logic stop_i,  // take no further column
    input abj_pkg::job_id_t job_i,

    // COMBINED VALUES
    input  logic                     new_valid_i,
    output logic                     new_ready_o,
    // The landing rows and the read range of the column are not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input  harq_col_t                new_col_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [SoftBits-1:0] new_i      [Elements],

    // WRITES
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output dma_req_t req_o,
    output logic     req_last_o,   // the request holds the last column of the block
    output logic     wr_valid_o,
    input  logic     wr_ready_i,
    output dma_wr_t  wr_o,
    output logic     sent_last_o,  // last beat of the block's last column accepted
    output logic     idle_o
);

  localparam int unsigned BeatBits = abj_pkg::AxiDataBits;
  localparam int unsigned BufBits = ColBeats * BeatBits;
  localparam int unsigned ValueBits = Elements * SoftBits;
  localparam int unsigned BeatCountBits = $clog2(ColBeats + 1);

  // BIT STRING
  // The string starts at the byte that holds element 0. Its low bits are the tail of the
  // previous column, which that column's request left out because a byte strobe cannot split
  // a byte. Filler elements and elements at or past Ncb are written as 0.
  logic [SoftBits-1:0] value[Elements];
  logic [ValueBits-1:0] values;
  logic [BufBits-1:0] string_bits;
  logic [5:0] carry_q;
  logic [5:0] carry_next;
  logic [SoftBits-1:0] last_value;
  logic [2:0] tail_bits;
  logic [ElemBits-1:0] last_index;
  logic [2**ElemBits-1:0][SoftBits-1:0] padded;  // the index is below Z, the rest reads 0

  assign padded = (2 ** ElemBits * SoftBits)'(values);

  always_comb begin
    for (int unsigned x = 0; x < Elements; x++) begin
      if ((ElemBits + 1)'(x) >= new_col_i.count || (ElemBits + 1)'(x) >= new_col_i.fill) begin
        value[x] = '0;
      end else begin
        value[x] = new_i[x];
      end
      values[SoftBits*x+:SoftBits] = value[x];
    end
  end

  always_comb begin
    case (new_col_i.offset)
      3'd2:    string_bits = BufBits'({values, carry_q[1:0]});
      3'd4:    string_bits = BufBits'({values, carry_q[3:0]});
      3'd6:    string_bits = BufBits'({values, carry_q[5:0]});
      default: string_bits = BufBits'(values);
    endcase
  end

  // The bits past the last whole byte all belong to the last element.
  assign last_index = ElemBits'(new_col_i.count - 1'b1);
  assign last_value = padded[last_index];
  assign tail_bits  = 3'(new_col_i.offset + 3'(SoftBits * new_col_i.count));

  always_comb begin
    case (tail_bits)
      3'd2:    carry_next = {4'b0, last_value[5:4]};
      3'd4:    carry_next = {2'b0, last_value[5:2]};
      3'd6:    carry_next = last_value;
      default: carry_next = '0;
    endcase
  end

  // REQUEST AND BEATS
  logic                         busy_q;  // a column is loaded
  logic                         req_sent_q;
  logic                         last_col_q;
  logic     [BeatCountBits-1:0] beats_left_q;
  logic     [      BufBits-1:0] buf_q;
  dma_req_t                     req_q;
  logic                         load;
  logic                         beat_fire;
  logic                         final_beat;

  assign beat_fire   = wr_valid_o && wr_ready_i;
  assign final_beat  = beat_fire && beats_left_q == BeatCountBits'(1);
  assign new_ready_o = !stop_i && (!busy_q || final_beat);
  assign load        = new_valid_i && new_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      req_sent_q   <= 1'b0;
      beats_left_q <= '0;
      carry_q      <= '0;
      last_col_q   <= 1'b0;
    end else begin
      if (load) begin
        busy_q       <= 1'b1;
        req_sent_q   <= 1'b0;
        beats_left_q <= BeatCountBits'((32'(new_col_i.wr_len) + 31) >> 5);
        carry_q      <= carry_next;
        last_col_q   <= new_col_i.last;
      end else if (final_beat) begin
        busy_q <= 1'b0;
      end
      if (req_valid_o && req_ready_i) req_sent_q <= 1'b1;
      if (beat_fire && !final_beat) beats_left_q <= beats_left_q - 1'b1;
      if (clear_i) carry_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      buf_q <= string_bits;
      req_q <= '{
          addr: new_col_i.wr_addr,
          len: abj_pkg::DmaLenWidth'(new_col_i.wr_len),
          job: job_i
      };
    end else if (beat_fire) begin
      buf_q <= buf_q >> BeatBits;
    end
  end

  assign req_valid_o = busy_q && !req_sent_q;
  assign req_o       = req_q;
  assign req_last_o  = last_col_q;
  assign wr_valid_o  = busy_q && req_sent_q;
  assign wr_o        = '{data: buf_q[BeatBits-1:0], last: beats_left_q == BeatCountBits'(1)};
  assign sent_last_o = final_beat && last_col_q;
  assign idle_o      = !busy_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("abj_harq_pack: request changed before it was accepted");
  beat_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("abj_harq_pack: write beat changed before it was accepted");
  length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> new_col_i.wr_len != '0 && 32'(new_col_i.wr_len) <= ColBeats * 32)
  else $error("abj_harq_pack: column write of %0d bytes", new_col_i.wr_len);
  clear_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !busy_q)
  else $error("abj_harq_pack: block cleared with a column in flight");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
