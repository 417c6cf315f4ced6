// Layered LDPC scheduler with edge issue, hazard scoreboard, record prefetch and iteration control.
module abj_ldpc_sched #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    parameter int unsigned WbufDepth = 8,
    localparam int unsigned Lanes = Cfg.Lanes,
    localparam int unsigned Banks = Cfg.PoolBanks,
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned AddrBits = $clog2(Cfg.PoolRows),
    localparam int unsigned RowBits = AddrBits - BankBits,
    localparam int unsigned PoolBits = Lanes * Cfg.PostWidth,
    localparam int unsigned SignAddrBits = $clog2(Cfg.SignRows),
    localparam int unsigned PosBits = $clog2(2 * Cfg.EdgeListRows),
    localparam int unsigned LayerBits = $clog2(abj_pkg::Bg1Rows),
    localparam int unsigned TagBits = AddrBits + SignAddrBits
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // job tables
    input  logic [          2:0] chunks_i,
    input  logic [          6:0] lanes_i,
    input  logic [          6:0] columns_i,
    input  logic [          6:0] core_cols_i,
    input  logic [  LayerBits:0] num_layers_i,
    output logic [LayerBits-1:0] layer_o,
    input  logic [          4:0] layer_deg_i,

    // code block
    input  logic        start_i,
    input  logic [ 4:0] maxit_i,
    input  logic        stop_syn_i,
    input  logic        stop_crc_i,
    output logic        busy_o,
    output logic        done_o,
    output logic [ 4:0] iterations_o,
    output logic [15:0] weight_o,
    output logic [31:0] decode_cycles_o,
    output logic [31:0] edge_cycles_o,
    output logic [31:0] hazard_stalls_o,
    output logic [31:0] bank_stalls_o,

    // CRC stop, answered after an output pass
    output logic crc_req_o,
    input  logic crc_done_i,
    input  logic crc_pass_i,

    // output pass
    output logic       out_ready_o,
    input  logic       out_valid_i,
    input  logic [6:0] out_col_i,
    input  logic [1:0] out_chunk_i,
    output logic       out_valid_o,

    // edge list
    output logic               edge_en_o,
    output logic [PosBits-1:0] edge_addr_o,
    input  logic [       31:0] edge_rdata_i,

    // pool
    output logic [Banks-1:0]               pool_en_o,
    output logic [Banks-1:0]               pool_we_o,
    output logic [Banks-1:0]               pool_keep_o,
    output logic [Banks-1:0][ RowBits-1:0] pool_row_o,
    output logic [Banks-1:0][PoolBits-1:0] pool_wdata_o,
    input  logic [Banks-1:0][PoolBits-1:0] pool_rdata_i,

    // sign memory
    output logic                    sign_re_o,
    output logic [SignAddrBits-1:0] sign_raddr_o,
    output logic                    sign_we_o,
    output logic [SignAddrBits-1:0] sign_waddr_o,
    output logic [       Lanes-1:0] sign_wdata_o,
    input  logic [       Lanes-1:0] sign_rdata_i,

    // rotator
    output logic [PoolBits-1:0] shift_data_o,
    output logic [         6:0] shift_q_o,

    // check-node array
    output logic                                rd_valid_o,
    input  logic                                rd_ready_i,
    output logic                                rd_first_o,
    output logic                                rd_last_o,
    output logic                                rd_deg1_o,
    output logic             [        4:0]      rd_edge_o,
    output logic             [  Lanes-1:0]      rd_sign_o,
    output abj_pkg::cn_rec_t [  Lanes-1:0]      rd_rec_o,
    output logic             [TagBits-1:0]      rd_tag_o,
    input  logic                                wr_valid_i,
    output logic                                wr_ready_o,
    input  logic                                wr_last_i,
    input  logic                                wr_deg1_i,
    input  logic             [  Lanes-1:0][7:0] wr_post_i,
    input  logic             [  Lanes-1:0]      wr_sign_i,
    input  logic                                wr_changed_i,
    input  logic             [TagBits-1:0]      wr_tag_i,
    input  logic                                rec_valid_i,
    input  abj_pkg::cn_rec_t [  Lanes-1:0]      rec_i,
    input  logic                                syn_valid_i,
    input  logic             [        7:0]      syn_unsat_i
);

  localparam int unsigned SubBits = 8;
  localparam int unsigned LambdaRows = 128;
  localparam int unsigned CountBits = $clog2(WbufDepth + 1);

  logic                begin_cb;
  logic                idle;
  logic                resume;
  logic                out_allowed;
  logic                running;

  // CODE-BLOCK CONSTANTS
  logic [ SubBits-1:0] subs_q;  // sub-layers per iteration
  logic [AddrBits-1:0] rec_base_q;
  logic [         7:0] lanes_full;

  logic [AddrBits-1:0] rec_base;

  assign lanes_full = (lanes_i == '0) ? 8'd128 : {1'b0, lanes_i};
  assign rec_base   = AddrBits'(columns_i) * AddrBits'(chunks_i);

  // EDGE FETCH
  logic                    i_valid;
  logic                    i_it0_q;
  logic                    i_first_q;
  logic                    i_last_q;
  logic                    i_deg1_q;
  logic                    i_land_q;
  logic [             4:0] i_edge_q;
  logic [    AddrBits-1:0] i_addr_q;
  logic [             6:0] i_frame_q;
  logic [SignAddrBits-1:0] i_sign_q;
  logic [    AddrBits-1:0] i_rec_q;
  logic                    f_active;
  logic [             4:0] f_it;
  logic                    d_valid;
  logic                    issue;
  logic                    i_load;
  logic [    AddrBits-1:0] i_next_addr;

  abj_ldpc_fetch #(
      .Cfg    (Cfg),
      .SubBits(SubBits)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .chunks_i    (chunks_i),
      .lanes_i     (lanes_full),
      .core_cols_i (core_cols_i),
      .num_layers_i(num_layers_i),
      .layer_o     (layer_o),
      .layer_deg_i (layer_deg_i),
      .rec_base_i  (rec_base_q),
      .start_i     (begin_cb),
      .resume_i    (resume),
      .maxit_i     (maxit_i),
      .stop_any_i  (stop_syn_i || stop_crc_i),
      .active_o    (f_active),
      .fetch_it_o  (f_it),
      .pending_o   (d_valid),
      .edge_en_o   (edge_en_o),
      .edge_addr_o (edge_addr_o),
      .edge_rdata_i(edge_rdata_i),
      .valid_o     (i_valid),
      .issue_i     (issue),
      .it0_o       (i_it0_q),
      .first_o     (i_first_q),
      .last_o      (i_last_q),
      .deg1_o      (i_deg1_q),
      .land_o      (i_land_q),
      .edge_o      (i_edge_q),
      .addr_o      (i_addr_q),
      .frame_o     (i_frame_q),
      .sign_o      (i_sign_q),
      .rec_o       (i_rec_q),
      .next_load_o (i_load),
      .next_addr_o (i_next_addr)
  );

  // SCOREBOARD AND FRAME OFFSETS
  // Frame offsets change at issue. The scoreboard keeps a row from being read again before
  // its write commits, so the next read of the row sees the frame of the data it finds.
  logic [AddrBits-1:0]               pf_read_addr;
  logic                              pf_read;
  logic [BankBits-1:0]               pf_bank;
  logic [   Banks-1:0]               pf_taken;
  logic [         1:0][PoolBits-1:0] rec_buf;
  logic                              rec_ok;
  logic                              consumed;
  logic [AddrBits-1:0]               out_addr;
  logic [         1:0]               clr_valid;
  logic [         1:0][AddrBits-1:0] clr_addr;
  logic                              i_marked;
  logic [         1:0]               pf_marked;
  logic [AddrBits-1:0]               pf_record;
  logic [AddrBits-1:0]               pf_record_next;
  logic [         6:0]               i_row_lambda;
  logic [         6:0]               out_row_lambda;

  abj_ldpc_scoreboard #(
      .Rows      (Cfg.PoolRows),
      .LambdaRows(LambdaRows)
  ) u_board (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_frames_i    (begin_cb),
      .post_mark_i       (issue && !i_deg1_q),
      .post_addr_i       (i_addr_q),
      .post_frame_i      (i_frame_q),
      .rec_mark_i        (issue && i_last_q),
      .rec_addr_i        (i_rec_q),
      .clr_valid_i       (clr_valid),
      .clr_addr_i        (clr_addr),
      .issue_load_i      (i_load),
      .issue_next_i      (i_next_addr),
      .issue_addr_i      (i_addr_q),
      .issue_marked_o    (i_marked),
      .issue_lambda_o    (i_row_lambda),
      .prefetch_addr_i   (pf_record),
      .prefetch_next_i   (pf_record_next),
      .prefetch_move_i   (consumed),
      .prefetch_restart_i(begin_cb),
      .prefetch_marked_o (pf_marked),
      .out_row_i         (out_addr[6:0]),
      .out_lambda_o      (out_row_lambda)
  );

  logic [6:0] i_lambda;
  logic [7:0] i_diff;
  logic [6:0] i_q;
  logic       i_hazard;

  assign i_lambda = i_deg1_q ? '0 : i_row_lambda;
  assign i_diff = {1'b0, i_frame_q} - {1'b0, i_lambda};
  assign i_q = i_diff[7] ? 7'(i_diff + lanes_full) : i_diff[6:0];
  assign i_hazard = (!i_deg1_q || i_land_q) && i_marked;

  // B STAGE (pool read data)
  logic                b_valid_q;
  logic                b_out_q;
  logic                b_advance;
  logic                b_it0_q;
  logic [BankBits-1:0] b_bank_q;
  logic                b_land_q;
  logic [         6:0] b_q_q;
  logic                b_first_q;
  logic                b_last_q;
  logic                b_deg1_q;
  logic [         4:0] b_edge_q;
  logic [ TagBits-1:0] b_tag_q;

  assign b_advance = b_valid_q && (b_out_q || rd_ready_i);

  // WRITE CREDITS
  // Each sub-layer whose last edge has issued holds two rows for its record, because the
  // check-node array offers the record without a handshake.
  logic [CountBits-1:0] wbuf_count;
  logic [          1:0] pend_rec_q;
  logic [CountBits+1:0] used_q;  // rows held plus the reserved rows
  logic                 wbuf_room;

  // The rows held and reserved are counted in one register, so the room check is a compare
  // of a register. A record moves two rows from reserved to held, which leaves the sum alone.
  assign wbuf_room = used_q <= (CountBits + 2)'(WbufDepth - 3);

  // ISSUE
  logic i_can;
  logic stall;
  logic out_issue;

  assign i_can = (!b_valid_q || b_advance) && (!i_first_q || rec_ok) &&
      (!i_last_q || (wbuf_room && pend_rec_q != 2'd2));
  assign issue = i_valid && i_can && !i_hazard;
  assign stall = i_valid && !issue;

  // OUTPUT-PASS READS
  // Output-pass reads use the same path while the decoder holds no edge in flight. A request
  // is registered with its pool address and read in the next cycle, because the address and
  // bank decode behind the input port did not meet the clock. The next request is taken one
  // cycle later, so the data of each read returns before the next one is accepted.
  logic                out_take;
  logic                out_valid_q;
  logic [AddrBits-1:0] out_addr_q;
  logic                out_deg1_q;
  logic                out_land_q;
  logic                out_land;
  logic [         6:0] out_lambda;

  assign out_ready_o = out_allowed && !i_valid && !d_valid && !out_valid_q &&
      (!b_valid_q || b_advance);
  assign out_take = out_valid_i && out_ready_o;
  assign out_issue = out_valid_q;
  assign out_addr = out_addr_q;
  assign out_lambda = out_deg1_q ? '0 : out_row_lambda;
  assign out_valid_o = b_valid_q && b_out_q;

  assign out_land = chunks_i == 3'd4 && out_col_i >= core_cols_i;

  always_ff @(posedge clk_i) begin
    if (out_take) begin
      if (out_land) begin
        out_addr_q <= AddrBits'({
          7'({out_col_i, 1'b0} - {1'b0, core_cols_i} + 8'(out_chunk_i[1])), out_chunk_i[0], 1'b1
        });
      end else begin
        out_addr_q <= AddrBits'(out_col_i) * AddrBits'(chunks_i) + AddrBits'(out_chunk_i);
      end
      out_deg1_q <= out_col_i >= core_cols_i;
      out_land_q <= out_land;
    end
  end

  logic issue_pool;
  logic out_pool;

  assign issue_pool = issue;
  assign out_pool = out_issue;

  // RECORD PREFETCH
  assign consumed = rd_valid_o && rd_ready_i && rd_first_o;
  assign pf_bank = pf_read_addr[BankBits-1:0];

  // The prefetch keeps off the banks of the issued edge, a held B stage and an output read.
  // The issued edge comes last, so the bank claims of the reads wait for the issue decision
  // only where the two meet in one bank, and there the issue claims the bank anyway.
  logic pf_want;

  always_comb begin
    pf_taken = '0;
    if (b_valid_q && !b_advance) pf_taken[b_bank_q] = 1'b1;
    if (out_pool) pf_taken[out_addr[BankBits-1:0]] = 1'b1;
  end

  abj_ldpc_recfetch #(
      .AddrBits(AddrBits),
      .Banks   (Banks),
      .DataBits(PoolBits),
      .SubBits (SubBits)
  ) u_recfetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (begin_cb),
      .base_i       (rec_base),
      .subs_i       (subs_q),
      .running_i    (running),
      .maxit_i      (maxit_i),
      .consumed_i   (consumed),
      .taken_banks_i(pf_taken),
      .issue_i      (issue_pool),
      .issue_bank_i (i_addr_q[BankBits-1:0]),
      .want_o       (pf_want),
      .read_o       (pf_read),
      .addr_o       (pf_read_addr),
      .record_o     (pf_record),
      .record_next_o(pf_record_next),
      .marked_i     (pf_marked),
      .pool_rdata_i (pool_rdata_i),
      .ready_o      (rec_ok),
      .rec_o        (rec_buf)
  );

  // POOL AND SIGN READS
  logic [Banks-1:0] read_banks;
  logic [Banks-1:0] drain_en;
  logic [Banks-1:0][RowBits-1:0] drain_row;
  logic [Banks-1:0][PoolBits-1:0] drain_data;

  always_comb begin
    read_banks = '0;
    if (issue_pool) read_banks[i_addr_q[BankBits-1:0]] = 1'b1;
    if (out_pool) read_banks[out_addr[BankBits-1:0]] = 1'b1;
    if (pf_want) read_banks[pf_bank] = 1'b1;
  end

  always_comb begin
    pool_en_o    = drain_en;
    pool_we_o    = drain_en;
    pool_row_o   = drain_row;
    pool_wdata_o = drain_data;
    if (out_pool) begin
      pool_en_o[out_addr[BankBits-1:0]]  = 1'b1;
      pool_row_o[out_addr[BankBits-1:0]] = out_addr[AddrBits-1:BankBits];
    end
    if (pf_want) begin
      pool_en_o[pf_bank]  = 1'b1;
      pool_row_o[pf_bank] = pf_read_addr[AddrBits-1:BankBits];
    end
    if (issue_pool) begin
      pool_en_o[i_addr_q[BankBits-1:0]]  = 1'b1;
      pool_row_o[i_addr_q[BankBits-1:0]] = i_addr_q[AddrBits-1:BankBits];
    end
  end

  assign sign_re_o = issue;
  assign sign_raddr_o = i_sign_q;

  // CHECK-NODE READ PORT
  logic b_fresh_q;  // the pool and sign outputs belong to the B stage
  logic [PoolBits-1:0] b_hold_q;
  logic [Lanes-1:0] b_sign_hold_q;

  // A four-chunk degree-1 row holds six-bit values from macro DegMacro of a record row up.
  localparam int unsigned DegBit = (88 - Lanes / 2) * $bits(abj_pkg::cn_rec_t);

  logic [PoolBits-1:0] b_pool_row;
  logic [Lanes-1:0][Cfg.PostWidth-1:0] land_row;

  assign b_pool_row = pool_rdata_i[b_bank_q];

  for (genvar i = 0; i < Lanes; i++) begin : gen_land_extend
    localparam int unsigned LlrBits = Cfg.LlrWidth;
    if (DegBit + (i + 1) * LlrBits <= PoolBits) begin : gen_lane
      assign land_row[i] = Cfg.PostWidth'($signed(b_pool_row[DegBit+i*LlrBits+:LlrBits]));
    end else begin : gen_none
      assign land_row[i] = '0;
    end
  end

  assign shift_data_o = !b_fresh_q ? b_hold_q : b_land_q ? land_row : b_pool_row;
  // The sign memory is unwritten before the first code block, and its signs only scale the
  // zero record of the first iteration, so they are forced to zero there as the record is.
  assign rd_sign_o = b_it0_q ? '0 : b_fresh_q ? sign_rdata_i : b_sign_hold_q;

  always_ff @(posedge clk_i) begin
    if (b_fresh_q && !b_advance) begin
      b_hold_q      <= shift_data_o;
      b_sign_hold_q <= rd_sign_o;
    end
  end

  assign shift_q_o  = b_q_q;
  assign rd_valid_o = b_valid_q && !b_out_q;
  assign rd_first_o = b_first_q;
  assign rd_last_o  = b_last_q;
  assign rd_deg1_o  = b_deg1_q;
  assign rd_edge_o  = b_edge_q;
  assign rd_tag_o   = b_tag_q;
  assign rd_rec_o   = b_it0_q ? '0 : rec_buf;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      b_it0_q   <= i_it0_q;
      b_bank_q  <= i_addr_q[BankBits-1:0];
      b_land_q  <= i_land_q;
      b_q_q     <= i_q;
      b_first_q <= i_first_q;
      b_last_q  <= i_last_q;
      b_deg1_q  <= i_deg1_q;
      b_edge_q  <= i_edge_q;
      b_tag_q   <= {i_addr_q, i_sign_q};
    end else if (out_issue) begin
      b_bank_q <= out_addr[BankBits-1:0];
      b_land_q <= out_land_q;
      b_q_q    <= (out_lambda == '0) ? '0 : 7'(lanes_full - {1'b0, out_lambda});
    end
  end

  // WRITE SIDE
  logic                wr_take;
  logic [AddrBits-1:0] wr_addr;
  logic [ SubBits-1:0] rec_sub_q;
  logic [AddrBits-1:0] rec_addr_q;

  assign wr_ready_o = wbuf_room;
  assign wr_take = wr_valid_i && wr_ready_o;
  assign wr_addr = wr_tag_i[TagBits-1-:AddrBits];
  assign sign_we_o = wr_take && !wr_deg1_i;
  assign sign_waddr_o = wr_tag_i[SignAddrBits-1:0];
  assign sign_wdata_o = wr_sign_i;

  abj_ldpc_wbuf #(
      .Depth   (WbufDepth),
      .AddrBits(AddrBits),
      .DataBits(PoolBits),
      .Banks   (Banks)
  ) u_wbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .post_valid_i   (wr_take && !wr_deg1_i),
      .post_addr_i    (wr_addr),
      .post_data_i    (wr_post_i),
      .rec_valid_i    (rec_valid_i),
      .rec_addr_i     (rec_addr_q),
      .rec_data_i     (rec_i),
      .rec_keep_i     (chunks_i == 3'd4),
      .busy_i         (read_banks),
      .awaited_valid_i(i_valid && i_hazard),
      .awaited_addr_i (i_addr_q),
      .awaited_load_i (i_load),
      .awaited_next_i (i_next_addr),
      .wr_en_o        (drain_en),
      .wr_row_o       (drain_row),
      .wr_keep_o      (pool_keep_o),
      .wr_data_o      (drain_data),
      .clr_valid_o    (clr_valid),
      .clr_addr_o     (clr_addr),
      .count_o        (wbuf_count)
  );

  // ITERATION CONTROL
  logic empty;

  assign begin_cb = start_i && idle;
  assign busy_o = !idle;
  assign empty = !d_valid && !i_valid && !b_valid_q && wbuf_count == '0 &&
      pend_rec_q == '0 && !f_active;

  abj_ldpc_iter #(
      .SubBits(SubBits)
  ) u_iter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (begin_cb),
      .subs_i         (subs_q),
      .maxit_i        (maxit_i),
      .stop_syn_i     (stop_syn_i),
      .stop_crc_i     (stop_crc_i),
      .idle_o         (idle),
      .resume_o       (resume),
      .out_allowed_o  (out_allowed),
      .running_o      (running),
      .done_o         (done_o),
      .iterations_o   (iterations_o),
      .weight_o       (weight_o),
      .fetch_it_i     (f_it),
      .empty_i        (empty),
      .issue_i        (issue),
      .stall_i        (stall),
      .hazard_i       (i_hazard),
      .wr_take_i      (wr_take),
      .wr_last_i      (wr_last_i),
      .wr_changed_i   (wr_changed_i),
      .syn_valid_i    (syn_valid_i),
      .syn_unsat_i    (syn_unsat_i),
      .crc_req_o      (crc_req_o),
      .crc_done_i     (crc_done_i),
      .crc_pass_i     (crc_pass_i),
      .decode_cycles_o(decode_cycles_o),
      .edge_cycles_o  (edge_cycles_o),
      .hazard_stalls_o(hazard_stalls_o),
      .bank_stalls_o  (bank_stalls_o)
  );

  // PIPELINE CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q   <= 1'b0;
      b_out_q     <= 1'b0;
      out_valid_q <= 1'b0;
      b_fresh_q   <= 1'b0;
      pend_rec_q  <= '0;
      used_q      <= '0;
    end else begin
      out_valid_q <= out_take;
      b_fresh_q   <= issue || out_issue;
      if (issue || out_issue) begin
        b_valid_q <= 1'b1;
        b_out_q   <= out_issue;
      end else if (b_advance) begin
        b_valid_q <= 1'b0;
      end

      // record credits
      pend_rec_q <= pend_rec_q + 2'(issue && i_last_q) - 2'(rec_valid_i);
      used_q <= used_q + (CountBits + 2)'(wr_take && !wr_deg1_i) +
          (CountBits + 2)'({issue && i_last_q, 1'b0}) - (CountBits + 2)'(clr_valid[0]) -
          (CountBits + 2)'(clr_valid[1]);

      // record write addresses
      if (rec_valid_i) begin
        rec_sub_q  <= (rec_sub_q == subs_q - 1'b1) ? '0 : rec_sub_q + 1'b1;
        rec_addr_q <= (rec_sub_q == subs_q - 1'b1) ? rec_base_q : rec_addr_q + AddrBits'(2);
      end

      if (begin_cb) begin
        rec_base_q <= rec_base;
        rec_addr_q <= rec_base;
        rec_sub_q  <= '0;
        subs_q     <= SubBits'(num_layers_i) * SubBits'(chunks_i);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  rd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_tag_o
  ))
  else $error("abj_ldpc_sched: read edge changed while stalled");

  read_banks_distinct_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      read_banks
  ) == 32'(issue_pool) + 32'(out_pool) + 32'(pf_read))
  else $error("abj_ldpc_sched: two reads claimed one bank");

  drain_read_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drain_en & read_banks) == '0)
  else $error("abj_ldpc_sched: a write and a read met on one bank");

  out_read_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_issue |-> !issue && (!b_valid_q || b_advance))
  else $error("abj_ldpc_sched: output-pass read met an edge issue or a held B stage");

  used_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(used_q) == 32'(wbuf_count) + 2 * 32'(pend_rec_q))
  else
    $error(
        "abj_ldpc_sched: write-buffer use %0d against %0d rows and %0d records",
        used_q,
        wbuf_count,
        pend_rec_q
    );

  record_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i |-> pend_rec_q != '0)
  else $error("abj_ldpc_sched: record without a reserved slot");
`endif

endmodule
