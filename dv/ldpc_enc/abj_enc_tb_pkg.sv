// Testbench arithmetic mixes 32-bit counters with 64-bit addresses on purpose.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package abj_enc_tb_pkg;

  // ERROR MAP
  // Bus beats listed here answer with their response code, every other beat OKAY.
  logic [1:0] err_beats[longint unsigned];

  function automatic logic [1:0] beat_resp(longint unsigned a);
    longint unsigned beat;
    beat = a >> 5;
    return err_beats.exists(beat) ? err_beats[beat] : 2'b00;
  endfunction

endpackage
