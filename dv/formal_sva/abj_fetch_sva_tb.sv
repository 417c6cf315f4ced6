// Random ring traffic through the descriptor prefetch, with killed and failed reads,
// under the ring-order property.
module abj_fetch_sva_tb;

  import abj_pkg::*;

  localparam int unsigned Queues = 4;
  localparam int unsigned Cycles = 40_000;
  localparam int unsigned MaxCycles = 50_000;
  localparam logic [3:0] RingSize = 4'd3;  // eight descriptors per ring

  logic                                      clk = 1'b0;
  logic                                      rst_n = 1'b0;
  int unsigned                               cycles = 0;

  logic        [Queues-1:0][AxiAddrBits-1:0] base;
  logic        [Queues-1:0][            3:0] size;
  logic        [Queues-1:0][           15:0] head;
  logic        [Queues-1:0]                  enable;
  logic        [Queues-1:0]                  abort;
  logic        [Queues-1:0]                  enable_set;
  logic        [       3:0]                  job_kill;
  logic        [Queues-1:0][           15:0] tail;
  logic        [Queues-1:0]                  aborting;
  logic        [Queues-1:0]                  fetch_stopped;
  logic        [Queues-1:0]                  fetch_error;
  logic                                      rd_req_valid;
  logic                                      rd_req_ready;
  dma_req_t                                  rd_req;
  logic                                      rd_valid;
  logic                                      rd_ready;
  dma_rd_t                                   rd_beat;
  logic        [Queues-1:0]                  ready;
  desc_raw_t   [Queues-1:0]                  desc;
  logic        [Queues-1:0][           15:0] index;
  status_e     [Queues-1:0]                  verdict;
  job_kind_t   [Queues-1:0]                  kind;
  logic        [Queues-1:0]                  pop;

  abj_queue_fetch u_fetch (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .quiesce_i      (1'b0),
      .fatal_i        (1'b0),
      .base_i         (base),
      .size_i         (size),
      .head_i         (head),
      .enable_i       (enable),
      .abort_i        (abort),
      .enable_set_i   (enable_set),
      .jobs_open_i    ('0),
      .job_kill_i     (job_kill),
      .tail_o         (tail),
      .aborting_o     (aborting),
      .fetch_stopped_o(fetch_stopped),
      .fetch_error_o  (fetch_error),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_valid_i     (rd_valid),
      .rd_ready_o     (rd_ready),
      .rd_i           (rd_beat),
      .ready_o        (ready),
      .desc_o         (desc),
      .index_o        (index),
      .verdict_o      (verdict),
      .kind_o         (kind),
      .pop_i          (pop)
  );

  abj_fetch_sva #(
      .Queues(Queues)
  ) u_sva (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rd_req_fire_i(rd_req_valid && rd_req_ready),
      .rd_valid_i   (rd_valid),
      .rd_last_i    (rd_beat.last),
      .ready_i      (ready),
      .index_i      (index),
      .pop_i        (pop)
  );

  always #5 clk = ~clk;

  // WATCHDOG
  int unsigned starts = 0;
  int unsigned kills = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) $fatal(1, "watchdog: %0d cycles, %0d starts", cycles, starts);
  end

  // DESCRIPTOR MEMORY
  // Reads return in issue order, two beats each, after a random delay. A read tagged
  // with a killed job slot returns as killed. Words 2 and 3 of each descriptor hold
  // its own address so that a start can be matched to its ring index.
  typedef struct {
    dma_req_t    req;
    int unsigned due;
  } read_t;

  read_t reads       [$];
  logic  second_beat;
  logic  [1:0] resp_next [2];  // responses of the two beats of the next read
  logic  [1:0] first_beat_resp;
  status_e     fetch_verdict [logic [AxiAddrBits-1:0]];
  int unsigned error_orders[2];  // failing reads with a failing first beat, and with only the second

  // One read in 60 fails, on either beat or both, with SLVERR or DECERR each.
  function automatic void draw_resp();
    if ($urandom_range(59) == 0) begin
      int unsigned pick;
      pick = $urandom_range(1, 8);
      resp_next[0] = 2'(pick % 3 == 0 ? 0 : pick % 3 + 1);
      resp_next[1] = 2'(pick / 3 == 0 ? 0 : pick / 3 + 1);
    end else begin
      resp_next[0] = 2'(AxiRespOkay);
      resp_next[1] = 2'(AxiRespOkay);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      second_beat <= 1'b0;
      draw_resp();
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        reads.push_back('{req: rd_req, due: cycles + $urandom_range(4, 60)});
      end
      if (rd_valid) begin
        second_beat <= !second_beat;
        if (!second_beat) begin
          first_beat_resp <= rd_beat.resp;
        end else begin
          logic [1:0] first;
          first = first_beat_resp[1] ? first_beat_resp : rd_beat.resp;
          if (rd_beat.killed) kills++;
          else if (first[1]) begin
            errors++;
            error_orders[first_beat_resp[1] ? 0 : 1]++;
          end
          if (!rd_beat.killed)
            fetch_verdict[reads[0].req.addr] = !first[1] ? StOk
                                               : (first == 2'(AxiRespDecErr) ? StDecErr : StSlvErr);
          void'(reads.pop_front());
          draw_resp();
        end
      end
    end
  end

  always_comb begin
    rd_valid = reads.size() != 0 && reads[0].due <= cycles;
    rd_beat = '0;
    rd_beat.bytes = 6'd32;
    rd_beat.last = second_beat;
    if (rd_valid) begin
      rd_beat.killed = job_kill[reads[0].req.job];
      rd_beat.resp   = resp_next[second_beat];
      if (!second_beat) rd_beat.data[127:64] = 64'(reads[0].req.addr);
    end
  end

  // SCOREBOARD
  // A failed fetch completes with the response of its first failing beat.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < Queues; q++) begin
        if (pop[q]) begin
          logic [AxiAddrBits-1:0] address;
          address = base[q] + AxiAddrBits'({index[q][2:0], 6'd0});
          if (!(verdict[q] inside {StSlvErr, StDecErr}) && desc[q][64+:AxiAddrBits] != address)
            $error(
                "ring %0d index %0d started with the descriptor at %h",
                q,
                index[q],
                desc[q][64+:AxiAddrBits]
            );
          if (verdict[q] inside {StSlvErr, StDecErr}
              && (!fetch_verdict.exists(address) || fetch_verdict[address] != verdict[q]))
            $error("ring %0d index %0d: fetch verdict %s, expected %s", q, index[q],
                   verdict[q].name(), fetch_verdict.exists(address) ? fetch_verdict[address].name() : "none");
          starts++;
        end
      end
    end
  end

  // STIMULUS
  initial begin
    for (int q = 0; q < Queues; q++) begin
      base[q] = AxiAddrBits'(32'h1000 * 32'(q + 1));
      size[q] = RingSize;
    end
    head = '0;
    enable = '1;
    abort = '0;
    enable_set = '0;
    job_kill = '0;
    rd_req_ready = 1'b0;
    pop = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rd_req_ready = $urandom_range(3) != 0;
      enable_set   = '0;
      for (int q = 0; q < Queues; q++) begin
        if (16'(head[q] - tail[q]) < 16'd8 && $urandom_range(3) == 0) head[q] = head[q] + 16'd1;
        if (fetch_stopped[q] && $urandom_range(19) == 0) enable_set[q] = 1'b1;
        pop[q] = ready[q] && $urandom_range(3) == 0;
      end
      if ($urandom_range(299) == 0) job_kill[$urandom_range(3)] = 1'b1;
      if ($urandom_range(49) == 0) job_kill = '0;
    end
    @(negedge clk);
    pop = '0;
    $display("%0d starts, %0d killed reads, %0d failed reads", starts, kills, errors);
    if (starts < Cycles / 20) $error("only %0d descriptors started", starts);
    if (kills == 0) $error("no descriptor read was killed");
    if (errors == 0) $error("no descriptor read failed");
    if (error_orders[0] == 0 || error_orders[1] == 0)
      $error("failed reads: %0d on the first beat, %0d on the second only", error_orders[0],
             error_orders[1]);
    $display("PASS formal_sva_fetch");
    $finish;
  end

endmodule
