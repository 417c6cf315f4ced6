// Offset min-sum check-node array with its Q FIFO, one edge per cycle in each phase.
module abj_cn_array #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    parameter int unsigned TagBits = 16,
    localparam int unsigned Lanes = Cfg.Lanes,
    localparam int unsigned PostBits = Cfg.PostWidth,
    localparam int unsigned LaneBits = $clog2(Lanes),
    localparam int unsigned EdgeBits = 5,
    localparam int unsigned CountBits = 8
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [         1:0] offset_i,
    input logic [LaneBits-1:0] lanes_i,   // L, with 0 standing for 128

    // read phase
    input  logic                                          rd_valid_i,
    output logic                                          rd_ready_o,
    input  logic                                          rd_first_i,
    input  logic                                          rd_last_i,
    input  logic                                          rd_deg1_i,
    input  logic             [EdgeBits-1:0]               rd_edge_i,
    input  logic             [   Lanes-1:0][PostBits-1:0] rd_post_i,
    input  logic             [   Lanes-1:0]               rd_sign_i,
    input  abj_pkg::cn_rec_t [   Lanes-1:0]               rd_rec_i,
    input  logic             [ TagBits-1:0]               rd_tag_i,

    // write phase
    output logic                             wr_valid_o,
    input  logic                             wr_ready_i,
    output logic                             wr_first_o,
    output logic                             wr_last_o,
    output logic                             wr_deg1_o,
    output logic [  Lanes-1:0][PostBits-1:0] wr_post_o,
    output logic [  Lanes-1:0]               wr_sign_o,
    output logic                             wr_changed_o,
    output logic [TagBits-1:0]               wr_tag_o,

    // finished sub-layer
    output logic                             rec_valid_o,
    output abj_pkg::cn_rec_t [    Lanes-1:0] rec_o,
    output logic                             syn_valid_o,
    output logic             [CountBits-1:0] syn_unsat_o,

    // turbo decoder override of the Q FIFO
    input  logic                                         turbo_sel_i,
    input  abj_pkg::qfifo_req_t                          turbo_qf_req_i,
    output logic                [abj_pkg::QFifoBits-1:0] turbo_qf_rdata_o
);

  localparam int unsigned Depth = Cfg.QFifoDepth;
  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned HeldBits = PtrBits + 1;
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned Groups = Lanes / GroupLanes;
  localparam int unsigned GroupCountBits = $clog2(GroupLanes) + 1;
  localparam int unsigned LaneGap = 8;

  typedef struct packed {
    logic [TagBits-1:0]             tag;
    logic [EdgeBits-1:0]            edge_pos;
    logic                           deg1;
    logic                           last;
    logic                           first;
    logic [Lanes-1:0]               hard;
    logic [Lanes-1:0][PostBits-1:0] q;
  } entry_t;

  // Largest multiple of lcm(L, 8) not above the lane count, for every encoding of L.
  typedef logic [LaneBits:0] active_table_t[Lanes];

  function automatic active_table_t active_table();
    active_table_t table_out;
    for (int unsigned code = 0; code < Lanes; code++) begin
      int unsigned l = (code == 0) ? Lanes : code;
      int unsigned a = l;
      int unsigned b = LaneGap;
      int unsigned period;
      while (b != 0) begin
        int unsigned t = a % b;
        a = b;
        b = t;
      end
      period = l * LaneGap / a;
      table_out[code] = (LaneBits + 1)'((Lanes / period) * period);
    end
    return table_out;
  endfunction

  localparam active_table_t ActiveTable = active_table();

  // LANE MASKS
  logic [LaneBits:0] active;
  logic [LaneBits:0] period;
  logic [ Lanes-1:0] syn_mask;
  logic [ Lanes-1:0] active_mask;

  assign active = ActiveTable[lanes_i];
  assign period = (lanes_i == '0) ? (LaneBits + 1)'(Lanes) : {1'b0, lanes_i};

  for (genvar i = 0; i < Lanes; i++) begin : gen_mask
    assign syn_mask[i] = (LaneBits + 1)'(i) < period;
    assign active_mask[i] = (LaneBits + 1)'(i) < active;
  end

  // CONTROL STATE
  logic                live_q;
  logic                r1_valid_q;
  logic                r2_valid_q;
  logic                acc_final_q;
  logic                rec_new_q;
  logic [         1:0] rec_count_q;
  logic [HeldBits-1:0] held_q;
  logic [HeldBits-1:0] credit_q;
  logic [HeldBits-1:0] acc_edges_q;
  logic [ PtrBits-1:0] wr_ptr_q;
  logic [ PtrBits-1:0] rd_ptr_q;
  logic                w1_valid_q;
  logic                out_valid_q;
  logic                syn_sum_valid_q;
  logic                syn_out_valid_q;

  // READ PIPELINE
  logic                r1_first_q;
  logic                r1_last_q;
  logic                r1_deg1_q;
  logic [EdgeBits-1:0] r1_edge_q;
  logic [ TagBits-1:0] r1_tag_q;
  logic                r2_first_q;
  logic                r2_last_q;
  logic                r2_deg1_q;
  logic [EdgeBits-1:0] r2_edge_q;
  logic [ TagBits-1:0] r2_tag_q;

  logic                accept;
  logic                r1_advance;
  logic                r1_free;
  logic                r2_advance;
  logic                push;

  // A first edge may not enter the minima while the previous record waits for a queue slot.
  // Every term here is a register, so rd_ready_o never depends on wr_ready_i.
  assign push = acc_final_q && (rec_count_q != 2'd2);
  assign r2_advance = r2_valid_q && !(r2_first_q && acc_final_q && !push);
  assign r1_advance = r1_valid_q && (!r2_valid_q || r2_advance);
  assign r1_free = !r1_valid_q || r1_advance;
  assign rd_ready_o = live_q && r1_free && (held_q < HeldBits'(Depth));
  assign accept = rd_valid_i && rd_ready_o;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      r1_first_q <= rd_first_i;
      r1_last_q  <= rd_last_i;
      r1_deg1_q  <= rd_deg1_i;
      r1_edge_q  <= rd_edge_i;
      r1_tag_q   <= rd_tag_i;
    end
    if (r1_advance) begin
      r2_first_q <= r1_first_q;
      r2_last_q  <= r1_last_q;
      r2_deg1_q  <= r1_deg1_q;
      r2_edge_q  <= r1_edge_q;
      r2_tag_q   <= r1_tag_q;
    end
  end

  // WRITE PIPELINE
  entry_t               w1_entry;
  logic                 w1_advance;
  logic                 w1_free;
  logic                 pop;
  logic                 head_pop;
  logic                 out_first_q;
  logic                 out_last_q;
  logic                 out_deg1_q;
  logic                 out_changed_q;
  logic   [TagBits-1:0] out_tag_q;

  assign w1_advance = w1_valid_q && (!out_valid_q || wr_ready_i);
  assign w1_free = !w1_valid_q || w1_advance;
  assign pop = ((credit_q != '0) || push) && w1_free;
  assign head_pop = w1_advance && w1_entry.last;

  // LANES
  logic [Lanes-1:0][PostBits-1:0] r2_q;
  logic [Lanes-1:0]               r2_hard;
  logic [Lanes-1:0]               parity;
  logic [Lanes-1:0]               wr_flip;
  logic                           head_load;
  logic                           head_from_tail;
  logic                           tail_load;

  assign head_load = (push && ((rec_count_q == 2'd0) || (rec_count_q == 2'd1 && head_pop))) ||
      (head_pop && rec_count_q == 2'd2);
  assign head_from_tail = head_pop && (rec_count_q == 2'd2);
  assign tail_load = push && (rec_count_q == 2'd1) && !head_pop;

  for (genvar i = 0; i < Lanes; i++) begin : gen_lane
    abj_cn_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .offset_i        (offset_i),
        .in_load_i       (accept),
        .in_first_i      (rd_first_i),
        .in_post_i       (rd_post_i[i]),
        .in_sign_i       (rd_sign_i[i]),
        .in_rec_i        (rd_rec_i[i]),
        .q_load_i        (r1_advance),
        .q_deg1_i        (r1_deg1_q),
        .q_edge_i        (r1_edge_q),
        .q_o             (r2_q[i]),
        .hard_o          (r2_hard[i]),
        .min_load_i      (r2_advance),
        .min_first_i     (r2_first_q),
        .min_edge_i      (r2_edge_q),
        .rec_o           (rec_o[i]),
        .parity_o        (parity[i]),
        .head_load_i     (head_load),
        .head_from_tail_i(head_from_tail),
        .tail_load_i     (tail_load),
        .wr_load_i       (w1_advance),
        .wr_q_i          (w1_entry.q[i]),
        .wr_hard_i       (w1_entry.hard[i]),
        .wr_edge_i       (w1_entry.edge_pos),
        .wr_flip_o       (wr_flip[i]),
        .wr_post_o       (wr_post_o[i]),
        .wr_sign_o       (wr_sign_o[i])
    );
  end

  // Q FIFO
  // A sub-layer is popped only after its record is final, so every entry popped was
  // written at least one cycle earlier and the old-word read of a same-address write never shows.
  // The register file drives X on a cycle without a read, so a stalled W1 reads its entry again.
  // Its slot is released only when W1 moves on, so nothing overwrites it in the meantime.
  entry_t               r2_entry;
  logic                 w1_stall;
  logic                 ram_read;
  logic   [PtrBits-1:0] ram_raddr;

  assign w1_stall = w1_valid_q && !w1_advance;
  assign ram_read = pop || w1_stall;
  assign ram_raddr = w1_stall ? rd_ptr_q - 1'b1 : rd_ptr_q;

  assign r2_entry = '{
          tag: r2_tag_q,
          edge_pos: r2_edge_q,
          deg1: r2_deg1_q,
          last: r2_last_q,
          first: r2_first_q,
          hard: r2_hard,
          q: r2_q
      };

  // The turbo decoder takes the low QFifoBits of every entry while it owns the FIFO.
  localparam int unsigned EntryBits = $bits(entry_t);

  logic                 fifo_re;
  logic [  PtrBits-1:0] fifo_raddr;
  logic                 fifo_we;
  logic [  PtrBits-1:0] fifo_waddr;
  logic [EntryBits-1:0] fifo_wdata;
  logic [EntryBits-1:0] fifo_rdata;

  always_comb begin
    if (turbo_sel_i) begin
      fifo_re    = turbo_qf_req_i.re;
      fifo_raddr = PtrBits'(turbo_qf_req_i.raddr);
      fifo_we    = turbo_qf_req_i.we;
      fifo_waddr = PtrBits'(turbo_qf_req_i.waddr);
      fifo_wdata = EntryBits'(turbo_qf_req_i.wdata);
    end else begin
      fifo_re    = ram_read;
      fifo_raddr = ram_raddr;
      fifo_we    = r2_advance;
      fifo_waddr = wr_ptr_q;
      fifo_wdata = r2_entry;
    end
  end

  abj_ram_1r1w #(
      .Words(Depth),
      .Bits (EntryBits)
  ) u_q_fifo (
      .clk_i  (clk_i),
      .re_i   (fifo_re),
      .raddr_i(fifo_raddr),
      .rdata_o(fifo_rdata),
      .we_i   (fifo_we),
      .waddr_i(fifo_waddr),
      .wdata_i(fifo_wdata)
  );

  assign w1_entry = fifo_rdata;
  assign turbo_qf_rdata_o = fifo_rdata[abj_pkg::QFifoBits-1:0];

  if (EntryBits < abj_pkg::QFifoBits || Depth != abj_pkg::QFifoWords) begin : gen_qfifo_size
    $error("abj_cn_array: Q FIFO of %0d x %0d cannot hold the turbo words", Depth, EntryBits);
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i) begin
    if (w1_advance) begin
      out_first_q   <= w1_entry.first;
      out_last_q    <= w1_entry.last;
      out_deg1_q    <= w1_entry.deg1;
      out_tag_q     <= w1_entry.tag;
      out_changed_q <= !w1_entry.deg1 && |(wr_flip & active_mask);
    end
  end

  assign wr_valid_o = out_valid_q;
  assign wr_first_o = out_first_q;
  assign wr_last_o = out_last_q;
  assign wr_deg1_o = out_deg1_q;
  assign wr_changed_o = out_changed_q;
  assign wr_tag_o = out_tag_q;

  // SYNDROME COUNT
  logic [Groups-1:0][GroupCountBits-1:0] group_count_q;
  logic [ CountBits-1:0] syn_unsat_q;
  logic [ CountBits-1:0] syn_sum;
  logic [   Lanes-1:0] unsat;

  assign unsat = parity & syn_mask;

  // An add rather than $countones, which counts an unknown bit as 0 in simulation.
  function automatic logic [GroupCountBits-1:0] group_count(logic [GroupLanes-1:0] bits);
    logic [GroupCountBits-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < GroupLanes; i++) count += GroupCountBits'(bits[i]);
    return count;
  endfunction

  always_comb begin
    syn_sum = '0;
    for (int unsigned g = 0; g < Groups; g++) syn_sum += CountBits'(group_count_q[g]);
  end

  always_ff @(posedge clk_i) begin
    if (rec_new_q) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        group_count_q[g] <= group_count(unsat[g*GroupLanes+:GroupLanes]);
      end
    end
    if (syn_sum_valid_q) begin
      syn_unsat_q <= syn_sum;
    end
  end

  assign rec_valid_o = rec_new_q;
  assign syn_valid_o = syn_out_valid_q;
  assign syn_unsat_o = syn_unsat_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q          <= 1'b0;
      r1_valid_q      <= 1'b0;
      r2_valid_q      <= 1'b0;
      acc_final_q     <= 1'b0;
      rec_new_q       <= 1'b0;
      rec_count_q     <= '0;
      held_q          <= '0;
      credit_q        <= '0;
      acc_edges_q     <= '0;
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      w1_valid_q      <= 1'b0;
      out_valid_q     <= 1'b0;
      syn_sum_valid_q <= 1'b0;
      syn_out_valid_q <= 1'b0;
    end else begin
      live_q <= 1'b1;

      if (accept) r1_valid_q <= 1'b1;
      else if (r1_advance) r1_valid_q <= 1'b0;

      if (r1_advance) r2_valid_q <= 1'b1;
      else if (r2_advance) r2_valid_q <= 1'b0;

      if (r2_advance && r2_last_q) acc_final_q <= 1'b1;
      else if (push) acc_final_q <= 1'b0;
      rec_new_q <= r2_advance && r2_last_q;

      if (r2_advance) acc_edges_q <= r2_first_q ? HeldBits'(1) : acc_edges_q + 1'b1;
      if (r2_advance) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;

      rec_count_q <= rec_count_q + {1'b0, push} - {1'b0, head_pop};
      held_q <= held_q + HeldBits'(accept) - HeldBits'(w1_advance);
      credit_q <= credit_q + (push ? acc_edges_q : '0) - HeldBits'(pop);

      if (pop) w1_valid_q <= 1'b1;
      else if (w1_advance) w1_valid_q <= 1'b0;

      if (w1_advance) out_valid_q <= 1'b1;
      else if (wr_ready_i) out_valid_q <= 1'b0;

      syn_sum_valid_q <= rec_new_q;
      syn_out_valid_q <= syn_sum_valid_q;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [HeldBits-1:0] fifo_used_q;
  logic [HeldBits-1:0] unpopped_q;
  logic                ram_read_q;
  logic                in_sublayer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_used_q   <= '0;
      unpopped_q    <= '0;
      ram_read_q    <= 1'b0;
      in_sublayer_q <= 1'b0;
    end else begin
      fifo_used_q <= fifo_used_q + HeldBits'(r2_advance) - HeldBits'(w1_advance);
      unpopped_q  <= unpopped_q + HeldBits'(r2_advance) - HeldBits'(pop);
      ram_read_q  <= ram_read;
      if (accept) in_sublayer_q <= !rd_last_i;
    end
  end

  turbo_ldpc_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) turbo_sel_i |-> !ram_read && !r2_advance)
  else $error("abj_cn_array: Q FIFO access while the turbo decoder owns it");

  held_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= HeldBits'(Depth))
  else $error("abj_cn_array: %0d edges held in a %0d-deep FIFO", held_q, Depth);

  fifo_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r2_advance |-> (fifo_used_q < HeldBits'(Depth)))
  else $error("abj_cn_array: Q FIFO overflow");

  fifo_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> (unpopped_q != '0))
  else $error("abj_cn_array: Q FIFO underflow");

  early_pop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop && credit_q == '0 |-> (rec_count_q == 2'd0 || head_pop))
  else $error("abj_cn_array: entry popped ahead of its record");

  w1_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w1_valid_q |-> ram_read_q)
  else $error("abj_cn_array: W1 used read data from an earlier cycle");

  credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= held_q)
  else $error("abj_cn_array: pop credit above the edges held");

  rec_queue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rec_count_q <= 2'd2) && (!head_pop || rec_count_q != 2'd0))
  else $error("abj_cn_array: record queue count %0d", rec_count_q);

  sublayer_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r2_advance && !r2_first_q |-> acc_edges_q < HeldBits'(Depth))
  else $error("abj_cn_array: sub-layer longer than the Q FIFO");

  after_final_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r2_valid_q && acc_final_q |-> r2_first_q)
  else $error("abj_cn_array: edge joined a finished sub-layer");

  rd_framing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> (rd_first_i == !in_sublayer_q))
  else $error("abj_cn_array: rd_first_i out of step with rd_last_i");

  rd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid_i && !rd_ready_o |=> rd_valid_i && $stable(
      {rd_first_i, rd_last_i, rd_deg1_i, rd_edge_i, rd_post_i, rd_sign_i, rd_tag_i}
  ))
  else $error("abj_cn_array: read request changed while stalled");

  wr_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      {wr_first_o, wr_last_o, wr_deg1_o, wr_post_o, wr_sign_o, wr_changed_o, wr_tag_o}
  ))
  else $error("abj_cn_array: write request changed while stalled");

  lanes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> active != '0)
  else $error("abj_cn_array: no NR lane count L = %0d", lanes_i);

  // write-phase order against read-phase order
  typedef struct packed {
    logic [TagBits-1:0] tag;
    logic               deg1;
    logic               last;
    logic               first;
  } order_t;

  order_t order_q[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q.delete();
    end else begin
      if (wr_valid_o && wr_ready_i) begin
        order_a :
        assert (order_q.size() != 0 && order_q[0] == {wr_tag_o, wr_deg1_o, wr_last_o, wr_first_o})
        else $error("abj_cn_array: write phase left the read-phase order");
        if (order_q.size() != 0) void'(order_q.pop_front());
      end
      if (accept) order_q.push_back('{rd_tag_i, rd_deg1_i, rd_last_i, rd_first_i});
    end
  end
`endif

endmodule
