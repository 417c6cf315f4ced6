// Store layout and block hand-off of the LDPC encoder.
// verilator lint_off UNUSEDPARAM
package abj_enc_pkg;

  // STORE
  // One row holds one block column of Z bits, bit k of the column at bit k of the row.
  localparam int unsigned StoreRows     = 128;
  localparam int unsigned StoreBits     = 384;
  localparam int unsigned StoreAddrBits = $clog2(StoreRows);

  typedef logic [StoreAddrBits-1:0] store_addr_t;
  typedef logic [StoreBits-1:0]     store_row_t;

  // Systematic columns alternate between two banks, so that the next block lands while the
  // current one is encoded and rate matched. Parity column j sits at ParityBase + j - Kb.
  localparam int unsigned SysRows    = 22;
  localparam int unsigned SysBase0   = 0;
  localparam int unsigned SysBase1   = SysRows;
  localparam int unsigned ParityBase = 2 * SysRows;
  localparam int unsigned ParityRows = 46;
  localparam int unsigned EdgeBase   = ParityBase + ParityRows;
  localparam int unsigned EdgeRows   = 15;

  // EDGE LIST
  // Records in table order (by row, then column), 22 to a store row from bit 0 up. The shift is
  // already reduced modulo Z, and the last record of a base-graph row carries the row end.
  localparam int unsigned EdgesPerRow = 22;
  localparam int unsigned ColBits     = 7;
  localparam int unsigned ShiftBits   = 9;

  typedef struct packed {
    logic                 row_end;
    logic [ColBits-1:0]   col;
    logic [ShiftBits-1:0] shift;
  } edge_rec_t;

  localparam int unsigned EdgeRecBits = $bits(edge_rec_t);

  // CIRCULAR BUFFER AND OUTPUT
  localparam int unsigned PosBits  = 15;  // positions of the circular buffer, Ncb <= 25,344
  localparam int unsigned EBits    = 24;  // E of one code block
  localparam int unsigned GBits    = 32;  // codeword bits of one job

  typedef logic [PosBits-1:0] pos_t;

  // BLOCK HAND-OFF
  // Everything the parity engine and the rate matcher need for one code block. Positions count
  // in the circular buffer, which starts at column 2 of the codeword.
  typedef struct packed {
    logic              bg2;
    logic [8:0]        z;
    logic              sys_bank;     // systematic columns at SysBase1
    logic [ColBits-1:0] last_col;    // last codeword column that the bit selection reads
    pos_t              ncb;
    pos_t              k0;
    pos_t              fill_start;   // K' - 2Z, first filler position
    pos_t              fill_end;     // K - 2Z, first position past the filler
    logic [EBits-1:0]  e;            // bits of this block, 0 when it sends none
    logic [EBits-1:0]  e_per_qm;     // E / Qm
    logic [3:0]        qm;
    logic              first;        // first code block of the job
    logic              last;         // last code block of the job
  } enc_block_t;

endpackage
// verilator lint_on UNUSEDPARAM
