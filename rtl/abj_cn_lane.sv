// One lane of the offset min-sum check-node array.
module abj_cn_lane #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    localparam int unsigned PostBits = Cfg.PostWidth,
    localparam int unsigned MagBits = Cfg.MsgWidth - 1,
    localparam int unsigned EdgeBits = 5,
    localparam int unsigned OffsetBits = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,   // assertions only
    input logic [OffsetBits-1:0] offset_i,

    // input register
    input logic                            in_load_i,
    input logic                            in_first_i,
    input logic             [PostBits-1:0] in_post_i,
    input logic                            in_sign_i,
    input abj_pkg::cn_rec_t                in_rec_i,

    // Q stage
    input  logic                q_load_i,
    input  logic                q_deg1_i,
    input  logic [EdgeBits-1:0] q_edge_i,
    output logic [PostBits-1:0] q_o,
    output logic                hard_o,    // read-time hard decision

    // minima
    input  logic                            min_load_i,
    input  logic                            min_first_i,
    input  logic             [EdgeBits-1:0] min_edge_i,
    output abj_pkg::cn_rec_t                rec_o,
    output logic                            parity_o,

    // record queue
    input logic head_load_i,
    input logic head_from_tail_i,
    input logic tail_load_i,

    // write stage
    input  logic                wr_load_i,
    input  logic [PostBits-1:0] wr_q_i,
    input  logic                wr_hard_i,
    input  logic [EdgeBits-1:0] wr_edge_i,
    output logic                wr_flip_o,  // new posterior sign differs from the read-time one
    output logic [PostBits-1:0] wr_post_o,
    output logic                wr_sign_o
);

  localparam int signed PostMax = 2 ** (PostBits - 1) - 1;
  localparam int unsigned MagMax = 2 ** MagBits - 1;
  localparam int unsigned SumBits = PostBits + 1;

  typedef struct packed {
    logic [MagBits-1:0]  mag1;
    logic [MagBits-1:0]  mag2;
    logic [EdgeBits-1:0] idx;
    logic                sign;
  } msg_t;

  // The data path uses selects rather than if, so an unknown operand stays unknown in simulation.
  function automatic logic [PostBits-1:0] sat_post(logic signed [SumBits-1:0] sum);
    return (sum > SumBits'(PostMax)) ? PostBits'(PostMax) :
        (sum < -SumBits'(PostMax)) ? PostBits'(-PostMax) : sum[PostBits-1:0];
  endfunction

  function automatic logic [MagBits-1:0] less_offset(logic [MagBits-1:0] mag,
                                                     logic [OffsetBits-1:0] offset);
    return (mag > MagBits'(offset)) ? mag - MagBits'(offset) : '0;
  endfunction

  function automatic logic signed [SumBits-1:0] signed_mag(logic [MagBits-1:0] mag, logic neg);
    logic signed [SumBits-1:0] wide;
    wide = SumBits'(mag);
    return neg ? -wide : wide;
  endfunction

  // INPUT REGISTER
  logic             [PostBits-1:0] post_q;
  logic                            sign_q;
  abj_pkg::cn_rec_t                old_rec_q;

  always_ff @(posedge clk_i) begin
    if (in_load_i) begin
      post_q <= in_post_i;
      sign_q <= in_sign_i;
    end
    if (in_load_i && in_first_i) begin
      old_rec_q <= in_rec_i;
    end
  end

  // Q STAGE
  // One adder serves both edge kinds. It forms P - R_old for a core column and LLR + R_old
  // for a degree-1 column, whose R_old sign is the record's sign product times sign(LLR).
  logic        [ MagBits-1:0] old_min;
  logic        [ MagBits-1:0] old_mag;
  logic                       old_neg;
  logic signed [ SumBits-1:0] q_sum;
  logic        [PostBits-1:0] q_next;
  logic                       hard_next;

  assign old_min = (q_edge_i == old_rec_q.idx) ? old_rec_q.min2 : old_rec_q.min1;
  assign old_mag = less_offset(old_min, offset_i);
  assign old_neg = q_deg1_i ? (old_rec_q.sign ^ post_q[PostBits-1]) : sign_q;
  assign q_sum = SumBits'($signed(post_q)) + signed_mag(old_mag, q_deg1_i ? old_neg : !old_neg);
  assign q_next = q_deg1_i ? post_q : sat_post(q_sum);
  assign hard_next = q_deg1_i ? q_sum[SumBits-1] : post_q[PostBits-1];

  always_ff @(posedge clk_i) begin
    if (q_load_i) begin
      q_o    <= q_next;
      hard_o <= hard_next;
    end
  end

  // MINIMA
  logic [PostBits-1:0] q_abs;
  logic [ MagBits-1:0] q_mag;
  logic                q_neg;

  assign q_neg = q_o[PostBits-1];
  assign q_abs = q_neg ? -q_o : q_o;
  assign q_mag = (q_abs > PostBits'(MagMax)) ? MagBits'(MagMax) : q_abs[MagBits-1:0];

  logic below_min1;
  logic below_min2;

  assign below_min1 = q_mag < rec_o.min1;
  assign below_min2 = q_mag < rec_o.min2;

  always_ff @(posedge clk_i) begin
    if (min_load_i) begin
      if (min_first_i) begin
        rec_o.min1 <= q_mag;
        rec_o.min2 <= MagBits'(MagMax);
        rec_o.idx  <= min_edge_i;
        rec_o.sign <= q_neg;
        parity_o   <= hard_o;
      end else begin
        rec_o.min1 <= below_min1 ? q_mag : rec_o.min1;
        rec_o.min2 <= below_min1 ? rec_o.min1 : below_min2 ? q_mag : rec_o.min2;
        rec_o.idx  <= below_min1 ? min_edge_i : rec_o.idx;
        rec_o.sign <= rec_o.sign ^ q_neg;
        parity_o   <= parity_o ^ hard_o;
      end
    end
  end

  // RECORD QUEUE
  msg_t fresh;
  msg_t head_q;
  msg_t tail_q;

  assign fresh = '{
          mag1: less_offset(rec_o.min1, offset_i),
          mag2: less_offset(rec_o.min2, offset_i),
          idx: rec_o.idx,
          sign: rec_o.sign
      };

  always_ff @(posedge clk_i) begin
    if (head_load_i) begin
      head_q <= head_from_tail_i ? tail_q : fresh;
    end
    if (tail_load_i) begin
      tail_q <= fresh;
    end
  end

  // WRITE STAGE
  logic        [ MagBits-1:0] new_mag;
  logic                       new_neg;
  logic signed [ SumBits-1:0] wr_sum;
  logic        [PostBits-1:0] wr_post;

  assign new_mag = (wr_edge_i == head_q.idx) ? head_q.mag2 : head_q.mag1;
  assign new_neg = head_q.sign ^ wr_q_i[PostBits-1];
  assign wr_sum = SumBits'($signed(wr_q_i)) + signed_mag(new_mag, new_neg);
  assign wr_post = sat_post(wr_sum);
  assign wr_flip_o = wr_post[PostBits-1] != wr_hard_i;

  always_ff @(posedge clk_i) begin
    if (wr_load_i) begin
      wr_post_o <= wr_post;
      wr_sign_o <= new_neg;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  function automatic int clamp_post(int sum);
    if (sum > PostMax) return PostMax;
    if (sum < -PostMax) return -PostMax;
    return sum;
  endfunction

  function automatic int r_value(logic [MagBits-1:0] mag, logic neg);
    return neg ? -int'(mag) : int'(mag);
  endfunction

  int q_wide;
  int wr_wide;

  assign q_wide  = int'($signed(post_q)) + r_value(old_mag, q_deg1_i ? old_neg : !old_neg);
  assign wr_wide = int'($signed(wr_q_i)) + r_value(new_mag, new_neg);

  q_sat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_load_i && !q_deg1_i |-> int'($signed(
      q_next
  )) == clamp_post(
      q_wide
  ))
  else $error("abj_cn_lane: Q = %0d for P - R_old = %0d", $signed(q_next), q_wide);

  q_sum_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_load_i |-> int'(q_sum) == q_wide)
  else $error("abj_cn_lane: read adder wrapped");

  post_sat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_load_i |-> int'($signed(
      wr_post
  )) == clamp_post(
      wr_wide
  ))
  else $error("abj_cn_lane: P = %0d for Q + R = %0d", $signed(wr_post), wr_wide);

  post_sum_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_load_i |-> int'(wr_sum) == wr_wide)
  else $error("abj_cn_lane: write adder wrapped");

  min_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   min_load_i && !min_first_i |-> rec_o.min1 <= rec_o.min2)
  else $error("abj_cn_lane: min1 above min2");
`endif

endmodule
