// Ring-order proof harness for the descriptor prefetch.
module abj_fetch_check
  import abj_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             quiesce_i,
    input logic             fatal_i,
    input logic [3:0][ 3:0] size_i,
    input logic [3:0][15:0] head_i,
    input logic [3:0]       enable_i,
    input logic [3:0]       abort_i,
    input logic [3:0]       enable_set_i,
    input logic [3:0]       jobs_open_i,
    input logic [3:0]       job_kill_i,
    input logic             rd_req_ready_i,
    input logic             rd_valid_i,
    input logic [1:0]       rd_resp_i,
    input logic             rd_killed_i,
    input logic [3:0]       pop_i
);

  localparam int unsigned Queues = AbjDefaultCfg.Queues;

  // DESIGN
  logic      [3:0][15:0] tail;
  logic      [3:0]       aborting;
  logic      [3:0]       fetch_stopped;
  logic      [3:0]       fetch_error;
  logic                  rd_req_valid;
  dma_req_t              rd_req;
  logic                  rd_ready;
  dma_rd_t               rd_beat;
  logic      [3:0]       ready;
  desc_raw_t [3:0]       desc;
  logic      [3:0][15:0] index;
  status_e   [3:0]       verdict;
  job_kind_t [3:0]       kind;
  logic                  second_beat_q;
  logic      [3:0]       reads_open_q;

  abj_queue_fetch u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .quiesce_i      (quiesce_i),
      .fatal_i        (fatal_i),
      .base_i         ('0),
      .size_i         (size_i),
      .head_i         (head_i),
      .enable_i       (enable_i),
      .abort_i        (abort_i),
      .enable_set_i   (enable_set_i),
      .jobs_open_i    (jobs_open_i),
      .job_kill_i     (job_kill_i),
      .tail_o         (tail),
      .aborting_o     (aborting),
      .fetch_stopped_o(fetch_stopped),
      .fetch_error_o  (fetch_error),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_o     (rd_ready),
      .rd_i           (rd_beat),
      .ready_o        (ready),
      .desc_o         (desc),
      .index_o        (index),
      .verdict_o      (verdict),
      .kind_o         (kind),
      .pop_i          (pop_i)
  );

  always_comb begin
    rd_beat        = '0;
    rd_beat.bytes  = 6'd32;
    rd_beat.last   = second_beat_q;
    rd_beat.resp   = rd_resp_i;
    rd_beat.killed = rd_killed_i;
  end

  // RESET FIRST
  // Formal only: the first cycle is a reset, taken from an initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // DESCRIPTOR READS
  // Reads return in issue order as two beats each, with any response and kill flag.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_beat_q <= 1'b0;
      reads_open_q  <= '0;
    end else begin
      if (rd_valid_i) begin
        second_beat_q <= !second_beat_q;
      end
      reads_open_q <= reads_open_q + 4'(rd_req_valid && rd_req_ready_i)
                      - 4'(rd_valid_i && second_beat_q);
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!rd_valid_i || reads_open_q != '0);
      assume ((pop_i & ~ready) == '0);
    end
  end


  // RING ORDER
  logic [3:0][15:0] next_index_q;  // ring index the next start must carry

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        if (pop_i[q]) begin
          next_index_q[q] <= next_index_q[q] + 16'd1;
        end
      end
    end
  end

  for (genvar q = 0; q < Queues; q++) begin : g_ring
    always_comb begin
      if (rst_ni) begin
        in_ring_order_c : assert (!pop_i[q] || index[q] == next_index_q[q]);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      first_start_k : cover (pop_i[0]);
      second_start_k : cover (pop_i[0] && next_index_q[0] == 16'd1);
      two_rings_k : cover (pop_i[1] && next_index_q[0] == 16'd1);
    end
  end

  // INDUCTION STRENGTHENING
  // These tie the ring order to the slots, the return-order FIFO and the check pipeline
  // inside the prefetch so that k-induction closes. They are proof aids only.
  localparam int unsigned Entries = 8;

  typedef logic [1:0] state_t;
  localparam state_t Empty = 2'd0;
  localparam state_t Fetch = 2'd1;
  localparam state_t Check = 2'd2;

  logic [Entries-1:0][3:0] tags;  // ring, slot and generation of each fetch in flight
  logic [Entries-1:0][1:0] tag_ring;  // by age, oldest first
  logic [Entries-1:0]      tag_slot;
  logic [Entries-1:0]      tag_gen;
  logic                    beat_matches;
  logic                    reads_match;
  logic                    checks_unique;

  assign tags = u_fetch.fifo_q;

  for (genvar k = 0; k < Entries; k++) begin : g_age
    logic [2:0] position;
    assign position    = u_fetch.fifo_rd_q + 3'(k);
    assign tag_ring[k] = tags[position][3:2];
    assign tag_slot[k] = tags[position][1];
    assign tag_gen[k]  = tags[position][0];
  end

  assign beat_matches = second_beat_q == u_fetch.beat_q;
  assign reads_match  = 32'(u_fetch.fifo_count_q)
                        == 32'(reads_open_q) + 32'(u_fetch.req_valid_q) + 32'(u_fetch.pick_valid_q);

  // Each check stage names a slot in Check, and no two stages name the same one.
  always_comb begin
    checks_unique = !(u_fetch.chk_valid_q && u_fetch.u_check.s1_valid_q
                      && u_fetch.chk_tag_q == u_fetch.u_check.s1_tag_q)
                    && !(u_fetch.chk_valid_q && u_fetch.u_check.valid_o
                         && u_fetch.chk_tag_q == u_fetch.u_check.tag_o)
                    && !(u_fetch.u_check.s1_valid_q && u_fetch.u_check.valid_o
                         && u_fetch.u_check.s1_tag_q == u_fetch.u_check.tag_o);
  end

  always_comb begin
    if (rst_ni) begin
      fifo_bound_c : assert (32'(u_fetch.fifo_count_q) <= Entries);
      fifo_pointers_c :
      assert (u_fetch.fifo_wr_q == 3'(u_fetch.fifo_rd_q + 3'(u_fetch.fifo_count_q)));
      beat_c : assert (beat_matches);
      reads_c : assert (reads_match);
      checks_unique_c : assert (checks_unique);
      check_stage0_c :
      assert (!u_fetch.chk_valid_q
              || u_fetch.slot_state_q[u_fetch.chk_tag_q[2:1]][u_fetch.chk_tag_q[0]] == Check);
      check_stage1_c :
      assert (!u_fetch.u_check.s1_valid_q
              || u_fetch.slot_state_q[u_fetch.u_check.s1_tag_q[2:1]][u_fetch.u_check.s1_tag_q[0]] == Check);
      check_stage2_c :
      assert (!u_fetch.u_check.valid_o
              || u_fetch.slot_state_q[u_fetch.u_check.tag_o[2:1]][u_fetch.u_check.tag_o[0]] == Check);
    end
  end

  for (genvar q = 0; q < Queues; q++) begin : g_ring_state
    logic         old_slot;
    logic         new_slot;
    state_t       old_state;
    state_t       new_state;
    logic   [1:0] filled;
    logic   [1:0] fetching;
    logic   [1:0] checking;
    logic   [3:0] fetch_seen;
    logic         order_ok;
    logic         stale_first;
    logic         seen_current;
    logic         expect_slot;
    logic         generation;
    logic   [3:0] in_flight;

    assign generation = u_fetch.gen_q[q];
    assign in_flight = u_fetch.fifo_count_q;

    assign old_slot = u_fetch.rd_ptr_q[q];
    assign new_slot = !u_fetch.rd_ptr_q[q];
    assign old_state = u_fetch.slot_state_q[q][old_slot];
    assign new_state = u_fetch.slot_state_q[q][new_slot];
    assign filled = 2'(old_state != Empty) + 2'(new_state != Empty);
    assign fetching = 2'(old_state == Fetch) + 2'(new_state == Fetch);

    // Check stages holding this ring
    assign checking = 2'(u_fetch.chk_valid_q && 32'(u_fetch.chk_tag_q[2:1]) == q)
                      + 2'(u_fetch.u_check.s1_valid_q && 32'(u_fetch.u_check.s1_tag_q[2:1]) == q)
                      + 2'(u_fetch.u_check.valid_o && 32'(u_fetch.u_check.tag_o[2:1]) == q);

    // Walk the return-order FIFO from its oldest entry. Current entries of this ring
    // must name its Fetch slots oldest first, after every stale entry of the ring.
    always_comb begin
      order_ok     = 1'b1;
      stale_first  = 1'b1;
      seen_current = 1'b0;
      fetch_seen   = '0;
      expect_slot  = (old_state == Fetch) ? old_slot : new_slot;
      for (int k = 0; k < Entries; k++) begin
        if (32'(k) < 32'(in_flight) && 32'(tag_ring[k]) == q) begin
          if (tag_gen[k] == generation) begin
            order_ok &= tag_slot[k] == expect_slot;
            expect_slot  = !expect_slot;
            seen_current = 1'b1;
            fetch_seen   = fetch_seen + 4'd1;
          end else begin
            stale_first &= !seen_current;
          end
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        slots_contiguous_c : assert (old_state != Empty || new_state == Empty);
        fetch_last_c : assert (old_state != Fetch || new_state inside {Empty, Fetch});
        write_slot_c : assert (u_fetch.wr_ptr_q[q] == 1'(u_fetch.rd_ptr_q[q] + filled[0]));
        fetch_pointer_c : assert (u_fetch.ptr_q[q] == next_index_q[q] + 16'(filled));
        old_index_c :
        assert (old_state == Empty || u_fetch.slot_index_q[q][old_slot] == next_index_q[q]);
        new_index_c :
        assert (new_state == Empty || u_fetch.slot_index_q[q][new_slot] == next_index_q[q] + 16'd1);
        fifo_order_c : assert (order_ok && stale_first);
        fifo_count_c : assert (fetch_seen == 4'(fetching));
        check_count_c : assert (checking == 2'(old_state == Check) + 2'(new_state == Check));
      end
    end
  end

endmodule
