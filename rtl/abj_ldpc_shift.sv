// Rotation of one pool row toward lane 0, modulo the active lane count M.
module abj_ldpc_shift #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    localparam int unsigned Lanes = Cfg.Lanes,
    localparam int unsigned Bits = Cfg.PostWidth,
    localparam int unsigned ShiftBits = $clog2(Lanes),
    localparam int unsigned GapBits = 3
) (
    input  logic [    Lanes-1:0][Bits-1:0] data_i,
    input  logic [ShiftBits-1:0]           q_i,     // below M
    input  logic [  GapBits-1:0]           m_i,     // (128 - M) / 8
    output logic [    Lanes-1:0][Bits-1:0] data_o   // lane i < M gets data_i[(i + q_i) mod M]
);

  localparam int unsigned GapUnit = 8;
  localparam int unsigned CountBits = ShiftBits + 1;
  localparam int unsigned WrapLanes = Lanes - GapUnit;  // the top eight lanes never move

  // BARREL ROTATION MODULO 128
  logic [ShiftBits:0][Lanes-1:0][Bits-1:0] barrel;

  assign barrel[0] = data_i;

  for (genvar s = 0; s < ShiftBits; s++) begin : gen_barrel
    for (genvar i = 0; i < Lanes; i++) begin : gen_lane
      assign barrel[s+1][i] = q_i[s] ? barrel[s][(i+2**s)%Lanes] : barrel[s][i];
    end
  end

  // WRAP LANES
  logic [CountBits-1:0] active;
  logic [CountBits-1:0] wrap_start;
  logic [WrapLanes-1:0] wrap;

  assign active = CountBits'(Lanes) - CountBits'(GapUnit) * CountBits'(m_i);
  assign wrap_start = active - CountBits'(q_i);

  for (genvar i = 0; i < WrapLanes; i++) begin : gen_wrap
    assign wrap[i] = CountBits'(i) >= wrap_start;
  end

  // GAP CORRECTION
  // Every stage is enabled on all lanes from M - q up, so the chain of a wrap lane
  // never passes through a lane that must stay put. Lanes at M and above are don't-care.
  logic [GapBits:0][Lanes-1:0][Bits-1:0] gap;

  assign gap[0] = barrel[ShiftBits];

  for (genvar s = 0; s < GapBits; s++) begin : gen_gap
    localparam int unsigned Step = GapUnit * 2 ** s;
    for (genvar i = 0; i < Lanes; i++) begin : gen_lane
      if (i + Step < Lanes) begin : gen_mux
        assign gap[s+1][i] = (m_i[s] && wrap[i]) ? gap[s][i+Step] : gap[s][i];
      end else begin : gen_pass
        assign gap[s+1][i] = gap[s][i];
      end
    end
  end

  assign data_o = gap[GapBits];

endmodule
