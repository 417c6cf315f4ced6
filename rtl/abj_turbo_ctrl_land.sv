// Lands the three input streams of a turbo job, segment by segment, in the landing buffer.
module abj_turbo_ctrl_land
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg      = AbjDefaultCfg,
    localparam int unsigned Slots    = Cfg.JobSlots,
    localparam int unsigned InBits   = TurboInBits,
    localparam int unsigned LaneBits = InBits * TurboStates
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // JOB (ready does not depend on valid)
    input  logic             job_valid_i,
    output logic             job_ready_o,
    // Only the slot and the block fields of the job are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t             job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [Slots-1:0] job_kill_i,
    input  logic             land_free_i,  // landing buffer copied out

    // LANDED RECORD
    output logic                           rec_valid_o,
    input  logic                           rec_ready_i,
    output status_e                        rec_status_o,
    output logic    [2:0][3:0][InBits-1:0] rec_tail_o,    // [stream][byte K + i]

    // DMA INPUT CLIENT
    output logic     in_req_valid_o,
    input  logic     in_req_ready_i,
    output dma_req_t in_req_o,
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  dma_rd_t  in_i,

    // LANDING WRITES
    output logic                land_we_o,
    output logic [         3:0] land_wmacro_o,
    output logic [         7:0] land_waddr_o,
    output logic [LaneBits-1:0] land_wdata_o
);

  localparam int unsigned BeatBytes = AxiDataBits / 8;
  localparam int unsigned WordBytes = TurboStates;
  localparam int unsigned TailBytes = 4;
  localparam int unsigned TailSeg = TurboStates;  // segment index of the tail bytes
  localparam int unsigned RowBits = TurboStepBits;
  localparam int unsigned HalfWords = 128;

  typedef enum logic [1:0] {
    LandIdle,
    LandRequest,
    LandData,
    LandDone
  } land_state_e;

  function automatic logic [InBits-1:0] sat6(input logic [7:0] value);
    logic signed [7:0] v;
    v = signed'(value);
    if (v > 8'sd31) return InBits'(31);
    if (v < -8'sd31) return InBits'(-31);
    return v[InBits-1:0];
  endfunction

  // JOB
  land_state_e               state_q;
  job_id_t                   job_q;
  logic        [RowBits-1:0] m_q;
  logic                      stop_q;
  status_e                   status_q;
  // Only the block fields of the descriptor are read.
  /* verilator lint_off UNUSEDSIGNAL */
  turbo_desc_t               desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      killed;

  assign desc        = turbo_desc_t'(job_i.desc);
  assign job_ready_o = state_q == LandIdle;
  assign killed      = job_kill_i[job_q];

  // BEAT HOLD
  logic [AxiDataBits-1:0]             beat_q;
  logic                               beat_valid_q;
  logic                               beat_last_q;
  logic [            4:0]             beat_ptr_q;
  logic [            5:0]             beat_left_q;

  // STREAM POSITION
  logic [            1:0]             stream_q;
  logic [            3:0]             seg_q;
  logic [    RowBits-1:0]             offset_q;
  logic [    RowBits-1:0]             seg_left_q;
  logic [  WordBytes-1:0][InBits-1:0] word_q;

  // GEARBOX
  // One landing word of up to eight bytes is written per cycle, cut at the beat end, the word
  // end and the segment end. Tail bytes go into the record one per cycle.
  logic                               in_tail;
  logic [            2:0]             fill;
  logic [            3:0]             room;
  logic [            5:0]             take;
  logic [           63:0]             bytes;
  logic [  WordBytes-1:0][InBits-1:0] word_next;
  logic                               emit;
  logic                               seg_end;
  logic                               run;
  logic                               beat_done;
  logic                               rd_error;

  assign in_tail = seg_q == 4'(TailSeg);
  assign fill    = offset_q[2:0];
  assign room    = in_tail ? 4'd1 : 4'(WordBytes) - 4'(fill);
  assign run     = state_q == LandData && beat_valid_q && !stop_q;
  assign bytes   = 64'(beat_q >> {beat_ptr_q, 3'b000});

  always_comb begin
    take = beat_left_q;
    if (6'(room) < take) take = 6'(room);
    if (seg_left_q < RowBits'(take)) take = 6'(seg_left_q);
  end

  assign seg_end   = RowBits'(take) == seg_left_q;
  assign emit      = run && !in_tail && (4'(fill) + 4'(take) == 4'(WordBytes) || seg_end);
  assign beat_done = take == beat_left_q;

  logic [63:0] placed;

  assign placed = bytes << {fill, 3'b000};

  always_comb begin
    word_next = word_q;
    for (int k = 0; k < WordBytes; k++) begin
      if (k >= 32'(fill) && k < 32'(fill) + 32'(take)) begin
        word_next[k] = sat6(placed[8*k+:8]);
      end
    end
  end

  // DMA
  // A raised request stays up through a kill, because the client port may not withdraw it.
  axi_addr_t desc_in_addr_q;
  logic      req_raised_q;

  assign in_req_valid_o = state_q == LandRequest && land_free_i && (req_raised_q || !killed);
  assign in_req_o = '{
          addr: desc_in_addr_q,
          len: DmaLenWidth'(3 * (32'(m_q) * TurboStates + TailBytes)),
          job: job_q
      };

  assign in_ready_o = state_q == LandData && (!beat_valid_q || stop_q || (run && beat_done));
  assign rd_error = in_valid_i && in_ready_o && !in_i.killed && in_i.resp[1];

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= LandIdle;
      stop_q       <= 1'b0;
      status_q     <= StOk;
      beat_valid_q <= 1'b0;
      req_raised_q <= 1'b0;
    end else begin
      req_raised_q <= in_req_valid_o && !in_req_ready_i;
      unique case (state_q)
        LandIdle: begin
          if (job_valid_i) begin
            state_q  <= LandRequest;
            stop_q   <= 1'b0;
            status_q <= StOk;
          end
        end

        LandRequest: begin
          if (killed && !in_req_valid_o) begin
            state_q  <= LandDone;
            status_q <= StAborted;
          end else if (in_req_valid_o && in_req_ready_i) begin
            state_q <= LandData;
          end
        end

        LandData: begin
          if (in_valid_i && in_ready_o) begin
            beat_valid_q <= 1'b1;
          end else if (stop_q || (run && beat_done)) begin
            beat_valid_q <= 1'b0;
          end
          if (rd_error && status_q == StOk) begin
            status_q <= in_i.resp == AxiRespDecErr ? StDecErr : StSlvErr;
            stop_q   <= 1'b1;
          end else if (killed && !stop_q) begin
            status_q <= StAborted;
            stop_q   <= 1'b1;
          end
          // The request ends with the beat that carries last, whether it was landed or dropped.
          if (beat_valid_q && beat_last_q && (stop_q || (run && beat_done))) begin
            state_q <= LandDone;
          end
        end

        default: begin
          if (rec_ready_i) state_q <= LandIdle;
        end
      endcase
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (state_q == LandIdle && job_valid_i) begin
      job_q          <= job_i.id;
      m_q            <= desc.k[TurboKBits-1:3];
      desc_in_addr_q <= desc.in_addr[AxiAddrBits-1:0];
      stream_q       <= '0;
      seg_q          <= '0;
      offset_q       <= '0;
      seg_left_q     <= desc.k[TurboKBits-1:3];
    end

    if (in_valid_i && in_ready_o) begin
      beat_q      <= in_i.data;
      beat_last_q <= in_i.last;
      beat_ptr_q  <= '0;
      beat_left_q <= in_i.bytes;
    end else if (run) begin
      beat_ptr_q  <= beat_ptr_q + 5'(take);
      beat_left_q <= beat_left_q - take;
    end

    if (run) begin
      word_q <= word_next;
      if (in_tail) begin
        rec_tail_o[stream_q][offset_q[1:0]] <= sat6(bytes[7:0]);
      end
      if (seg_end) begin
        offset_q <= '0;
        if (in_tail) begin
          seg_q      <= '0;
          stream_q   <= stream_q + 2'd1;
          seg_left_q <= m_q;
        end else begin
          seg_q      <= seg_q + 4'd1;
          seg_left_q <= (seg_q == 4'(TailSeg - 1)) ? RowBits'(TailBytes) : m_q;
        end
      end else begin
        offset_q   <= offset_q + RowBits'(take);
        seg_left_q <= seg_left_q - RowBits'(take);
      end
    end
  end

  // LANDING MAP
  // Stream 0 segment j sits in macro j, words 0 to 95. Stream 1 takes the upper halves of
  // macros 4 to 7 and the lower halves of 8 to 11, and stream 2 the upper halves of 0 to 3 and
  // 8 to 11. Each stream spans eight distinct macros, so it is read in one cycle.
  logic [3:0] macro;
  logic       upper;

  always_comb begin
    unique case (stream_q)
      2'd0: begin
        macro = seg_q;
        upper = 1'b0;
      end
      2'd1: begin
        macro = seg_q + 4'd4;
        upper = !seg_q[2];
      end
      default: begin
        macro = seg_q[2] ? seg_q + 4'd4 : seg_q;
        upper = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_we_o <= 1'b0;
    end else begin
      land_we_o <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      land_wmacro_o <= macro;
      land_waddr_o  <= {upper, 7'(offset_q[RowBits-1:3])};
      land_wdata_o  <= word_next;
    end
  end

  // RECORD
  assign rec_valid_o  = state_q == LandDone;
  assign rec_status_o = status_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_req_valid_o && !in_req_ready_i |=> in_req_valid_o && $stable(
      in_req_o
  ))
  else $error("abj_turbo_ctrl_land: input request withdrawn or changed");

  stream_ends_with_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run && beat_done && beat_last_q |-> stream_q == 2'd2 && in_tail && seg_end)
  else $error("abj_turbo_ctrl_land: input stream and request length disagree");

  take_positive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run |-> take != '0 && take <= 6'(WordBytes))
  else $error("abj_turbo_ctrl_land: gearbox took %0d bytes", take);

  word_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   emit |-> 32'(offset_q[RowBits-1:3]) < HalfWords)
  else $error("abj_turbo_ctrl_land: landing word beyond its half macro");

  beat_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && in_ready_o && !in_i.last |-> 32'(in_i.bytes) == BeatBytes)
  else $error("abj_turbo_ctrl_land: short beat before the last");
`endif

endmodule
