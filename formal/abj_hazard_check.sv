// Hazard proof harness for the LDPC pool scoreboard and the write buffer that clears it.
module abj_hazard_check #(
    parameter int unsigned Rows = 16,
    parameter int unsigned Banks = 4,
    parameter int unsigned Depth = 4,
    parameter int unsigned Window = 3,  // cycles in which a held row has at least one chance
    parameter bit Fairness = 1'b0,  // assume the window, and prove the bound in cycles
    localparam int unsigned AddrBits = $clog2(Rows),
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned RowBits = AddrBits - BankBits,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clear_frames_i,
    input logic                post_mark_i,
    input logic [AddrBits-1:0] post_addr_i,
    input logic                rec_mark_i,
    input logic [AddrBits-1:0] rec_addr_i,
    input logic                issue_load_i,
    input logic [AddrBits-1:0] issue_next_i,
    input logic                prefetch_move_i,
    input logic [AddrBits-1:0] prefetch_start_i,  // record taken on a restart
    input logic [AddrBits-1:0] prefetch_after_i,  // following record, taken on a restart or move
    input logic                wr_post_i,
    input logic [AddrBits-1:0] wr_post_addr_i,
    input logic                wr_rec_i,
    input logic [AddrBits-1:0] wr_rec_addr_i,
    input logic                rec_keep_i,
    input logic [   Banks-1:0] busy_i,
    input logic                awaited_valid_i,
    input logic                awaited_load_i,
    input logic [AddrBits-1:0] awaited_next_i
);

  // ROW STATES
  typedef logic [1:0] row_state_t;
  localparam row_state_t Idle = 2'd0;  // no write-back in flight
  localparam row_state_t Marked = 2'd1;  // read issued, write not yet in the buffer
  localparam row_state_t Held = 2'd2;  // write waits in the buffer

  // DESIGN
  logic [ AddrBits-1:0]               issue_addr_q;
  logic [ AddrBits-1:0]               prefetch_addr_q;
  logic [ AddrBits-1:0]               prefetch_next_q;
  logic                               issue_marked;
  logic [          1:0]               prefetch_marked;
  logic [          1:0]               clr_valid;
  logic [          1:0][AddrBits-1:0] clr_addr;
  logic [    Banks-1:0]               wr_en;
  logic [CountBits-1:0]               count;
  logic [ AddrBits-1:0]               awaited_addr_q;

  abj_ldpc_scoreboard #(
      .Rows      (Rows),
      .LambdaRows(Rows / 2)
  ) u_board (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_frames_i    (clear_frames_i),
      .post_mark_i       (post_mark_i),
      .post_addr_i       (post_addr_i),
      .post_frame_i      ('0),
      .rec_mark_i        (rec_mark_i),
      .rec_addr_i        (rec_addr_i),
      .clr_valid_i       (clr_valid),
      .clr_addr_i        (clr_addr),
      .issue_load_i      (issue_load_i),
      .issue_next_i      (issue_next_i),
      .issue_addr_i      (issue_addr_q),
      .issue_marked_o    (issue_marked),
      .issue_lambda_o    (),
      .prefetch_addr_i   (prefetch_addr_q),
      .prefetch_next_i   (prefetch_next_q),
      .prefetch_move_i   (prefetch_move_i),
      .prefetch_restart_i(clear_frames_i),
      .prefetch_marked_o (prefetch_marked),
      .out_row_i         ('0),
      .out_lambda_o      ()
  );

  abj_ldpc_wbuf #(
      .Depth   (Depth),
      .AddrBits(AddrBits),
      .DataBits(1),
      .Banks   (Banks)
  ) u_wbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .post_valid_i   (wr_post_i),
      .post_addr_i    (wr_post_addr_i),
      .post_data_i    ('0),
      .rec_valid_i    (wr_rec_i),
      .rec_addr_i     (wr_rec_addr_i),
      .rec_data_i     ('0),
      .rec_keep_i     (rec_keep_i),
      .busy_i         (busy_i),
      .awaited_valid_i(awaited_valid_i),
      .awaited_addr_i (awaited_addr_q),
      .awaited_load_i (awaited_load_i),
      .awaited_next_i (awaited_next_i),
      .wr_en_o        (wr_en),
      .wr_row_o       (),
      .wr_keep_o      (),
      .wr_data_o      (),
      .clr_valid_o    (clr_valid),
      .clr_addr_o     (clr_addr),
      .count_o        (count)
  );

  // RESET FIRST
  // Formal only: the first cycle is a reset, taken from an initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // SCHEDULER REGISTERS
  // The issue row and both prefetch records are registers of the scheduler, so they change
  // only as the scoreboard is told.
  logic issue_loaded_q;
  logic frames_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_addr_q     <= '0;
      prefetch_addr_q  <= '0;
      prefetch_next_q  <= '0;
      issue_loaded_q   <= 1'b0;
      frames_started_q <= 1'b0;
    end else begin
      if (issue_load_i) begin
        issue_addr_q   <= issue_next_i;
        issue_loaded_q <= 1'b1;
      end
      if (clear_frames_i) begin
        prefetch_addr_q  <= prefetch_start_i;
        prefetch_next_q  <= prefetch_after_i;
        frames_started_q <= 1'b1;
      end else if (prefetch_move_i) begin
        prefetch_addr_q <= prefetch_next_q;
        prefetch_next_q <= prefetch_after_i;
      end
    end
  end

  // The awaited row is the issue-stage row register of the scheduler. It has no reset, as
  // there, because the write buffer compares its slots with the row it takes in every cycle.
  always_ff @(posedge clk_i) begin
    if (awaited_load_i) awaited_addr_q <= awaited_next_i;
  end

  // ROW RECORD
  row_state_t [   Rows-1:0] state_q;
  row_state_t [   Rows-1:0] state_d;
  logic       [   Rows-1:0] cleared;
  logic       [CountBits:0] held;

  always_comb begin
    cleared = '0;
    for (int k = 0; k < 2; k++) begin
      if (clr_valid[k]) cleared[clr_addr[k]] = 1'b1;
    end
    state_d = state_q;
    for (int r = 0; r < Rows; r++) begin
      if (cleared[r]) state_d[r] = Idle;
    end
    if (wr_post_i) state_d[wr_post_addr_i] = Held;
    if (wr_rec_i) begin
      state_d[wr_rec_addr_i]                 = Held;
      state_d[AddrBits'(wr_rec_addr_i+1'b1)] = Held;
    end
    if (post_mark_i) state_d[post_addr_i] = Marked;
    if (rec_mark_i) begin
      state_d[rec_addr_i]                 = Marked;
      state_d[AddrBits'(rec_addr_i+1'b1)] = Marked;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= '0;
    else state_q <= state_d;
  end

  always_comb begin
    held = '0;
    for (int r = 0; r < Rows; r++) held += (CountBits + 1)'(state_q[r] == Held);
  end

  // ENVIRONMENT
  // A row is marked only with no write-back in flight, which the scheduler's hazard check
  // gives. A write arrives once for each marked row, within the credits of the buffer.
  logic [AddrBits-1:0] rec_second;
  logic [AddrBits-1:0] wr_rec_second;

  assign rec_second    = rec_addr_i + 1'b1;
  assign wr_rec_second = wr_rec_addr_i + 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!post_mark_i || state_q[post_addr_i] == Idle);
      assume (!rec_mark_i || (state_q[rec_addr_i] == Idle && state_q[rec_second] == Idle));
      assume (!(post_mark_i && rec_mark_i)
              || (post_addr_i != rec_addr_i && post_addr_i != rec_second));
      assume (!wr_post_i || state_q[wr_post_addr_i] == Marked);
      assume (!wr_rec_i || (state_q[wr_rec_addr_i] == Marked && state_q[wr_rec_second] == Marked));
      assume (!(wr_post_i && wr_rec_i)
              || (wr_post_addr_i != wr_rec_addr_i && wr_post_addr_i != wr_rec_second));
      assume (32'(count) + 32'(wr_post_i) + 2 * 32'(wr_rec_i) <= Depth);
    end
  end

  // NO READ OF A ROW IN FLIGHT
  // The issue stage reads its row when issue_marked_o is low, the record prefetch reads a row
  // when its bit of prefetch_marked_o is low.
  logic [3:0][AddrBits-1:0] prefetch_row;

  assign prefetch_row[0] = prefetch_addr_q;
  assign prefetch_row[1] = prefetch_addr_q + 1'b1;
  assign prefetch_row[2] = prefetch_next_q;
  assign prefetch_row[3] = prefetch_next_q + 1'b1;

  always_comb begin
    if (rst_ni) begin
      issue_read_idle_c : assert (!issue_loaded_q || issue_marked || state_q[issue_addr_q] == Idle);
      issue_stall_needed_c :
      assert (!issue_loaded_q || !issue_marked || state_q[issue_addr_q] != Idle);
      prefetch_first_idle_c :
      assert (!frames_started_q || prefetch_marked[0] || state_q[prefetch_row[0]] == Idle);
      prefetch_second_idle_c :
      assert (!frames_started_q || prefetch_marked[1] || state_q[prefetch_row[1]] == Idle);
    end
  end

  // CLEARS
  always_comb begin
    if (rst_ni) begin
      clear_held_first_c : assert (!clr_valid[0] || state_q[clr_addr[0]] == Held);
      clear_held_second_c : assert (!clr_valid[1] || state_q[clr_addr[1]] == Held);
      clears_distinct_c : assert (!(clr_valid[0] && clr_valid[1]) || clr_addr[0] != clr_addr[1]);
      clear_idle_bank_c : assert ((wr_en & busy_i) == '0);
      count_c : assert (count == CountBits'(held));
    end
  end

  // CLEAR BOUND
  // A held row counts the cycles in which it could drain: its bank is not read, and no awaited
  // row of the same bank is held. Each such cycle drains the row or an older one, so the row
  // leaves within Depth of them.
  logic [Rows-1:0][CountBits-1:0] chances_q;
  logic                           awaited_held;

  assign awaited_held = awaited_valid_i && state_q[awaited_addr_q] == Held;

  for (genvar r = 0; r < Rows; r++) begin : g_bound
    localparam logic [AddrBits-1:0] Row = AddrBits'(r);
    logic chance;

    assign chance = state_q[r] == Held && !busy_i[Row[BankBits-1:0]]
                    && !(awaited_held && awaited_addr_q != Row
                         && awaited_addr_q[BankBits-1:0] == Row[BankBits-1:0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) chances_q[r] <= '0;
      else if (state_q[r] != Held || cleared[r]) chances_q[r] <= '0;
      else if (chance) chances_q[r] <= chances_q[r] + 1'b1;
    end

    always_comb begin
      if (rst_ni) begin
        bound_c : assert (32'(chances_q[r]) < Depth);
        drain_by_bound_c : assert (!chance || 32'(chances_q[r]) < Depth - 1 || cleared[r]);
      end
    end
  end

  // CLEAR BOUND IN CYCLES
  // Under the fairness assumption every Window cycles of a held row hold a drain chance, so the
  // row clears within Depth * Window cycles. Without it busy_i may claim the row's bank in every
  // cycle, and the starved_k cover reaches a row held past that bound with no chance at all.
  localparam int unsigned CycleBits = $clog2(Depth * Window + 2);

  logic [Rows-1:0][CycleBits-1:0] waited_q;  // cycles held since the row entered the buffer
  logic [Rows-1:0][CycleBits-1:0] since_q;  // cycles held since its last chance

  for (genvar r = 0; r < Rows; r++) begin : g_cycles
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q[r] <= '0;
        since_q[r]  <= '0;
      end else if (state_q[r] != Held || cleared[r]) begin
        waited_q[r] <= '0;
        since_q[r]  <= '0;
      end else begin
        if (32'(waited_q[r]) <= Depth * Window) waited_q[r] <= waited_q[r] + 1'b1;
        if (g_bound[r].chance) since_q[r] <= '0;
        else if (32'(since_q[r]) <= Window) since_q[r] <= since_q[r] + 1'b1;
      end
    end

    if (Fairness) begin : g_fair
      always_comb begin
        if (rst_ni) begin
          assume (state_q[r] != Held || g_bound[r].chance || 32'(since_q[r]) < Window - 1);
          cycle_bound_c : assert (32'(waited_q[r]) < Depth * Window);
          since_aid_c : assert (32'(since_q[r]) < Window);
          cycle_aid_c :
          assert (32'(waited_q[r]) <= Window * 32'(chances_q[r]) + 32'(since_q[r]));
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      full_buffer_k : cover (32'(count) == Depth);
      two_clears_k : cover (clr_valid == 2'b11);
      late_drain_k : cover (cleared[0] && 32'(chances_q[0]) == Depth - 1);
      issue_waits_k : cover (issue_loaded_q && issue_marked && state_q[issue_addr_q] == Held);
      awaited_drain_k : cover (awaited_held && cleared[awaited_addr_q] && clr_valid == 2'b11);
      starved_k : cover (chances_q[0] == '0 && 32'(waited_q[0]) == Depth * Window + 1);
    end
  end

  // INDUCTION STRENGTHENING
  // These tie the row record to the marks and tracking registers of the scoreboard and to the
  // slots of the write buffer, so that k-induction closes. They are proof aids only.
  logic [Depth-1:0]               slot_valid;
  logic [Depth-1:0][AddrBits-1:0] slot_addr;
  logic [Depth-1:0][   Depth-1:0] slot_older;

  assign slot_valid = u_wbuf.valid_q;
  assign slot_addr  = u_wbuf.addr_q;
  assign slot_older = u_wbuf.older_q;

  always_comb begin
    if (rst_ni) begin
      issue_track_c : assert (u_board.issue_marked_q == u_board.marked[issue_addr_q]);
      current_track_c :
      assert (!u_board.cur_known_q
              || u_board.cur_marked_q == {u_board.marked[prefetch_row[1]],
                                        u_board.marked[prefetch_row[0]]});
      next_track_c :
      assert (!u_board.next_known_q
              || u_board.next_marked_q == {u_board.marked[prefetch_row[3]],
                                         u_board.marked[prefetch_row[2]]});
    end
  end

  // A clear reaches the mark table a cycle late, when its row has just gone idle.
  for (genvar k = 0; k < 2; k++) begin : g_clear_aid
    always_comb begin
      if (rst_ni && u_board.clr_valid_q[k]) begin
        late_clear_c :
        assert (state_q[u_board.clr_addr_q[k]] == Idle && u_board.marked_q[u_board.clr_addr_q[k]]);
      end
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row_aid
    logic [Depth-1:0] holders;

    for (genvar i = 0; i < Depth; i++) begin : g_slot
      assign holders[i] = slot_valid[i] && slot_addr[i] == AddrBits'(r);
    end

    always_comb begin
      if (rst_ni) begin
        marked_c : assert (u_board.marked[r] == (state_q[r] != Idle));
        held_once_c : assert ((state_q[r] == Held) == (holders != '0));
        one_slot_c : assert ((holders & (holders - 1'b1)) == '0);
        chances_idle_c : assert (state_q[r] == Held || chances_q[r] == '0);
      end
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_slot_aid
    logic [CountBits-1:0] ahead;  // valid slots older than this one

    always_comb begin
      ahead = '0;
      for (int j = 0; j < Depth; j++) begin
        if (j != i && slot_valid[j] && slot_older[j][i]) ahead += 1'b1;
      end
    end

    always_comb begin
      if (started_q) begin
        awaited_match_c : assert (u_wbuf.awaited_match_q[i] == (slot_addr[i] == awaited_addr_q));
      end
    end

    always_comb begin
      if (rst_ni && slot_valid[i]) begin
        slot_bound_c : assert (32'(chances_q[slot_addr[i]]) + 32'(ahead) < Depth);
      end
    end

    for (genvar j = 0; j < Depth; j++) begin : g_pair
      if (j != i) begin : g_other
        logic [Depth-1:0] transitive;

        always_comb begin
          for (int k = 0; k < Depth; k++) begin
            transitive[k] = k == i || k == j || !slot_valid[k]
                            || !(slot_older[i][j] && slot_older[j][k]) || slot_older[i][k];
          end
        end

        always_comb begin
          if (rst_ni && slot_valid[i] && slot_valid[j]) begin
            order_total_c : assert (slot_older[i][j] != slot_older[j][i]);
            order_transitive_c : assert (&transitive);
          end
        end
      end
    end
  end

endmodule
