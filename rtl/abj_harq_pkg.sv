// Code-block command and column record of the HARQ combiner.
package abj_harq_pkg;

  localparam int unsigned Elements = 384;  // largest lifting size
  localparam int unsigned ElemBits = $clog2(Elements);
  localparam int unsigned PosBits = 15;  // circular-buffer position, Ncb <= 25,344
  localparam int unsigned BitPosBits = 18;  // bit of the soft buffer, 6 Ncb
  localparam int unsigned ByteBits = 15;  // byte of the soft buffer
  localparam int unsigned ColLenBits = 9;  // bytes of one column or read group, at most 481
  localparam int unsigned ColBeats = 10;  // client beats of one column or group
  localparam int unsigned CostBits = 5;  // bus beats of one group read, at most 16
  localparam int unsigned RowAddrBits = 9;
  localparam int unsigned SoftBits = 6;
  localparam int unsigned IndexBits = 8;  // code block r
  localparam int unsigned ZBits = 9;
  localparam int unsigned ChunkBits = 3;
  localparam int unsigned LaneBits = 8;
  localparam int unsigned KprimeBits = 14;
  localparam int unsigned NcbBits = 16;
  localparam int unsigned OffsetBits = 3;
  localparam int unsigned GroupBits = 9;  // columns of one request group, up to 320
  localparam int unsigned StoreBeats = 20;  // write beats held by the packer, in two banks

  // Code block from the loader, handed over with its rate recovery
  typedef struct packed {
    abj_pkg::harq_mode_e   mode;     // HarqFirst or HarqCombine
    logic                  e_zero;   // E_r = 0, rows come from the buffer alone
    abj_pkg::job_id_t      job;
    logic [IndexBits-1:0]  index;    // code block r
    logic                  bg2;
    logic [ZBits-1:0]      z;
    logic [ChunkBits-1:0]  chunks;   // C
    logic [LaneBits-1:0]   lanes;    // L
    logic [LaneBits-1:0]   active;   // M
    logic [KprimeBits-1:0] kprime;
    logic [NcbBits-1:0]    ncb;      // 0 means the full N
    abj_pkg::axi_addr_t    rd_addr;  // HARQ_RD_ADDR of the job
    abj_pkg::axi_addr_t    wr_addr;  // HARQ_WR_ADDR of the job
  } harq_cb_t;

  // Block column, with its landing rows and its bytes in both soft buffers
  typedef struct packed {
    logic                   last;
    logic [RowAddrBits-1:0] row;      // landing row of chunk 0
    logic [ElemBits:0]      count;    // elements below Ncb, 1 to Z
    logic [ElemBits:0]      fill;     // first filler element, all ones for none
    logic [OffsetBits-1:0]  offset;   // bit of element 0 within its byte
    abj_pkg::axi_addr_t     rd_addr;
    logic [ColLenBits-1:0]  rd_len;
    logic [CostBits-1:0]    rd_cost;  // bus beats the read reserves
    abj_pkg::axi_addr_t     wr_addr;  // byte that holds element 0
    logic [ColLenBits-1:0]  wr_len;   // whole bytes, the tail goes with the next column
    logic                   group_last;  // last column of its read group
    logic                   write_last;  // last column of its write group
    logic                   filler_group;  // its read group holds filler only and is not read
    logic [ColLenBits-1:0]  group_at;    // first read byte, counted from the group's first
  } harq_col_t;

endpackage
