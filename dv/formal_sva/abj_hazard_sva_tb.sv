// Random marks, write-backs and bank reads through the LDPC pool scoreboard and write buffer,
// under the hazard properties.
module abj_hazard_sva_tb;

  localparam int unsigned Rows = 512;
  localparam int unsigned Banks = 4;
  localparam int unsigned Depth = 8;
  localparam int unsigned AddrBits = $clog2(Rows);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned Window = 24;  // rows in use, so that marks and reads meet
  localparam int unsigned Cycles = 40_000;
  localparam int unsigned MaxCycles = 50_000;

  logic                                      clk = 1'b0;
  logic                                      rst_n = 1'b0;
  int unsigned                               cycles = 0;

  logic                                      clear_frames;
  logic                                      post_mark;
  logic        [ AddrBits-1:0]               post_addr;
  logic                                      rec_mark;
  logic        [ AddrBits-1:0]               rec_addr;
  logic                                      issue_load;
  logic        [ AddrBits-1:0]               issue_next;
  logic        [ AddrBits-1:0]               issue_addr;
  logic                                      issue_marked;
  logic        [ AddrBits-1:0]               prefetch_addr;
  logic        [ AddrBits-1:0]               prefetch_next;
  logic                                      prefetch_move;
  logic        [          1:0]               prefetch_marked;
  logic                                      wr_post;
  logic        [ AddrBits-1:0]               wr_post_addr;
  logic                                      wr_rec;
  logic        [ AddrBits-1:0]               wr_rec_addr;
  logic        [    Banks-1:0]               busy;
  logic                                      awaited_valid;
  logic                                      awaited_load;
  logic        [ AddrBits-1:0]               awaited_next;
  logic        [ AddrBits-1:0]               awaited_addr;
  logic                                      rec_keep;
  logic        [          1:0]               clr_valid;
  logic        [          1:0][AddrBits-1:0] clr_addr;
  logic        [    Banks-1:0]               wr_en;
  logic        [CountBits-1:0]               count;

  abj_ldpc_scoreboard #(
      .Rows      (Rows),
      .LambdaRows(128)
  ) u_board (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_frames_i    (clear_frames),
      .post_mark_i       (post_mark),
      .post_addr_i       (post_addr),
      .post_frame_i      ('0),
      .rec_mark_i        (rec_mark),
      .rec_addr_i        (rec_addr),
      .clr_valid_i       (clr_valid),
      .clr_addr_i        (clr_addr),
      .issue_load_i      (issue_load),
      .issue_next_i      (issue_next),
      .issue_addr_i      (issue_addr),
      .issue_marked_o    (issue_marked),
      .issue_lambda_o    (),
      .prefetch_addr_i   (prefetch_addr),
      .prefetch_next_i   (prefetch_next),
      .prefetch_move_i   (prefetch_move),
      .prefetch_restart_i(clear_frames),
      .prefetch_marked_o (prefetch_marked),
      .out_row_i         ('0),
      .out_lambda_o      ()
  );

  abj_ldpc_wbuf #(
      .Depth   (Depth),
      .AddrBits(AddrBits),
      .DataBits(8),
      .Banks   (Banks)
  ) u_wbuf (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .post_valid_i   (wr_post),
      .post_addr_i    (wr_post_addr),
      .post_data_i    (8'(wr_post_addr)),
      .rec_valid_i    (wr_rec),
      .rec_addr_i     (wr_rec_addr),
      .rec_data_i     ({8'(wr_rec_addr + 1'b1), 8'(wr_rec_addr)}),
      .rec_keep_i     (rec_keep),
      .busy_i         (busy),
      .awaited_valid_i(awaited_valid),
      .awaited_addr_i (awaited_addr),
      .awaited_load_i (awaited_load),
      .awaited_next_i (awaited_next),
      .wr_en_o        (wr_en),
      .wr_row_o       (),
      .wr_keep_o      (),
      .wr_data_o      (),
      .clr_valid_o    (clr_valid),
      .clr_addr_o     (clr_addr),
      .count_o        (count)
  );

  abj_hazard_sva #(
      .Rows (Rows),
      .Banks(Banks),
      .Depth(Depth)
  ) u_sva (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_frames_i   (clear_frames),
      .post_mark_i      (post_mark),
      .post_addr_i      (post_addr),
      .rec_mark_i       (rec_mark),
      .rec_addr_i       (rec_addr),
      .issue_load_i     (issue_load),
      .issue_addr_i     (issue_addr),
      .issue_marked_i   (issue_marked),
      .prefetch_addr_i  (prefetch_addr),
      .prefetch_marked_i(prefetch_marked),
      .wr_post_i        (wr_post),
      .wr_post_addr_i   (wr_post_addr),
      .wr_rec_i         (wr_rec),
      .wr_rec_addr_i    (wr_rec_addr),
      .busy_i           (busy),
      .awaited_valid_i  (awaited_valid),
      .awaited_addr_i   (awaited_addr),
      .clr_valid_i      (clr_valid),
      .clr_addr_i       (clr_addr),
      .wr_en_i          (wr_en),
      .count_i          (count)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  int unsigned marks = 0;
  int unsigned clears = 0;
  int unsigned issue_stalls = 0;
  int unsigned prefetch_stalls = 0;
  int unsigned full_cycles = 0;
  int unsigned awaited_waits = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: %0d cycles, %0d marks", cycles, marks);
  end

  // SCHEDULER REGISTERS
  // The issue row and the prefetch records change only as the scoreboard is told.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_addr    <= '0;
      prefetch_addr <= '0;
      prefetch_next <= '0;
    end else begin
      if (issue_load) issue_addr <= issue_next;
      if (clear_frames) begin
        prefetch_addr <= AddrBits'($urandom_range(Window - 2));
        prefetch_next <= AddrBits'($urandom_range(Window - 2));
      end else if (prefetch_move) begin
        prefetch_addr <= prefetch_next;
        prefetch_next <= AddrBits'($urandom_range(Window - 2));
      end
    end
  end

  // The awaited row is the issue-stage row register, with no reset as in the scheduler.
  always @(posedge clk) begin
    if (awaited_load) awaited_addr <= awaited_next;
  end

  // ROW RECORD OF THE STIMULUS
  typedef enum int {
    Idle,
    Marked,
    Held
  } row_state_e;

  row_state_e state [Rows];
  logic       rec_of[Rows];  // marked as the first row of a record
  int         held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (state[r]) begin
        state[r]  = Idle;
        rec_of[r] = 1'b0;
      end
      held = 0;
    end else begin
      if (awaited_valid && state[awaited_addr] == Held) awaited_waits++;
      for (int k = 0; k < 2; k++) begin
        if (clr_valid[k]) begin
          state[clr_addr[k]] = Idle;
          held--;
          clears++;
        end
      end
      if (wr_post) begin
        state[wr_post_addr] = Held;
        held++;
      end
      if (wr_rec) begin
        state[wr_rec_addr]                 = Held;
        state[AddrBits'(wr_rec_addr+1'b1)] = Held;
        held += 2;
      end
      if (post_mark) begin
        state[post_addr] = Marked;
        marks++;
      end
      if (rec_mark) begin
        state[rec_addr]                 = Marked;
        state[AddrBits'(rec_addr+1'b1)] = Marked;
        rec_of[rec_addr]                = 1'b1;
        marks += 2;
      end
      if (issue_marked) issue_stalls++;
      if (32'(count) == Depth) full_cycles++;
      if (prefetch_marked != 2'b00) prefetch_stalls++;
    end
  end

  // STIMULUS
  function automatic logic [AddrBits-1:0] random_row();
    return AddrBits'($urandom_range(Window - 1));
  endfunction

  // Heavy phases read most banks and write back as fast as the credits allow, so that the
  // buffer stays full and old rows compete for few idle banks.
  logic heavy = 1'b0;

  function automatic logic post_only(logic [AddrBits-1:0] row);
    return !rec_of[row]
           && !(row != 0 && rec_of[AddrBits'(row - 1'b1)] && state[AddrBits'(row - 1'b1)] == Marked);
  endfunction

  task automatic drive();
    int unsigned room;
    logic [AddrBits-1:0] row;

    clear_frames  = $urandom_range(499) == 0;
    prefetch_move = !clear_frames && $urandom_range(5) == 0;
    issue_load    = $urandom_range(2) == 0;
    issue_next    = random_row();
    busy          = Banks'($urandom) & Banks'($urandom);
    if (heavy) begin
      // one or two banks left idle
      busy = ~(Banks'(1) << $urandom_range(Banks - 1));
      if ($urandom_range(1) == 0) busy &= ~(Banks'(1) << $urandom_range(Banks - 1));
    end
    rec_keep      = $urandom_range(1) == 0;
    awaited_valid = $urandom_range(1) == 0;
    awaited_load  = $urandom_range(2) == 0;
    awaited_next  = random_row();
    if (heavy) begin
      // any held row may be the one the issue stage waits for next
      row = random_row();
      if (state[row] == Held) begin
        awaited_load = 1'b1;
        awaited_next = row;
      end
      if (state[awaited_addr] == Held) awaited_valid = 1'b1;
    end

    // marks of idle rows, the record rows apart from the posterior row
    post_mark = 1'b0;
    rec_mark  = 1'b0;
    row       = random_row();
    if ((heavy || $urandom_range(2) == 0) && state[row] == Idle) begin
      post_mark = 1'b1;
      post_addr = row;
    end
    row = random_row();
    if ($urandom_range(
            9
        ) == 0 && state[row] == Idle && state[AddrBits'(row+1'b1)] == Idle &&
            !(post_mark && (post_addr == row || post_addr == AddrBits'(row + 1'b1)))) begin
      rec_mark = 1'b1;
      rec_addr = row;
    end

    // write-backs of marked rows within the credits
    room = Depth - held;
    wr_post = 1'b0;
    wr_rec = 1'b0;
    row = random_row();
    if (heavy) begin
      for (int k = 0; k < Window; k++) begin
        logic [AddrBits-1:0] look;
        look = AddrBits'((32'(row) + k) % Window);
        if (state[look] == Marked && !post_only(look)) continue;
        if (state[look] == Marked) begin
          row = look;
          break;
        end
      end
    end
    if (room >= 1 && (heavy || $urandom_range(
            1
        ) == 0) && state[row] == Marked && post_only(
            row
        )) begin
      wr_post      = 1'b1;
      wr_post_addr = row;
      room--;
    end
    row = random_row();
    if (room >= 2 && $urandom_range(
            3
        ) == 0 && rec_of[row] && state[row] == Marked && state[AddrBits'(row+1'b1)] == Marked &&
            !(wr_post && (wr_post_addr == row || wr_post_addr == AddrBits'(row + 1'b1)))) begin
      wr_rec      = 1'b1;
      wr_rec_addr = row;
      rec_of[row] = 1'b0;
    end
  endtask

  // AWAITED-ROW PHASE
  // A row in bank 1 waits while each cycle brings a record pair into banks 0 and 1 and the
  // issue stage awaits the bank-0 row of the pair before. The first drain then takes the
  // awaited row, and the second must take the old row rather than the younger bank-1 row.
  // Every other phase moves the pairs to banks 3 and 0 with only bank 2 read, so the second
  // drain must also prefer the old row to the younger bank-3 row. Random traffic seldom
  // builds either, so they are driven on purpose in rows outside the window.
  localparam int unsigned Pairs = Depth + 2;

  int unsigned phases = 0;

  task automatic quiet();
    clear_frames  = 1'b0;
    prefetch_move = 1'b0;
    issue_load    = 1'b0;
    post_mark     = 1'b0;
    rec_mark      = 1'b0;
    wr_post       = 1'b0;
    wr_rec        = 1'b0;
    awaited_valid = 1'b0;
    awaited_load  = 1'b0;
  endtask

  task automatic awaited_phase();
    logic [AddrBits-1:0] base;
    logic [AddrBits-1:0] old_row;
    logic [AddrBits-1:0] bank0;  // offset of the bank-0 row within a pair
    logic [ Banks-1:0] read_first;
    logic [ Banks-1:0] read_rest;

    // The old row is a core row, below the frame-offset table's end, in bank 1.
    base    = AddrBits'(256 + 64 * (phases % 4));
    old_row = AddrBits'(32 + 4 * (phases % 16) + 1);
    if (phases % 2 == 0) begin
      bank0      = '0;
      read_first = 4'b1110;
      read_rest  = 4'b1100;
    end else begin
      base       = base + AddrBits'(3);
      bank0      = AddrBits'(1);
      read_first = 4'b1111;
      read_rest  = 4'b0100;
    end
    if (state[old_row] != Idle) return;
    for (int r = 0; r < 4 * (Pairs + 2); r++) begin
      if (state[base+AddrBits'(r)] != Idle) return;
    end

    // drain the buffer with no marks or reads
    quiet();
    busy = '0;
    while (held != 0) @(negedge clk);

    // Mark the old row and the first pair, then write both with banks 1 to 3 read. The
    // issue-stage row is loaded a cycle ahead of each wait.
    post_mark = 1'b1;
    post_addr = old_row;
    rec_mark  = 1'b1;
    rec_addr  = base + AddrBits'(4);
    @(negedge clk);
    quiet();
    wr_post                   = 1'b1;
    wr_post_addr              = old_row;
    busy                      = read_first;
    rec_mark                  = 1'b1;
    rec_addr                  = base + AddrBits'(8);
    wr_rec                    = 1'b1;
    wr_rec_addr               = base + AddrBits'(4);
    rec_of[base+AddrBits'(4)] = 1'b0;
    awaited_load              = 1'b1;
    awaited_next              = base + AddrBits'(4) + bank0;

    // each cycle: await the previous pair, write the next, mark the one after
    for (int j = 1; j < Pairs; j++) begin
      @(negedge clk);
      quiet();
      busy                = read_rest;
      awaited_valid       = 1'b1;
      awaited_load        = 1'b1;
      awaited_next        = base + AddrBits'(4 * (j + 1)) + bank0;
      wr_rec              = 1'b1;
      wr_rec_addr         = base + AddrBits'(4 * (j + 1));
      rec_of[wr_rec_addr] = 1'b0;
      if (j + 2 <= Pairs) begin
        rec_mark = 1'b1;
        rec_addr = base + AddrBits'(4 * (j + 2));
      end
    end
    @(negedge clk);
    quiet();
    busy = '0;
    phases++;
  endtask

  initial begin
    clear_frames  = 1'b0;
    post_mark     = 1'b0;
    post_addr     = '0;
    rec_mark      = 1'b0;
    rec_addr      = '0;
    issue_load    = 1'b0;
    issue_next    = '0;
    prefetch_move = 1'b0;
    wr_post       = 1'b0;
    wr_post_addr  = '0;
    wr_rec        = 1'b0;
    wr_rec_addr   = '0;
    busy          = '0;
    awaited_valid = 1'b0;
    rec_keep      = 1'b0;
    // The awaited row is loaded during reset to keep X out of the slot compares.
    awaited_load  = 1'b1;
    awaited_next  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    clear_frames = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 2000 == 0) heavy = $urandom_range(1) == 0;
      if (cycle % 2000 == 1000) awaited_phase();
      drive();
    end
    @(negedge clk);
    post_mark = 1'b0;
    rec_mark  = 1'b0;
    $display("%0d rows marked, %0d cleared, %0d issue stalls, %0d prefetch stalls, %0d cycles full",
             marks, clears, issue_stalls, prefetch_stalls, full_cycles);
    $display("%0d awaited-row phases, %0d cycles awaiting a held row", phases, awaited_waits);
    if (clears < Cycles / 10) $error("only %0d rows cleared", clears);
    if (issue_stalls == 0 || prefetch_stalls == 0) $error("no read was held back");
    if (phases == 0) $error("no awaited-row phase ran");
    if (awaited_waits == 0) $error("no held row was awaited");
    $display("PASS formal_sva_hazard");
    $finish;
  end

endmodule
