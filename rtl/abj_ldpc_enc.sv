// LDPC encoder engine: job queue, per-job setup, code-block sequence, store and DMA clients.
module abj_ldpc_enc
  import abj_pkg::*;
  import abj_enc_pkg::*;
#(
    parameter  abj_cfg_t    Cfg   = AbjDefaultCfg,
    localparam int unsigned Slots = Cfg.JobSlots
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // JOBS (start ready does not depend on start valid)
    input  logic                    start_valid_i,
    output logic                    start_ready_o,
    input  job_t                    start_i,
    output logic                    result_valid_o,
    output job_result_t             result_o,
    input  logic        [Slots-1:0] job_kill_i,
    input  axi_addr_t   [      1:0] table_addr_i,    // registered code table per base graph

    // DMA READ CLIENT
    output logic     in_req_valid_o,
    input  logic     in_req_ready_i,
    output dma_req_t in_req_o,
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  dma_rd_t  in_i,

    // DMA WRITE CLIENT
    output logic        out_req_valid_o,
    input  logic        out_req_ready_i,
    output dma_req_t    out_req_o,
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output dma_wr_t     out_o,
    input  logic        out_rsp_valid_i,
    output logic        out_rsp_ready_o,
    input  dma_wr_rsp_t out_rsp_i
);

  localparam int unsigned PayloadBits = 22;  // A below 255 x 8,448
  localparam int unsigned OutBytes = 30;  // ceil(G / 8) below 2^29
  localparam int unsigned OpenBits = 5;  // write requests of a job waiting for their response
  localparam int unsigned Entries = 2;

  typedef logic [Entries-1:0] flags_t;

  // JOB RECORDS
  typedef struct packed {
    job_id_t          id;
    logic             bg2;
    logic [1:0]       rv;
    logic [3:0]       qm;
    logic             crc16;
    logic [8:0]       z;
    logic [13:0]      kprime;
    logic [15:0]      ncb;         // descriptor field, 0 for N
    logic [7:0]       num_cb;
    axi_addr_t        in_addr;
    axi_addr_t        out_addr;
    logic [EBits-1:0] e0;
    logic [EBits-1:0] e1;
    logic [7:0]       e_switch;
    axi_addr_t        table_addr;
  } job_rec_t;

  typedef struct packed {
    pos_t                   ncb;
    pos_t                   k0;
    logic [EBits-1:0]       e0_per_qm;
    logic [EBits-1:0]       e1_per_qm;
    logic [ColBits-1:0]     last_col0;
    logic [ColBits-1:0]     last_col1;
    logic [PayloadBits-1:0] payload_bits;
    logic [OutBytes-1:0]    out_bytes;
  } job_calc_t;

  job_rec_t  rec_q                                 [Entries];
  job_calc_t calc_q                                [Entries];
  flags_t    valid_q;
  logic      head_q;  // oldest job, reported first

  // Each unit takes the jobs in order, so it works on the oldest one that it has not finished.
  function automatic logic target(input flags_t valid, input logic head, input flags_t done);
    return (valid[head] && !done[head]) ? head : !head;
  endfunction

  // JOB INTAKE
  // Only the encoder fields of the descriptor are read.
  // verilator lint_off UNUSEDSIGNAL
  enc_desc_t start_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic      take;
  logic      take_slot;

  assign start_desc    = enc_desc_t'(start_i.desc);
  assign start_ready_o = !(&valid_q);
  assign take          = start_valid_i && start_ready_o;
  assign take_slot     = valid_q[head_q] ? !head_q : head_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      rec_q[take_slot] <= '{
          id: start_i.id,
          bg2: start_desc.ctrl.bg2,
          rv: start_desc.ctrl.rv,
          qm: start_desc.ctrl.qm,
          crc16: start_desc.ctrl.tb_crc16,
          z: start_desc.z,
          kprime: start_desc.kprime,
          ncb: start_desc.ncb,
          num_cb: start_desc.num_cb,
          in_addr: start_desc.in_addr[AxiAddrBits-1:0],
          out_addr: start_desc.out_addr[AxiAddrBits-1:0],
          e0: start_desc.e0,
          e1: start_desc.e1,
          e_switch: start_desc.e_switch,
          table_addr: table_addr_i[start_desc.ctrl.bg2]
      };
    end
  end

  // JOB STATE
  flags_t                 setup_done_q;
  flags_t                 table_done_q;
  flags_t                 intake_done_q;
  flags_t                 seq_done_q;
  flags_t                 edges_free_q;  // the job reads the edge list no more
  flags_t                 wr_done_q;
  flags_t                 killed_q;
  status_e                status_q                                             [Entries];
  logic    [OpenBits-1:0] open_q                                               [Entries];
  logic    [        31:0] cycles_q                                             [Entries];
  flags_t                 stop;
  flags_t                 complete;

  for (genvar e = 0; e < Entries; e++) begin : gen_entry_state
    assign stop[e] = valid_q[e] && (killed_q[e] || job_kill_i[rec_q[e].id] || status_q[e] != StOk);
    assign complete[e] = valid_q[e] && setup_done_q[e] && table_done_q[e] && intake_done_q[e] &&
        seq_done_q[e] && wr_done_q[e] && open_q[e] == '0;
  end

  // SETUP
  logic      setup_e;
  logic      setup_run_q;
  logic      setup_start;
  logic      setup_done;
  job_calc_t setup_calc;

  assign setup_e = target(valid_q, head_q, setup_done_q);
  assign setup_start = valid_q[setup_e] && !setup_done_q[setup_e] && !setup_run_q;

  abj_enc_setup #(
      .PayloadBits(PayloadBits),
      .OutBytes   (OutBytes)
  ) u_setup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (setup_start),
      .bg2_i         (rec_q[setup_e].bg2),
      .rv_i          (rec_q[setup_e].rv),
      .qm_i          (rec_q[setup_e].qm),
      .crc16_i       (rec_q[setup_e].crc16),
      .z_i           (rec_q[setup_e].z),
      .kprime_i      (rec_q[setup_e].kprime),
      .ncb_i         (rec_q[setup_e].ncb),
      .num_cb_i      (rec_q[setup_e].num_cb),
      .e0_i          (rec_q[setup_e].e0),
      .e1_i          (rec_q[setup_e].e1),
      .e_switch_i    (rec_q[setup_e].e_switch),
      .done_o        (setup_done),
      .ncb_o         (setup_calc.ncb),
      .k0_o          (setup_calc.k0),
      .e0_per_qm_o   (setup_calc.e0_per_qm),
      .e1_per_qm_o   (setup_calc.e1_per_qm),
      .last_col0_o   (setup_calc.last_col0),
      .last_col1_o   (setup_calc.last_col1),
      .payload_bits_o(setup_calc.payload_bits),
      .out_bytes_o   (setup_calc.out_bytes)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_run_q <= 1'b0;
    end else if (setup_start) begin
      setup_run_q <= 1'b1;
    end else if (setup_done) begin
      setup_run_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_done) calc_q[setup_e] <= setup_calc;
  end

  // DMA READ SHARE
  localparam int unsigned ReadTable = 0;
  localparam int unsigned ReadIntake = 1;

  logic     [1:0] rd_req_valid;
  logic     [1:0] rd_req_ready;
  dma_req_t [1:0] rd_req;
  logic     [1:0] rd_valid;
  logic     [1:0] rd_ready;
  dma_rd_t  [1:0] rd;

  abj_dma_rd_share #(
      .Depth(4)
  ) u_in_share (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (rd_req_valid),
      .req_ready_o       (rd_req_ready),
      .req_i             (rd_req),
      .rd_valid_o        (rd_valid),
      .rd_ready_i        (rd_ready),
      .rd_o              (rd),
      .client_req_valid_o(in_req_valid_o),
      .client_req_ready_i(in_req_ready_i),
      .client_req_o      (in_req_o),
      .client_valid_i    (in_valid_i),
      .client_ready_o    (in_ready_o),
      .client_i          (in_i)
  );

  // STORE WRITE PORT
  logic        par_wr_valid;
  store_addr_t par_wr_addr;
  store_row_t  par_wr_data;
  logic        table_wr_valid;
  logic        table_wr_ready;
  store_addr_t table_wr_addr;
  store_row_t  table_wr_data;
  logic        intake_wr_valid;
  logic        intake_wr_ready;
  store_addr_t intake_wr_addr;
  store_row_t  intake_wr_data;
  logic        store_we;
  store_addr_t store_waddr;
  store_row_t  store_wdata;

  // The parity engine always wins, the edge rows come next and the systematic rows last.
  assign table_wr_ready  = !par_wr_valid;
  assign intake_wr_ready = !par_wr_valid && !table_wr_valid;
  assign store_we        = par_wr_valid || table_wr_valid || intake_wr_valid;

  always_comb begin
    if (par_wr_valid) begin
      store_waddr = par_wr_addr;
      store_wdata = par_wr_data;
    end else if (table_wr_valid) begin
      store_waddr = table_wr_addr;
      store_wdata = table_wr_data;
    end else begin
      store_waddr = intake_wr_addr;
      store_wdata = intake_wr_data;
    end
  end

  // STORE READ PORT
  logic        par_rd_en;
  store_addr_t par_rd_addr;
  logic        rm_rd_en;
  store_addr_t rm_rd_addr;
  logic        store_re;
  store_addr_t store_raddr;
  store_row_t  store_rdata;

  assign store_re    = par_rd_en || rm_rd_en;
  assign store_raddr = rm_rd_en ? rm_rd_addr : par_rd_addr;

  abj_ram_1r1w #(
      .Words(StoreRows),
      .Bits (StoreBits)
  ) u_store (
      .clk_i  (clk_i),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i(store_wdata)
  );

  // TABLE FETCH
  // The edge list of a job replaces that of the job before only once that job runs no parity.
  logic table_e;
  logic table_busy;
  logic table_start;
  logic table_done;
  logic table_err;
  logic [1:0] table_err_resp;

  assign table_e = target(valid_q, head_q, table_done_q);
  assign table_start = valid_q[table_e] && !table_done_q[table_e] && !table_busy &&
      (table_e == head_q || edges_free_q[head_q]);

  abj_enc_table u_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (table_start),
      .job_i       (rec_q[table_e].id),
      .table_addr_i(rec_q[table_e].table_addr),
      .bg2_i       (rec_q[table_e].bg2),
      .z_i         (rec_q[table_e].z),
      .stop_i      (stop[table_e]),
      .busy_o      (table_busy),
      .done_o      (table_done),
      .err_valid_o (table_err),
      .err_resp_o  (table_err_resp),
      .req_valid_o (rd_req_valid[ReadTable]),
      .req_ready_i (rd_req_ready[ReadTable]),
      .req_o       (rd_req[ReadTable]),
      .rd_valid_i  (rd_valid[ReadTable]),
      .rd_ready_o  (rd_ready[ReadTable]),
      .rd_i        (rd[ReadTable]),
      .wr_valid_o  (table_wr_valid),
      .wr_ready_i  (table_wr_ready),
      .wr_addr_o   (table_wr_addr),
      .wr_data_o   (table_wr_data)
  );

  // PAYLOAD INTAKE
  logic       intake_e;
  logic       intake_busy;
  logic       intake_start;
  logic       intake_done;
  logic       intake_err;
  logic [1:0] intake_err_resp;
  logic [1:0] bank_full_q;
  logic [1:0] bank_job_q;  // entry of the code block a full bank holds
  logic       block_filled;
  logic       block_bank;

  assign intake_e = target(valid_q, head_q, intake_done_q);
  assign intake_start = valid_q[intake_e] && !intake_done_q[intake_e] && setup_done_q[intake_e] &&
      !intake_busy;

  abj_enc_intake #(
      .PayloadBits(PayloadBits)
  ) u_intake (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (intake_start),
      .job_i         (rec_q[intake_e].id),
      .in_addr_i     (rec_q[intake_e].in_addr),
      .bg2_i         (rec_q[intake_e].bg2),
      .z_i           (rec_q[intake_e].z),
      .kprime_i      (rec_q[intake_e].kprime),
      .num_cb_i      (rec_q[intake_e].num_cb),
      .crc16_i       (rec_q[intake_e].crc16),
      .payload_bits_i(calc_q[intake_e].payload_bits),
      .stop_i        (stop[intake_e]),
      .busy_o        (intake_busy),
      .done_o        (intake_done),
      .err_valid_o   (intake_err),
      .err_resp_o    (intake_err_resp),
      .bank_free_i   (~bank_full_q),
      .block_done_o  (block_filled),
      .block_bank_o  (block_bank),
      .req_valid_o   (rd_req_valid[ReadIntake]),
      .req_ready_i   (rd_req_ready[ReadIntake]),
      .req_o         (rd_req[ReadIntake]),
      .rd_valid_i    (rd_valid[ReadIntake]),
      .rd_ready_o    (rd_ready[ReadIntake]),
      .rd_i          (rd[ReadIntake]),
      .wr_valid_o    (intake_wr_valid),
      .wr_ready_i    (intake_wr_ready),
      .wr_addr_o     (intake_wr_addr),
      .wr_data_o     (intake_wr_data)
  );

  // CODE-BLOCK SEQUENCE
  // Parity and rate matching run one after the other on each block. A block whose selection
  // reads no parity column skips the parity engine, and the first rate matching of a job waits
  // until the writer holds no beat of the job before.
  typedef enum logic [2:0] {
    SeqIdle,
    SeqLoad,
    SeqParity,
    SeqRmWait,
    SeqRm,
    SeqDrop
  } seq_state_e;

  seq_state_e       seq_q;
  logic             seq_e;
  logic             bank_q;  // bank of the next code block
  logic       [7:0] block_q;
  enc_block_t       blk_q;
  logic             par_clear;
  logic             rm_clear;
  logic             seq_stop;
  logic             bank_ready;
  logic             bank_release;
  logic             par_start;
  logic             par_done;
  logic             rm_start;
  logic             rm_done;
  logic             wr_e;
  logic             need_parity;
  logic             second_e;
  // The sequence reads the block fields of the job only.
  // verilator lint_off UNUSEDSIGNAL
  job_rec_t         seq_rec;
  job_calc_t        seq_calc;
  // verilator lint_on UNUSEDSIGNAL

  assign seq_e = target(valid_q, head_q, seq_done_q);
  assign seq_rec = rec_q[seq_e];
  assign seq_calc = calc_q[seq_e];
  assign seq_stop = stop[seq_e];
  assign bank_ready = bank_full_q[bank_q] && bank_job_q[bank_q] == seq_e;
  assign second_e = block_q >= seq_rec.e_switch;
  assign need_parity = blk_q.e != '0 && blk_q.last_col >= (blk_q.bg2 ? ColBits'(10) : ColBits'(22));

  // A stop clears the parity engine while it runs. The rate matcher keeps the partial beat of
  // the job between blocks, so it is cleared once it has taken a block of the stopped job, and
  // never before, when it may still hold the last beat of the job before.
  assign par_clear = seq_stop && seq_q == SeqParity;
  assign rm_clear = seq_stop && (seq_q == SeqRm || (seq_q != SeqDrop && block_q != '0 &&
                                                    valid_q[seq_e] && !seq_done_q[seq_e]));

  assign par_start = seq_q == SeqLoad && !seq_stop && need_parity;
  assign rm_start = seq_q == SeqRmWait && !seq_stop && (wr_e == seq_e || wr_done_q[seq_e]);
  assign bank_release = (seq_q == SeqRm && !seq_stop && rm_done) || (seq_q == SeqDrop && bank_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q   <= SeqIdle;
      bank_q  <= 1'b0;
      block_q <= '0;
    end else begin
      if (bank_release) bank_q <= !bank_q;
      unique case (seq_q)
        SeqIdle: begin
          if (valid_q[seq_e] && !seq_done_q[seq_e]) begin
            if (seq_stop) begin
              seq_q <= SeqDrop;
            end else if (setup_done_q[seq_e] && table_done_q[seq_e] && bank_ready) begin
              seq_q <= SeqLoad;
            end
          end
        end

        SeqLoad: begin
          if (seq_stop) seq_q <= SeqDrop;
          else seq_q <= need_parity ? SeqParity : SeqRmWait;
        end

        SeqParity: begin
          if (seq_stop) begin
            seq_q <= SeqDrop;
          end else if (par_done) begin
            seq_q <= SeqRmWait;
          end
        end

        SeqRmWait: begin
          if (seq_stop) seq_q <= SeqDrop;
          else if (rm_start) seq_q <= SeqRm;
        end

        SeqRm: begin
          if (seq_stop) begin
            seq_q <= SeqDrop;
          end else if (rm_done) begin
            block_q <= blk_q.last ? '0 : block_q + 8'd1;
            seq_q   <= SeqIdle;
          end
        end

        default: begin
          if (intake_done_q[seq_e] && !bank_ready) begin
            block_q <= '0;
            seq_q   <= SeqIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_q == SeqIdle) begin
      blk_q.bg2 <= seq_rec.bg2;
      blk_q.z <= seq_rec.z;
      blk_q.sys_bank <= bank_q;
      blk_q.last_col <= second_e ? seq_calc.last_col1 : seq_calc.last_col0;
      blk_q.ncb <= seq_calc.ncb;
      blk_q.k0 <= seq_calc.k0;
      blk_q.fill_start <= pos_t'(seq_rec.kprime) - pos_t'({seq_rec.z, 1'b0});
      blk_q.fill_end   <= seq_rec.bg2 ? pos_t'({seq_rec.z, 3'd0}) :
          pos_t'({seq_rec.z, 4'd0}) + pos_t'({seq_rec.z, 2'd0});
      blk_q.e <= second_e ? seq_rec.e1 : seq_rec.e0;
      blk_q.e_per_qm <= second_e ? seq_calc.e1_per_qm : seq_calc.e0_per_qm;
      blk_q.qm <= seq_rec.qm;
      blk_q.first <= block_q == '0;
      blk_q.last <= block_q == seq_rec.num_cb - 8'd1;
    end
  end

  // PARITY AND RATE MATCHING
  logic      rm_beat_valid;
  logic      rm_beat_ready;
  axi_data_t rm_beat;
  logic      par_wr_ready;

  assign par_wr_ready = 1'b1;

  abj_enc_parity u_parity (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (par_clear),
      .start_i   (par_start),
      .block_i   (blk_q),
      .done_o    (par_done),
      .rd_en_o   (par_rd_en),
      .rd_addr_o (par_rd_addr),
      .rd_data_i (store_rdata),
      .wr_valid_o(par_wr_valid),
      .wr_ready_i(par_wr_ready),
      .wr_addr_o (par_wr_addr),
      .wr_data_o (par_wr_data)
  );

  abj_enc_rm u_rm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (rm_clear),
      .start_i     (rm_start),
      .block_i     (blk_q),
      .done_o      (rm_done),
      .rd_en_o     (rm_rd_en),
      .rd_addr_o   (rm_rd_addr),
      .rd_data_i   (store_rdata),
      .beat_valid_o(rm_beat_valid),
      .beat_ready_i(rm_beat_ready),
      .beat_o      (rm_beat)
  );

  // CODEWORD WRITER
  logic out_busy;
  logic out_start;
  logic out_done;

  assign wr_e = target(valid_q, head_q, wr_done_q);
  assign out_start = valid_q[wr_e] && !wr_done_q[wr_e] && setup_done_q[wr_e] && !out_busy;

  abj_enc_out #(
      .OutBytes(OutBytes)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (out_start),
      .job_i       (rec_q[wr_e].id),
      .out_addr_i  (rec_q[wr_e].out_addr),
      .out_bytes_i (calc_q[wr_e].out_bytes),
      .stop_i      (stop[wr_e]),
      .beats_end_i (seq_done_q[wr_e]),
      .busy_o      (out_busy),
      .done_o      (out_done),
      .beat_valid_i(rm_beat_valid),
      .beat_ready_o(rm_beat_ready),
      .beat_i      (rm_beat),
      .req_valid_o (out_req_valid_o),
      .req_ready_i (out_req_ready_i),
      .req_o       (out_req_o),
      .wr_valid_o  (out_valid_o),
      .wr_ready_i  (out_ready_i),
      .wr_o        (out_o)
  );

  // Responses return in request order, so each belongs to the oldest job with one open.
  logic rsp_e;
  logic rsp_error;

  assign out_rsp_ready_o = 1'b1;
  assign rsp_e = (valid_q[head_q] && open_q[head_q] != '0) ? head_q : !head_q;
  assign rsp_error = out_rsp_valid_i && !out_rsp_i.killed && out_rsp_i.resp[1];

  // JOB BOOKKEEPING
  logic retire;

  assign retire = complete[head_q];

  function automatic status_e error_status(input logic [1:0] resp);
    return (resp == AxiRespDecErr) ? StDecErr : StSlvErr;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      head_q        <= 1'b0;
      setup_done_q  <= '0;
      table_done_q  <= '0;
      intake_done_q <= '0;
      seq_done_q    <= '0;
      edges_free_q  <= '0;
      wr_done_q     <= '0;
      killed_q      <= '0;
      bank_full_q   <= '0;
      for (int e = 0; e < Entries; e++) begin
        status_q[e] <= StOk;
        open_q[e]   <= '0;
        cycles_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (valid_q[e] && !complete[e]) begin
          cycles_q[e] <= cycles_q[e] + 32'd1;
          if (job_kill_i[rec_q[e].id]) killed_q[e] <= 1'b1;
        end
      end

      // Unit progress
      if (setup_done) setup_done_q[setup_e] <= 1'b1;
      if (table_done) table_done_q[table_e] <= 1'b1;
      if (intake_done) intake_done_q[intake_e] <= 1'b1;
      if (out_done) wr_done_q[wr_e] <= 1'b1;
      if ((seq_q == SeqParity && par_done && blk_q.last) ||
          (seq_q == SeqLoad && !need_parity && blk_q.last)) begin
        edges_free_q[seq_e] <= 1'b1;
      end
      if ((seq_q == SeqRm && !seq_stop && rm_done && blk_q.last) ||
          (seq_q == SeqDrop && intake_done_q[seq_e] && !bank_ready)) begin
        seq_done_q[seq_e]   <= 1'b1;
        edges_free_q[seq_e] <= 1'b1;
      end

      // Banks
      if (block_filled) begin
        bank_full_q[block_bank] <= 1'b1;
        bank_job_q[block_bank]  <= intake_e;
      end
      if (bank_release) bank_full_q[bank_q] <= 1'b0;

      // Write responses and errors, the first error of a job kept
      for (int e = 0; e < Entries; e++) begin
        open_q[e] <= open_q[e] +
            OpenBits'(out_req_valid_o && out_req_ready_i && wr_e == 1'(e)) -
            OpenBits'(out_rsp_valid_i && rsp_e == 1'(e));
      end
      if (rsp_error && status_q[rsp_e] == StOk) status_q[rsp_e] <= error_status(out_rsp_i.resp);
      if (intake_err && status_q[intake_e] == StOk)
        status_q[intake_e] <= error_status(intake_err_resp);
      if (table_err && status_q[table_e] == StOk) status_q[table_e] <= error_status(table_err_resp);

      // Take and retire
      if (retire) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= !head_q;
      end
      if (take) begin
        valid_q[take_slot]       <= 1'b1;
        setup_done_q[take_slot]  <= 1'b0;
        table_done_q[take_slot]  <= 1'b0;
        intake_done_q[take_slot] <= 1'b0;
        seq_done_q[take_slot]    <= 1'b0;
        edges_free_q[take_slot]  <= 1'b0;
        wr_done_q[take_slot]     <= 1'b0;
        killed_q[take_slot]      <= 1'b0;
        status_q[take_slot]      <= StOk;
        open_q[take_slot]        <= '0;
        cycles_q[take_slot]      <= '0;
      end
    end
  end

  // RESULT
  // The first error of a job gives its status. A job stopped without one is aborted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
    end else begin
      result_valid_o <= retire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire) begin
      result_o    <= '0;
      result_o.id <= rec_q[head_q].id;
      if (status_q[head_q] != StOk) begin
        result_o.status <= status_q[head_q];
      end else if (killed_q[head_q] || job_kill_i[rec_q[head_q].id]) begin
        result_o.status <= StAborted;
      end else begin
        result_o.status        <= StOk;
        result_o.cb_done       <= 16'(rec_q[head_q].num_cb);
        result_o.decode_cycles <= cycles_q[head_q];
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  start_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i && !start_ready_o |=> start_valid_i && $stable(
      start_i
  ))
  else $error("abj_ldpc_enc: start withdrawn or changed before it was taken");

  start_is_encode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i |-> start_i.desc[7:0] == 8'(OpLdpcEnc))
  else $error("abj_ldpc_enc: a job other than LDPC_ENC reached the encoder");

  slots_distinct_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && valid_q[head_q] |-> start_i.id != rec_q[head_q].id)
  else $error("abj_ldpc_enc: job slot %0d taken twice", start_i.id);

  store_reads_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(par_rd_en && rm_rd_en))
  else $error("abj_ldpc_enc: parity and rate matching read the store in one cycle");

  parity_reads_in_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) par_rd_en |-> seq_q == SeqParity)
  else $error("abj_ldpc_enc: parity read outside its phase");

  rm_reads_in_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rm_rd_en |-> seq_q == SeqRm)
  else $error("abj_ldpc_enc: rate matching read outside its phase");

  parity_writes_in_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) par_wr_valid |-> seq_q == SeqParity)
  else $error("abj_ldpc_enc: parity write outside its phase");

  parity_writes_parity_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   par_wr_valid |-> 32'(par_wr_addr) >= ParityBase &&
                   32'(par_wr_addr) < ParityBase + ParityRows)
  else $error("abj_ldpc_enc: parity write to row %0d", par_wr_addr);

  block_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   seq_q inside {SeqParity, SeqRmWait, SeqRm} |=> $stable(
      blk_q
  ) || seq_q inside {SeqIdle, SeqLoad, SeqDrop})
  else $error("abj_ldpc_enc: block fields changed while the block runs");

  bank_fill_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_filled |-> !bank_full_q[block_bank])
  else $error("abj_ldpc_enc: code block landed in a full bank");

  open_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_req_valid_o && out_req_ready_i |-> open_q[wr_e] != '1)
  else $error("abj_ldpc_enc: write responses of a job overflow their count");

  response_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_rsp_valid_i |-> open_q[rsp_e] != '0)
  else $error("abj_ldpc_enc: write response without a request");

`endif

endmodule
