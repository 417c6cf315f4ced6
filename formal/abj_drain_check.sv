// Drain proof harness for the LDPC write buffer under the read arbitration of the scheduler.
module abj_drain_check #(
    parameter int unsigned WbufDepth = 4,
    parameter bit WindowCheck = 1'b0,  // assert the drain window in cycles without an issue
    parameter int unsigned Window = 4,
    parameter int unsigned StarveCycles = 13,
    parameter bit StarvedCover = 1'b0,  // cover only starved_k, in the job of its trace
    localparam abj_pkg::abj_cfg_t Cfg = '{
        Lanes: 2,
        Sisos: 8,
        Queues: 4,
        MaxReads: 16,
        MaxWrites: 8,
        AxiAddrWidth: 48,
        AxiDataWidth: 256,
        AxiIdWidth: 4,
        AxilAddrWidth: 12,
        AxilDataWidth: 32,
        ReadBufBeats: 128,
        PrefetchDepth: 2,
        JobSlots: 4,
        PoolRows: 16,
        PoolBanks: 4,
        LandingRows: 256,
        SignRows: 64,
        QFifoDepth: 32,
        EdgeListRows: 16,
        LlrWidth: 6,
        PostWidth: 8,
        MsgWidth: 6,
        ExtWidth: 8
    },
    localparam int unsigned Rows = Cfg.PoolRows,
    localparam int unsigned Banks = Cfg.PoolBanks,
    localparam int unsigned AddrBits = $clog2(Rows),
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned SignAddrBits = $clog2(Cfg.SignRows),
    localparam int unsigned LayerBits = $clog2(abj_pkg::Bg1Rows),
    localparam int unsigned TagBits = AddrBits + SignAddrBits,
    localparam int unsigned MaxLayers = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // job, sampled at a code-block start
    input logic [                 2:0] chunks_i,
    input logic [                 6:0] lanes_i,
    input logic [                 6:0] columns_i,
    input logic [                 6:0] core_cols_i,
    input logic [         LayerBits:0] num_layers_i,
    input logic [MaxLayers-1:0][  4:0] layer_deg_i,
    input logic [                 4:0] maxit_i,
    input logic                        stop_syn_i,
    input logic                        stop_crc_i,
    input logic                        start_i,

    // CRC, output pass and edge list
    input logic        crc_done_i,
    input logic        crc_pass_i,
    input logic        out_valid_i,
    input logic [ 6:0] out_col_i,
    input logic [ 1:0] out_chunk_i,
    input logic [31:0] edge_rdata_i,

    // check-node array
    input logic               rd_ready_i,
    input logic               wr_valid_i,
    input logic               wr_last_i,
    input logic               wr_deg1_i,
    input logic               wr_changed_i,
    input logic [TagBits-1:0] wr_tag_i,
    input logic               rec_valid_i,
    input logic               syn_valid_i,
    input logic [        7:0] syn_unsat_i
);

  typedef struct packed {
    logic [5:0] row;
    logic [6:0] col;
    logic [6:0] sq;
    logic [1:0] sr;
    logic [8:0] base;
  } edge_entry_t;

  // RESET FIRST
  // Formal only: the first cycle is a reset, taken from an initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // JOB REGISTERS
  // The core holds the job fields of the scheduler from one code-block start to the next.
  logic                             begin_cb;
  logic [                    2:0]   job_chunks_q;
  logic [                    6:0]   job_lanes_q;
  logic [                    6:0]   job_columns_q;
  logic [                    6:0]   job_core_cols_q;
  logic [            LayerBits:0]   job_layers_q;
  logic [MaxLayers-1:0][     4:0]   job_deg_q;
  logic [                    4:0]   job_maxit_q;
  logic                             job_stop_syn_q;
  logic                             job_stop_crc_q;
  logic [                    2:0]   chunks;
  logic [                    6:0]   lanes;
  logic [                    6:0]   columns;
  logic [                    6:0]   core_cols;
  logic [            LayerBits:0]   num_layers;
  logic [MaxLayers-1:0][     4:0]   degrees;
  logic [                    4:0]   maxit;
  logic                             stop_syn;
  logic                             stop_crc;
  logic [          LayerBits-1:0]   layer;
  logic [                    4:0]   layer_deg;

  assign begin_cb   = start_i && u_sched.idle;
  assign chunks     = begin_cb ? chunks_i : job_chunks_q;
  assign lanes      = begin_cb ? lanes_i : job_lanes_q;
  assign columns    = begin_cb ? columns_i : job_columns_q;
  assign core_cols  = begin_cb ? core_cols_i : job_core_cols_q;
  assign num_layers = begin_cb ? num_layers_i : job_layers_q;
  assign degrees    = begin_cb ? layer_deg_i : job_deg_q;
  assign maxit      = begin_cb ? maxit_i : job_maxit_q;
  assign stop_syn   = begin_cb ? stop_syn_i : job_stop_syn_q;
  assign stop_crc   = begin_cb ? stop_crc_i : job_stop_crc_q;
  assign layer_deg  = 32'(layer) < MaxLayers ? degrees[layer[1:0]] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_chunks_q    <= 3'd1;
      job_lanes_q     <= '0;
      job_columns_q   <= 7'd1;
      job_core_cols_q <= 7'd1;
      job_layers_q    <= 1'b1;
      job_deg_q       <= {MaxLayers{5'd1}};
      job_maxit_q     <= 5'd1;
      job_stop_syn_q  <= 1'b0;
      job_stop_crc_q  <= 1'b0;
    end else if (begin_cb) begin
      job_chunks_q    <= chunks_i;
      job_lanes_q     <= lanes_i;
      job_columns_q   <= columns_i;
      job_core_cols_q <= core_cols_i;
      job_layers_q    <= num_layers_i;
      job_deg_q       <= layer_deg_i;
      job_maxit_q     <= maxit_i;
      job_stop_syn_q  <= stop_syn_i;
      job_stop_crc_q  <= stop_crc_i;
    end
  end

  // DESIGN
  // Read data only feeds the decoding arithmetic, so it is tied off.
  logic crc_req;

  abj_ldpc_sched #(
      .Cfg      (Cfg),
      .WbufDepth(WbufDepth)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .chunks_i       (chunks),
      .lanes_i        (lanes),
      .columns_i      (columns),
      .core_cols_i    (core_cols),
      .num_layers_i   (num_layers),
      .layer_o        (layer),
      .layer_deg_i    (layer_deg),
      .start_i        (start_i),
      .maxit_i        (maxit),
      .stop_syn_i     (stop_syn),
      .stop_crc_i     (stop_crc),
      .busy_o         (),
      .done_o         (),
      .iterations_o   (),
      .weight_o       (),
      .decode_cycles_o(),
      .edge_cycles_o  (),
      .hazard_stalls_o(),
      .bank_stalls_o  (),
      .crc_req_o      (crc_req),
      .crc_done_i     (crc_done_i),
      .crc_pass_i     (crc_pass_i),
      .out_ready_o    (),
      .out_valid_i    (out_valid_i),
      .out_col_i      (out_col_i),
      .out_chunk_i    (out_chunk_i),
      .out_valid_o    (),
      .edge_en_o      (),
      .edge_addr_o    (),
      .edge_rdata_i   (edge_rdata_i),
      .pool_en_o      (),
      .pool_we_o      (),
      .pool_keep_o    (),
      .pool_row_o     (),
      .pool_wdata_o   (),
      .pool_rdata_i   ('0),
      .sign_re_o      (),
      .sign_raddr_o   (),
      .sign_we_o      (),
      .sign_waddr_o   (),
      .sign_wdata_o   (),
      .sign_rdata_i   ('0),
      .shift_data_o   (),
      .shift_q_o      (),
      .rd_valid_o     (),
      .rd_ready_i     (rd_ready_i),
      .rd_first_o     (),
      .rd_last_o      (),
      .rd_deg1_o      (),
      .rd_edge_o      (),
      .rd_sign_o      (),
      .rd_rec_o       (),
      .rd_tag_o       (),
      .wr_valid_i     (wr_valid_i),
      .wr_ready_o     (),
      .wr_last_i      (wr_last_i),
      .wr_deg1_i      (wr_deg1_i),
      .wr_post_i      ('0),
      .wr_sign_i      ('0),
      .wr_changed_i   (wr_changed_i),
      .wr_tag_i       (wr_tag_i),
      .rec_valid_i    (rec_valid_i),
      .rec_i          ('0),
      .syn_valid_i    (syn_valid_i),
      .syn_unsat_i    (syn_unsat_i)
  );

  // BUFFER VIEW
  logic [WbufDepth-1:0]               slot_valid;
  logic [WbufDepth-1:0][AddrBits-1:0] slot_addr;
  logic [WbufDepth-1:0][WbufDepth-1:0] slot_older;
  logic [     Rows-1:0]               held;
  logic [     Rows-1:0]               cleared;
  logic [    Banks-1:0]               busy;
  logic [ AddrBits-1:0]               wr_addr;

  assign slot_valid = u_sched.u_wbuf.valid_q;
  assign slot_addr  = u_sched.u_wbuf.addr_q;
  assign slot_older = u_sched.u_wbuf.older_q;
  assign busy       = u_sched.read_banks;
  assign wr_addr    = wr_tag_i[TagBits-1-:AddrBits];

  always_comb begin
    held = '0;
    for (int i = 0; i < WbufDepth; i++) begin
      if (slot_valid[i]) held[slot_addr[i]] = 1'b1;
    end
    cleared = '0;
    for (int k = 0; k < 2; k++) begin
      if (u_sched.clr_valid[k]) cleared[u_sched.clr_addr[k]] = 1'b1;
    end
  end

  // JOB LIMITS
  // The job fits the 16 rows of the pool: columns times chunks core rows, then two record
  // rows per sub-layer. Four-chunk jobs place their degree-1 rows in the record rows.
  logic [7:0] pool_need;

  assign pool_need = (8'(columns_i) + 8'({num_layers_i, 1'b0})) * 8'(chunks_i);

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni && begin_cb) begin
      assume (chunks_i >= 3'd1 && chunks_i <= 3'd4);
      assume (num_layers_i >= 1 && 32'(num_layers_i) <= MaxLayers);
      assume (core_cols_i >= 7'd1 && columns_i >= core_cols_i);
      assume (chunks_i != 3'd4 || columns_i == core_cols_i);
      assume (32'(columns_i) <= Rows && 32'(pool_need) <= Rows);
      assume (maxit_i >= 5'd1);
      for (int l = 0; l < MaxLayers; l++) assume (layer_deg_i[l] >= 5'd1 && layer_deg_i[l] <= 5'd8);
      if (StarvedCover) begin
        assume (chunks_i == 3'd4 && num_layers_i == 1 && core_cols_i == 7'd1);
        assume (layer_deg_i[0] == 5'd3);
      end
    end
  end

  // EDGE LIST
  // Entries have the form the intake writes: the column's pool address is col times chunks,
  // the row shift is below the chunks, and a degree-1 column of a four-chunk job belongs to
  // one of the job's layers, so that its row lies in a record row.
  edge_entry_t entry;

  assign entry = edge_entry_t'(edge_rdata_i[$bits(edge_entry_t)-1:0]);

  always_comb begin
    if (rst_ni && u_sched.u_fetch.d_fresh_q) begin
      assume (3'(entry.sr) < chunks);
      assume (entry.base == 9'(entry.col) * 9'(chunks));
      if (chunks == 3'd4) assume (8'(entry.col) < 8'(core_cols) + 8'(num_layers));
      else assume (entry.col < columns);
    end
  end

  // CHECK-NODE ARRAY
  // A posterior write arrives only for a core row whose read was issued and whose write is not
  // yet in the buffer, and a record only for a sub-layer whose last edge has issued.
  always_comb begin
    if (rst_ni) begin
      assume (!wr_valid_i || wr_deg1_i
              || (wr_addr < u_sched.rec_base_q && u_sched.u_board.marked[wr_addr] && !held[wr_addr]));
      assume (!rec_valid_i || u_sched.pend_rec_q != '0);
      assume (!crc_done_i || crc_req);
    end
  end

  // AWAITED ROW
  // The issue stage waits for its row while that row is held in the buffer. The row is then
  // the candidate of its bank and drains first, and only the record prefetch can claim that
  // bank, once for each of at most two records.
  logic                awaiting;
  logic [AddrBits-1:0] awaited_row;
  logic                awaited_held;
  logic [         1:0] awaited_cycles_q;  // cycles the held row has waited, not cleared

  assign awaiting     = u_sched.i_valid && u_sched.i_hazard;
  assign awaited_row  = u_sched.i_addr_q;
  assign awaited_held = awaiting && held[awaited_row];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) awaited_cycles_q <= '0;
    else if (!awaited_held || cleared[awaited_row]) awaited_cycles_q <= '0;
    else if (awaited_cycles_q != 2'd3) awaited_cycles_q <= awaited_cycles_q + 2'd1;
  end

  always_comb begin
    if (rst_ni) begin
      awaited_drain_c : assert (!awaited_held || cleared[awaited_row] || awaited_cycles_q < 2'd2);
    end
  end

  // DRAIN CHANCES
  // A chance is as in the unit proof: no read claims the row's bank and the issue stage does
  // not wait for another held row of that bank.
  localparam int unsigned StarveBits = 5;

  logic [Rows-1:0]                 chance;
  logic [Rows-1:0][StarveBits-1:0] starved_q;  // cycles held since the last chance

  for (genvar r = 0; r < Rows; r++) begin : g_chance
    localparam logic [AddrBits-1:0] Row = AddrBits'(r);

    assign chance[r] = held[r] && !busy[Row[BankBits-1:0]]
                       && !(awaited_held && awaited_row != Row
                            && awaited_row[BankBits-1:0] == Row[BankBits-1:0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) starved_q[r] <= '0;
      else if (!held[r] || cleared[r] || chance[r]) starved_q[r] <= '0;
      else if (starved_q[r] != '1) starved_q[r] <= starved_q[r] + 1'b1;
    end
  end

  // QUIET WINDOW
  // In a cycle with no edge issue only the record prefetch and output-pass reads claim banks.
  // The prefetch reads each row of a record once, and an output read is never taken in two
  // cycles running, so a held row has a chance in every Window cycles of such a run.
  localparam int unsigned WindowBits = $clog2(Window + 1);

  logic                            quiet;
  logic [Rows-1:0][WindowBits-1:0] quiet_since_q;  // quiet cycles held since the last chance

  assign quiet = !u_sched.issue;

  for (genvar r = 0; r < Rows; r++) begin : g_quiet
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) quiet_since_q[r] <= '0;
      else if (!held[r] || cleared[r] || chance[r] || !quiet) quiet_since_q[r] <= '0;
      else if (32'(quiet_since_q[r]) < Window) quiet_since_q[r] <= quiet_since_q[r] + 1'b1;
    end

    always_comb begin
      if (rst_ni && WindowCheck) begin
        quiet_window_c :
        assert (!held[r] || cleared[r] || chance[r] || !quiet
                || 32'(quiet_since_q[r]) < Window - 1);
      end
    end
  end

  // REACHABILITY
  logic [Rows-1:0] long_starved;
  logic [Rows-1:0] window_starved;
  logic [Rows-1:0] quiet_wait;

  for (genvar r = 0; r < Rows; r++) begin : g_reach
    assign long_starved[r]   = 32'(starved_q[r]) >= StarveCycles;
    assign window_starved[r] = 32'(starved_q[r]) >= 3;
    assign quiet_wait[r]     = held[r] && !cleared[r] && !chance[r] && quiet;
  end

  // The starved row takes 19 cycles from reset. It is covered in a task of its own, with the
  // job fixed to the one of the trace first found, so that the search ends within the limit.
  always_comb begin
    if (rst_ni && !StarvedCover) begin
      awaited_wait_k : cover (awaited_held && !cleared[awaited_row] && awaited_cycles_q == 2'd1);
      quiet_wait_k : cover (quiet_wait != '0);
      window_starved_k : cover (window_starved != '0);
    end
    if (rst_ni && StarvedCover) begin
      starved_k : cover (long_starved != '0);
    end
  end

  // INDUCTION STRENGTHENING
  // Proof aids only. They hold the registered awaited-row compare of the buffer, the output
  // read apart from the issue stage, the pipeline empty outside the run state, the prefetch row
  // count and the age order of the slots.
  always_comb begin
    if (rst_ni) begin
      out_alone_c : assert (!u_sched.out_valid_q || !u_sched.i_valid);
      idle_pipe_c :
      assert (u_sched.u_iter.state_q == 3'd1
              || (!u_sched.f_active && !u_sched.d_valid && !u_sched.i_valid
                  && !(u_sched.b_valid_q && !u_sched.b_out_q)));
      prefetch_rows_c : assert (u_sched.u_recfetch.rows_q != 2'd3);
    end
  end

  for (genvar i = 0; i < WbufDepth; i++) begin : g_slot_aid
    always_comb begin
      if (started_q) begin
        awaited_match_c :
        assert (u_sched.u_wbuf.awaited_match_q[i] == (slot_addr[i] == awaited_row));
      end
    end

    for (genvar j = 0; j < WbufDepth; j++) begin : g_pair
      if (j != i) begin : g_other
        logic [WbufDepth-1:0] transitive;

        always_comb begin
          for (int k = 0; k < WbufDepth; k++) begin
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
