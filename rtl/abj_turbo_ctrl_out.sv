// Streams the hard decisions of one buffer in natural order into the CRC and the output client.
module abj_turbo_ctrl_out
  import abj_pkg::*;
#(
    localparam int unsigned Lanes   = TurboStates,
    localparam int unsigned RowBits = TurboStepBits
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // PASS (fields held while busy)
    input  logic                    start_i,
    input  logic                    output_i,    // 1: write the bytes, 0: CRC only
    input  logic                    buffer_i,
    input  logic      [RowBits-1:0] m_i,
    input  logic      [        1:0] crc_sel_i,   // descriptor CRC_SEL, 1 or 2
    input  axi_addr_t               out_addr_i,
    input  job_id_t                 job_i,
    output logic                    busy_o,
    output logic                    done_o,
    output logic                    crc_zero_o,  // with done_o
    output logic      [        1:0] wr_resp_o,   // with done_o of an output pass
    output logic                    wr_killed_o,

    // HARD DECISION READS
    output logic [        1:0]            hard_re_o,
    output logic [RowBits-4:0]            hard_rgroup_o,
    input  logic [  Lanes-1:0][Lanes-1:0] hard_rdata_i,

    // DMA OUTPUT CLIENT
    output logic        out_req_valid_o,
    input  logic        out_req_ready_i,
    output dma_req_t    out_req_o,
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output dma_wr_t     out_o,
    input  logic        out_rsp_valid_i,
    output logic        out_rsp_ready_o,
    input  dma_wr_rsp_t out_rsp_i
);

  // Segment j is lane j of rows 0 to M - 1. One read of a hard buffer returns eight consecutive
  // rows, so each read yields eight bits of one segment, and the segments follow each other.
  localparam int unsigned GroupBits = RowBits - 3;
  localparam int unsigned ChunkSlots = 4;
  localparam int unsigned BeatBytes = AxiDataBits / 8;
  localparam int unsigned WordBytes = 8;
  localparam logic [1:0] CrcSel24A = 2'd0;
  localparam logic [1:0] CrcSel24B = 2'd1;

  typedef struct packed {
    logic [7:0] bits;   // first bit in bit 7
    logic [3:0] count;  // 1 to 8
  } chunk_t;

  // PASS STATE
  logic                 run_q;
  logic                 read_run_q;
  logic [          2:0] seg_q;
  logic [GroupBits-1:0] group_q;
  logic [GroupBits-1:0] last_group;
  logic [          3:0] last_count;
  logic                 read_fire;
  logic                 read_end;

  assign last_group = GroupBits'((m_i - RowBits'(1)) >> 3);
  assign last_count = 4'(m_i - {last_group, 3'b000});
  assign read_end   = read_fire && seg_q == 3'(Lanes - 1) && group_q == last_group;

  // CHUNK QUEUE
  // Reads are issued against free slots, counting the read in flight, because the macro output
  // is valid for one cycle only.
  logic   [$clog2(ChunkSlots+1)-1:0] slots_used_q;
  logic                              read_q;
  logic   [                     2:0] read_seg_q;
  logic                              read_tail_q;
  chunk_t                            chunk_in;
  chunk_t                            chunk;
  logic                              chunk_empty;
  logic                              chunk_full;
  logic                              chunk_pop;

  assign read_fire     = read_run_q && 32'(slots_used_q) + 32'(read_q) < ChunkSlots;
  assign hard_re_o     = {read_fire && buffer_i, read_fire && !buffer_i};
  assign hard_rgroup_o = group_q;

  always_comb begin
    chunk_in.count = read_tail_q ? last_count : 4'd8;
    for (int i = 0; i < Lanes; i++) begin
      chunk_in.bits[7-i] = hard_rdata_i[i][read_seg_q] && 4'(i) < chunk_in.count;
    end
  end

  abj_fifo #(
      .data_t(chunk_t),
      .Depth (ChunkSlots)
  ) u_chunks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_q),
      .data_i (chunk_in),
      .pop_i  (chunk_pop),
      .data_o (chunk),
      .empty_o(chunk_empty),
      .full_o (chunk_full)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      read_run_q   <= 1'b0;
      read_q       <= 1'b0;
      slots_used_q <= '0;
      seg_q        <= '0;
      group_q      <= '0;
    end else begin
      read_q <= read_fire;
      slots_used_q <= slots_used_q + $bits(slots_used_q)'(read_q) - $bits(slots_used_q)'(chunk_pop);
      if (start_i) begin
        run_q      <= 1'b1;
        read_run_q <= 1'b1;
        seg_q      <= '0;
        group_q    <= '0;
      end else begin
        if (read_fire) begin
          if (group_q == last_group) begin
            group_q <= '0;
            seg_q   <= seg_q + 3'd1;
          end else begin
            group_q <= group_q + 1'b1;
          end
        end
        if (read_end) read_run_q <= 1'b0;
        if (done_o) run_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_fire) begin
      read_seg_q  <= seg_q;
      read_tail_q <= group_q == last_group;
    end
  end

  // BIT PACKER
  logic [        7:0] acc_q;  // left-aligned
  logic [        2:0] acc_count_q;
  logic [       15:0] joined;
  logic [        4:0] joined_count;
  logic               byte_ready;
  logic               byte_fire;
  logic [        7:0] byte_data;
  logic [RowBits-1:0] byte_count_q;
  logic               byte_last;

  assign joined       = {acc_q, 8'h00} | ({chunk.bits, 8'h00} >> acc_count_q);
  assign joined_count = 5'(acc_count_q) + 5'(chunk.count);
  assign chunk_pop    = !chunk_empty && byte_ready;
  assign byte_fire    = chunk_pop && joined_count >= 5'd8;
  assign byte_data    = joined[15:8];
  assign byte_last    = byte_count_q == m_i - RowBits'(1);

  // The bits of the accumulator past its count are kept at zero, because the join ORs them in.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q        <= '0;
      acc_count_q  <= '0;
      byte_count_q <= '0;
    end else if (start_i) begin
      acc_q        <= '0;
      acc_count_q  <= '0;
      byte_count_q <= '0;
    end else if (chunk_pop) begin
      acc_q       <= byte_fire ? joined[7:0] : joined[15:8];
      acc_count_q <= 3'(joined_count);
      if (byte_fire) byte_count_q <= byte_count_q + RowBits'(1);
    end
  end

  // CRC WORDS
  logic [WordBytes-1:0][7:0] crc_word_q;
  logic [          2:0]      crc_fill_q;
  logic                      crc_first_q;
  logic                      crc_valid_q;
  logic                      crc_last_q;
  logic [          3:0]      crc_bytes_q;
  logic                      crc_out_valid;
  // The pass only needs to know whether the remainder is zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         23:0]      crc_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      crc_out_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_fill_q  <= '0;
      crc_first_q <= 1'b1;
      crc_valid_q <= 1'b0;
    end else begin
      crc_valid_q <= byte_fire && (crc_fill_q == 3'(WordBytes - 1) || byte_last);
      if (start_i) begin
        crc_fill_q  <= '0;
        crc_first_q <= 1'b1;
      end else begin
        if (byte_fire) crc_fill_q <= byte_last ? 3'd0 : crc_fill_q + 3'd1;
        if (crc_valid_q) crc_first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (byte_fire) begin
      crc_word_q[WordBytes-1-32'(crc_fill_q)] <= byte_data;
      crc_last_q <= byte_last;
      crc_bytes_q <= 4'(crc_fill_q) + 4'd1;
    end
  end

  abj_crc u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(crc_valid_q),
      .first_i(crc_first_q),
      .last_i (crc_last_q),
      .sel_i  (crc_sel_i == 2'd2 ? CrcSel24B : CrcSel24A),
      .data_i (crc_word_q),
      .bits_i ({crc_bytes_q, 3'b000}),
      .valid_o(crc_out_valid),
      .crc_o  (crc_out),
      .zero_o (crc_out_zero)
  );

  // OUTPUT BEATS
  // Bytes gather in one beat register. A full beat moves to the output register, which the
  // packer waits for only when both are full.
  logic [BeatBytes-1:0][7:0] beat_q;
  logic [          4:0]      beat_fill_q;
  logic                      beat_full_q;
  logic                      beat_last_q;
  logic                      out_full_q;
  logic                      out_take;
  logic                      req_done_q;

  assign out_take   = out_valid_o && out_ready_i;
  assign byte_ready = !output_i || !beat_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_fill_q <= '0;
      beat_full_q <= 1'b0;
      out_full_q  <= 1'b0;
    end else begin
      if (start_i) begin
        beat_fill_q <= '0;
      end else if (output_i && byte_fire) begin
        beat_fill_q <= byte_last ? 5'd0 : beat_fill_q + 5'd1;
      end
      if (output_i && byte_fire && (beat_fill_q == 5'(BeatBytes - 1) || byte_last)) begin
        beat_full_q <= 1'b1;
      end else if (beat_full_q && (!out_full_q || out_take)) begin
        beat_full_q <= 1'b0;
      end
      if (beat_full_q && (!out_full_q || out_take)) begin
        out_full_q <= 1'b1;
      end else if (out_take) begin
        out_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (output_i && byte_fire) begin
      beat_q[beat_fill_q] <= byte_data;
      beat_last_q         <= byte_last;
    end
    if (beat_full_q && (!out_full_q || out_take)) begin
      out_o.data <= beat_q;
      out_o.last <= beat_last_q;
    end
  end

  assign out_valid_o = out_full_q && req_done_q;

  // REQUEST AND RESPONSE
  logic req_pending_q;
  logic rsp_seen_q;
  logic crc_seen_q;

  assign out_req_valid_o = req_pending_q;
  assign out_req_o = '{addr: out_addr_i, len: DmaLenWidth'(m_i), job: job_i};
  assign out_rsp_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pending_q <= 1'b0;
      req_done_q    <= 1'b0;
      rsp_seen_q    <= 1'b0;
      crc_seen_q    <= 1'b0;
      done_o        <= 1'b0;
      crc_zero_o    <= 1'b0;
      wr_resp_o     <= '0;
      wr_killed_o   <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        req_pending_q <= output_i;
        req_done_q    <= 1'b0;
        rsp_seen_q    <= !output_i;
        crc_seen_q    <= 1'b0;
        wr_resp_o     <= AxiRespOkay;
        wr_killed_o   <= 1'b0;
      end else begin
        if (out_req_valid_o && out_req_ready_i) begin
          req_pending_q <= 1'b0;
          req_done_q    <= 1'b1;
        end
        if (out_rsp_valid_i && run_q && output_i) begin
          rsp_seen_q  <= 1'b1;
          wr_resp_o   <= out_rsp_i.resp;
          wr_killed_o <= out_rsp_i.killed;
        end
        if (crc_out_valid && run_q) begin
          crc_seen_q <= 1'b1;
          crc_zero_o <= crc_out_zero;
        end
        if (run_q && rsp_seen_q && crc_seen_q && !done_o) begin
          done_o <= 1'b1;
        end
      end
    end
  end

  assign busy_o = run_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !run_q)
  else $error("abj_turbo_ctrl_out: start during a pass");

  chunk_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q |-> !chunk_full || chunk_pop)
  else $error("abj_turbo_ctrl_out: chunk queue overflow");

  out_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("abj_turbo_ctrl_out: output beat withdrawn or changed");

  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_req_valid_o && !out_req_ready_i |=> out_req_valid_o && $stable(
      out_req_o
  ))
  else $error("abj_turbo_ctrl_out: output request withdrawn or changed");

  response_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_rsp_valid_i |-> run_q && output_i && req_done_q && !rsp_seen_q)
  else $error("abj_turbo_ctrl_out: output response without a request");

  sel_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> crc_sel_i != 2'd3)
  else $error("abj_turbo_ctrl_out: reserved CRC_SEL");
`endif

endmodule
