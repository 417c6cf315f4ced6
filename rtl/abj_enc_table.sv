// Edge-list fetch of the LDPC encoder: shifts reduced modulo Z, packed as edge records in the store.
module abj_enc_table
  import abj_pkg::*;
  import abj_enc_pkg::*;
(
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // JOB (fields held from start to done)
    input  logic            start_i,
    input  job_id_t         job_i,
    input  axi_addr_t       table_addr_i,
    input  logic            bg2_i,
    input  logic      [8:0] z_i,
    input  logic            stop_i,        // job killed or failed
    output logic            busy_o,
    output logic            done_o,        // the job needs the table fetch no more
    output logic            err_valid_o,   // SLVERR or DECERR on a read beat
    output logic      [1:0] err_resp_o,

    // DMA READ
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output dma_req_t req_o,
    input  logic     rd_valid_i,
    output logic     rd_ready_o,
    input  dma_rd_t  rd_i,

    // STORE WRITE
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output store_addr_t wr_addr_o,
    output store_row_t  wr_data_o
);

  localparam int unsigned EntryBytes = 4;
  localparam int unsigned BeatEntries = AxiDataBits / (8 * EntryBytes);
  localparam int unsigned HeaderBytes = 32;
  localparam int unsigned Stages = 4;  // two trial subtractions each
  localparam int unsigned ValBits = ShiftBits + 1;
  localparam int unsigned SlotBits = $clog2(EdgesPerRow);
  localparam int unsigned RowIdxBits = $clog2(EdgeRows);
  localparam int unsigned CountBits = $clog2(Bg1Edges + 1);

  typedef enum logic [2:0] {
    StIdle,
    StAddr,
    StRequest,
    StRun,
    StDrain,
    StDone
  } state_e;

  state_e                    state_q;
  job_id_t                   job_q;
  logic                      bg2_q;
  logic      [          8:0] z_q;
  axi_addr_t                 req_addr_q;
  logic                      req_raised_q;
  logic      [CountBits-1:0] in_left_q;  // entries still to take from the read beats
  logic      [CountBits-1:0] out_left_q;  // records still to pack
  logic                      read_open_q;  // the last beat of the request has not come

  // SET INDEX
  // Every lifting size is a times 2^j with a odd, and i_LS is (a - 1) / 2.
  logic      [          2:0] set_index;
  logic      [         13:0] array_offset;

  always_comb begin
    set_index = z_q[3:1];
    for (int j = 1; j < 9; j++) begin
      if ((z_q & ((9'd1 << j) - 9'd1)) == '0) set_index = 3'(z_q >> (j + 1));
    end
  end

  always_comb begin
    unique case ({
      bg2_q, set_index
    })
      4'h0: array_offset = 14'(HeaderBytes + 0 * EntryBytes * Bg1Edges);
      4'h1: array_offset = 14'(HeaderBytes + 1 * EntryBytes * Bg1Edges);
      4'h2: array_offset = 14'(HeaderBytes + 2 * EntryBytes * Bg1Edges);
      4'h3: array_offset = 14'(HeaderBytes + 3 * EntryBytes * Bg1Edges);
      4'h4: array_offset = 14'(HeaderBytes + 4 * EntryBytes * Bg1Edges);
      4'h5: array_offset = 14'(HeaderBytes + 5 * EntryBytes * Bg1Edges);
      4'h6: array_offset = 14'(HeaderBytes + 6 * EntryBytes * Bg1Edges);
      4'h7: array_offset = 14'(HeaderBytes + 7 * EntryBytes * Bg1Edges);
      4'h8: array_offset = 14'(HeaderBytes + 0 * EntryBytes * Bg2Edges);
      4'h9: array_offset = 14'(HeaderBytes + 1 * EntryBytes * Bg2Edges);
      4'hA: array_offset = 14'(HeaderBytes + 2 * EntryBytes * Bg2Edges);
      4'hB: array_offset = 14'(HeaderBytes + 3 * EntryBytes * Bg2Edges);
      4'hC: array_offset = 14'(HeaderBytes + 4 * EntryBytes * Bg2Edges);
      4'hD: array_offset = 14'(HeaderBytes + 5 * EntryBytes * Bg2Edges);
      4'hE: array_offset = 14'(HeaderBytes + 6 * EntryBytes * Bg2Edges);
      default: array_offset = 14'(HeaderBytes + 7 * EntryBytes * Bg2Edges);
    endcase
  end

  // REQUEST
  // A raised request stays up through a stop, because the client port may not withdraw it.
  logic [CountBits-1:0] edges;

  assign edges = bg2_q ? CountBits'(Bg2Edges) : CountBits'(Bg1Edges);
  assign req_valid_o = state_q == StRequest && (req_raised_q || !stop_i);
  assign req_o = '{addr: req_addr_q, len: DmaLenWidth'(EntryBytes * 32'(edges)), job: job_q};

  // ENTRY TAKE
  // One entry leaves the read beat per cycle. The pipeline moves as a whole, and it waits
  // while a packed row is written.
  logic        advance;
  logic        take;
  logic [ 2:0] entry_q;  // entry of the beat
  logic        beat_end;
  // The spare bits of an entry are not read.
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] entry_word;
  // verilator lint_on UNUSEDSIGNAL
  logic        rd_error;
  logic        stopping_q;

  // No entry of a failing or killed beat enters the pipeline. The error stops the reader, which
  // then drops the beat.
  assign entry_word = rd_i.data[32*entry_q+:32];
  assign take = state_q == StRun && !stopping_q && rd_valid_i && !rd_i.killed && !rd_i.resp[1] &&
      advance && in_left_q != '0;
  assign beat_end = entry_q == 3'(BeatEntries - 1) || in_left_q == CountBits'(1);
  assign rd_ready_o = (take && beat_end) || (state_q inside {StRun, StDrain} && stopping_q);
  assign rd_error = state_q inside {StRun, StDrain} && rd_valid_i && !rd_i.killed && rd_i.resp[1];
  assign err_valid_o = rd_error && !stopping_q;
  assign err_resp_o = rd_i.resp;

  // SHIFT REDUCTION
  // Stage s subtracts Z << (7 - 2s) and Z << (6 - 2s) where they fit. Shift values are below
  // 512 and Z is at least 2, so V mod Z remains after the eight trials.
  logic [Stages:0]              stage_valid;
  logic [Stages:0][ValBits-1:0] stage_val;
  logic [Stages:0][ColBits-1:0] stage_col;
  logic [Stages:0][        5:0] stage_row;

  assign stage_valid[0] = take;
  assign stage_val[0]   = ValBits'(entry_word[8:0]);
  assign stage_col[0]   = entry_word[22:16];
  assign stage_row[0]   = entry_word[29:24];

  // A trial that fits is below 512, so the subtraction keeps the low bits of the multiple.
  for (genvar s = 0; s < Stages; s++) begin : gen_stage
    localparam int unsigned WideBits = ValBits + 8;
    logic [WideBits-1:0] high;
    logic [WideBits-1:0] low;
    logic [ ValBits-1:0] after_high;
    logic [ ValBits-1:0] after_low;

    assign high = WideBits'(z_q) << (7 - 2 * s);
    assign low = WideBits'(z_q) << (6 - 2 * s);
    assign after_high = (WideBits'(stage_val[s]) >= high) ?
        stage_val[s] - high[ValBits-1:0] : stage_val[s];
    assign after_low = (WideBits'(after_high) >= low) ? after_high - low[ValBits-1:0] : after_high;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid[s+1] <= 1'b0;
      end else if (state_q == StAddr) begin
        stage_valid[s+1] <= 1'b0;
      end else if (advance) begin
        stage_valid[s+1] <= stage_valid[s];
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance) begin
        stage_val[s+1] <= after_low;
        stage_col[s+1] <= stage_col[s];
        stage_row[s+1] <= stage_row[s];
      end
    end
  end

  // ROW END
  // A record waits for the next one, whose row tells whether it ends its base-graph row.
  logic            held_q;
  edge_rec_t       held_rec_q;
  logic      [5:0] held_row_q;
  logic            emit;
  edge_rec_t       emit_rec;
  logic            flush;

  assign flush = held_q && out_left_q == '0;
  // A record held from a stopped job is dropped, never written in the idle state after the stop.
  assign emit = advance && state_q == StRun && !stopping_q
                && ((stage_valid[Stages] && held_q) || flush);

  always_comb begin
    emit_rec = held_rec_q;
    emit_rec.row_end = flush || stage_row[Stages] != held_row_q;
  end

  // PACKING
  logic [EdgesPerRow-1:0][EdgeRecBits-1:0] pack_q;
  logic [   SlotBits-1:0]                  slot_q;
  logic [ RowIdxBits-1:0]                  row_q;
  logic                                    row_full_q;

  assign advance = !row_full_q;
  assign wr_valid_o = row_full_q;
  assign wr_addr_o = store_addr_t'(EdgeBase) + store_addr_t'(row_q);
  assign wr_data_o = store_row_t'(pack_q);

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      req_raised_q <= 1'b0;
      stopping_q   <= 1'b0;
      read_open_q  <= 1'b0;
      held_q       <= 1'b0;
      row_full_q   <= 1'b0;
    end else begin
      req_raised_q <= req_valid_o && !req_ready_i;
      if (rd_valid_i && rd_ready_o && rd_i.last) read_open_q <= 1'b0;
      if (rd_error || (rd_valid_i && rd_i.killed && state_q == StRun) ||
          (stop_i && state_q != StIdle)) begin
        stopping_q <= 1'b1;
      end
      if (emit) held_q <= flush ? 1'b0 : 1'b1;
      else if (advance && stage_valid[Stages]) held_q <= 1'b1;
      if (emit && (slot_q == SlotBits'(EdgesPerRow - 1) || flush)) begin
        row_full_q <= 1'b1;
      end else if (wr_ready_i || stopping_q) begin
        row_full_q <= 1'b0;
      end
      if (state_q == StAddr) begin
        held_q     <= 1'b0;
        row_full_q <= 1'b0;
      end
      unique case (state_q)
        StIdle: begin
          stopping_q <= 1'b0;
          if (start_i) state_q <= stop_i ? StDone : StAddr;
        end

        StAddr: state_q <= StRequest;

        StRequest: begin
          if (req_valid_o && req_ready_i) begin
            read_open_q <= 1'b1;
            state_q     <= StRun;
          end else if (stop_i && !req_raised_q) begin
            state_q <= StDone;
          end
        end

        StRun: begin
          if (stopping_q) begin
            state_q <= StDrain;
          end else if (out_left_q == '0 && !held_q && !row_full_q) begin
            state_q <= StDone;
          end
        end

        StDrain: begin
          if (!read_open_q) state_q <= StDone;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign busy_o = state_q != StIdle;
  assign done_o = state_q == StDone;

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      job_q <= job_i;
      bg2_q <= bg2_i;
      z_q   <= z_i;
    end
    if (state_q == StAddr) begin
      req_addr_q <= table_addr_i + axi_addr_t'(array_offset);
      in_left_q  <= edges;
      out_left_q <= edges;
      entry_q    <= '0;
      slot_q     <= '0;
      row_q      <= '0;
      pack_q     <= '0;
    end

    if (take) begin
      in_left_q <= in_left_q - CountBits'(1);
      entry_q   <= beat_end ? '0 : entry_q + 3'd1;
    end

    if (advance && stage_valid[Stages]) begin
      held_rec_q <= '{row_end: 1'b0, col: stage_col[Stages], shift: ShiftBits'(stage_val[Stages])};
      held_row_q <= stage_row[Stages];
      out_left_q <= out_left_q - CountBits'(1);
    end

    if (emit) begin
      pack_q[slot_q] <= emit_rec;
      slot_q         <= (slot_q == SlotBits'(EdgesPerRow - 1)) ? '0 : slot_q + SlotBits'(1);
    end
    if (row_full_q && wr_ready_i) begin
      row_q  <= row_q + RowIdxBits'(1);
      pack_q <= '0;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("abj_enc_table: request withdrawn or changed");

  write_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_o && !wr_ready_i && !stopping_q |=> wr_valid_o && $stable(
      wr_addr_o
  ) && $stable(
      wr_data_o
  ))
  else $error("abj_enc_table: store write withdrawn or changed");

  shift_reduced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_valid[Stages] |-> 32'(stage_val[Stages]) < 32'(z_q))
  else $error("abj_enc_table: shift %0d not below Z %0d", stage_val[Stages], z_q);

  rows_in_area_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> 32'(row_q) < EdgeRows)
  else $error("abj_enc_table: edge row %0d past the edge area", row_q);

  full_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && entry_q == '0 && in_left_q >= CountBits'(BeatEntries)
                   |-> 32'(rd_i.bytes) == BeatEntries * EntryBytes)
  else $error("abj_enc_table: short beat inside the edge array");

  rows_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance && stage_valid[Stages] && held_q |-> stage_row[Stages] >= held_row_q)
  else $error("abj_enc_table: edge rows out of order");
`endif

endmodule
