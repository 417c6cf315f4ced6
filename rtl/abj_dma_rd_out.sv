// DMA read delivery, realigning landed beats into each client's output queue.
module abj_dma_rd_out
  import abj_dma_pkg::*;
#(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    parameter logic [abj_pkg::DmaClients-1:0] Clients = 10'h10F,
    localparam int unsigned NumClients = abj_pkg::DmaClients,
    localparam int unsigned ClientBits = $clog2(NumClients)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // BURST RECORDS IN ISSUE ORDER
    input  logic               [NumClients-1:0] record_push_i,
    input  shape_t             [NumClients-1:0] record_i,
    output logic               [NumClients-1:0] record_full_o,
    // READ BUFFER
    input  logic               [NumClients-1:0] landed_i,
    output logic                                pop_valid_o,
    output logic               [NumClients-1:0] pop_hit_o,
    input  abj_pkg::axi_data_t                  ram_data_i,
    input  logic               [           1:0] ram_resp_i,
    // CLIENTS
    output logic               [NumClients-1:0] rd_valid_o,
    input  logic               [NumClients-1:0] rd_ready_i,
    output abj_pkg::dma_rd_t   [NumClients-1:0] rd_o
);

  localparam int unsigned RecordDepth = Cfg.MaxReads;
  // Three entries cover the select-to-push delay of two cycles at one beat per cycle.
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutBits = $clog2(OutDepth + 1);

  typedef logic [BurstBits-2:0] beat_index_t;

  // PER-CLIENT STATE
  shape_t           [NumClients-1:0] record_head;
  logic             [NumClients-1:0] record_empty;
  logic             [NumClients-1:0] record_pop;
  beat_index_t      [NumClients-1:0] beat_index_q;
  logic             [NumClients-1:0] flush_pending_q;
  bytes_t           [NumClients-1:0] flush_bytes_q;
  logic             [NumClients-1:0] out_push;
  logic             [NumClients-1:0] candidate;

  abj_pkg::dma_rd_t                  out_beat;
  logic                              s1_valid;
  logic             [NumClients-1:0] s1_hit;  // one-hot client in the realign stage
  logic                              s1_emit;

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    if (Clients[c]) begin : g_on
      logic                 out_empty;
      logic                 unused_out_full;
      logic                 out_pop;
      logic                 in_flight;
      logic   [OutBits-1:0] used_q;
      logic                 credit;
      shape_t               queue_head;
      logic                 queue_empty;
      logic                 queue_push;
      logic                 queue_pop;
      logic                 head_valid_q;
      shape_t               head_q;
      logic                 head_free;
      logic                 bypass;

      // RECORD QUEUE
      // The head record sits in a register in front of the queue, so that the select starts
      // from flops. A record pushed while both are empty goes straight to the register. The
      // late pop is kept out of that choice, so the queue's write enable stays early.
      abj_fifo #(
          .data_t(shape_t),
          .Depth (RecordDepth)
      ) u_records (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (queue_push),
          .data_i (record_i[c]),
          .pop_i  (queue_pop),
          .data_o (queue_head),
          .empty_o(queue_empty),
          .full_o (record_full_o[c])
      );

      assign bypass     = record_push_i[c] && !head_valid_q && queue_empty;
      assign head_free  = !head_valid_q || record_pop[c];
      assign queue_pop  = head_free && !queue_empty;
      assign queue_push = record_push_i[c] && !bypass;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_valid_q <= 1'b0;
        end else if (head_free) begin
          head_valid_q <= !queue_empty || bypass;
        end
      end

      always_ff @(posedge clk_i) begin
        if (head_free) begin
          head_q <= queue_empty ? record_i[c] : queue_head;
        end
      end

      assign record_head[c]  = head_q;
      assign record_empty[c] = !head_valid_q;

      abj_fifo #(
          .data_t(abj_pkg::dma_rd_t),
          .Depth (OutDepth)
      ) u_out (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (out_push[c]),
          .data_i (out_beat),
          .pop_i  (out_pop),
          .data_o (rd_o[c]),
          .empty_o(out_empty),
          .full_o (unused_out_full)
      );

      assign rd_valid_o[c] = !out_empty;

      assign out_pop = rd_valid_o[c] && rd_ready_i[c];
      assign in_flight = s1_valid && s1_hit[c] && s1_emit;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          used_q <= '0;
        end else begin
          used_q <= used_q + OutBits'(out_push[c]) - OutBits'(out_pop);
        end
      end

      // A beat may start only if the output queue has room for it and for the
      // one still in the realign stage.
      assign credit = (32'(used_q) + 32'(in_flight) < OutDepth);

      assign candidate[c] = credit &&
                            (flush_pending_q[c] ||
                             (!record_empty[c] && (record_head[c].killed || landed_i[c])));
    end else begin : g_off
      logic unused_client;

      assign unused_client    = ^{record_push_i[c], record_i[c], landed_i[c], rd_ready_i[c],
                                  record_pop[c], out_push[c], record_empty[c]};
      assign record_head[c] = '0;
      assign record_empty[c] = 1'b1;
      assign record_full_o[c] = 1'b1;
      assign rd_valid_o[c] = 1'b0;
      assign rd_o[c] = '0;
      assign candidate[c] = 1'b0;
    end
  end

  // SELECT
  logic                         sel_valid;
  logic        [ClientBits-1:0] unused_sel_index;
  logic        [NumClients-1:0] sel_grant;
  shape_t                       sel_record;
  beat_index_t                  sel_beat_index;
  bytes_t                       sel_flush_bytes;
  logic                         sel_flush;
  logic                         sel_first;
  logic                         sel_last;
  logic                         sel_burst_end;
  logic                         sel_emit;
  logic                         sel_load;
  bytes_t                       sel_bytes;
  logic                         sel_out_last;

  abj_dma_arb #(
      .Ports(NumClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(candidate),
      .take_i   (sel_valid),
      .valid_o  (sel_valid),
      .index_o  (unused_sel_index),
      .grant_o  (sel_grant)
  );

  // Selected client state
  always_comb begin
    sel_record      = '0;
    sel_flush       = 1'b0;
    sel_beat_index  = '0;
    sel_flush_bytes = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      sel_record |= record_head[c] & {$bits(shape_t) {sel_grant[c]}};
      sel_flush |= flush_pending_q[c] && sel_grant[c];
      sel_beat_index |= beat_index_q[c] & {$bits(beat_index_t) {sel_grant[c]}};
      sel_flush_bytes |= flush_bytes_q[c] & {$bits(bytes_t) {sel_grant[c]}};
    end
  end

  assign sel_burst_end = (sel_beat_index == beat_index_t'(sel_record.beats - 1'b1));
  assign sel_first     = sel_record.first && (sel_beat_index == '0);
  assign sel_last      = sel_record.last && sel_burst_end;

  always_comb begin
    sel_emit     = 1'b1;
    sel_load     = 1'b0;
    sel_bytes    = bytes_t'(BeatBytes);
    sel_out_last = 1'b0;
    if (sel_flush) begin
      sel_bytes    = sel_flush_bytes;
      sel_out_last = 1'b1;
    end else begin
      sel_load = (sel_record.offset != '0);
      if (sel_record.offset != '0 && sel_first) begin
        sel_emit = 1'b0;
      end
      if (sel_last && !sel_record.flush) begin
        sel_bytes    = sel_record.tail_bytes;
        sel_out_last = 1'b1;
      end
    end
  end

  // Whether a client's next beat reads the buffer is known from its registers, so the pop
  // follows the grant bit without the select behind it.
  logic [NumClients-1:0] reads_buffer;

  for (genvar c = 0; c < NumClients; c++) begin : g_reads
    assign reads_buffer[c] = !flush_pending_q[c] && !record_head[c].killed;
  end

  assign pop_hit_o   = sel_grant & reads_buffer;
  assign pop_valid_o = (pop_hit_o != '0);

  // SEQUENCE STATE
  for (genvar c = 0; c < NumClients; c++) begin : g_sequence
    logic picked;

    assign picked        = sel_grant[c];
    assign record_pop[c] = picked && !sel_flush && sel_burst_end;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_index_q[c]    <= '0;
        flush_pending_q[c] <= 1'b0;
      end else if (picked) begin
        if (sel_flush) begin
          flush_pending_q[c] <= 1'b0;
        end else begin
          beat_index_q[c]    <= sel_burst_end ? '0 : beat_index_q[c] + 1'b1;
          flush_pending_q[c] <= sel_last && sel_record.flush;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (picked && !sel_flush) begin
        flush_bytes_q[c] <= sel_record.tail_bytes;
      end
    end
  end

  // REALIGN STAGE
  logic    s1_from_ram;
  logic    s1_flush;
  logic    s1_load;
  logic    s1_killed;
  offset_t s1_offset;
  bytes_t  s1_bytes;
  logic    s1_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= sel_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid) begin
      s1_hit      <= sel_grant;
      s1_emit     <= sel_emit;
      s1_from_ram <= pop_valid_o;
      s1_flush    <= sel_flush;
      s1_load     <= !sel_flush && sel_load;
      s1_killed   <= !sel_flush && sel_record.killed;
      s1_offset   <= sel_record.offset;
      s1_bytes    <= sel_bytes;
      s1_last     <= sel_out_last;
    end
  end

  // Bus byte offset+j lands in client byte j. The rest comes from the next bus beat.
  abj_pkg::axi_data_t       current_data;
  logic               [1:0] current_resp;
  abj_pkg::axi_data_t       rotated;
  abj_pkg::axi_data_t       residual_data_q  [NumClients];
  logic               [1:0] residual_resp_q  [NumClients];
  logic                     residual_killed_q[NumClients];
  abj_pkg::axi_data_t       residual_data;
  logic               [1:0] residual_resp;
  logic                     residual_killed;
  abj_pkg::axi_data_t       unused_wrap;

  assign current_data = ram_data_i;
  assign current_resp = s1_from_ram ? ram_resp_i : abj_pkg::AxiRespOkay;
  assign {unused_wrap, rotated} = {current_data, current_data} >> {s1_offset, 3'b000};

  always_comb begin
    residual_data   = '0;
    residual_resp   = '0;
    residual_killed = 1'b0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      residual_data |= residual_data_q[c] & {abj_pkg::AxiDataBits{s1_hit[c]}};
      residual_resp |= residual_resp_q[c] & {2{s1_hit[c]}};
      residual_killed |= residual_killed_q[c] && s1_hit[c];
    end
  end

  always_comb begin
    out_beat.bytes = s1_bytes;
    out_beat.last  = s1_last;
    if (s1_flush) begin
      out_beat.data   = residual_data;
      out_beat.resp   = residual_resp;
      out_beat.killed = residual_killed;
    end else if (s1_offset == '0) begin
      out_beat.data   = rotated;
      out_beat.resp   = current_resp;
      out_beat.killed = s1_killed;
    end else begin
      for (int unsigned b = 0; b < BeatBytes; b++) begin
        out_beat.data[8*b+:8] = (b + 32'(s1_offset) < BeatBytes) ? residual_data[8*b+:8] :
                                                                      rotated[8*b+:8];
      end
      out_beat.resp   = first_resp(residual_resp, current_resp);
      out_beat.killed = residual_killed || s1_killed;
    end
    // AXI leaves the data of a failing beat undefined. Clients get zeros, so that no such data
    // reaches a datapath before its job stops.
    if (out_beat.resp[1]) begin
      out_beat.data = '0;
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_residual
    assign out_push[c] = s1_valid && s1_emit && s1_hit[c];

    if (Clients[c]) begin : g_on
      always_ff @(posedge clk_i) begin
        if (s1_valid && s1_load && s1_hit[c]) begin
          residual_data_q[c]   <= rotated;
          residual_resp_q[c]   <= current_resp;
          residual_killed_q[c] <= s1_killed;
        end
      end
    end else begin : g_off
      assign residual_data_q[c]   = '0;
      assign residual_resp_q[c]   = '0;
      assign residual_killed_q[c] = 1'b0;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  select_has_work_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sel_valid && !sel_flush |-> (sel_grant & ~record_empty) != '0)
  else $error("abj_dma_rd_out: beat selected without a burst record");
  pop_matches_select_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_o == (sel_valid && !sel_flush && !sel_record.killed))
  else $error("abj_dma_rd_out: pop differs from the selected beat");
  bytes_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid && s1_emit |-> (out_beat.bytes != '0) && (32'(out_beat.bytes) <= BeatBytes))
  else $error("abj_dma_rd_out: %0d bytes in a client beat", out_beat.bytes);

  for (genvar c = 0; c < NumClients; c++) begin : g_assert
    rd_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o[c] && !rd_ready_i[c] |=> rd_valid_o[c] && $stable(
        rd_o[c]
    ))
    else $error("abj_dma_rd_out: client %0d beat changed before it was taken", c);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
