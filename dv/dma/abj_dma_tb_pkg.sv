// Testbench arithmetic mixes 32-bit counters with 64-bit addresses on purpose.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package abj_dma_tb_pkg;

  typedef longint unsigned addr_t;

  // MEMORY
  // Bytes never written read as a fixed hash of their address.
  byte unsigned mem[addr_t];
  longint unsigned pattern_seed = 64'h1234_5678;

  function automatic byte unsigned pattern(addr_t a);
    longint unsigned h;
    h = (a ^ pattern_seed) * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (h >> 29);
    return h[7:0];
  endfunction

  function automatic byte unsigned mem_read(addr_t a);
    if (mem.exists(a)) begin
      return mem[a];
    end
    return pattern(a);
  endfunction

  // Write data of a request, a hash of the byte address and the request tag.
  function automatic byte unsigned write_byte(addr_t a, int unsigned tag);
    longint unsigned h;
    h = (a + 64'(tag) * 64'h1_0000_0001) * 64'hC2B2_AE3D_27D4_EB4F;
    h = h ^ (h >> 31);
    return h[15:8];
  endfunction

  // ERROR MAP
  // Beats listed in err_beats answer with their response code. With errors on, a fixed sparse
  // set of 32-byte beats also answers SLVERR or DECERR.
  bit         err_enable = 1'b0;
  logic [1:0] err_beats  [addr_t];

  function automatic logic [1:0] beat_resp(addr_t a);
    addr_t beat;
    beat = a >> 5;
    if (err_beats.exists(beat)) begin
      return err_beats[beat];
    end
    if (!err_enable) begin
      return 2'b00;
    end
    if (beat % 61 == 7) begin
      return 2'b10;
    end
    if (beat % 67 == 13) begin
      return 2'b11;
    end
    return 2'b00;
  endfunction

  // The earlier failing response is kept, and EXOKAY counts as OKAY.
  function automatic logic [1:0] first(logic [1:0] earlier, logic [1:0] later);
    return earlier[1] ? earlier : ((later == 2'b01) ? 2'b00 : later);
  endfunction

  // First failing response of the bus beats that hold bytes [a, a + n).
  function automatic logic [1:0] span_resp(addr_t a, int unsigned n);
    logic [1:0] r;
    r = 2'b00;
    for (addr_t beat = a >> 5; beat <= (a + n - 1) >> 5; beat++) begin
      r = first(r, beat_resp(beat << 5));
    end
    return r;
  endfunction

  // BUS AND CLIENT KNOBS, in percent per cycle
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 80;
  int unsigned r_valid_pct = 80;
  int unsigned b_valid_pct = 80;
  int unsigned lat_min = 2;
  int unsigned lat_max = 40;
  bit interleave = 1'b1;
  int unsigned rd_ready_pct = 80;
  int unsigned wr_valid_pct = 85;
  int unsigned rsp_ready_pct = 70;
  int unsigned req_pct = 60;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Open transactions seen by the memory
  int unsigned mem_reads_open;
  int unsigned mem_writes_open;

  // REQUESTS
  typedef struct {
    addr_t       addr;
    int unsigned len;
    int unsigned job;
    int unsigned tag;
  } req_t;

  req_t todo[abj_pkg::DmaClients][$];
  int unsigned open_count[abj_pkg::DmaClients];  // accepted, not yet checked
  int unsigned done_count[abj_pkg::DmaClients];

  // KILL BOOKKEEPING AND STATISTICS
  longint unsigned cycle;
  int unsigned killed_beats;
  int unsigned partial_reads;
  int unsigned partial_writes;
  int unsigned killed_writes;
  int unsigned error_beats;
  int unsigned whole_kills;

endpackage
