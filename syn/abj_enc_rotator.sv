// Rotator stage of the encoder's parity engine, synthesized alone for its area beside the shifter.
module abj_enc_rotator
  import abj_enc_pkg::*;
(
    input  store_row_t                 data_i,
    input  logic       [ShiftBits-1:0] z_i,
    input  logic       [ShiftBits-1:0] right_i,
    input  logic       [ShiftBits-1:0] left_i,   // z_i - right_i
    output store_row_t                 data_o    // bit k gets data_i[(k + right_i) mod z_i]
);

  // These lines repeat the rotator of abj_enc_parity, so a change there must be made here too.
  store_row_t z_mask;
  store_row_t masked;

  for (genvar k = 0; k < StoreBits; k++) begin : gen_mask
    assign z_mask[k] = (k < 32'(z_i));
  end

  assign masked = data_i & z_mask;
  assign data_o = (masked >> right_i) | (masked << left_i);

endmodule
