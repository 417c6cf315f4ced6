module abj_axi_mem
  import abj_dpi_pkg::*;
  import abj_tb_pkg::*;
#(
  parameter int unsigned Ports = 2,
  parameter type axi_req_t = abj_pkg::axi_req_t,
  parameter type axi_rsp_t = abj_pkg::axi_rsp_t
) (
  input  logic     clk_i  [Ports],
  input  logic     rst_ni [Ports],
  input  axi_req_t req_i  [Ports],
  output axi_rsp_t rsp_o  [Ports]
);

  localparam int unsigned MaxReads  = 16;
  localparam int unsigned MaxWrites = 8;

  // SETTINGS, WRITTEN BY THE TESTBENCH
  int ar_ready_pct [Ports];
  int aw_ready_pct [Ports];
  int w_ready_pct  [Ports];
  int r_valid_pct  [Ports];
  int b_valid_pct  [Ports];
  int read_lat_min [Ports];
  int read_lat_max [Ports];
  int write_lat_min[Ports];
  int write_lat_max[Ports];
  int reorder_pct  [Ports];
  bit fe_model     [Ports];  // descriptor beats and completions go to the front-end model
  bit job_logs     [Ports];  // data writes, completions and input reads go to the logs below

  // FAULT RULES, WRITTEN BY THE TESTBENCH
  // A rule takes the bursts of one ID and direction that touch [lo, hi), counted from the moment
  // it is armed. From the burst numbered first on, count bursts (all later ones for -1) either
  // answer resp on the chosen beat (-1 every beat, -2 the last) or are held until the rule is
  // switched off. A resp of 0 only marks the beat. A write burst takes resp in its B response.
  typedef struct {
    bit     on;
    bit     write;
    int     id;
    longint lo;
    longint hi;
    int     first;
    int     count;
    int     beat;
    int     resp;
    bit     random;  // random data on the failing beats
    bit     hold;
    int     seen;    // matching bursts so far
    int     hits;    // marked beats or B responses taken
  } rule_t;

  localparam int Rules = 4;

  rule_t rules[Ports][Rules];

  // OBSERVATIONS
  longint cycle        [Ports];
  int     ar_count     [Ports][16];
  int     aw_count     [Ports][16];
  int     ar_new       [Ports];  // address valids raised, for quiesce checks
  int     aw_new       [Ports];
  int     reads_open   [Ports];
  int     writes_open  [Ports];
  int     violations;
  int     error_beats  [Ports];  // R beats and B responses sent with SLVERR or DECERR

  // LOGS, DRAINED BY THE TESTBENCH
  data_write_t data_log[Ports][$];  // strobed bytes of every ID but 7, where the write took effect
  cpl_write_t  cpl_log [Ports][$];  // completion bursts at their B response
  read_t       llr_log [Ports][$];  // LLR, turbo and encoder input bursts (IDs 2, 8 and 10) at their address handshake

  // COVER COUNTS
  int     reordered    [Ports];  // bursts or responses served ahead of an older ID
  int     most_reads   [Ports];
  int     most_writes  [Ports];
  int     stalled      [Ports];  // address or data valid held against ready

  initial begin
    violations = 0;
    for (int p = 0; p < Ports; p++) begin
      cycle[p]         = 0;
      ar_new[p]        = 0;
      aw_new[p]        = 0;
      reads_open[p]    = 0;
      writes_open[p]   = 0;
      reordered[p]     = 0;
      most_reads[p]    = 0;
      most_writes[p]   = 0;
      stalled[p]       = 0;
      error_beats[p]   = 0;
      for (int k = 0; k < Rules; k++) rules[p][k] = '{default: 0};
      for (int id = 0; id < 16; id++) begin
        ar_count[p][id] = 0;
        aw_count[p][id] = 0;
      end
      ar_ready_pct[p]  = 100;
      aw_ready_pct[p]  = 100;
      w_ready_pct[p]   = 100;
      r_valid_pct[p]   = 100;
      b_valid_pct[p]   = 100;
      read_lat_min[p]  = 1;
      read_lat_max[p]  = 1;
      write_lat_min[p] = 1;
      write_lat_max[p] = 1;
      reorder_pct[p]   = 50;
      fe_model[p]      = 1'b1;
      job_logs[p]      = 1'b0;
    end
  end

  function automatic int draw(int stream, int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(abj_rand(stream) % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(int stream, int pct);
    return int'(abj_rand(stream) % 100) < pct;
  endfunction

  typedef struct {
    logic [3:0]  id;
    logic [47:0] addr;
    int          len;
    int          beat;
    longint      due;
    longint      aw_cycle;
    int          resp;
    int          rule;  // index of the fault rule that took the burst, or -1
    bit          held;
  } burst_t;

  for (genvar p = 0; p < Ports; p++) begin : g_port
    burst_t   rd_q[$];
    burst_t   wr_q[$];
    burst_t   b_q[$];
    axi_rsp_t rsp;
    logic     ar_pending;  // valid seen without ready in the previous cycle
    int       rd_sel = -1; // read burst being returned
    int       b_sel = -1;  // write response being offered

    // Oldest due burst of an ID that has nothing older waiting. IDs are served out of order
    // when reorder_pct allows it, as AXI permits between IDs.
    function automatic int pick(ref burst_t queue[$], input int stream);
      int candidates[$];
      bit [15:0] seen = '0;
      int choice;
      for (int k = 0; k < queue.size(); k++) begin
        if (!seen[queue[k].id] && !queue[k].held && queue[k].due <= cycle[p]) candidates.push_back(k);
        seen[queue[k].id] = 1'b1;
      end
      if (candidates.size() == 0) return -1;
      if (!chance(stream, reorder_pct[p])) return candidates[0];
      choice = int'(abj_rand(stream) % unsigned'(candidates.size()));
      if (choice != 0) reordered[p]++;
      return candidates[choice];
    endfunction
    logic     aw_pending;
    logic     r_mark;       // the R beat on the bus was picked by a fault rule
    logic     b_mark;

    assign rsp_o[p] = rsp;

    // Every rule counts the bursts it matches, and the first one whose window holds the burst takes it.
    function automatic int take_rule(logic [3:0] id, logic [47:0] addr, int len, bit is_write, output bit held);
      longint first = longint'({addr[47:5], 5'd0});
      longint last = first + 32 * (longint'(len) + 1);
      int taken = -1;
      held = 1'b0;
      for (int k = 0; k < Rules; k++) begin
        if (!rules[p][k].on || rules[p][k].write != is_write || rules[p][k].id != int'(id)) continue;
        if (longint'(addr) >= rules[p][k].hi || last <= rules[p][k].lo) continue;
        rules[p][k].seen++;
        if (taken >= 0 || rules[p][k].seen - 1 < rules[p][k].first) continue;
        if (rules[p][k].count >= 0 && rules[p][k].seen - 1 >= rules[p][k].first + rules[p][k].count) continue;
        held = rules[p][k].hold;
        taken = k;
      end
      return taken;
    endfunction

    function automatic bit rule_beat(int k, int beat, int len);
      if (k < 0 || rules[p][k].hold) return 1'b0;
      return rules[p][k].beat == -1 || rules[p][k].beat == beat || (rules[p][k].beat == -2 && beat == len);
    endfunction

    // Held bursts leave when their rule is switched off or stops holding.
    function automatic void release_held(ref burst_t queue[$]);
      for (int n = 0; n < queue.size(); n++)
        if (queue[n].held && !(rules[p][queue[n].rule].on && rules[p][queue[n].rule].hold)) begin
          queue[n].held = 1'b0;
          queue[n].due = cycle[p] + longint'(draw(8 * p + 0, read_lat_min[p], read_lat_max[p]));
        end
    endfunction

    function automatic void violation(string text);
      violations++;
      $error("abj_axi_mem port %0d: %s", p, text);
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
      if (!is_write && ax.id > 4'd3 && ax.id != 4'd8 && ax.id != 4'd10) violation($sformatf("read with ID %0d", ax.id));
      if (is_write && (ax.id < 4'd4 || ax.id > 4'd7) && ax.id != 4'd9 && ax.id != 4'd11)
        violation($sformatf("write with ID %0d", ax.id));
    endfunction

    function automatic int region_delay(logic [47:0] addr, int len, int kind);
      int worst = 0;
      for (int k = 0; k <= len; k++) begin
        int v = abj_mem_region_value(p, longint'({addr[47:5], 5'd0}) + 32 * k, kind);
        if (v > worst) worst = v;
      end
      return worst;
    endfunction

    function automatic abj_pkg::axi_data_t read_beat(longint beat_addr);
      abj_pkg::axi_data_t d;
      for (int w = 0; w < 8; w++) d[32*w+:32] = abj_mem_read32(beat_addr + 4 * w);
      return d;
    endfunction

    always @(posedge clk_i[p] or negedge rst_ni[p]) begin
      if (!rst_ni[p]) begin
        rd_q.delete();
        wr_q.delete();
        b_q.delete();
        llr_log[p].delete();
        rd_sel = -1;
        b_sel = -1;
        rsp <= '0;
        r_mark <= 1'b0;
        b_mark <= 1'b0;
        ar_pending <= 1'b0;
        aw_pending <= 1'b0;
        reads_open[p] = 0;
        writes_open[p] = 0;
      end else begin
        automatic bit aw_fire;
        cycle[p]++;
        release_held(rd_q);
        release_held(b_q);
        if (reads_open[p] > most_reads[p]) most_reads[p] = reads_open[p];
        if (writes_open[p] > most_writes[p]) most_writes[p] = writes_open[p];
        if ((req_i[p].ar_valid && !rsp.ar_ready) || (req_i[p].aw_valid && !rsp.aw_ready) ||
            (req_i[p].w_valid && !rsp.w_ready))
          stalled[p]++;

        // AR
        if (req_i[p].ar_valid && !ar_pending) ar_new[p]++;
        ar_pending <= req_i[p].ar_valid && !rsp.ar_ready;
        if (req_i[p].ar_valid && rsp.ar_ready) begin
          automatic burst_t b;
          check_ax(req_i[p].ar, 1'b0);
          b.id       = req_i[p].ar.id;
          b.addr     = req_i[p].ar.addr;
          b.len      = int'(req_i[p].ar.len);
          b.beat     = 0;
          b.aw_cycle = cycle[p];
          b.resp     = 0;
          b.rule     = take_rule(b.id, b.addr, b.len, 1'b0, b.held);
          b.due      = cycle[p] + longint'(draw(8 * p + 0, read_lat_min[p], read_lat_max[p])) +
                       longint'(region_delay(b.addr, b.len, RegionReadDelay));
          rd_q.push_back(b);
          if (job_logs[p] && (b.id == 4'd2 || b.id == 4'd8 || b.id == 4'd10))
            llr_log[p].push_back('{int'(b.id), longint'(b.addr), b.len + 1});
          ar_count[p][b.id]++;
          reads_open[p]++;
          if (reads_open[p] > MaxReads) violation($sformatf("%0d reads outstanding", reads_open[p]));
        end
        rsp.ar_ready <= chance(8 * p + 1, ar_ready_pct[p]);

        // R
        if (rsp.r_valid && req_i[p].r_ready) begin
          automatic longint beat_addr = longint'({rd_q[rd_sel].addr[47:5], 5'd0}) + 32 * rd_q[rd_sel].beat;
          if (fe_model[p] && rd_q[rd_sel].id == 4'd0)
            abj_model_fetch_beat(p, beat_addr, int'(rsp.r.resp), cycle[p]);
          if (r_mark) rules[p][rd_q[rd_sel].rule].hits++;
          rd_q[rd_sel].beat++;
          if (rd_q[rd_sel].beat > rd_q[rd_sel].len) begin
            rd_q.delete(rd_sel);
            rd_sel = -1;
            reads_open[p]--;
          end
        end
        if (!rsp.r_valid || req_i[p].r_ready) begin
          if (rd_sel < 0) rd_sel = pick(rd_q, 8 * p + 7);
          if (rd_sel >= 0 && chance(8 * p + 2, r_valid_pct[p])) begin
            automatic longint beat_addr = longint'({rd_q[rd_sel].addr[47:5], 5'd0}) + 32 * rd_q[rd_sel].beat;
            automatic int resp = abj_mem_region_value(p, beat_addr, RegionReadResp);
            automatic int k = rd_q[rd_sel].rule;
            automatic bit marked = rule_beat(k, rd_q[rd_sel].beat, rd_q[rd_sel].len);
            automatic abj_pkg::axi_data_t data = read_beat(beat_addr);
            if (marked && rules[p][k].resp != 0) begin
              resp = rules[p][k].resp;
              if (rules[p][k].random) for (int w = 0; w < 8; w++) data[32*w+:32] = abj_rand(16 + p);
            end
            if (resp != 0) error_beats[p]++;
            rsp.r_valid <= 1'b1;
            rsp.r.id    <= rd_q[rd_sel].id;
            rsp.r.data  <= data;
            rsp.r.resp  <= 2'(resp);
            rsp.r.last  <= rd_q[rd_sel].beat == rd_q[rd_sel].len;
            r_mark      <= marked;
          end else begin
            rsp.r_valid <= 1'b0;
            r_mark      <= 1'b0;
          end
        end

        // AW
        aw_fire = req_i[p].aw_valid && rsp.aw_ready;
        if (req_i[p].aw_valid && !aw_pending) aw_new[p]++;
        aw_pending <= req_i[p].aw_valid && !rsp.aw_ready;
        if (aw_fire) begin
          automatic burst_t b;
          check_ax(req_i[p].aw, 1'b1);
          b.id       = req_i[p].aw.id;
          b.addr     = req_i[p].aw.addr;
          b.len      = int'(req_i[p].aw.len);
          b.beat     = 0;
          b.aw_cycle = cycle[p];
          b.resp     = 0;
          b.due      = 0;
          b.rule     = take_rule(b.id, b.addr, b.len, 1'b1, b.held);
          if (b.rule >= 0 && !rules[p][b.rule].hold) b.resp = rules[p][b.rule].resp;
          wr_q.push_back(b);
          aw_count[p][b.id]++;
          writes_open[p]++;
          if (writes_open[p] > MaxWrites) violation($sformatf("%0d writes outstanding", writes_open[p]));
        end
        rsp.aw_ready <= chance(8 * p + 3, aw_ready_pct[p]);

        // W
        if (req_i[p].w_valid && wr_q.size() == 0) violation("W valid before its AW was accepted");
        if (req_i[p].w_valid && rsp.w_ready && wr_q.size() != 0) begin
          automatic longint beat_addr = longint'({wr_q[0].addr[47:5], 5'd0}) + 32 * wr_q[0].beat;
          automatic int resp = abj_mem_region_value(p, beat_addr, RegionWriteResp);
          automatic bit rule_fail = wr_q[0].rule >= 0 && !rules[p][wr_q[0].rule].hold &&
                                    rules[p][wr_q[0].rule].resp >= 2;
          if (resp > wr_q[0].resp) wr_q[0].resp = resp;
          if (resp < 2 && !rule_fail) begin
            for (int k = 0; k < 32; k++) begin
              if (!req_i[p].w.strb[k]) continue;
              abj_mem_write8(beat_addr + longint'(k), int'(req_i[p].w.data[8*k+:8]));
              if (job_logs[p] && wr_q[0].id != 4'd7)
                data_log[p].push_back('{int'(wr_q[0].id), beat_addr + longint'(k), byte'(req_i[p].w.data[8*k+:8])});
            end
          end
          if (req_i[p].w.last != (wr_q[0].beat == wr_q[0].len))
            violation($sformatf("WLAST %0d on beat %0d of %0d", req_i[p].w.last, wr_q[0].beat, wr_q[0].len + 1));
          wr_q[0].beat++;
          if (req_i[p].w.last) begin
            automatic burst_t b = wr_q.pop_front();
            b.due = cycle[p] + longint'(draw(8 * p + 4, write_lat_min[p], write_lat_max[p])) +
                    longint'(region_delay(b.addr, b.len, RegionWriteDelay));
            b_q.push_back(b);
          end
        end
        rsp.w_ready <= chance(8 * p + 5, w_ready_pct[p]);

        // B
        if (rsp.b_valid && req_i[p].b_ready) begin
          automatic burst_t b = b_q[b_sel];
          b_q.delete(b_sel);
          b_sel = -1;
          writes_open[p]--;
          if (b_mark) rules[p][b.rule].hits++;
          if (b.id == 4'd7 && job_logs[p]) cpl_log[p].push_back('{longint'(b.addr), b.resp});
          if (b.id == 4'd7 && fe_model[p]) begin
            if (abj_model_cpl_write(p, longint'(b.addr), b.resp, b.aw_cycle, cycle[p]) != 0)
              $error("abj_axi_mem port %0d: completion at 0x%h does not match the model", p, b.addr);
          end
        end
        if (!rsp.b_valid || req_i[p].b_ready) begin
          automatic int pick_b = pick(b_q, 8 * p + 7);
          if (pick_b >= 0 && chance(8 * p + 6, b_valid_pct[p])) begin
            b_sel = pick_b;
            if (b_q[b_sel].resp != 0) error_beats[p]++;
            rsp.b_valid <= 1'b1;
            rsp.b.id    <= b_q[b_sel].id;
            rsp.b.resp  <= 2'(b_q[b_sel].resp);
            b_mark      <= b_q[b_sel].rule >= 0 && !rules[p][b_q[b_sel].rule].hold;
          end else begin
            rsp.b_valid <= 1'b0;
            b_mark      <= 1'b0;
          end
        end
      end
    end

    // HANDSHAKE STABILITY
    // Checked in the port's own clocked block rather than by concurrent assertions. In this
    // generate loop the Verilator build gave the assertions of port 1 the $past values of port 0.
    logic               ar_held_valid;
    logic               aw_held_valid;
    logic               w_held_valid;
    abj_pkg::axi_ax_t   ar_held;
    abj_pkg::axi_ax_t   aw_held;
    abj_pkg::axi_w_t    w_held;

    always @(posedge clk_i[p] or negedge rst_ni[p]) begin
      if (!rst_ni[p]) begin
        ar_held_valid <= 1'b0;
        aw_held_valid <= 1'b0;
        w_held_valid  <= 1'b0;
      end else begin
        if (ar_held_valid && !(req_i[p].ar_valid && req_i[p].ar == ar_held)) violation("AR changed before ready");
        if (aw_held_valid && !(req_i[p].aw_valid && req_i[p].aw == aw_held)) violation("AW changed before ready");
        if (w_held_valid && !(req_i[p].w_valid && req_i[p].w == w_held)) violation("W changed before ready");
        ar_held_valid <= req_i[p].ar_valid && !rsp.ar_ready;
        aw_held_valid <= req_i[p].aw_valid && !rsp.aw_ready;
        w_held_valid  <= req_i[p].w_valid && !rsp.w_ready;
        ar_held       <= req_i[p].ar;
        aw_held       <= req_i[p].aw;
        w_held        <= req_i[p].w;
      end
    end
  end

endmodule
