module abj_ldpc_axi_mem
  import abj_dpi_pkg::*;
  import abj_ldpc_tb_pkg::*;
#(
  parameter type axi_req_t = abj_pkg::axi_req_t,
  parameter type axi_rsp_t = abj_pkg::axi_rsp_t
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  input  axi_req_t req_i,
  output axi_rsp_t rsp_o
);

  localparam int unsigned MaxReads  = 16;
  localparam int unsigned MaxWrites = 8;
  localparam int unsigned Stream    = 16;  // random streams 16 to 23

  // SETTINGS, WRITTEN BY THE TESTBENCH
  int ready_pct   = 100;  // AR, AW and W ready, R and B valid
  int lat_min     = 1;
  int lat_max     = 1;
  int reorder_pct = 50;

  // OBSERVATIONS
  longint      cycle = 0;
  int          ar_count[16];
  int          aw_count[16];
  int          reads_open = 0;
  int          writes_open = 0;
  int          violations = 0;
  data_write_t data_log[$];  // strobed bytes of IDs 4 to 6, drained by the testbench
  cpl_write_t  cpl_log[$];   // completion bursts at their B response
  read_t       llr_log[$];   // LLR bursts (ID 2) at their address handshake

  // COVER COUNTS
  int reordered = 0;
  int most_reads = 0;
  int most_writes = 0;
  int stalled = 0;

  initial begin
    for (int id = 0; id < 16; id++) begin
      ar_count[id] = 0;
      aw_count[id] = 0;
    end
  end

  function automatic int draw(int stream, int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(abj_rand(Stream + stream) % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(int stream, int pct);
    return int'(abj_rand(Stream + stream) % 100) < pct;
  endfunction

  function automatic void violation(string text);
    violations++;
    $error("abj_ldpc_axi_mem: %s", text);
  endfunction

  typedef struct {
    logic [3:0]  id;
    logic [47:0] addr;
    int          len;
    int          beat;
    longint      due;
    int          resp;
  } burst_t;

  // Address regions of the shared memory model answer with an error or add latency, as for port 0
  // of the two-port model.
  function automatic int region_worst(logic [47:0] addr, int len, int kind);
    int worst = 0;
    for (int k = 0; k <= len; k++) begin
      int v = abj_mem_region_value(0, longint'({addr[47:5], 5'd0}) + 32 * k, kind);
      if (v > worst) worst = v;
    end
    return worst;
  endfunction

  burst_t   rd_q[$];
  burst_t   wr_q[$];
  burst_t   b_q[$];
  axi_rsp_t rsp;
  int       rd_sel = -1;  // read burst being returned
  int       b_sel = -1;   // write response being offered

  assign rsp_o = rsp;

  // Oldest due burst of an ID with nothing older waiting. Other IDs may go first, as AXI allows.
  function automatic int pick(ref burst_t queue[$]);
    int candidates[$];
    bit [15:0] seen = '0;
    int choice;
    for (int k = 0; k < queue.size(); k++) begin
      if (!seen[queue[k].id] && queue[k].due <= cycle) candidates.push_back(k);
      seen[queue[k].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    if (!chance(7, reorder_pct)) return candidates[0];
    choice = int'(abj_rand(Stream + 7) % unsigned'(candidates.size()));
    if (choice != 0) reordered++;
    return candidates[choice];
  endfunction

  function automatic void check_ax(abj_pkg::axi_ax_t ax, bit is_write);
    int first;
    if (ax.size != 3'd5) violation($sformatf("AxSIZE %0d", ax.size));
    if (ax.burst != abj_pkg::AxiBurstIncr) violation("burst type is not INCR");
    if (ax.len > 8'd15) violation($sformatf("AxLEN %0d above 15", ax.len));
    first = int'(ax.addr[11:0]) & ~31;
    if (first + 32 * (int'(ax.len) + 1) > 4096)
      violation($sformatf("burst at 0x%h with %0d beats crosses 4 KB", ax.addr, ax.len + 1));
    if (ax.lock != 1'b0 || ax.cache != 4'b0011 || ax.prot != 3'b000 || ax.qos != 4'd0)
      violation("AxLOCK, AxCACHE, AxPROT or AxQOS not as specified");
    if (!is_write && ax.id > 4'd3) violation($sformatf("read with ID %0d", ax.id));
    if (is_write && (ax.id < 4'd4 || ax.id > 4'd7)) violation($sformatf("write with ID %0d", ax.id));
  endfunction

  function automatic abj_pkg::axi_data_t read_beat(longint beat_addr);
    abj_pkg::axi_data_t d;
    for (int w = 0; w < 8; w++) d[32*w+:32] = abj_mem_read32(beat_addr + 4 * w);
    return d;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q.delete();
      wr_q.delete();
      llr_log.delete();
      b_q.delete();
      rd_sel = -1;
      b_sel = -1;
      rsp <= '0;
      reads_open = 0;
      writes_open = 0;
    end else begin
      cycle++;
      if (reads_open > most_reads) most_reads = reads_open;
      if (writes_open > most_writes) most_writes = writes_open;
      if ((req_i.ar_valid && !rsp.ar_ready) || (req_i.aw_valid && !rsp.aw_ready) ||
          (req_i.w_valid && !rsp.w_ready))
        stalled++;

      // AR
      if (req_i.ar_valid && rsp.ar_ready) begin
        automatic burst_t b;
        check_ax(req_i.ar, 1'b0);
        b.id   = req_i.ar.id;
        b.addr = req_i.ar.addr;
        b.len  = int'(req_i.ar.len);
        b.beat = 0;
        b.resp = 0;
        b.due  = cycle + longint'(draw(0, lat_min, lat_max)) + longint'(region_worst(b.addr, b.len, RegionReadDelay));
        rd_q.push_back(b);
        if (b.id == 4'd2) llr_log.push_back('{2, longint'(b.addr), b.len + 1});
        ar_count[b.id]++;
        reads_open++;
        if (reads_open > MaxReads) violation($sformatf("%0d reads outstanding", reads_open));
      end
      rsp.ar_ready <= chance(1, ready_pct);

      // R
      if (rsp.r_valid && req_i.r_ready) begin
        rd_q[rd_sel].beat++;
        if (rd_q[rd_sel].beat > rd_q[rd_sel].len) begin
          rd_q.delete(rd_sel);
          rd_sel = -1;
          reads_open--;
        end
      end
      if (!rsp.r_valid || req_i.r_ready) begin
        if (rd_sel < 0) rd_sel = pick(rd_q);
        if (rd_sel >= 0 && chance(2, ready_pct)) begin
          automatic longint beat_addr = longint'({rd_q[rd_sel].addr[47:5], 5'd0}) + 32 * rd_q[rd_sel].beat;
          rsp.r_valid <= 1'b1;
          rsp.r.id    <= rd_q[rd_sel].id;
          rsp.r.data  <= read_beat(beat_addr);
          rsp.r.resp  <= 2'(abj_mem_region_value(0, beat_addr, RegionReadResp));
          rsp.r.last  <= rd_q[rd_sel].beat == rd_q[rd_sel].len;
        end else begin
          rsp.r_valid <= 1'b0;
        end
      end

      // AW
      if (req_i.aw_valid && rsp.aw_ready) begin
        automatic burst_t b;
        check_ax(req_i.aw, 1'b1);
        b.id   = req_i.aw.id;
        b.addr = req_i.aw.addr;
        b.len  = int'(req_i.aw.len);
        b.beat = 0;
        b.due  = 0;
        b.resp = 0;
        wr_q.push_back(b);
        aw_count[b.id]++;
        writes_open++;
        if (writes_open > MaxWrites) violation($sformatf("%0d writes outstanding", writes_open));
      end
      rsp.aw_ready <= chance(3, ready_pct);

      // W
      if (req_i.w_valid && wr_q.size() == 0) violation("W valid before its AW was accepted");
      if (req_i.w_valid && rsp.w_ready && wr_q.size() != 0) begin
        automatic longint beat_addr = longint'({wr_q[0].addr[47:5], 5'd0}) + 32 * wr_q[0].beat;
        automatic int resp = abj_mem_region_value(0, beat_addr, RegionWriteResp);
        if (resp > wr_q[0].resp) wr_q[0].resp = resp;
        for (int k = 0; k < 32; k++) begin
          if (req_i.w.strb[k] && resp < 2) begin
            abj_mem_write8(beat_addr + longint'(k), int'(req_i.w.data[8*k+:8]));
            if (wr_q[0].id != 4'd7)
              data_log.push_back('{int'(wr_q[0].id), beat_addr + longint'(k), byte'(req_i.w.data[8*k+:8])});
          end
        end
        if (req_i.w.last != (wr_q[0].beat == wr_q[0].len))
          violation($sformatf("WLAST %0d on beat %0d of %0d", req_i.w.last, wr_q[0].beat, wr_q[0].len + 1));
        wr_q[0].beat++;
        if (req_i.w.last) begin
          automatic burst_t b = wr_q.pop_front();
          b.due = cycle + longint'(draw(4, lat_min, lat_max)) + longint'(region_worst(b.addr, b.len, RegionWriteDelay));
          b_q.push_back(b);
        end
      end
      rsp.w_ready <= chance(5, ready_pct);

      // B
      if (rsp.b_valid && req_i.b_ready) begin
        automatic burst_t b = b_q[b_sel];
        b_q.delete(b_sel);
        b_sel = -1;
        writes_open--;
        if (b.id == 4'd7) cpl_log.push_back('{longint'(b.addr), 0});
      end
      if (!rsp.b_valid || req_i.b_ready) begin
        automatic int pick_b = pick(b_q);
        if (pick_b >= 0 && chance(6, ready_pct)) begin
          b_sel = pick_b;
          rsp.b_valid <= 1'b1;
          rsp.b.id    <= b_q[b_sel].id;
          rsp.b.resp  <= 2'(b_q[b_sel].resp);
        end else begin
          rsp.b_valid <= 1'b0;
        end
      end
    end
  end

  // HANDSHAKE STABILITY
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.ar_valid && !rsp.ar_ready |=> req_i.ar_valid && $stable(req_i.ar))
  else violation("AR changed before ready");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.aw_valid && !rsp.aw_ready |=> req_i.aw_valid && $stable(req_i.aw))
  else violation("AW changed before ready");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.w_valid && !rsp.w_ready |=> req_i.w_valid && $stable(req_i.w))
  else violation("W changed before ready");

endmodule
