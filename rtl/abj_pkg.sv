// Shared configuration, bus types and descriptor fields of the decoder.
// Each shipped build uses only part of these constants.
// verilator lint_off UNUSEDPARAM
package abj_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned Lanes;          // LDPC lanes per pool row
    int unsigned Sisos;          // turbo SISO units
    int unsigned Queues;         // submission rings
    int unsigned MaxReads;       // AXI reads outstanding
    int unsigned MaxWrites;      // AXI writes outstanding
    int unsigned AxiAddrWidth;
    int unsigned AxiDataWidth;
    int unsigned AxiIdWidth;
    int unsigned AxilAddrWidth;
    int unsigned AxilDataWidth;
    int unsigned ReadBufBeats;   // DMA read realignment buffer
    int unsigned PrefetchDepth;  // descriptors held per ring
    int unsigned JobSlots;       // jobs in flight between start and completion
    int unsigned PoolRows;
    int unsigned PoolBanks;
    int unsigned LandingRows;
    int unsigned SignRows;
    int unsigned QFifoDepth;
    int unsigned EdgeListRows;
    int unsigned LlrWidth;       // channel and HARQ soft values
    int unsigned PostWidth;      // LDPC posteriors
    int unsigned MsgWidth;       // LDPC check messages, sign and magnitude
    int unsigned ExtWidth;       // turbo extrinsic values
  } abj_cfg_t;

  localparam abj_cfg_t AbjDefaultCfg = '{
    Lanes:         128,
    Sisos:         8,
    Queues:        4,
    MaxReads:      16,
    MaxWrites:     8,
    AxiAddrWidth:  48,
    AxiDataWidth:  256,
    AxiIdWidth:    4,
    AxilAddrWidth: 12,
    AxilDataWidth: 32,
    ReadBufBeats:  128,
    PrefetchDepth: 2,
    JobSlots:      4,
    PoolRows:      512,
    PoolBanks:     4,
    LandingRows:   256,
    SignRows:      1280,
    QFifoDepth:    32,
    EdgeListRows:  256,
    LlrWidth:      6,
    PostWidth:     8,
    MsgWidth:      6,
    ExtWidth:      8
  };

  // BUS WIDTHS OF THE DEFAULT CONFIGURATION
  localparam int unsigned AxiAddrBits  = AbjDefaultCfg.AxiAddrWidth;
  localparam int unsigned AxiDataBits  = AbjDefaultCfg.AxiDataWidth;
  localparam int unsigned AxiStrbBits  = AxiDataBits / 8;
  localparam int unsigned AxiIdBits    = AbjDefaultCfg.AxiIdWidth;
  localparam int unsigned AxilAddrBits = AbjDefaultCfg.AxilAddrWidth;
  localparam int unsigned AxilDataBits = AbjDefaultCfg.AxilDataWidth;
  localparam int unsigned AxilStrbBits = AxilDataBits / 8;

  typedef logic [AxiAddrBits-1:0]  axi_addr_t;
  typedef logic [AxiDataBits-1:0]  axi_data_t;
  typedef logic [AxiStrbBits-1:0]  axi_strb_t;
  typedef logic [AxiIdBits-1:0]    axi_id_t;
  typedef logic [AxilAddrBits-1:0] axil_addr_t;
  typedef logic [AxilDataBits-1:0] axil_data_t;
  typedef logic [AxilStrbBits-1:0] axil_strb_t;

  // AXI RESPONSES
  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExOkay = 2'b01,
    AxiRespSlvErr = 2'b10,
    AxiRespDecErr = 2'b11
  } axi_resp_e;

  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // AXI4 MANAGER
  typedef struct packed {
    axi_id_t     id;
    axi_addr_t   addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
  } axi_ax_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t    id;
    axi_data_t  data;
    logic [1:0] resp;
    logic       last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  // AXI4-LITE SUBORDINATE
  typedef struct packed {
    axil_addr_t addr;
    logic [2:0] prot;
  } axil_ax_t;

  typedef struct packed {
    axil_data_t data;
    axil_strb_t strb;
  } axil_w_t;

  typedef struct packed {
    axil_data_t data;
    logic [1:0] resp;
  } axil_r_t;

  typedef struct packed {
    axil_ax_t aw;
    logic     aw_valid;
    axil_w_t  w;
    logic     w_valid;
    logic     b_ready;
    axil_ax_t ar;
    logic     ar_valid;
    logic     r_ready;
  } axil_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic       b_valid;
    logic [1:0] b_resp;
    logic       ar_ready;
    logic       r_valid;
    axil_r_t    r;
  } axil_rsp_t;

  // DMA CLIENTS
  // Each client owns one AXI ID, so its transactions return in issue order.
  typedef enum logic [3:0] {
    DmaDesc     = 4'd0,  // descriptor fetch
    DmaTable    = 4'd1,  // code table, edge list, order table, code-block table
    DmaLlr      = 4'd2,  // channel LLRs
    DmaHarqRd   = 4'd3,  // HARQ soft buffer read
    DmaHarqWr   = 4'd4,  // HARQ soft buffer write
    DmaOut      = 4'd5,  // decoded bytes
    DmaResult   = 4'd6,  // code-block results
    DmaCpl      = 4'd7,  // completion entries
    DmaTurboIn  = 4'd8,  // turbo input streams
    DmaTurboOut = 4'd9,  // turbo decoded bytes
    DmaEncIn    = 4'd10, // encoder payload and code table
    DmaEncOut   = 4'd11  // encoder codeword bits
  } dma_client_e;

  localparam int unsigned DmaClients    = 12;
  localparam int unsigned DmaLenWidth   = 24;  // bytes per request
  localparam int unsigned JobIdWidth    = 2;

  typedef logic [JobIdWidth-1:0] job_id_t;

  typedef struct packed {
    axi_addr_t              addr;  // any byte address
    logic [DmaLenWidth-1:0] len;   // bytes, at least one
    job_id_t                job;
  } dma_req_t;

  // Read data leaves realigned, so byte 0 of the first beat is the byte at addr.
  typedef struct packed {
    axi_data_t  data;
    logic [5:0] bytes;  // valid bytes in this beat, 1 to 32
    logic       last;
    logic [1:0] resp;   // first failing AXI response of the beats behind it
    logic       killed; // beat was never read because its job was killed
  } dma_rd_t;

  typedef struct packed {
    axi_data_t data;
    logic      last;
  } dma_wr_t;

  typedef struct packed {
    logic [1:0] resp;   // first failing B response of the request
    logic       killed; // some bursts were dropped because the job was killed
  } dma_wr_rsp_t;

  // DESCRIPTORS
  localparam int unsigned DescBytes    = 64;
  localparam int unsigned CplBytes     = 32;
  localparam int unsigned CbEntryBytes = 16;

  typedef enum logic [7:0] {
    OpNone     = 8'd0,
    OpLdpc     = 8'd1,
    OpTurbo    = 8'd2,
    OpCodeLoad = 8'd3,
    OpLdpcEnc  = 8'd4
  } opcode_e;

  typedef enum logic [7:0] {
    StOk          = 8'd0,
    StDescError   = 8'd1,
    StUnsupported = 8'd2,
    StAborted     = 8'd3,
    StTimeout     = 8'd4,
    StSlvErr      = 8'd5,
    StDecErr      = 8'd6,
    StNoCodeTable = 8'd7,
    StTableError  = 8'd8
  } status_e;

  typedef enum logic [1:0] {
    HarqOff     = 2'd0,
    HarqFirst   = 2'd1,
    HarqCombine = 2'd2
  } harq_mode_e;

  // Word 0 of every descriptor
  typedef struct packed {
    logic [4:0] reserved;
    logic       tb_crc16;  // LDPC transport block CRC16 in place of CRC24A
    logic [4:0] maxit;
    logic       stop_crc;
    logic       stop_syn;
    logic [1:0] offset;    // LDPC min-sum offset
    logic [1:0] harq;
    logic [3:0] qm;
    logic [1:0] rv;
    logic       bg2;
    logic [7:0] opcode;
  } desc_ctrl_t;

  // LDPC descriptor in memory order, byte 0 at bit 0
  typedef struct packed {
    logic [63:0] order_addr;
    logic [63:0] cb_addr;
    logic [63:0] harq_wr_addr;
    logic [63:0] harq_rd_addr;
    logic [63:0] out_addr;
    logic [63:0] in_addr;
    logic [7:0]  layers;
    logic [7:0]  num_cb;
    logic [15:0] ncb;
    logic [1:0]  reserved3;
    logic [13:0] kprime;
    logic [6:0]  reserved2;
    logic [8:0]  z;
    logic [31:0] tag;
    desc_ctrl_t  ctrl;
  } ldpc_desc_t;

  // LDPC encode descriptor in memory order
  typedef struct packed {
    logic [183:0] reserved6;
    logic [7:0]   e_switch;   // first code block that takes E1
    logic [7:0]   reserved5;
    logic [23:0]  e1;
    logic [7:0]   reserved4;
    logic [23:0]  e0;
    logic [63:0]  out_addr;
    logic [63:0]  in_addr;
    logic [7:0]   reserved3;
    logic [7:0]   num_cb;
    logic [15:0]  ncb;
    logic [1:0]   reserved2;
    logic [13:0]  kprime;
    logic [6:0]   reserved1;
    logic [8:0]   z;
    logic [31:0]  tag;
    desc_ctrl_t   ctrl;
  } enc_desc_t;

  // Turbo descriptor in memory order
  typedef struct packed {
    logic [255:0] reserved5;
    logic [63:0]  out_addr;
    logic [63:0]  in_addr;
    logic [5:0]   reserved4;
    logic [9:0]   f2;
    logic [5:0]   reserved3;
    logic [9:0]   f1;
    logic [18:0]  reserved2;
    logic [12:0]  k;
    logic [31:0]  tag;
    logic [3:0]   reserved1;
    logic [1:0]   crc_sel;   // 0 none, 1 CRC24A, 2 CRC24B
    logic [4:0]   maxit;
    logic         stop_crc;
    logic [3:0]   ext_scale; // extrinsic scale in sixteenths, 0 means 16
    logic [7:0]   reserved0;
    logic [7:0]   opcode;
  } turbo_desc_t;

  // Code-load descriptor in memory order
  typedef struct packed {
    logic [319:0] reserved3;
    logic [63:0]  table_addr;
    logic [63:0]  reserved2;
    logic [31:0]  tag;
    logic [22:0]  reserved1;
    logic         bg2;
    logic [7:0]   opcode;
  } code_load_desc_t;

  // Completion entry in memory order
  typedef struct packed {
    logic [31:0] bank_stalls;
    logic [31:0] hazard_stalls;
    logic [31:0] decode_cycles;
    logic [31:0] syndrome_weight;
    logic [7:0]  reserved3;
    logic [7:0]  max_iterations;
    logic [15:0] total_iterations;
    logic [15:0] cb_done;
    logic [15:0] index;
    logic [4:0]  reserved2;
    logic        harq_incomplete;
    logic        cb_crc_all;
    logic        tb_crc_ok;
    logic [7:0]  opcode;
    logic [5:0]  reserved1;
    logic [1:0]  queue_id;
    logic [7:0]  status;
    logic [31:0] tag;
  } cpl_entry_t;

  // Code-block table entry in memory order, word 0 written by software
  typedef struct packed {
    logic [15:0] bank_stalls;
    logic [15:0] hazard_stalls;
    logic [31:0] decode_cycles;
    logic        done;
    logic [7:0]  reserved;
    logic [14:0] syndrome_weight;
    logic        reserved_flag;
    logic        syndrome_ok;
    logic        crc_ok;
    logic [4:0]  iterations;
    logic [31:0] e;
  } cb_entry_t;

  // JOB HAND-OFF
  typedef logic [8*DescBytes-1:0] desc_raw_t;

  // Opcode classes of a fetched descriptor, decoded by the descriptor checks. A descriptor whose
  // fetch failed has none.
  typedef struct packed {
    logic code_load;
    logic encode;     // LDPC_ENC, whether or not it passed its checks
    logic table_job;  // LDPC or LDPC_ENC, which take a code table
  } job_kind_t;

  typedef struct packed {
    job_id_t     id;        // job slot, reused after the completion is written
    logic [1:0]  queue_id;
    logic [15:0] index;     // ring index of the descriptor
    desc_raw_t   desc;
  } job_t;

  typedef struct packed {
    job_id_t     id;
    logic [7:0]  status;
    logic        tb_crc_ok;
    logic        cb_crc_all;
    logic        harq_incomplete;
    logic [15:0] cb_done;
    logic [15:0] total_iterations;
    logic [7:0]  max_iterations;
    logic [31:0] syndrome_weight;
    logic [31:0] decode_cycles;
    logic [31:0] hazard_stalls;
    logic [31:0] bank_stalls;
  } job_result_t;

  // LANDING AND POOL ROWS
  // A landing row holds one chunk of one block column of channel LLRs.
  localparam int unsigned LandingRowBits = AbjDefaultCfg.Lanes * AbjDefaultCfg.LlrWidth;
  localparam int unsigned PoolRowBits    = AbjDefaultCfg.Lanes * AbjDefaultCfg.PostWidth;

  // CHECK-NODE RECORD PER LANE
  // Offset-free minima of |Q|, the edge of min1 and the sign product.
  typedef struct packed {
    logic [4:0] min1;
    logic [4:0] min2;
    logic [4:0] idx;
    logic       sign;
  } cn_rec_t;

  // CODE TABLE
  localparam logic [31:0] CodeTableMagic = 32'h4350_444C;  // "LDPC" in memory order
  localparam int unsigned Bg1Edges = 316;
  localparam int unsigned Bg2Edges = 197;
  localparam int unsigned Bg1Rows  = 46;
  localparam int unsigned Bg2Rows  = 42;
  localparam int unsigned Bg1Cols  = 68;
  localparam int unsigned Bg2Cols  = 52;

  // LDPC ARITHMETIC
  localparam int signed LlrMax  = 31;
  localparam int signed PostMax = 127;

  // TURBO
  localparam int unsigned TurboMaxK       = 6144;
  localparam int unsigned TurboKBits      = 13;
  localparam int unsigned TurboStepBits   = 10;   // step within a segment, M = K/8 <= 768
  localparam int unsigned TurboWindow     = 32;   // sliding-window length in steps
  localparam int unsigned TurboStates     = 8;
  localparam int unsigned TurboInBits     = 6;    // channel values, sat6 of the input bytes
  localparam int unsigned TurboExtBits    = 8;    // stored extrinsic values
  localparam int unsigned TurboMetricBits = 12;   // state metrics, held modulo 2^12
  localparam int signed   TurboMetricInf  = 512;  // start metric of the excluded states

  // MEMORY OVERRIDE PORTS
  // The turbo decoder drives the shared macros directly while it owns them. One request per
  // single-port macro, or per read and write side of a register file.
  localparam int unsigned MacroBits     = 64;
  localparam int unsigned PoolMacros    = 64;     // 4 banks of 16, 128 words each
  localparam int unsigned LandMacros    = 12;     // 256 words each
  localparam int unsigned QFifoBits     = 1152;   // turbo share of the Q FIFO entry
  localparam int unsigned QFifoWords    = 32;

  typedef struct packed {
    logic                 en;
    logic                 we;
    logic [7:0]           addr;   // word, of which pool macros use bits 6:0
    logic [MacroBits-1:0] wdata;
  } macro_req_t;

  typedef struct packed {
    logic                 re;
    logic [4:0]           raddr;
    logic                 we;
    logic [4:0]           waddr;
    logic [QFifoBits-1:0] wdata;
  } qfifo_req_t;

endpackage
// verilator lint_on UNUSEDPARAM
