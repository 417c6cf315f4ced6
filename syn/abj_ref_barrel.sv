// Plain 128-lane rotator, synthesized only as the area reference for the row rotator.
module abj_ref_barrel #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    localparam int unsigned Lanes = Cfg.Lanes,
    localparam int unsigned Bits = Cfg.PostWidth,
    localparam int unsigned ShiftBits = $clog2(Lanes)
) (
    input  logic [    Lanes-1:0][Bits-1:0] data_i,
    input  logic [ShiftBits-1:0]           q_i,
    output logic [    Lanes-1:0][Bits-1:0] data_o   // lane i gets data_i[(i + q_i) mod 128]
);

  logic [ShiftBits:0][Lanes-1:0][Bits-1:0] stage;

  assign stage[0] = data_i;

  for (genvar s = 0; s < ShiftBits; s++) begin : gen_stage
    for (genvar i = 0; i < Lanes; i++) begin : gen_lane
      assign stage[s+1][i] = q_i[s] ? stage[s][(i+2**s)%Lanes] : stage[s][i];
    end
  end

  assign data_o = stage[ShiftBits];

endmodule
