// HARQ combiner against the DMA and an AXI memory, checked with a reference of its own.
// Testbench arithmetic mixes 32-bit counters with 64-bit addresses on purpose.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module abj_harq_tb;
  import abj_dma_tb_pkg::*;
  import abj_harq_pkg::*;

  localparam int unsigned Lanes = 128;
  localparam int unsigned Rows = 264;
  localparam int unsigned MaxPos = 66 * 384;
  localparam int unsigned Slots = 4;
  localparam longint unsigned Watchdog = 3_000_000;
  localparam int unsigned Margin = 48;  // bytes checked on each side of a write buffer

  localparam int unsigned LiftSizes[51] = '{
      2,
      3,
      4,
      5,
      6,
      7,
      8,
      9,
      10,
      11,
      12,
      13,
      14,
      15,
      16,
      18,
      20,
      22,
      24,
      26,
      28,
      30,
      32,
      36,
      40,
      44,
      48,
      52,
      56,
      60,
      64,
      72,
      80,
      88,
      96,
      104,
      112,
      120,
      128,
      144,
      160,
      176,
      192,
      208,
      224,
      240,
      256,
      288,
      320,
      352,
      384
  };

  // CLOCK, RESET AND CONTROL
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  logic [3:0] job_kill = '0;
  string test_name;
  int unsigned checks = 0;
  int unsigned failures = 0;

  function automatic void fail(string text);
    failures++;
    $error("FAIL %s", text);
  endfunction

  always #1ns clk = !clk;

  always @(negedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      fail($sformatf("watchdog: %0d cycles", cycle));
      $finish;
    end
  end

  // DUT
  logic                                    cb_valid = 1'b0;
  logic                                    cb_ready;
  harq_cb_t                                cb;
  logic                                    land_done = 1'b0;
  logic                                    cb_done;
  logic                                    abort = 1'b0;
  logic                                    job_clear = 1'b0;
  abj_pkg::job_id_t                        job_clear_id = '0;
  logic             [      Slots-1:0]      wr_open;
  logic             [      Slots-1:0][7:0] blocks_ok;
  logic                                    rd_err_valid;
  logic             [            1:0]      rd_err_resp;
  logic                                    wr_err_valid;
  abj_pkg::job_id_t                        wr_err_job;
  logic             [            1:0]      wr_err_resp;
  logic                                    lb_en;
  logic                                    lb_we;
  logic             [RowAddrBits-1:0]      lb_addr;
  logic             [      Lanes-1:0][5:0] lb_wdata;
  logic             [      Lanes-1:0][5:0] lb_rdata;

  localparam int unsigned Clients = abj_pkg::DmaClients;
  localparam int unsigned RdClient = abj_pkg::DmaHarqRd;
  localparam int unsigned WrClient = abj_pkg::DmaHarqWr;

  wire                    [Clients-1:0] rd_req_valid;
  logic                   [Clients-1:0] rd_req_ready;
  wire abj_pkg::dma_req_t [Clients-1:0] rd_req;
  logic                   [Clients-1:0] rd_valid;
  wire                    [Clients-1:0] rd_ready;
  abj_pkg::dma_rd_t       [Clients-1:0] rd;
  wire                    [Clients-1:0] wr_req_valid;
  logic                   [Clients-1:0] wr_req_ready;
  wire abj_pkg::dma_req_t [Clients-1:0] wr_req;
  wire                    [Clients-1:0] wr_valid;
  logic                   [Clients-1:0] wr_ready;
  wire abj_pkg::dma_wr_t  [Clients-1:0] wr;
  logic                   [Clients-1:0] wr_rsp_valid;
  wire                    [Clients-1:0] wr_rsp_ready;
  abj_pkg::dma_wr_rsp_t   [Clients-1:0] wr_rsp;
  abj_pkg::axi_req_t                    axi_req;
  abj_pkg::axi_rsp_t                    axi_rsp;
  logic                                 dma_idle;

  abj_harq u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .cb_valid_i    (cb_valid),
      .cb_ready_o    (cb_ready),
      .cb_i          (cb),
      .land_done_i   (land_done),
      .cb_done_o     (cb_done),
      .abort_i       (abort),
      .job_clear_i   (job_clear),
      .job_clear_id_i(job_clear_id),
      .wr_open_o     (wr_open),
      .blocks_ok_o   (blocks_ok),
      .rd_err_valid_o(rd_err_valid),
      .rd_err_resp_o (rd_err_resp),
      .wr_err_valid_o(wr_err_valid),
      .wr_err_job_o  (wr_err_job),
      .wr_err_resp_o (wr_err_resp),
      .rd_req_valid_o(rd_req_valid[RdClient]),
      .rd_req_ready_i(rd_req_ready[RdClient]),
      .rd_req_o      (rd_req[RdClient]),
      .rd_valid_i    (rd_valid[RdClient]),
      .rd_ready_o    (rd_ready[RdClient]),
      .rd_i          (rd[RdClient]),
      .wr_req_valid_o(wr_req_valid[WrClient]),
      .wr_req_ready_i(wr_req_ready[WrClient]),
      .wr_req_o      (wr_req[WrClient]),
      .wr_valid_o    (wr_valid[WrClient]),
      .wr_ready_i    (wr_ready[WrClient]),
      .wr_o          (wr[WrClient]),
      .wr_rsp_valid_i(wr_rsp_valid[WrClient]),
      .wr_rsp_ready_o(wr_rsp_ready[WrClient]),
      .wr_rsp_i      (wr_rsp[WrClient]),
      .lb_en_o       (lb_en),
      .lb_we_o       (lb_we),
      .lb_addr_o     (lb_addr),
      .lb_wdata_o    (lb_wdata),
      .lb_rdata_i    (lb_rdata)
  );

  // Only the two HARQ clients are driven.
  for (genvar c = 0; c < Clients; c++) begin : g_idle_client
    if (c != RdClient) begin : g_rd
      assign rd_req_valid[c] = 1'b0;
      assign rd_req[c]       = '0;
      assign rd_ready[c]     = 1'b0;
    end
    if (c != WrClient) begin : g_wr
      assign wr_req_valid[c] = 1'b0;
      assign wr_req[c]       = '0;
      assign wr_valid[c]     = 1'b0;
      assign wr[c]           = '0;
      assign wr_rsp_ready[c] = 1'b0;
    end
  end

  abj_dma u_dma (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .quiesce_i     (1'b0),
      .idle_o        (dma_idle),
      .job_kill_i    (job_kill),
      .job_error_o   (),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i      (rd_req),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_o          (rd),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_req_i      (wr_req),
      .wr_valid_i    (wr_valid),
      .wr_ready_o    (wr_ready),
      .wr_i          (wr),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_ready_i(wr_rsp_ready),
      .wr_rsp_o      (wr_rsp),
      .m_axi_req_o   (axi_req),
      .m_axi_rsp_i   (axi_rsp)
  );

  abj_dma_mem #(
      .WriteIds(16'h02F0)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // LANDING BUFFER
  logic [5:0] land[Rows][Lanes];

  always @(posedge clk) begin
    if (lb_en && lb_we) begin
      for (int i = 0; i < Lanes; i++) land[lb_addr][i] <= lb_wdata[i];
    end
    if (lb_en && !lb_we) begin
      for (int i = 0; i < Lanes; i++) lb_rdata[i] <= land[lb_addr][i];
    end
  end

  // BLOCK PARAMETERS
  typedef struct {
    int              bg2;
    int              z;
    int              kprime;
    int              ncb_field;
    int              mode;
    int              e0;
    int              job;
    int              index;
    longint unsigned rd_addr;
    longint unsigned wr_addr;
    int              ncb;
    int              fill_lo;
    int              fill_hi;
    int              chunks;
    int              lanes;
    int              active;
    int              landed;
    int              stride;
    int              nbytes;
  } blk_t;

  function automatic blk_t derive(blk_t b);
    int period;
    b.ncb     = (b.ncb_field != 0) ? b.ncb_field : (b.bg2 ? 50 : 66) * b.z;
    b.fill_lo = b.kprime - 2 * b.z;
    b.fill_hi = (b.bg2 ? 8 : 20) * b.z;
    if (b.z <= 128) begin
      b.chunks = 1;
    end else if (b.z <= 256) begin
      b.chunks = 2;
    end else if (b.z == 320 || b.z == 352) begin
      b.chunks = 4;
    end else begin
      b.chunks = 3;
    end
    b.lanes = b.z / b.chunks;
    if (b.lanes % 2 == 1) period = 8 * b.lanes;
    else if (b.lanes % 4 == 2) period = 4 * b.lanes;
    else if (b.lanes % 8 == 4) period = 2 * b.lanes;
    else period = b.lanes;
    b.active = (128 / period) * period;
    b.landed = (b.ncb + b.z - 1) / b.z;
    b.nbytes = (6 * b.ncb + 7) / 8;
    b.stride = (b.nbytes + 31) / 32 * 32;
    return b;
  endfunction

  function automatic harq_cb_t command(blk_t b);
    harq_cb_t c;
    c.mode    = (b.mode == 2) ? abj_pkg::HarqCombine : abj_pkg::HarqFirst;
    c.e_zero  = b.e0[0];
    c.job     = abj_pkg::job_id_t'(b.job);
    c.index   = 8'(b.index);
    c.bg2     = b.bg2[0];
    c.z       = 9'(b.z);
    c.chunks  = 3'(b.chunks);
    c.lanes   = 8'(b.lanes);
    c.active  = 8'(b.active);
    c.kprime  = 14'(b.kprime);
    c.ncb     = 16'(b.ncb_field);
    c.rd_addr = abj_pkg::axi_addr_t'(b.rd_addr);
    c.wr_addr = abj_pkg::axi_addr_t'(b.wr_addr);
    return c;
  endfunction

  function automatic bit is_filler(blk_t b, int p);
    return p >= b.fill_lo && p < b.fill_hi;
  endfunction

  function automatic int sat6(int v);
    if (v > 31) return 31;
    if (v < -31) return -31;
    return v;
  endfunction

  // EXPECTED MEMORY
  // The bytes every write should leave, kept apart from the memory so that a retransmission's
  // stored values come from what the earlier job must have written, not from what has landed.
  byte unsigned exp_mem[addr_t];
  int index_base = 0;  // r of a job's first block, so that every bit of r * S is used

  function automatic byte unsigned expected_byte(addr_t a);
    if (!exp_mem.exists(a)) exp_mem[a] = mem_read(a);
    return exp_mem[a];
  endfunction

  function automatic int stored_value(addr_t base, int p);
    int v = 0;
    for (int t = 0; t < 6; t++) begin
      int bit_index = 6 * p + t;
      v |= ((expected_byte(base + bit_index / 8) >> (bit_index % 8)) & 1) << t;
    end
    return (v >= 32) ? v - 64 : v;
  endfunction

  // Bytes of a disrupted write: each must end as its old or its new value.
  typedef struct {
    addr_t        addr;
    byte unsigned old_value;
    byte unsigned new_value;
    int           job;
  } either_t;

  either_t uncertain[$];

  // REFERENCE
  int fresh_value[MaxPos];  // rate recovery's soft values of the current block
  int combined[MaxPos];
  logic [5:0] land_before[Rows][Lanes];

  function automatic int row_value(blk_t b, int row, int lane, ref int values[MaxPos]);
    int col;
    int chunk;
    int p;
    if (lane >= b.active) return 0;
    col   = row / b.chunks;
    chunk = row % b.chunks;
    p     = col * b.z + (lane % b.lanes) * b.chunks + chunk;
    return (p < b.ncb) ? values[p] : 0;
  endfunction

  // Rate recovery's part: values with heavy ends so that sums saturate, +31 at filler.
  task automatic make_soft(blk_t b);
    for (int p = 0; p < MaxPos; p++) begin
      int pick;
      pick = $urandom_range(9);
      if (p >= b.ncb) fresh_value[p] = 0;
      else if (is_filler(b, p)) fresh_value[p] = 31;
      else if (pick < 2) fresh_value[p] = 31;
      else if (pick < 4) fresh_value[p] = -31;
      else if (pick == 4) fresh_value[p] = 0;
      else fresh_value[p] = $urandom_range(62) - 31;
    end
    for (int row = 0; row < Rows; row++) begin
      for (int i = 0; i < Lanes; i++) begin
        if (!b.e0 && row < b.landed * b.chunks)
          land[row][i] = 6'(row_value(b, row, i, fresh_value));
        else land[row][i] = 6'($urandom);
        land_before[row][i] = land[row][i];
      end
    end
  endtask

  // Combined values and the bytes the block writes, from the expected memory.
  task automatic make_reference(blk_t b, output byte unsigned bytes[$]);
    addr_t rd_base = b.rd_addr + longint'(b.index) * b.stride;
    bytes.delete();
    for (int p = 0; p < b.ncb; p++) begin
      int fresh = b.e0 ? 0 : fresh_value[p];
      if (is_filler(b, p)) combined[p] = 31;
      else if (b.mode == 2) combined[p] = sat6(stored_value(rd_base, p) + fresh);
      else combined[p] = fresh;
    end
    for (int k = 0; k < b.nbytes; k++) bytes.push_back(8'h00);
    for (int p = 0; p < b.ncb; p++) begin
      int v = is_filler(b, p) ? 0 : combined[p] & 63;
      for (int t = 0; t < 6; t++) begin
        int bit_index = 6 * p + t;
        bytes[bit_index/8] |= 8'(((v >> t) & 1) << (bit_index % 8));
      end
    end
  endtask

  task automatic check_rows(blk_t b, string what);
    int errors = 0;
    for (int row = 0; row < Rows; row++) begin
      for (int i = 0; i < Lanes; i++) begin
        int want;
        want = (row < b.landed * b.chunks) ? (row_value(b, row, i, combined) & 63) :
            int'(land_before[row][i]);
        if (int'(land[row][i]) != want) begin
          if (errors < 5)
            fail($sformatf(
                 "%s: landing row %0d lane %0d is %0d, expected %0d",
                 what,
                 row,
                 i,
                 $signed(
                     land[row][i]
                 ),
                 $signed(
                     6'(want)
                 )
                 ));
          errors++;
        end
      end
    end
    checks++;
  endtask

  // CLIENT MONITOR
  // Write requests belong to the block the combiner holds. A block's buffer is complete when
  // OKAY responses without a kill cover all its bytes.
  typedef struct {
    int job;
    int block;
    int len;
    int column_bytes;
  } open_wr_t;

  open_wr_t open_writes               [    $];
  int       block_id = -1;
  int       block_job                 [int];
  int       block_bytes_ok            [int];
  int       block_bytes_need          [int];
  bit       block_bad                 [int];
  int       expected_ok               [Slots];
  int       write_requests = 0;
  bit       land_final = 1'b0;
  bit       land_write_allowed = 1'b0;
  bit       done_seen = 1'b0;
  bit       rd_err_seen = 1'b0;
  bit       wr_err_seen = 1'b0;
  int       wr_err_job_seen = -1;
  int       current_job = -1;

  // REQUEST SHAPES
  // A group is the largest number of whole columns with at most GroupPositions positions, but a
  // write group is three columns at Z = 352 and 384. The write of a group covers the whole bytes
  // of its columns, the bits of a partial last byte going with the next group. The read runs from
  // the byte of its first element to the byte of its last, so neighbouring reads can share a
  // byte. The last group of a block ends at the block's last byte.
  localparam int unsigned GroupPositions = 640;
  localparam int unsigned MaxReadBytes = 6 * GroupPositions / 8 + 1;
  localparam int unsigned MaxWriteBytes = 6 * 3 * 384 / 8;

  function automatic int group_columns(bit write, int z);
    if (write && (z == 352 || z == 384)) return 3;
    return GroupPositions / z;
  endfunction

  // A read group whose positions below Ncb are all filler is not read.
  function automatic bit filler_group(blk_t b, int first);
    int lo = first * b.z;
    int hi = (first + group_columns(1'b0, b.z)) * b.z;
    if (hi > b.ncb) hi = b.ncb;
    return lo >= b.fill_lo && hi <= b.fill_hi;
  endfunction

  function automatic int write_group_bytes(blk_t b);
    return (6 * group_columns(1'b1, b.z) * b.z + 7) / 8;
  endfunction

  blk_t     cur_blk;
  bit       cur_valid = 1'b0;
  int       wr_next;
  int       rd_next;
  int       wr_column;  // first column of the next group
  int       rd_column;
  int       rd_lens                   [$];
  bit       rd_bad_beat;
  int       shape_span = 0;  // requests of more than one column
  int       shape_partial = 0;  // requests that end inside an element
  int       shape_filler = 0;  // requests whose inner bytes hold the first filler position
  int       shape_ncb = 0;  // several columns up to a limited Ncb
  int       shape_rd_err = 0;  // error beats on reads of several columns
  int       shape_wr_err = 0;  // error responses on writes of several columns
  int       shape_kill_open = 0;  // kills while a group is part written
  int       shape_skipped = 0;  // read groups of filler only, passed over

  // Read groups of filler only are passed over, counted once each.
  task automatic skip_filler_groups();
    while (rd_column < cur_blk.landed && filler_group(cur_blk, rd_column)) begin
      rd_column += group_columns(1'b0, cur_blk.z);
      shape_skipped++;
    end
  endtask

  function automatic int column_bytes(blk_t b);
    return (6 * b.z + 7) / 8 + 1;
  endfunction

  task automatic shape_request(bit write, longint unsigned addr, int len);
    blk_t b = cur_blk;
    longint unsigned base = (write ? b.wr_addr : b.rd_addr) + longint'(b.index) * b.stride;
    int offset = int'(addr - base);
    int end_byte = offset + len;
    int fill_byte = 6 * b.fill_lo / 8;
    int first;
    int after;
    int want_offset;
    int want_end;
    string what = write ? "write" : "read";
    if (!cur_valid) begin
      fail($sformatf("%s request with no block held", what));
      return;
    end
    if (!write) skip_filler_groups();
    first = write ? wr_column : rd_column;
    after = first + group_columns(write, b.z);
    want_offset = 6 * first * b.z / 8;

    // expected group
    if (after >= b.landed) want_end = b.nbytes;
    else if (write) want_end = 6 * after * b.z / 8;
    else want_end = (6 * after * b.z + 7) / 8;
    if (offset != want_offset || end_byte != want_end)
      fail($sformatf(
           "%s request of bytes %0d to %0d of the block, expected %0d to %0d (columns %0d to %0d, Z = %0d)",
           what, offset, end_byte - 1, want_offset, want_end - 1, first,
           (after < b.landed ? after : b.landed) - 1, b.z));
    if (len < 1 || len > (write ? MaxWriteBytes : MaxReadBytes) || end_byte > b.nbytes)
      fail($sformatf("%s request of %0d bytes at byte %0d of %0d", what, len, offset, b.nbytes));
    if (write) begin
      wr_next   = end_byte;
      wr_column = after;
    end else begin
      rd_next   = end_byte;
      rd_column = after;
    end

    if (len > column_bytes(b)) shape_span++;
    if (end_byte < b.nbytes && (8 * end_byte) % 6 != 0) shape_partial++;
    if (b.fill_lo < b.fill_hi && b.fill_lo < b.ncb && fill_byte > offset && fill_byte < end_byte - 1)
      shape_filler++;
    if (end_byte == b.nbytes && b.ncb < (b.bg2 ? 50 : 66) * b.z && len > column_bytes(b))
      shape_ncb++;
  endtask

  always @(posedge clk) begin
    if (rst_ni) begin
      if (rd_req_valid[RdClient] && rd_req_ready[RdClient]) begin
        shape_request(1'b0, rd_req[RdClient].addr, int'(rd_req[RdClient].len));
        rd_lens.push_back(int'(rd_req[RdClient].len));
      end
      if (rd_valid[RdClient] && rd_ready[RdClient] && rd_lens.size() != 0) begin
        if (rd[RdClient].resp[1] && !rd[RdClient].killed) rd_bad_beat = 1'b1;
        if (rd[RdClient].last) begin
          if (rd_bad_beat && rd_lens[0] > column_bytes(cur_blk)) shape_rd_err++;
          rd_bad_beat = 1'b0;
          void'(rd_lens.pop_front());
        end
      end
      if (rd_req_valid[RdClient] && rd_req_ready[RdClient]) begin
        foreach (open_writes[k]) begin
          if (open_writes[k].job != int'(rd_req[RdClient].job))
            fail($sformatf(
                 "order: read of job %0d while a write of job %0d has no response",
                 rd_req[RdClient].job,
                 open_writes[k].job
                 ));
        end
      end
      if (wr_req_valid[WrClient] && wr_req_ready[WrClient]) begin
        shape_request(1'b1, wr_req[WrClient].addr, int'(wr_req[WrClient].len));
        open_writes.push_back('{job: int'(wr_req[WrClient].job), block: block_id,
                              len: int'(wr_req[WrClient].len),
                              column_bytes: column_bytes(cur_blk)});
        write_requests++;
      end
      if (wr_rsp_valid[WrClient] && wr_rsp_ready[WrClient]) begin
        open_wr_t w;
        if (open_writes.size() == 0) begin
          fail($sformatf("write response with no request open"));
        end else begin
          w = open_writes.pop_front();
          if (wr_rsp[WrClient].killed || wr_rsp[WrClient].resp[1]) begin
            block_bad[w.block] = 1'b1;
            if (!wr_rsp[WrClient].killed && w.len > w.column_bytes) shape_wr_err++;
          end else begin
            block_bytes_ok[w.block] += w.len;
            if (!block_bad[w.block] && block_bytes_ok[w.block] == block_bytes_need[w.block])
              expected_ok[w.job]++;
          end
        end
      end
      if (lb_en && !land_final)
        fail($sformatf("landing row %0d accessed before it was final", lb_addr));
      if (lb_en && lb_we && !land_write_allowed)
        fail($sformatf("landing row %0d written in first transmission", lb_addr));
      if (cb_done) begin
        done_seen = 1'b1;
        if (wr_next != cur_blk.nbytes)
          fail($sformatf("block done after %0d of %0d bytes requested", wr_next, cur_blk.nbytes));
        if (cur_blk.mode == 2) begin
          skip_filler_groups();
          if (rd_column < cur_blk.landed)
            fail($sformatf("block done after reading up to column %0d of %0d, byte %0d of %0d",
                           rd_column, cur_blk.landed, rd_next, cur_blk.nbytes));
        end
      end
      if (rd_err_valid) rd_err_seen = 1'b1;
      if (wr_err_valid) begin
        wr_err_seen = 1'b1;
        wr_err_job_seen = int'(wr_err_job);
      end
    end
  end

  task automatic clear_monitor();
    open_writes.delete();
    rd_lens.delete();
    rd_bad_beat = 1'b0;
    for (int s = 0; s < Slots; s++) expected_ok[s] = 0;
  endtask

  // SEQUENCING
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Waits for every write response, then settles the disrupted bytes and compares memory.
  task automatic settle(string what);
    while (wr_open != '0 || open_writes.size() != 0 || mem_writes_open != 0 || mem_reads_open != 0)
      @(negedge clk);
    wait_cycles(2);
    resolve(-1);
    foreach (exp_mem[a]) begin
      if (mem_read(a) != exp_mem[a]) begin
        fail($sformatf("%s: byte at %h is %h, expected %h", what, a, mem_read(a), exp_mem[a]));
        break;
      end
    end
    for (int s = 0; s < Slots; s++) begin
      if (int'(blocks_ok[s]) != expected_ok[s])
        fail($sformatf(
             "%s: slot %0d counts %0d written blocks, expected %0d",
             what,
             s,
             blocks_ok[s],
             expected_ok[s]
             ));
    end
    checks++;
  endtask

  // Disrupted bytes of jobs other than keep_job are settled; they must be old or new.
  task automatic resolve(int keep_job);
    either_t rest[$];
    foreach (uncertain[k]) begin
      either_t u = uncertain[k];
      if (u.job == keep_job) begin
        rest.push_back(u);
      end else begin
        byte unsigned seen = mem_read(u.addr);
        if (seen != u.old_value && seen != u.new_value)
          fail($sformatf(
               "byte at %h is %h, neither old %h nor new %h", u.addr, seen, u.old_value, u.new_value
               ));
        exp_mem[u.addr] = seen;
      end
    end
    uncertain = rest;
  endtask

  task automatic start_job(int slot);
    while (wr_open[slot]) @(negedge clk);
    @(negedge clk);
    job_clear    = 1'b1;
    job_clear_id = abj_pkg::job_id_t'(slot);
    expected_ok[slot] = 0;
    @(negedge clk);
    job_clear = 1'b0;
  endtask

  // Registers the write buffer and its margins, so that stray bytes are caught.
  task automatic watch_buffer(blk_t b, int blocks);
    addr_t first = b.wr_addr + longint'(index_base) * b.stride - Margin;
    addr_t last = b.wr_addr + longint'(index_base + blocks) * b.stride + Margin;
    for (addr_t a = first; a < last; a++) void'(expected_byte(a));
  endtask

  int land_delay_fixed = -1;  // cycles of rate recovery, drawn when negative

  typedef enum int {
    RunClean,
    RunKill,
    RunAbortOnError,
    RunReset
  } disrupt_e;

  // Runs one code block. Returns 1 when it completed, 0 when it was stopped.
  task automatic run_block(blk_t b, disrupt_e disrupt, int trigger, output bit completed);
    byte unsigned bytes[$];
    addr_t wr_base = b.wr_addr + longint'(b.index) * b.stride;
    int land_delay = (land_delay_fixed >= 0) ? land_delay_fixed : $urandom_range(400);
    // Now and then rate recovery finishes before the combiner takes the block.
    bit land_early = !b.e0 && land_delay_fixed < 0 && $urandom_range(7) == 0;
    longint unsigned start_cycle;
    bit stopped = 1'b0;
    int requests_at_start;
    int kill_wait = (trigger >= b.nbytes || b.nbytes <= 2 * write_group_bytes(b)) ? 0 :
        $urandom_range(40, 8);

    make_soft(b);
    block_id++;
    block_job[block_id] = b.job;
    block_bytes_ok[block_id] = 0;
    block_bytes_need[block_id] = b.nbytes;
    block_bad[block_id] = 1'b0;
    land_final = b.e0[0];
    land_write_allowed = b.e0[0] || b.mode == 2;
    done_seen = 1'b0;
    rd_err_seen = 1'b0;
    wr_err_seen = 1'b0;
    current_job = b.job;
    requests_at_start = write_requests;
    cur_blk = b;
    cur_valid = 1'b1;
    wr_next = 0;
    rd_next = 0;
    wr_column = 0;
    rd_column = 0;

    @(negedge clk);
    if (land_early) begin
      land_final = 1'b1;
      land_done  = 1'b1;
      @(negedge clk);
      land_done = 1'b0;
    end
    cb_valid = 1'b1;
    cb = command(b);
    while (!cb_ready) @(negedge clk);
    @(negedge clk);
    cb_valid = 1'b0;
    cb = command(derive('{default: 0, z: 2, kprime: 5}));
    start_cycle = cycle;

    while (!done_seen && !stopped) begin
      if (!b.e0 && !land_final && cycle >= start_cycle + land_delay) begin
        land_final = 1'b1;
        land_done  = 1'b1;
      end else begin
        land_done = 1'b0;
      end
      case (disrupt)
        // The kill comes up to a few cycles after the write requests reach byte trigger of the
        // block, at once when a group is part written.
        RunKill: begin
          bit part_written = u_dut.u_pack.open_q && !u_dut.u_pack.committed;
          if (wr_next >= trigger && !done_seen && (kill_wait == 0 || part_written)) begin
            if (part_written) shape_kill_open++;
            job_kill[b.job] = 1'b1;
            abort = 1'b1;
            stopped = 1'b1;
          end else if (wr_next >= trigger && kill_wait > 0) begin
            kill_wait--;
          end
        end
        RunAbortOnError: begin
          if (rd_err_seen || (wr_err_seen && wr_err_job_seen == b.job)) begin
            abort   = 1'b1;
            stopped = 1'b1;
          end
        end
        RunReset: begin
          if (write_requests - requests_at_start >= trigger) stopped = 1'b1;
        end
        default: ;
      endcase
      @(negedge clk);
    end
    land_done = 1'b0;

    if (stopped && disrupt == RunReset) begin
      rst_ni = 1'b0;
      wait_cycles($urandom_range(4, 1));
      rst_ni = 1'b1;
      clear_monitor();
      block_bad[block_id] = 1'b1;
    end else if (stopped) begin
      while (!cb_ready) @(negedge clk);
      abort = 1'b0;
      // The kill stays until the job's writes have drained, while the next job may start.
      if (disrupt == RunKill) begin
        fork
          begin
            int job = b.job;
            while (wr_open[job]) @(negedge clk);
            job_kill[job] = 1'b0;
          end
        join_none
      end
      if (done_seen) fail($sformatf("block %0d reported done after an abort", block_id));
    end
    completed = !stopped;

    // The stored values of a combining block are read after every earlier job's writes, so
    // those are settled before the reference reads them.
    if (b.mode == 2 && !stopped) begin
      for (int s = 0; s < Slots; s++) begin
        if (s != b.job && wr_open[s])
          fail($sformatf("order: block of job %0d done while job %0d has writes open", b.job, s));
      end
      resolve(b.job);
    end
    make_reference(b, bytes);
    if (!stopped) check_rows(b, $sformatf("block %0d (job %0d, r %0d)", block_id, b.job, b.index));

    for (int k = 0; k < b.nbytes; k++) begin
      addr_t a = wr_base + k;
      logic [1:0] resp = beat_resp(a);
      byte unsigned old_value = expected_byte(a);
      if (resp[1]) continue;
      if (stopped)
        uncertain.push_back('{addr: a, old_value: old_value, new_value: bytes[k], job: b.job});
      else exp_mem[a] = bytes[k];
    end
  endtask

  // Runs one clean block and counts the cycles from its final rows to cb_done, or from
  // cb_valid when E = 0, where the rows are not waited for.
  task automatic time_pass(blk_t b, output longint unsigned cycles);
    longint unsigned go_cycle;
    bit completed;
    fork
      begin
        if (b.e0) @(posedge cb_valid);
        else @(posedge land_done);
        go_cycle = cycle;
        @(posedge cb_done);
        cycles = cycle - go_cycle;
      end
      run_block(b, RunClean, 0, completed);
    join
  endtask

  // BLOCK DRAWING
  function automatic blk_t draw_block(int bg2, int z, int mode);
    blk_t b = '{default: 0};
    int   k;
    int   n;
    b.bg2  = bg2;
    b.z    = z;
    b.mode = mode;
    k      = (bg2 ? 10 : 22) * z;
    n      = (bg2 ? 50 : 66) * z;
    case ($urandom_range(
        3
    ))
      0: b.kprime = k;
      1: b.kprime = 2 * z + 1 + $urandom_range(k - 2 * z - 1);
      default: b.kprime = k - $urandom_range(z);
    endcase
    if (b.kprime < 2 * z + 1) b.kprime = 2 * z + 1;
    if ($urandom_range(2) == 0) b.ncb_field = (k - 2 * z) + $urandom_range(n - (k - 2 * z));
    return derive(b);
  endfunction

  longint unsigned next_region = 64'h0000_0100_0000;

  function automatic addr_t region(int bytes, bit aligned);
    addr_t a = next_region + (aligned ? 0 : $urandom_range(31) + 32 * $urandom_range(7));
    next_region += ((bytes + 8191) / 4096) * 4096 + 4096 * $urandom_range(3);
    return a;
  endfunction

  // Runs a job of several blocks; returns with its writes possibly still open.
  task automatic run_job(blk_t proto, int slot, int blocks, int e0_pct, disrupt_e disrupt,
                         int stop_block, int trigger);
    bit completed;
    start_job(slot);
    for (int r = 0; r < blocks; r++) begin
      blk_t b = proto;
      b.job   = slot;
      b.index = index_base + r;
      b.e0    = ($urandom_range(99) < e0_pct);
      run_block(b, (r == stop_block || stop_block < -1) ? disrupt : RunClean, trigger, completed);
      if (!completed) break;
    end
  endtask

  // TESTS
  // Every lifting size in both base graphs and modes, at random byte addresses.
  task automatic test_sizes();
    for (int i = 0; i < 51; i++) begin
      for (int mode = 1; mode <= 2; mode++) begin
        blk_t b = draw_block(i % 2, LiftSizes[i], mode);
        int   blocks = 1 + $urandom_range(1);
        b.rd_addr = region(blocks * b.stride, i % 5 == 0);
        b.wr_addr = region(blocks * b.stride, i % 7 == 0);
        watch_buffer(b, blocks);
        run_job(b, (2 * i + mode) % Slots, blocks, 20, RunClean, -1, 0);
      end
    end
    settle("sizes");
    $display("sizes: requests of several columns %0d, ending inside an element %0d,",
             shape_span, shape_partial, " holding the first filler position %0d, up to Ncb %0d,",
             shape_filler, shape_ncb, " read groups of filler only passed over %0d", shape_skipped);
    if (shape_span == 0 || shape_partial == 0 || shape_filler == 0 || shape_ncb == 0 ||
        shape_skipped == 0)
      fail("a request shape was not seen");
  endtask

  // Retransmissions: each job combines the buffer the previous job wrote, so the order of
  // write responses and reads decides the data.
  task automatic test_chain();
    for (int chain = 0; chain < 6; chain++) begin
      blk_t b = draw_block($urandom_range(1), LiftSizes[$urandom_range(50)], 1);
      int blocks = 1 + $urandom_range(2);
      addr_t buffers[2];
      buffers[0] = region(blocks * b.stride, 1'b0);
      buffers[1] = region(blocks * b.stride, 1'b0);
      for (int t = 0; t < 4; t++) begin
        blk_t j = b;
        j.mode    = (t == 0) ? 1 : 2;
        j.rd_addr = buffers[(t+1)%2];
        j.wr_addr = (t == 3 && chain % 2 == 1) ? buffers[(t+1)%2] : buffers[t%2];
        watch_buffer(j, blocks);
        run_job(j, (4 * chain + t) % Slots, blocks, 10, RunClean, -1, 0);
      end
    end
    settle("chain");
  endtask

  task automatic test_random();
    for (int n = 0; n < 40; n++) begin
      blk_t b = draw_block($urandom_range(1), LiftSizes[$urandom_range(50)], 1 + $urandom_range(1));
      int blocks = 1 + $urandom_range(3);
      index_base = ($urandom_range(2) == 0) ? $urandom_range(251) : 0;
      b.rd_addr = region((index_base + blocks) * b.stride, $urandom_range(3) == 0);
      b.wr_addr = ($urandom_range(4) == 0) ? b.rd_addr :
          region((index_base + blocks) * b.stride, $urandom_range(3) == 0);
      watch_buffer(b, blocks);
      run_job(b, n % Slots, blocks, 15, RunClean, -1, 0);
      if (n % 10 == 9) settle("random");
    end
    index_base = 0;
    settle("random");
  endtask

  // SLVERR on a HARQ write, then a read that meets an error beat; both jobs stop. The error map
  // has a bad beat every 61 or 67 beats, so two blocks must fit in fewer than 61 beats.
  task automatic test_errors();
    blk_t  b;
    addr_t a;
    err_enable = 1'b1;
    // The bad beat holds only bytes of the last request of block 1 (bytes 780 to 791), so the
    // block sends all its requests before the error returns.
    b = derive('{default: 0, bg2: 0, z: 16, kprime: 22 * 16, mode: 1});
    do
      a = region(3 * b.stride, 1'b0);
    while (span_resp(
        a, b.stride + b.nbytes - 12
    ) != 2'b00 || span_resp(
        a + b.stride + b.nbytes - 12, 12
    ) != 2'b10);
    b.wr_addr = a;
    watch_buffer(b, 3);
    run_job(b, 1, 3, 0, RunAbortOnError, -2, 0);
    settle("write error");
    if (!wr_err_seen) fail("no write error reported");
    if (blocks_ok[1] != 1)
      fail($sformatf("write error: %0d blocks counted, expected 1", blocks_ok[1]));

    b = derive('{default: 0, bg2: 1, z: 12, kprime: 10 * 12 - 7, mode: 2});
    do
      a = region(2 * b.stride, 1'b1);
    while (span_resp(
        a + b.stride, b.nbytes
    ) == 2'b00 || span_resp(
        a, b.nbytes
    ) != 2'b00);
    b.rd_addr = a;
    do a = region(2 * b.stride, 1'b0); while (span_resp(a, b.nbytes) != 2'b00);
    b.wr_addr = a;
    watch_buffer(b, 2);
    run_job(b, 2, 2, 0, RunAbortOnError, 1, 0);
    settle("read error");
    if (!rd_err_seen) fail("no read error reported");
    if (blocks_ok[2] != 1)
      fail($sformatf("read error: %0d blocks counted, expected 1", blocks_ok[2]));
    err_enable = 1'b0;

    b = draw_block(0, 96, 2);
    b.rd_addr = region(2 * b.stride, 1'b0);
    b.wr_addr = region(2 * b.stride, 1'b0);
    watch_buffer(b, 2);
    run_job(b, 3, 2, 0, RunClean, -1, 0);
    settle("after errors");
    if (blocks_ok[3] != 2) fail($sformatf("clean job counts %0d blocks", blocks_ok[3]));
    $display("errors: %0d read and %0d write errors on requests of several columns", shape_rd_err,
             shape_wr_err);
    if (shape_rd_err == 0 || shape_wr_err == 0) fail("no error on a request of several columns");
  endtask

  // A kill during write-back, then the retransmission that reads the cut buffer.
  task automatic test_kill();
    for (int n = 0; n < 8; n++) begin
      int z = (n < 2) ? 384 : (n < 4) ? LiftSizes[30+$urandom_range(20)] : LiftSizes[$urandom_range(38)];
      blk_t  b = draw_block(n % 2, z, 2);
      blk_t  retry;
      int    mid;
      addr_t first_buffer = region(3 * b.stride, 1'b0);
      b.rd_addr = first_buffer;
      b.wr_addr = region(3 * b.stride, n % 2 == 1);
      watch_buffer(b, 3);
      // A mid-block kill is drawn at least two requests before the end of the block.
      mid = (b.nbytes > 2 * write_group_bytes(b)) ?
          1 + $urandom_range(b.nbytes - 2 * write_group_bytes(b)) : 1;
      run_job(b, n % Slots, 3, 0, RunKill, 1, (n % 2 == 0 || n >= 4) ? mid : b.nbytes);
      if (blocks_ok[n%Slots] >= 3) fail($sformatf("killed job counts every block written"));
      retry = b;
      retry.rd_addr = b.wr_addr;
      retry.wr_addr = first_buffer;
      watch_buffer(retry, 3);
      run_job(retry, (n + 1) % Slots, 3, 0, RunClean, -1, 0);
      settle("kill");
      if (expected_ok[n%Slots] >= 3) fail($sformatf("killed job wrote every byte"));
    end
    $display("kill: %0d kills met a part-written group", shape_kill_open);
    if (shape_kill_open == 0) fail("no kill met a part-written group");
  endtask

  // Resets of the combiner, the DMA and the memory in mid-traffic, each followed by a clean job.
  task automatic test_reset();
    for (int n = 0; n < 3; n++) begin
      blk_t b = draw_block(n % 2, 384 - 32 * n, 2);
      b.rd_addr = region(2 * b.stride, 1'b0);
      b.wr_addr = region(2 * b.stride, 1'b0);
      watch_buffer(b, 2);
      run_job(b, 0, 2, 0, RunReset, n % 2, 2 + $urandom_range(10));
      resolve(-1);
      b.rd_addr = b.wr_addr;
      b.wr_addr = region(2 * b.stride, 1'b1);
      watch_buffer(b, 2);
      run_job(b, 1, 2, 0, RunClean, -1, 0);
      settle("reset");
    end
  endtask

  // Combining pass at BG1, Z = 384, Ncb = N against a memory of 100 cycles and no stalls.
  // The pass budget is the two-iteration decode time less rate recovery, see doc/harq.rst.
  localparam int unsigned PassBudget = 1100;

  // Memory of the rate tests: always ready, 100 cycles of read and write latency
  task automatic rate_memory();
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_valid_pct = 100;
    b_valid_pct = 100;
    lat_min = 100;
    lat_max = 100;
  endtask

  task automatic test_rate();
    int mode_of[3] = '{2, 1, 2};
    int e0_of  [3] = '{0, 0, 1};
    rate_memory();
    land_delay_fixed = 900;
    for (int k = 0; k < 3; k++) begin
      blk_t b = derive('{default: 0, bg2: 0, z: 384, kprime: 22 * 384, mode: mode_of[k]});
      longint unsigned pass;
      b.rd_addr = region(b.stride, 1'b1);
      b.wr_addr = region(b.stride, 1'b1);
      b.e0 = e0_of[k];
      watch_buffer(b, 1);
      start_job(k);
      b.job = k;
      time_pass(b, pass);
      $display("rate: mode %0d, E = %s: %0d cycles from final rows to done, %0d columns", b.mode,
               b.e0 ? "0" : "Ncb", pass, b.landed);
      if (!b.e0 && b.mode == 2 && pass > PassBudget)
        fail($sformatf("combining pass takes %0d cycles, budget %0d", pass, PassBudget));
      settle("rate");
    end
  endtask

  // LOADER BUDGET
  // One block per row with E = Ncb = N against the memory of the rate tests. Rate recovery is
  // replaced by a wait of its time, and the pass from the final rows to cb_done_o must fit the
  // decoder period less rate recovery and the hand-over. The period and rate recovery come from
  // the HARQ loader sweeps of dv/cb_ctrl (two iterations, 100 cycles of latency), rate recovery
  // from their HARQ 2 jobs, so that it includes the reads made while it runs.
  typedef struct {
    int bg2;
    int z;
    int kprime;  // 0 for K
    int rv;
    int qm;
    int period;
    int rate_rec;
  } loader_times_t;

  localparam int unsigned LoaderPoints = 58;
  loader_times_t loader_times[LoaderPoints] = '{
      '{1, 16, 0, 0, 2, 871, 244},
      '{1, 16, 0, 0, 8, 871, 262},
      '{1, 64, 0, 0, 2, 871, 295},
      '{1, 64, 0, 0, 8, 871, 313},
      '{1, 96, 0, 0, 2, 872, 345},
      '{1, 96, 0, 0, 8, 872, 363},
      '{1, 104, 0, 0, 2, 873, 358},
      '{1, 104, 0, 0, 8, 873, 376},
      '{1, 112, 0, 0, 2, 873, 370},
      '{1, 112, 0, 0, 8, 873, 388},
      '{1, 120, 0, 0, 2, 873, 383},
      '{1, 120, 0, 0, 8, 873, 401},
      '{1, 128, 0, 0, 2, 872, 395},
      '{1, 128, 0, 0, 8, 872, 413},
      '{1, 192, 0, 0, 2, 1274, 497},
      '{1, 192, 0, 0, 8, 1274, 533},
      '{1, 208, 0, 0, 2, 1288, 522},
      '{1, 208, 0, 0, 8, 1288, 558},
      '{1, 224, 0, 0, 2, 1311, 558},
      '{1, 224, 0, 0, 8, 1311, 594},
      '{1, 240, 0, 0, 2, 1306, 584},
      '{1, 240, 0, 0, 8, 1306, 620},
      '{1, 256, 0, 0, 2, 1316, 609},
      '{1, 256, 0, 0, 8, 1316, 645},
      '{1, 288, 0, 0, 2, 1831, 663},
      '{1, 288, 0, 0, 8, 1831, 717},
      '{1, 320, 0, 0, 2, 2284, 716},
      '{1, 320, 0, 0, 8, 2284, 788},
      '{1, 352, 0, 0, 2, 2289, 769},
      '{1, 352, 0, 0, 8, 2289, 841},
      '{1, 384, 0, 0, 2, 1828, 817},
      '{1, 384, 0, 0, 8, 1828, 871},
      '{0, 16, 0, 0, 2, 1166, 276},
      '{0, 16, 0, 0, 8, 1166, 294},
      '{0, 64, 0, 0, 2, 1166, 343},
      '{0, 64, 0, 0, 8, 1166, 361},
      '{0, 104, 0, 0, 2, 1167, 426},
      '{0, 104, 0, 0, 8, 1167, 444},
      '{0, 128, 0, 0, 2, 1167, 475},
      '{0, 128, 0, 0, 8, 1167, 493},
      '{0, 192, 0, 0, 2, 1896, 609},
      '{0, 192, 0, 0, 8, 1896, 645},
      '{0, 352, 0, 0, 2, 3465, 961},
      '{0, 352, 0, 0, 8, 3465, 1033},
      '{0, 384, 0, 0, 2, 2738, 1025},
      '{0, 384, 0, 0, 8, 2738, 1079},
      '{1, 384, 776, 0, 1, 1709, 849},
      '{1, 384, 776, 0, 2, 1709, 844},
      '{1, 384, 776, 0, 4, 1709, 854},
      '{1, 384, 776, 0, 6, 1709, 872},
      '{1, 384, 776, 0, 8, 1709, 890},
      '{1, 384, 776, 2, 8, 1709, 888},
      '{1, 384, 1192, 0, 8, 1717, 897},
      '{1, 384, 1192, 2, 8, 1717, 895},
      '{1, 384, 1920, 0, 8, 1730, 887},
      '{1, 256, 520, 0, 2, 1271, 627},
      '{1, 256, 520, 0, 8, 1271, 662},
      '{1, 256, 520, 2, 8, 1271, 662}
  };

  // Rate recovery of the next block starts once the decoder side has copied the recorded block
  // out of the landing buffer. From three chunks that copy is longer than the E read, and it sets
  // the hand-over from the loader's record to the next rate recovery.
  function automatic int handover(int bg2, int z);
    blk_t b = derive('{default: 0, bg2: bg2, z: z, kprime: 1});
    case (b.chunks)
      2: return bg2 ? 112 : 143;
      3: return bg2 ? 163 : 211;
      4: return bg2 ? 231 : 295;
      default: return 112;
    endcase
  endfunction

  typedef struct {
    loader_times_t times;
    int mode;
  } rate_case_t;

  function automatic rate_case_t rate_row(int bg2, int z, int kprime, int rv, int qm, int mode);
    foreach (loader_times[i]) begin
      loader_times_t t = loader_times[i];
      if (t.bg2 == bg2 && t.z == z && t.kprime == kprime && t.rv == rv && t.qm == qm)
        return '{times: t, mode: mode};
    end
    $fatal(1, "no loader times for BG%0d, Z = %0d, K' = %0d, RV %0d, Qm = %0d", bg2 + 1, z, kprime,
           rv, qm);
  endfunction

  localparam int unsigned Bg2Sizes[14] = '{
      96, 104, 112, 120, 128, 192, 208, 224, 240, 256, 288, 320, 352, 384
  };

  localparam int unsigned FillerQms[5] = '{1, 2, 4, 6, 8};

  // BG2 rows of rate_bg2 at K' = K, the others run in rate_small
  function automatic bit bg2_missed(int z, int qm, int mode);
    bit middle = z >= 208 && z <= 256;
    if (mode == 1) return middle;
    return middle || (z >= 104 && z <= 128) || z == 384 || (z == 96 && qm == 8);
  endfunction

  function automatic void rate_cases(string name, ref rate_case_t rows[$]);
    rows.delete();
    case (name)
      "rate_small": begin
        rows.push_back(rate_row(0, 16, 0, 0, 2, 1));
        rows.push_back(rate_row(1, 16, 0, 0, 2, 2));
        rows.push_back(rate_row(0, 64, 0, 0, 2, 2));
        rows.push_back(rate_row(1, 64, 0, 0, 8, 2));
        rows.push_back(rate_row(0, 104, 0, 0, 2, 2));
        rows.push_back(rate_row(0, 128, 0, 0, 8, 2));
        rows.push_back(rate_row(0, 192, 0, 0, 2, 2));
        rows.push_back(rate_row(0, 352, 0, 0, 2, 2));
        rows.push_back(rate_row(0, 384, 0, 0, 2, 2));
      end
      // The filler rows take the least K' in whole bytes at Z = 256 and 384, and K' = 1,192 and
      // 1,920 at Z = 384, which all keep E = N within two laps.
      "rate_bg2": begin
        foreach (FillerQms[i]) rows.push_back(rate_row(1, 384, 776, 0, FillerQms[i], 2));
        rows.push_back(rate_row(1, 384, 776, 2, 8, 2));
        rows.push_back(rate_row(1, 384, 776, 0, 8, 1));
        rows.push_back(rate_row(1, 384, 1192, 0, 8, 2));
        rows.push_back(rate_row(1, 384, 1192, 2, 8, 2));
        rows.push_back(rate_row(1, 384, 1920, 0, 8, 2));
        rows.push_back(rate_row(1, 256, 520, 0, 2, 2));
        rows.push_back(rate_row(1, 256, 520, 0, 8, 2));
        rows.push_back(rate_row(1, 256, 520, 2, 8, 2));
        rows.push_back(rate_row(1, 256, 520, 0, 8, 1));
      end
      default: $fatal(1, "no rate rows for %s", name);
    endcase

    // BG2 at Qm 2 and 8
    foreach (Bg2Sizes[i]) begin
      for (int mode = 1; mode <= 2; mode++) begin
        for (int qm = 2; qm <= 8; qm += 6) begin
          if (bg2_missed(Bg2Sizes[i], qm, mode) == (name == "rate_bg2"))
            rows.push_back(rate_row(1, Bg2Sizes[i], 0, 0, qm, mode));
        end
      end
    end
  endfunction

  // Each row runs twice, with 32-byte aligned buffers and with both buffers off a beat boundary.
  task automatic test_rate_rows(string name);
    rate_case_t rows[$];
    string misses[$];
    rate_memory();
    rate_cases(name, rows);
    foreach (rows[k]) begin
      loader_times_t t = rows[k].times;
      int mode = rows[k].mode;
      int handover_cycles = handover(t.bg2, t.z);
      int budget = t.period - t.rate_rec - handover_cycles;
      int pass[2];
      string shape;
      shape = $sformatf("BG%0d, Z = %0d, K' = %s, RV %0d, Qm = %0d, HARQ %0d", t.bg2 + 1, t.z,
                        t.kprime != 0 ? $sformatf("%0d", t.kprime) : "K", t.rv, t.qm, mode);
      for (int offset = 0; offset < 2; offset++) begin
        blk_t b = derive('{default: 0, bg2: t.bg2, z: t.z, mode: mode,
                           kprime: t.kprime != 0 ? t.kprime : (t.bg2 ? 10 : 22) * t.z});
        longint unsigned cycles;
        land_delay_fixed = t.rate_rec;
        b.rd_addr = region(b.stride + 64, 1'b1) + (offset ? 13 : 0);
        b.wr_addr = region(b.stride + 64, 1'b1) + (offset ? 7 : 0);
        watch_buffer(b, 1);
        start_job(k % Slots);
        b.job = k % Slots;
        time_pass(b, cycles);
        pass[offset] = int'(cycles);
        settle(name);
      end
      $display("%s: %s: pass %0d (aligned) and %0d (offset) cycles,", name, shape, pass[0],
               pass[1], " budget %0d = %0d - %0d - %0d, margin %0d", budget, t.period, t.rate_rec,
               handover_cycles, budget - (pass[0] > pass[1] ? pass[0] : pass[1]));
      for (int offset = 0; offset < 2; offset++) begin
        if (pass[offset] > budget)
          misses.push_back($sformatf("%s %s: pass %0d, budget %0d", shape,
                                     offset ? "offset" : "aligned", pass[offset], budget));
      end
    end

    // A failure stops the run in some simulators, so every row is printed first.
    foreach (misses[k]) fail($sformatf("combining pass over budget: %s", misses[k]));
  endtask

  // COVER POINTS
  // Saturation is seen at the adder of the combine stage, before its result is written back.
  logic sat_high;
  logic sat_low;

  always_comb begin
    sat_high = 1'b0;
    sat_low  = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      int sum;
      sum = int'($signed(u_dut.u_comb.land_row[i])) + int'($signed(u_dut.u_comb.old_row_q[i]));
      if (sum > abj_pkg::LlrMax) sat_high = 1'b1;
      if (sum < -abj_pkg::LlrMax) sat_low = 1'b1;
    end
  end

  covergroup cg_block @(posedge clk iff (rst_ni && cb_valid && cb_ready));
    cp_mode: coverpoint cb.mode {
      bins first = {abj_pkg::HarqFirst}; bins combine = {abj_pkg::HarqCombine};
    }
    cp_e_zero: coverpoint cb.e_zero {bins e_above_zero = {1'b0}; bins e_zero = {1'b1};}
    x_mode_e_zero: cross cp_mode, cp_e_zero;
  endgroup

  covergroup cg_saturation @(posedge clk iff (rst_ni && u_dut.u_comb.inflight_q));
    cp_high: coverpoint sat_high {bins seen = {1};}
    cp_low: coverpoint sat_low {bins seen = {1};}
  endgroup

  cg_block cov_block = new();
  cg_saturation cov_saturation = new();

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sizes";
    pattern_seed = {$urandom, $urandom};
    cb = '0;
    #0.25ns rst_ni = 1'b0;
    wait_cycles(5);
    @(negedge clk) rst_ni = 1'b1;
    wait_cycles(2);
    case (test_name)
      "sizes":  test_sizes();
      "chain":  test_chain();
      "random": test_random();
      "errors": test_errors();
      "kill":   test_kill();
      "reset":  test_reset();
      "rate":   test_rate();
      "rate_small", "rate_bg2": test_rate_rows(test_name);
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
    $display("done: %0d blocks, %0d checks, %0d write requests in %0d cycles", block_id + 1,
             checks, write_requests, cycle);
    if (failures == 0) $display("PASS %s", test_name);
    else $display("%0d checks failed", failures);
    $finish;
  end

endmodule
