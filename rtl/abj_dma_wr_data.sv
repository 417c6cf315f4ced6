// DMA write data, queued per client and sent on W in AW order at the bus byte offset.
module abj_dma_wr_data
  import abj_dma_pkg::*;
#(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    parameter logic [abj_pkg::DmaClients-1:0] Clients = 10'h2F0,
    localparam int unsigned NumClients = abj_pkg::DmaClients
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              run_i,
    // BURSTS IN AW ORDER
    input  logic                              order_push_i,
    input  shape_t                            order_shape_i,
    input  logic             [NumClients-1:0] order_grant_i,
    output logic                              order_full_o,
    input  logic                              aw_accept_i,
    // CLIENTS
    input  logic             [NumClients-1:0] wr_valid_i,
    output logic             [NumClients-1:0] wr_ready_o,
    input  abj_pkg::dma_wr_t [NumClients-1:0] wr_i,
    // BUS
    output abj_pkg::axi_w_t                   w_o,
    output logic                              w_valid_o,
    input  logic                              w_ready_i
);

  localparam int unsigned OrderDepth = Cfg.MaxWrites;
  localparam int unsigned CreditBits = $clog2(OrderDepth + 1);
  localparam int unsigned InDepth = 2;

  typedef logic [BurstBits-2:0] beat_index_t;

  typedef struct packed {
    logic [NumClients-1:0] client;  // one-hot
    shape_t                shape;
  } order_t;

  // CLIENT QUEUES
  abj_pkg::dma_wr_t   [NumClients-1:0] in_head;
  logic               [NumClients-1:0] in_empty;
  logic               [NumClients-1:0] in_pop;
  abj_pkg::axi_data_t                  residual_q[NumClients];

  for (genvar c = 0; c < NumClients; c++) begin : g_in
    if (Clients[c]) begin : g_on
      logic in_full;

      abj_fifo #(
          .data_t(abj_pkg::dma_wr_t),
          .Depth (InDepth)
      ) u_in (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (wr_valid_i[c] && wr_ready_o[c]),
          .data_i (wr_i[c]),
          .pop_i  (in_pop[c]),
          .data_o (in_head[c]),
          .empty_o(in_empty[c]),
          .full_o (in_full)
      );

      assign wr_ready_o[c] = run_i && !in_full;
    end else begin : g_off
      logic unused_port;

      assign unused_port   = ^{wr_valid_i[c], wr_i[c], in_pop[c]};
      assign in_head[c]    = '0;
      assign in_empty[c]   = 1'b1;
      assign wr_ready_o[c] = 1'b0;
    end
  end

  // BURST ORDER
  // The head burst sits in a register in front of the queue, so that the step decision and
  // the byte shift start from flops.
  order_t queue_head;
  logic   queue_empty;
  logic   queue_pop;
  logic   order_pop;

  abj_fifo #(
      .data_t(order_t),
      .Depth (OrderDepth)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (order_push_i),
      .data_i ('{client: order_grant_i, shape: order_shape_i}),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .full_o (order_full_o)
  );

  // HEAD BURST
  logic head_valid_q;
  order_t head_q;
  logic head_wide_q;  // the request ends past the bus beat of its final client beat
  logic [OffsetBits:0] head_end_bytes_q;  // valid bytes of the final bus beat
  logic [OffsetBits+1:0] queue_end_sum;
  logic head_free;

  assign head_free     = !head_valid_q || order_pop;
  assign queue_pop     = !queue_empty && head_free;
  assign queue_end_sum = (OffsetBits + 2)'(queue_head.shape.offset) + queue_head.shape.tail_bytes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= !queue_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      head_q <= queue_head;
      head_wide_q <= (queue_end_sum > (OffsetBits + 2)'(BeatBytes));
      head_end_bytes_q <= (queue_end_sum > (OffsetBits + 2)'(BeatBytes)) ?
                          (OffsetBits + 1)'(queue_end_sum - BeatBytes) :
                          (OffsetBits + 1)'(queue_end_sum);
    end
  end

  // STEP CONTROL
  logic               [CreditBits-1:0] credit_q;  // AWs accepted whose W burst has not started
  beat_index_t                         beat_index_q;
  logic                                w_q_valid;
  shape_t                              head;
  logic                                unused_head_fields;
  logic               [NumClients-1:0] client;
  logic                                burst_end;
  logic                                first_beat;
  logic                                last_beat;
  logic                                flush_beat;
  logic                                input_ok;
  logic                                credit_ok;
  logic                                out_ok;
  logic                                step;
  logic                                load_w;
  logic                                start_burst;
  abj_pkg::dma_wr_t                    in_data;
  abj_pkg::axi_data_t                  residual;

  assign head               = head_q.shape;
  assign unused_head_fields = ^{head.flush, head.tail_bytes};
  assign client             = head_q.client;

  // Head and residual of the client
  always_comb begin
    in_data  = '0;
    residual = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      in_data |= in_head[c] & {$bits(abj_pkg::dma_wr_t) {client[c]}};
      residual |= residual_q[c] & {abj_pkg::AxiDataBits{client[c]}};
    end
  end

  assign burst_end   = (beat_index_q == beat_index_t'(head.beats - 1'b1));
  assign first_beat  = head.first && (beat_index_q == '0);
  assign last_beat   = head.last && burst_end;
  // The final bus beat takes no client beat when the request ends past the
  // bus beat of its final client beat.
  assign flush_beat  = last_beat && head_wide_q;
  assign input_ok    = flush_beat || ((client & ~in_empty) != '0);
  assign credit_ok   = head.killed || (beat_index_q != '0) || (credit_q != '0);
  assign out_ok      = head.killed || !w_q_valid || w_ready_i;
  assign step        = head_valid_q && input_ok && credit_ok && out_ok;
  assign load_w      = step && !head.killed;
  assign start_burst = load_w && (beat_index_q == '0);
  assign order_pop   = step && burst_end;

  for (genvar c = 0; c < NumClients; c++) begin : g_pop
    assign in_pop[c] = step && !flush_beat && client[c];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q     <= '0;
      beat_index_q <= '0;
    end else begin
      credit_q <= credit_q + CreditBits'(aw_accept_i) - CreditBits'(start_burst);
      if (step) begin
        beat_index_q <= burst_end ? '0 : beat_index_q + 1'b1;
      end
    end
  end

  // SHIFT TO THE BUS ADDRESS
  // Client byte j lands on bus byte offset+j. The low offset bytes of a bus beat
  // come from the client beat before, which is held as the residual.
  abj_pkg::axi_data_t rotated;
  abj_pkg::axi_data_t unused_wrap;
  abj_pkg::axi_data_t beat_data;
  abj_pkg::axi_strb_t beat_strb;

  assign {rotated, unused_wrap} = {in_data.data, in_data.data} << {head.offset, 3'b000};

  always_comb begin
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      if (flush_beat || (b < 32'(head.offset))) begin
        beat_data[8*b+:8] = residual[8*b+:8];
      end else begin
        beat_data[8*b+:8] = rotated[8*b+:8];
      end
      beat_strb[b] = !(first_beat && (b < 32'(head.offset))) &&
                     !(last_beat && (b >= 32'(head_end_bytes_q)));
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_residual
    if (Clients[c]) begin : g_on
      always_ff @(posedge clk_i) begin
        if (in_pop[c]) begin
          residual_q[c] <= rotated;
        end
      end
    end else begin : g_off
      assign residual_q[c] = '0;
    end
  end

  // W REGISTER
  abj_pkg::axi_w_t w_q;

  assign w_valid_o = w_q_valid;
  assign w_o       = w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_q_valid <= 1'b0;
    end else if (load_w) begin
      w_q_valid <= 1'b1;
    end else if (w_ready_i) begin
      w_q_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_w) begin
      w_q.data <= beat_data;
      w_q.strb <= beat_strb;
      w_q.last <= burst_end;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  w_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ))
  else $error("abj_dma_wr_data: W changed before it was accepted");
  w_after_aw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_burst |-> credit_q != '0)
  else $error("abj_dma_wr_data: W burst ahead of its AW");
  credit_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_q) <= OrderDepth)
  else $error("abj_dma_wr_data: %0d AWs ahead of W", credit_q);
  client_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step && !flush_beat && last_beat |-> in_data.last)
  else $error("abj_dma_wr_data: client beat count short of its request");
  head_client_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_q |-> $onehot(client))
  else $error("abj_dma_wr_data: head burst without one client");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
