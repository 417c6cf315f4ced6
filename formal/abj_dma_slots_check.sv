// Read-buffer slot proof harness for abj_dma_rd at two clients and a small buffer.
module abj_dma_slots_check #(
    parameter int unsigned BufBeats = 16,
    parameter int unsigned MaxReads = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  quiesce_i,
    input logic [           3:0] job_kill_i,
    input logic [           1:0] req_valid_i,
    input logic [1:0][      7:0] req_beat_i,   // first beat, so requests cross 4 KB pages
    input logic [1:0][      5:0] req_extra_i,  // beats after the first
    input logic [1:0][      1:0] req_job_i,
    input logic [           1:0] rd_ready_i,
    input logic                  ar_ready_i,
    input logic                  r_valid_i,
    input logic                  r_client_i,   // the ID that the memory answers next
    input logic [           1:0] r_resp_i
);

  localparam int unsigned NumClients = abj_pkg::DmaClients;
  localparam int unsigned Used = 2;
  localparam int unsigned SlotBits = $clog2(BufBeats);
  localparam int unsigned FillBits = $clog2(BufBeats + 1);
  localparam int unsigned SeqBits = FillBits;  // counts past every beat the buffer can hold

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [FillBits-1:0] fill_t;
  typedef logic [SeqBits-1:0] seq_t;

  function automatic abj_pkg::abj_cfg_t small_cfg();
    abj_pkg::abj_cfg_t cfg;
    cfg              = abj_pkg::AbjDefaultCfg;
    cfg.MaxReads     = MaxReads;
    cfg.ReadBufBeats = BufBeats;
    return cfg;
  endfunction

  localparam abj_pkg::abj_cfg_t Cfg = small_cfg();

  // DEVICE
  logic              [NumClients-1:0] req_valid;
  logic              [NumClients-1:0] req_ready;
  abj_pkg::dma_req_t [NumClients-1:0] req;
  logic              [NumClients-1:0] rd_valid;
  logic              [NumClients-1:0] rd_ready;
  abj_pkg::dma_rd_t  [NumClients-1:0] rd;
  abj_pkg::axi_ax_t                   ar;
  logic                               ar_valid;
  abj_pkg::axi_r_t                    r;
  logic                               r_valid;
  logic                               r_ready;
  logic                               idle;

  always_comb begin
    req_valid = '0;
    req       = '0;
    rd_ready  = '0;
    for (int unsigned c = 0; c < Used; c++) begin
      req_valid[c] = req_valid_i[c];
      req[c].addr  = abj_pkg::axi_addr_t'({req_beat_i[c], 5'b00000});
      req[c].len   = abj_pkg::DmaLenWidth'({req_extra_i[c], 5'b00000}) + 32;
      req[c].job   = req_job_i[c];
      rd_ready[c]  = rd_ready_i[c];
    end
  end

  abj_dma_rd #(
      .Cfg        (Cfg),
      .Clients    (10'b00_0000_0011),
      .KillClients(10'b00_0000_0010)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (1'b1),
      .quiesce_i     (quiesce_i),
      .idle_o        (idle),
      .job_kill_i    (job_kill_i),
      .rd_req_valid_i(req_valid),
      .rd_req_ready_o(req_ready),
      .rd_req_i      (req),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_o          (rd),
      .ar_o          (ar),
      .ar_valid_o    (ar_valid),
      .ar_ready_i    (ar_ready_i),
      .r_i           (r),
      .r_valid_i     (r_valid),
      .r_ready_o     (r_ready),
      .fail_valid_o  (),
      .fail_job_o    (),
      .fail_resp_o   ()
  );

  // RESET FIRST
  // Formal only: the first cycle is a reset, taken from an initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // MEMORY
  // Each ID keeps its accepted burst lengths in order and answers them beat by beat.
  logic [Used-1:0][MaxReads-1:0][4:0] burst_len_q;
  logic [Used-1:0][         2:0]      burst_count_q;
  logic [Used-1:0][         4:0]      beat_q;
  logic                               ar_accept;
  logic                               r_accept;
  logic                               r_last;

  assign ar_accept = ar_valid && ar_ready_i;
  assign r_valid   = r_valid_i && (burst_count_q[r_client_i] != '0);
  assign r_last    = (beat_q[r_client_i] == burst_len_q[r_client_i][0]);
  assign r_accept  = r_valid && r_ready;

  always_comb begin
    r      = '0;
    r.id   = abj_pkg::axi_id_t'(r_client_i);
    r.resp = r_resp_i;
    r.last = r_last;
  end

  logic [Used-1:0] burst_push;
  logic [Used-1:0] burst_pop;

  for (genvar c = 0; c < Used; c++) begin : g_memory
    assign burst_push[c] = ar_accept && (ar.id == abj_pkg::axi_id_t'(c));
    assign burst_pop[c]  = r_accept && r_last && (r_client_i == 1'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        burst_count_q[c] <= '0;
        beat_q[c]        <= '0;
      end else begin
        burst_count_q[c] <= burst_count_q[c] + 3'(burst_push[c]) - 3'(burst_pop[c]);
        if (r_accept && (r_client_i == 1'(c))) begin
          beat_q[c] <= r_last ? '0 : beat_q[c] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < MaxReads; k++) begin
        if (burst_push[c] && (3'(k) == burst_count_q[c] - 3'(burst_pop[c]))) begin
          burst_len_q[c][k] <= ar.len[4:0];
        end else if (burst_pop[c] && (k + 1 < MaxReads)) begin
          burst_len_q[c][k] <= burst_len_q[c][(k+1)%MaxReads];
        end
      end
    end
  end

  // SLOT RECORDS
  // Each landed beat is stamped with its client and its place in that client's stream.
  logic                           r0_valid;
  logic        [NumClients-1:0]   r0_hit;
  slot_t                          alloc_slot;
  logic        [  BufBeats-1:0]   free_map;
  logic                           pop_valid;
  logic        [NumClients-1:0]   pop_hit;
  slot_t                          pop_slot;
  fill_t       [NumClients-1:0]   list_count;
  logic                           land_client;
  logic                           pop_client;
  logic                           slot_client_q [BufBeats];
  seq_t                           slot_seq_q    [BufBeats];
  seq_t        [      Used-1:0]   landed_q;
  seq_t        [      Used-1:0]   popped_q;
  logic        [  FillBits+1:0]   used_slots;
  logic        [  FillBits+1:0]   listed_beats;

  assign r0_valid    = u_rd.r0_valid;
  assign r0_hit      = u_rd.r0_hit;
  assign alloc_slot  = u_rd.alloc_slot;
  assign free_map    = u_rd.free_q;
  assign pop_valid   = u_rd.pop_valid;
  assign pop_hit     = u_rd.pop_hit;
  assign pop_slot    = u_rd.pop_slot;
  assign list_count  = u_rd.count_q;
  assign land_client = r0_hit[1];
  assign pop_client  = pop_hit[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
      popped_q <= '0;
    end else begin
      if (r0_valid) begin
        landed_q[land_client] <= landed_q[land_client] + 1'b1;
      end
      if (pop_valid) begin
        popped_q[pop_client] <= popped_q[pop_client] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r0_valid) begin
      slot_client_q[alloc_slot] <= land_client;
      slot_seq_q[alloc_slot]    <= landed_q[land_client];
    end
  end

  always_comb begin
    used_slots   = '0;
    listed_beats = '0;
    for (int unsigned s = 0; s < BufBeats; s++) begin
      used_slots = used_slots + (FillBits + 2)'(!free_map[s]);
    end
    for (int unsigned c = 0; c < Used; c++) begin
      listed_beats = listed_beats + (FillBits + 2)'(list_count[c]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && started_q) begin
      land_one_client_c : assert (!r0_valid || r0_hit == NumClients'(1) || r0_hit == NumClients'(2));
      pop_one_client_c : assert (!pop_valid || pop_hit == NumClients'(1) || pop_hit == NumClients'(2));
      land_free_slot_c : assert (!r0_valid || free_map[alloc_slot]);
      pop_used_slot_c : assert (!pop_valid || !free_map[pop_slot]);
      pop_owner_c : assert (!pop_valid || slot_client_q[pop_slot] == pop_client);
      pop_in_order_c : assert (!pop_valid || slot_seq_q[pop_slot] == popped_q[pop_client]);
      slots_listed_c : assert (used_slots == listed_beats);
      held_0_c : assert (seq_t'(landed_q[0] - popped_q[0]) == seq_t'(list_count[0]));
      held_1_c : assert (seq_t'(landed_q[1] - popped_q[1]) == seq_t'(list_count[1]));
    end
  end

  // INDUCTION STRENGTHENING
  // These tie the stamps, the lists, the reservation count, each client's share and the memory
  // model together so that k-induction closes. They name internal registers of abj_dma_rd and
  // are not part of the unit's contract.
  logic [Used-1:0][FillBits+1:0] owed;  // beats the memory still owes each ID
  logic [FillBits+4:0]           reserved;
  logic [FillBits+4:0]           accounted;

  always_comb begin
    for (int unsigned c = 0; c < Used; c++) begin
      owed[c] = '0;
      for (int unsigned k = 0; k < MaxReads; k++) begin
        if (3'(k) < burst_count_q[c]) begin
          owed[c] = owed[c] + (FillBits + 2)'(burst_len_q[c][k]) + 1'b1;
        end
      end
      owed[c] = owed[c] - (FillBits + 2)'(beat_q[c]);
    end
    reserved  = (FillBits + 5)'(BufBeats) - (FillBits + 5)'(u_rd.unreserved_q);
    accounted = (FillBits + 5)'(listed_beats) + (FillBits + 5)'(r0_valid) +
                (FillBits + 5)'(owed[0]) + (FillBits + 5)'(owed[1]) +
                (u_rd.ar_q_valid ? (FillBits + 5)'(u_rd.ar_q.len) + 1'b1 : '0) +
                (u_rd.ar_next_valid_q ? (FillBits + 5)'(u_rd.ar_next_q.len) + 1'b1 : '0);
  end

  for (genvar c = 0; c < Used; c++) begin : g_client_facts
    logic                                    split_active;
    logic                                    split_reload;
    logic                                    split_last;
    abj_dma_pkg::burst_len_t                 split_beats;
    logic [abj_dma_pkg::ReqBeatBits-1:0]     split_left;
    logic [abj_dma_pkg::PageBits-1:0]        split_page;

    assign split_active = u_rd.g_split[c].g_on.u_split.active_q;
    assign split_reload = u_rd.g_split[c].g_on.u_split.reload_q;
    assign split_last   = u_rd.g_split[c].g_on.u_split.last_q;
    assign split_beats  = u_rd.g_split[c].g_on.u_split.beats_q;
    assign split_left   = u_rd.g_split[c].g_on.u_split.beats_left_q;
    assign split_page   = u_rd.g_split[c].g_on.u_split.beat_addr_q[abj_dma_pkg::PageBits-1:0];

    // Buffer beats the client holds or has reserved
    logic [FillBits+4:0] share_held;

    assign share_held = (FillBits + 5)'(list_count[c]) + (FillBits + 5)'(r0_valid && r0_hit[c]) +
                        (FillBits + 5)'(owed[c]) +
                        ((u_rd.ar_q_valid && u_rd.ar_q.id == abj_pkg::axi_id_t'(c)) ?
                         (FillBits + 5)'(u_rd.ar_q.len) + 1'b1 : '0) +
                        ((u_rd.ar_next_valid_q && u_rd.ar_next_q.id == abj_pkg::axi_id_t'(c)) ?
                         (FillBits + 5)'(u_rd.ar_next_q.len) + 1'b1 : '0);

    always_comb begin
      if (rst_ni && started_q) begin
        burst_count_c : assert (32'(burst_count_q[c]) <= MaxReads);
        beat_in_burst_c :
        assert (burst_count_q[c] == '0 ? beat_q[c] == '0 : beat_q[c] <= burst_len_q[c][0]);
        offered_length_c :
        assert (!split_active || split_reload ||
                (split_beats != '0 && 32'(split_beats) <= abj_dma_pkg::MaxBurstBeats &&
                 32'(split_beats) <= 32'(split_left) &&
                 split_last == (32'(split_left) == 32'(split_beats)) &&
                 32'(split_page) + 32'(split_beats) <= abj_dma_pkg::PageBeats));
        beats_left_c : assert (!split_active || split_left != '0);
        share_c : assert (32'(u_rd.quota_q[c]) + 32'(share_held) == 32'(u_rd.ClientCap));
        list_bound_c : assert (32'(list_count[c]) <= 32'(u_rd.ClientCap));
        head_stamp_c :
        assert (list_count[c] == '0 || (!free_map[u_rd.head_q[c]] &&
                slot_client_q[u_rd.head_q[c]] == 1'(c) &&
                slot_seq_q[u_rd.head_q[c]] == popped_q[c]));
        tail_stamp_c :
        assert (list_count[c] == '0 || (!free_map[u_rd.tail_q[c]] &&
                slot_client_q[u_rd.tail_q[c]] == 1'(c) &&
                slot_seq_q[u_rd.tail_q[c]] == seq_t'(landed_q[c] - 1'b1)));
      end
    end
  end

  for (genvar c = 0; c < Used; c++) begin : g_burst_facts
    for (genvar k = 0; k < MaxReads; k++) begin : g_entry
      always_comb begin
        if (rst_ni && started_q) begin
          burst_length_c : assert (burst_count_q[c] <= 3'(k) || burst_len_q[c][k] < 5'd16);
        end
      end
    end
  end

  for (genvar s = 0; s < BufBeats; s++) begin : g_slot_facts
    logic  owner;
    seq_t  place;
    slot_t next;

    assign owner = slot_client_q[s];
    assign place = slot_seq_q[s];
    assign next  = u_rd.next_q[s];

    always_comb begin
      if (rst_ni && started_q) begin
        stamp_in_window_c :
        assert (free_map[s] || (seq_t'(place - popped_q[owner]) < seq_t'(list_count[owner])));
        head_unique_c :
        assert (free_map[s] || place != popped_q[owner] || slot_t'(s) == u_rd.head_q[owner]);
        tail_unique_c :
        assert (free_map[s] || seq_t'(place + 1'b1) != landed_q[owner] ||
                slot_t'(s) == u_rd.tail_q[owner]);
        link_to_next_c :
        assert (free_map[s] || seq_t'(place + 1'b1) == landed_q[owner] ||
                (!free_map[next] && slot_client_q[next] == owner &&
                 slot_seq_q[next] == seq_t'(place + 1'b1)));
      end
    end

    for (genvar t = s + 1; t < BufBeats; t++) begin : g_pair
      always_comb begin
        if (rst_ni && started_q) begin
          stamps_differ_c :
          assert (free_map[s] || free_map[t] || slot_client_q[t] != owner ||
                  slot_seq_q[t] != place);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      reservation_c : assert (reserved == accounted);
      ar_lengths_c :
      assert ((!u_rd.ar_q_valid || (u_rd.ar_q.len < 8'd16 && u_rd.ar_q.id < 4'd2)) &&
              (!u_rd.ar_next_valid_q || (u_rd.ar_next_q.len < 8'd16 && u_rd.ar_next_q.id < 4'd2)));
      outstanding_c :
      assert (32'(u_rd.inflight_q) == 32'(burst_count_q[0]) + 32'(burst_count_q[1]) +
              32'(u_rd.ar_q_valid) + 32'(u_rd.ar_next_valid_q) + 32'(r0_valid && u_rd.r0_last));
      inflight_bound_c : assert (32'(u_rd.inflight_q) <= MaxReads);
      ar_order_c : assert (u_rd.ar_q_valid || !u_rd.ar_next_valid_q);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && started_q) begin
      share_full_k : cover (used_slots == (FillBits + 2)'(BufBeats / 2) && r0_valid);
      cut_burst_k : cover (u_rd.g_split[0].g_on.u_split.reload_q);
      both_popping_k : cover (pop_valid && pop_client && popped_q[0] == seq_t'(4));
      slot_reused_k : cover (r0_valid && land_client && landed_q[1] == seq_t'(6) && popped_q[0] != '0);
    end
  end

endmodule
