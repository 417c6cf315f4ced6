// Stream slots, beat runs and column sizes shared by the rate-recovery stages.
package abj_rr_pkg;

  localparam int unsigned Slots = 8;
  localparam int unsigned Spares = 2;  // columns closed while their slot is still queued
  localparam int unsigned Entries = Slots + Spares;  // queue entries of the row engine
  localparam int unsigned Elements = 384;
  localparam int unsigned ElemBits = $clog2(Elements);
  localparam int unsigned PosBits = 15;
  localparam int unsigned BeatBytes = abj_pkg::AxiDataBits / 8;
  localparam int unsigned CountBits = $clog2(BeatBytes + 1);

  typedef logic [PosBits-1:0] pos_t;
  typedef logic [ElemBits-1:0] elem_t;
  typedef logic [ElemBits:0] left_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic signed [PosBits:0] dist_t;

  function automatic int unsigned run_lanes(input int unsigned slot);
    if (slot == 0) return 32;
    if (slot == 1) return 16;
    if (slot < 6) return 8;
    return 4;
  endfunction

  // A closed column has at most Qm - 1 columns of C rows ahead of it, so its last row is read
  // within Qm * C + 1 cycles. The save takes what the stream writes meanwhile, which is at most
  // 160, 144, 136, 134 and 132 values for Qm = 1, 2, 4, 6 and 8 at C = 4.
  function automatic int unsigned save_elements(input int unsigned slot);
    if (slot == 0) return 160;
    if (slot == 1) return 144;
    if (slot < 6) return 136;
    return 132;
  endfunction

  // Runs of all slots side by side in a FIFO entry
  function automatic int unsigned run_offset(input int unsigned slot);
    int unsigned offset = 0;
    for (int unsigned s = 0; s < slot; s++) offset += run_lanes(s);
    return offset;
  endfunction

  localparam int unsigned RunTotal = run_offset(Slots);
  localparam int unsigned SpareElements = save_elements(0);

  // Counts and last flag of the head beat
  typedef struct packed {
    logic [Slots-1:0][CountBits-1:0] count;
    logic                            last;
  } head_t;

endpackage
