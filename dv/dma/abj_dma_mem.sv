// Testbench arithmetic mixes 32-bit counters with 64-bit addresses on purpose.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module abj_dma_mem
  import abj_dma_tb_pkg::*;
#(
    // AXI IDs that only write; every other ID only reads
    parameter logic [15:0] WriteIds = 16'h0FE0
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  abj_pkg::axi_req_t req_i,
    output abj_pkg::axi_rsp_t rsp_o
);

  localparam int unsigned MaxReads = 16;
  localparam int unsigned MaxWrites = 8;

  typedef struct {
    int unsigned     id;
    addr_t           addr;
    int unsigned     beats;
    int unsigned     beat;
    longint unsigned due;
    logic [1:0]      resp;
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];  // AW accepted, W data not complete
  burst_t bresps[$];  // W complete, B not sent
  int r_pick;  // index in reads of the beat on the bus, -1 for none
  int b_pick;

  abj_pkg::axi_req_t req_q;  // previous cycle, for the stability checks
  abj_pkg::axi_rsp_t rsp_q;

  // ADDRESS CHECKS
  function automatic void check_ax(abj_pkg::axi_ax_t ax, bit is_write);
    string kind;
    kind = is_write ? "AW" : "AR";
    if (ax.size != 3'd5) $error("mem: %s size %0d", kind, ax.size);
    if (ax.burst != abj_pkg::AxiBurstIncr) $error("mem: %s burst type %0d", kind, ax.burst);
    if (ax.len > 8'd15) $error("mem: %s of %0d beats", kind, ax.len + 1);
    if (ax.addr[4:0] != '0) $error("mem: %s address %h not beat aligned", kind, ax.addr);
    if (32'(ax.addr[11:5]) + 32'(ax.len) >= 128)
      $error("mem: %s at %h crosses 4 KB", kind, ax.addr);
    if (ax.cache != 4'b0011 || ax.lock || ax.prot != '0 || ax.qos != '0)
      $error(
          "mem: %s attributes cache %b lock %b prot %b qos %b",
          kind,
          ax.cache,
          ax.lock,
          ax.prot,
          ax.qos
      );
    if (is_write && !WriteIds[ax.id]) $error("mem: AW with read client ID %0d", ax.id);
    if (!is_write && WriteIds[ax.id]) $error("mem: AR with write client ID %0d", ax.id);
  endfunction

  // Oldest burst of its ID whose latency has passed
  function automatic int pick(ref burst_t list[$], input bit random);
    int eligible[$];
    bit seen[16];
    for (int i = 0; i < list.size(); i++) begin
      if (!seen[list[i].id]) begin
        seen[list[i].id] = 1'b1;
        if (list[i].due <= cycle) begin
          eligible.push_back(i);
        end
      end
    end
    if (eligible.size() == 0) begin
      return -1;
    end
    return random ? eligible[$urandom_range(eligible.size()-1)] : eligible[0];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      bresps.delete();
      r_pick          = -1;
      b_pick          = -1;
      mem_reads_open  = 0;
      mem_writes_open = 0;
      rsp_o <= '0;
      req_q <= '0;
      rsp_q <= '0;
    end else begin
      // STABILITY
      if (req_q.ar_valid && !rsp_q.ar_ready && (!req_i.ar_valid || req_i.ar != req_q.ar))
        $error("mem: AR dropped or changed before ready");
      if (req_q.aw_valid && !rsp_q.aw_ready && (!req_i.aw_valid || req_i.aw != req_q.aw))
        $error("mem: AW dropped or changed before ready");
      if (req_q.w_valid && !rsp_q.w_ready && (!req_i.w_valid || req_i.w != req_q.w))
        $error("mem: W dropped or changed before ready");
      req_q <= req_i;
      rsp_q <= rsp_o;

      // AR
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        burst_t b;
        check_ax(req_i.ar, 1'b0);
        b.id    = req_i.ar.id;
        b.addr  = req_i.ar.addr;
        b.beats = req_i.ar.len + 1;
        b.beat  = 0;
        b.due   = cycle + $urandom_range(lat_max, lat_min);
        b.resp  = 2'b00;
        reads.push_back(b);
        mem_reads_open++;
        if (mem_reads_open > MaxReads) $error("mem: %0d reads outstanding", mem_reads_open);
      end

      // R
      if (rsp_o.r_valid && req_i.r_ready) begin
        reads[r_pick].beat++;
        if (reads[r_pick].beat == reads[r_pick].beats) begin
          reads.delete(r_pick);
          mem_reads_open--;
        end
        r_pick = -1;
      end
      if (r_pick < 0 && chance(r_valid_pct)) begin
        r_pick = pick(reads, interleave);
      end
      if (r_pick >= 0) begin
        burst_t b;
        addr_t  a;
        b = reads[r_pick];
        a = b.addr + 32 * b.beat;
        rsp_o.r_valid <= 1'b1;
        rsp_o.r.id    <= abj_pkg::axi_id_t'(b.id);
        rsp_o.r.resp  <= beat_resp(a);
        rsp_o.r.last  <= (b.beat + 1 == b.beats);
        for (int j = 0; j < 32; j++) begin
          rsp_o.r.data[8*j+:8] <= (beat_resp(a) == 2'b00) ? mem_read(a + j) : 8'hEE;
        end
      end else begin
        rsp_o.r_valid <= 1'b0;
      end

      // AW
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        burst_t b;
        check_ax(req_i.aw, 1'b1);
        b.id    = req_i.aw.id;
        b.addr  = req_i.aw.addr;
        b.beats = req_i.aw.len + 1;
        b.beat  = 0;
        b.due   = 0;
        b.resp  = 2'b00;
        writes.push_back(b);
        mem_writes_open++;
        if (mem_writes_open > MaxWrites) $error("mem: %0d writes outstanding", mem_writes_open);
      end

      // W, which must never lead its AW
      if (req_i.w_valid && rsp_o.w_ready) begin
        if (writes.size() == 0) begin
          $error("mem: W beat with no AW accepted");
        end else begin
          addr_t a;
          a = writes[0].addr + 32 * writes[0].beat;
          if (beat_resp(a) == 2'b00) begin
            for (int j = 0; j < 32; j++) begin
              if (req_i.w.strb[j]) begin
                mem[a+j] = req_i.w.data[8*j+:8];
              end
            end
          end
          writes[0].resp = first(writes[0].resp, beat_resp(a));
          writes[0].beat++;
          if (req_i.w.last != (writes[0].beat == writes[0].beats))
            $error(
                "mem: WLAST %0d on beat %0d of %0d", req_i.w.last, writes[0].beat, writes[0].beats
            );
          if (writes[0].beat == writes[0].beats) begin
            burst_t b;
            b     = writes.pop_front();
            b.due = cycle + $urandom_range(lat_max, lat_min);
            bresps.push_back(b);
          end
        end
      end

      // B
      if (rsp_o.b_valid && req_i.b_ready) begin
        bresps.delete(b_pick);
        mem_writes_open--;
        b_pick = -1;
      end
      if (b_pick < 0 && chance(b_valid_pct)) begin
        b_pick = pick(bresps, 1'b1);
      end
      if (b_pick >= 0) begin
        rsp_o.b_valid <= 1'b1;
        rsp_o.b.id    <= abj_pkg::axi_id_t'(bresps[b_pick].id);
        rsp_o.b.resp  <= bresps[b_pick].resp;
      end else begin
        rsp_o.b_valid <= 1'b0;
      end

      // READY
      rsp_o.ar_ready <= chance(ar_ready_pct);
      rsp_o.aw_ready <= chance(aw_ready_pct);
      rsp_o.w_ready  <= chance(w_ready_pct);
    end
  end

endmodule
