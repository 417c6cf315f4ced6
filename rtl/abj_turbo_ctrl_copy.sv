// Copies the landed streams into the row-ordered channel columns of the pool.
module abj_turbo_ctrl_copy
  import abj_pkg::*;
#(
    localparam int unsigned InBits   = TurboInBits,
    localparam int unsigned Lanes    = TurboStates,
    localparam int unsigned LaneBits = InBits * Lanes,
    localparam int unsigned RowBits  = TurboStepBits,
    localparam int unsigned Streams  = 3
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic               start_i,
    input  logic [RowBits-1:0] m_i,      // steps per segment, held while busy
    output logic               busy_o,
    output logic               done_o,   // last row written, landing buffer free

    // LANDING READS
    output logic [LandMacros-1:0]               land_re_o,
    output logic [LandMacros-1:0][         7:0] land_raddr_o,
    input  logic [LandMacros-1:0][LaneBits-1:0] land_rdata_i,

    // COLUMN WRITES (Ls, Lp1, Lp2)
    output logic [Streams-1:0]               col_we_o,
    output logic [Streams-1:0][ RowBits-1:0] col_wrow_o,
    output logic [Streams-1:0][LaneBits-1:0] col_wdata_o
);

  // A landing word holds eight consecutive steps of one segment. Every eighth cycle each stream
  // reads the word of all eight segments at once into its stage, then writes the eight rows
  // that the stage holds, one per cycle. Streams are a cycle apart so that no two reads share a
  // macro.
  localparam int unsigned GroupBits = RowBits - 3;

  // READ SCHEDULE
  logic                 read_run_q;
  logic [          2:0] phase_q;
  logic [GroupBits-1:0] group_q;
  logic [GroupBits-1:0] last_group;
  logic                 read_end;

  assign last_group = GroupBits'((m_i - RowBits'(1)) >> 3);
  assign read_end   = read_run_q && phase_q == 3'(Streams - 1) && group_q == last_group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_run_q <= 1'b0;
      phase_q    <= '0;
      group_q    <= '0;
    end else begin
      if (start_i) begin
        read_run_q <= 1'b1;
        phase_q    <= '0;
        group_q    <= '0;
      end else if (read_run_q) begin
        phase_q <= phase_q + 3'd1;
        if (phase_q == 3'd7) group_q <= group_q + 1'b1;
        if (read_end) read_run_q <= 1'b0;
      end
    end
  end

  logic [Streams-1:0] read_stream;

  for (genvar s = 0; s < Streams; s++) begin : gen_read_stream
    assign read_stream[s] = read_run_q && phase_q == 3'(s);
  end

  always_comb begin
    land_re_o    = '0;
    land_raddr_o = '0;
    for (int m = 0; m < LandMacros; m++) begin
      if (read_stream[0] && m < 8) begin
        land_re_o[m]    = 1'b1;
        land_raddr_o[m] = {1'b0, 7'(group_q)};
      end
      if (read_stream[1] && m >= 4) begin
        land_re_o[m]    = 1'b1;
        land_raddr_o[m] = {m < 8, 7'(group_q)};
      end
      if (read_stream[2] && (m < 4 || m >= 8)) begin
        land_re_o[m]    = 1'b1;
        land_raddr_o[m] = {1'b1, 7'(group_q)};
      end
    end
  end

  // STAGES
  logic [Streams-1:0]                              capture_q;
  logic [Streams-1:0][GroupBits-1:0]               capture_group_q;
  logic [Streams-1:0][    Lanes-1:0][LaneBits-1:0] stage_q;
  logic [Streams-1:0]                              write_run_q;
  logic [Streams-1:0][          2:0]               write_index_q;
  logic [Streams-1:0][GroupBits-1:0]               write_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q   <= '0;
      write_run_q <= '0;
    end else begin
      capture_q <= read_stream;
      for (int s = 0; s < Streams; s++) begin
        if (capture_q[s]) begin
          write_run_q[s] <= 1'b1;
        end else if (write_index_q[s] == 3'd7) begin
          write_run_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Streams; s++) begin
      if (read_stream[s]) capture_group_q[s] <= group_q;
      if (capture_q[s]) begin
        write_index_q[s] <= '0;
        write_group_q[s] <= capture_group_q[s];
        for (int j = 0; j < Lanes; j++) begin
          unique case (s)
            0: stage_q[s][j] <= land_rdata_i[j];
            1: stage_q[s][j] <= land_rdata_i[j+4];
            default: stage_q[s][j] <= land_rdata_i[j<4?j : j+4];
          endcase
        end
      end else if (write_run_q[s]) begin
        write_index_q[s] <= write_index_q[s] + 3'd1;
      end
    end
  end

  // COLUMN WRITES
  for (genvar s = 0; s < Streams; s++) begin : gen_write
    logic [RowBits-1:0] row;

    assign row           = {write_group_q[s], write_index_q[s]};
    assign col_we_o[s]   = write_run_q[s] && row < m_i;
    assign col_wrow_o[s] = row;

    for (genvar j = 0; j < Lanes; j++) begin : gen_lane
      assign col_wdata_o[s][j*InBits+:InBits] = stage_q[s][j][32'(write_index_q[s])*InBits+:InBits];
    end
  end

  // COMPLETION
  logic read_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q <= 1'b0;
      done_o      <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (read_end) begin
        read_done_q <= 1'b1;
      end else if (read_done_q && capture_q == '0 && write_run_q == '0) begin
        read_done_q <= 1'b0;
        done_o      <= 1'b1;
      end
    end
  end

  assign busy_o = read_run_q || read_done_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o && !done_o)
  else $error("abj_turbo_ctrl_copy: start while copying");

  m_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> m_i >= RowBits'(5) && 32'(m_i) <= TurboMaxK / Lanes)
  else $error("abj_turbo_ctrl_copy: %0d steps per segment", m_i);

  m_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> $stable(m_i))
  else $error("abj_turbo_ctrl_copy: segment length changed while copying");
`endif

endmodule
