// Burst records and helpers shared by the DMA read and write paths.
package abj_dma_pkg;

  localparam int unsigned BeatBytes = abj_pkg::AxiDataBits / 8;
  localparam int unsigned OffsetBits = $clog2(BeatBytes);
  localparam int unsigned BeatAddrBits = abj_pkg::AxiAddrBits - OffsetBits;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned PageBits = $clog2(PageBeats);
  localparam int unsigned BurstBits = $clog2(MaxBurstBeats + 1);
  // A request of 2^24-1 bytes at offset 31 spans 2^19+1 beats.
  localparam int unsigned ReqBeatBits = abj_pkg::DmaLenWidth - OffsetBits + 1;

  typedef logic [BeatAddrBits-1:0] beat_addr_t;
  typedef logic [OffsetBits-1:0] offset_t;
  typedef logic [OffsetBits:0] bytes_t;  // 1 to BeatBytes
  typedef logic [BurstBits-1:0] burst_len_t;  // 1 to MaxBurstBeats

  // What the data paths need to know of a burst, in issue order per client.
  typedef struct packed {
    burst_len_t beats;
    logic       first;       // first burst of its request
    logic       last;        // last burst of its request
    offset_t    offset;      // request address within its beat
    bytes_t     tail_bytes;  // valid bytes of the final client beat
    logic       flush;       // final client beat of a read needs no further bus beat
    logic       killed;
  } shape_t;

  typedef struct packed {
    beat_addr_t beat_addr;  // first beat of the burst
    shape_t     shape;
  } burst_t;

  // EXOKAY counts as OKAY.
  function automatic logic [1:0] plain_resp(input logic [1:0] resp);
    return (resp == abj_pkg::AxiRespExOkay) ? abj_pkg::AxiRespOkay : resp;
  endfunction

  // The earlier failing response is kept, whatever the later one is.
  function automatic logic [1:0] first_resp(input logic [1:0] earlier, input logic [1:0] later);
    return earlier[1] ? earlier : plain_resp(later);
  endfunction

endpackage
