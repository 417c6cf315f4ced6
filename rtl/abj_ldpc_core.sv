// LDPC decoder core with its scheduler, rotator, check-node array and shared memories.
module abj_ldpc_core #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    localparam int unsigned Lanes = Cfg.Lanes,
    localparam int unsigned LandBits = Lanes * Cfg.LlrWidth,
    localparam int unsigned LandRowBits = $clog2(Cfg.LandingRows) + 1,
    localparam int unsigned MacroBits = abj_pkg::MacroBits,
    localparam int unsigned PoolMacros = Cfg.PoolBanks * Lanes * Cfg.PostWidth / MacroBits,
    localparam int unsigned LandMacros = LandBits / MacroBits,
    localparam int unsigned QFifoBits = abj_pkg::QFifoBits
) (
    input logic clk_i,
    input logic rst_ni,

    // job setup and edge list
    input  logic        job_start_i,
    input  logic        bg2_i,
    input  logic [ 8:0] z_i,
    input  logic [ 7:0] layers_i,
    input  logic        order_i,
    input  logic        tbl_valid_i,
    output logic        tbl_ready_o,
    input  logic [31:0] tbl_data_i,
    input  logic        tbl_last_i,
    output logic        job_busy_o,
    output logic        job_done_o,
    output logic        job_error_o,
    output logic [ 2:0] chunks_o,
    output logic [ 6:0] lanes_o,

    // loader side of the landing buffer
    output logic                   land_empty_o,
    input  logic                   land_we_i,
    input  logic [LandRowBits-1:0] land_addr_i,    // row (col - 2) C + chunk
    input  logic [   LandBits-1:0] land_wdata_i,
    input  logic                   land_commit_i,
    input  logic                   land_re_i,
    input  logic [LandRowBits-1:0] land_raddr_i,
    output logic [   LandBits-1:0] land_rdata_o,
    input  logic                   land_four_i,    // the landed block has four chunks

    // code block
    input  logic        cb_start_i,
    // sampled with cb_start_i
    input  logic [ 6:0] cb_landed_i,         // landed columns from column 2
    input  logic [ 1:0] cb_offset_i,
    input  logic [ 4:0] cb_maxit_i,
    input  logic        cb_stop_syn_i,
    input  logic        cb_stop_crc_i,
    input  logic        cb_flush_i,          // release the landed rows without a decode
    output logic        cb_busy_o,
    output logic        cb_done_o,
    output logic [ 4:0] cb_iterations_o,
    output logic [15:0] cb_weight_o,
    output logic [31:0] cb_decode_cycles_o,
    output logic [31:0] cb_edge_cycles_o,
    output logic [31:0] cb_hazard_stalls_o,
    output logic [31:0] cb_bank_stalls_o,

    // CRC stop
    output logic crc_req_o,
    input  logic crc_done_i,
    input  logic crc_pass_i,

    // output pass, hard decisions of one chunk with element i C + chunk in lane i
    output logic             out_ready_o,
    input  logic             out_valid_i,
    input  logic [      6:0] out_col_i,
    input  logic [      1:0] out_chunk_i,
    output logic             out_valid_o,
    output logic [Lanes-1:0] out_hard_o,

    // turbo decoder override of the shared macros
    input  logic                                                turbo_sel_i,
    input  abj_pkg::macro_req_t [PoolMacros-1:0]                turbo_pool_req_i,
    output logic                [PoolMacros-1:0][MacroBits-1:0] turbo_pool_rdata_o,
    input  abj_pkg::macro_req_t [LandMacros-1:0]                turbo_land_req_i,
    output logic                [LandMacros-1:0][MacroBits-1:0] turbo_land_rdata_o,
    input  abj_pkg::qfifo_req_t                                 turbo_qf_req_i,
    output logic                [ QFifoBits-1:0]                turbo_qf_rdata_o
);

  localparam int unsigned Banks = Cfg.PoolBanks;
  localparam int unsigned AddrBits = $clog2(Cfg.PoolRows);
  localparam int unsigned RowBits = AddrBits - $clog2(Banks);
  localparam int unsigned PoolBits = Lanes * Cfg.PostWidth;
  localparam int unsigned SignAddrBits = $clog2(Cfg.SignRows);
  localparam int unsigned PosBits = $clog2(2 * Cfg.EdgeListRows);
  localparam int unsigned LayerBits = $clog2(abj_pkg::Bg1Rows);
  localparam int unsigned TagBits = AddrBits + SignAddrBits;
  localparam int unsigned WordBits = $clog2(Cfg.EdgeListRows);
  localparam int unsigned MaxLayers = abj_pkg::Bg1Rows;
  localparam int unsigned CoreCols1 = 26;
  localparam int unsigned CoreCols2 = 14;

  // JOB INTAKE
  logic                      next_bg2;
  logic [          2:0]      next_chunks;
  logic [          6:0]      next_lanes;
  logic [          2:0]      next_gap;
  logic [  LayerBits:0]      next_layers;
  logic [MaxLayers-1:0][4:0] next_deg;
  logic                      intake_en;
  logic                      intake_we;
  logic [ WordBits-1:0]      intake_addr;
  logic [         63:0]      intake_wdata;
  logic [         63:0]      intake_rdata;

  abj_ldpc_intake #(
      .Cfg(Cfg)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (job_start_i),
      .bg2_i       (bg2_i),
      .z_i         (z_i),
      .layers_i    (layers_i),
      .order_i     (order_i),
      .tbl_valid_i (tbl_valid_i),
      .tbl_ready_o (tbl_ready_o),
      .tbl_data_i  (tbl_data_i),
      .tbl_last_i  (tbl_last_i),
      .edge_en_o   (intake_en),
      .edge_we_o   (intake_we),
      .edge_addr_o (intake_addr),
      .edge_wdata_o(intake_wdata),
      .edge_rdata_i(intake_rdata),
      .busy_o      (job_busy_o),
      .done_o      (job_done_o),
      .error_o     (job_error_o),
      .chunks_o    (next_chunks),
      .lanes_o     (next_lanes),
      .gap_o       (next_gap),
      .bg2_o       (next_bg2),
      .num_layers_o(next_layers),
      .layer_deg_o (next_deg)
  );

  // CURRENT JOB
  // The edge list of a new job fills the RAM that the decoder does not read, so it can load
  // while the previous job decodes. The first code block started after the intake of a good
  // job makes that job current.
  logic                      pending_q;  // a loaded job waits for its first block
  logic                      edge_next_q;  // edge-list RAM of the intake
  logic                      swap;
  logic                      cur_bg2_q;
  logic [          2:0]      cur_chunks_q;
  logic [          6:0]      cur_lanes_q;
  logic [          2:0]      cur_gap_q;
  logic [  LayerBits:0]      cur_layers_q;
  logic [MaxLayers-1:0][4:0] cur_deg_q;
  logic [          6:0]      columns;
  logic [          6:0]      pool_columns;
  logic [          6:0]      core_cols;
  logic [LayerBits-1:0]      layer;

  assign swap = cb_start_i && pending_q;
  assign chunks_o = cur_chunks_q;
  assign lanes_o = cur_lanes_q;
  assign columns = cur_bg2_q ? 7'(abj_pkg::Bg2Cols) : 7'(abj_pkg::Bg1Cols);
  assign core_cols = cur_bg2_q ? 7'(CoreCols2) : 7'(CoreCols1);
  assign pool_columns = (cur_chunks_q == 3'd4) ? core_cols : columns;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      edge_next_q  <= 1'b0;
      cur_bg2_q    <= 1'b0;
      cur_chunks_q <= 3'd1;
      cur_lanes_q  <= '0;
      cur_gap_q    <= '0;
      cur_layers_q <= '0;
    end else begin
      if (job_start_i || swap) pending_q <= 1'b0;
      if (job_done_o && !job_error_o) pending_q <= 1'b1;
      if (swap) begin
        edge_next_q  <= !edge_next_q;
        cur_bg2_q    <= next_bg2;
        cur_chunks_q <= next_chunks;
        cur_lanes_q  <= next_lanes;
        cur_gap_q    <= next_gap;
        cur_layers_q <= next_layers;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (swap) cur_deg_q <= next_deg;
  end

  logic [4:0] layer_deg;

  assign layer_deg = (layer < LayerBits'(MaxLayers)) ? cur_deg_q[layer] : '0;

  // CODE-BLOCK SEQUENCE
  typedef enum logic [1:0] {
    CbIdle,
    CbLand,
    CbCopy,
    CbDecode
  } cb_state_e;

  cb_state_e cb_state_q;
  logic      copy_start;
  logic      copy_busy;
  logic      copy_done;
  logic      sched_start;
  logic      sched_done;
  logic      sched_busy;
  logic      flush_q;
  logic      flush_release;

  // A stopped job's edge list can be incomplete, because its reads end with the stop, and a
  // decode over it can wait forever on a pool row. Its blocks are only released, so the loader
  // can go on.
  assign copy_start    = cb_state_q == CbLand && !land_empty_o && !flush_q;
  assign flush_release = cb_state_q == CbLand && !land_empty_o && flush_q;
  assign sched_start   = cb_state_q == CbCopy && copy_done;
  assign cb_busy_o     = cb_state_q != CbIdle;
  assign cb_done_o     = sched_done || flush_release;

  // code-block inputs, held from the start
  logic [6:0] landed_q;
  logic [1:0] offset_q;
  logic [4:0] maxit_q;
  logic       stop_syn_q;
  logic       stop_crc_q;

  always_ff @(posedge clk_i) begin
    if (cb_start_i && cb_state_q == CbIdle) begin
      landed_q   <= cb_landed_i;
      offset_q   <= cb_offset_i;
      maxit_q    <= cb_maxit_i;
      stop_syn_q <= cb_stop_syn_i;
      stop_crc_q <= cb_stop_crc_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_state_q <= CbIdle;
      flush_q    <= 1'b0;
    end else begin
      if (cb_start_i && cb_state_q == CbIdle) flush_q <= cb_flush_i;

      unique case (cb_state_q)
        CbIdle: if (cb_start_i) cb_state_q <= CbLand;
        CbLand: begin
          if (copy_start) cb_state_q <= CbCopy;
          else if (flush_release) cb_state_q <= CbIdle;
        end
        CbCopy:  if (copy_done) cb_state_q <= CbDecode;
        default: if (sched_done) cb_state_q <= CbIdle;
      endcase
    end
  end

  // SCHEDULER
  logic                                                   sched_edge_en;
  logic             [     PosBits-1:0]                    sched_edge_addr;
  logic             [            31:0]                    sched_edge_rdata;
  logic             [       Banks-1:0]                    pool_en;
  logic             [       Banks-1:0]                    pool_we;
  logic             [       Banks-1:0]                    pool_keep;
  logic             [       Banks-1:0][      RowBits-1:0] pool_row;
  logic             [       Banks-1:0][     PoolBits-1:0] pool_wdata;
  logic             [       Banks-1:0][     PoolBits-1:0] pool_rdata;
  logic                                                   sign_re;
  logic             [SignAddrBits-1:0]                    sign_raddr;
  logic             [       Lanes-1:0]                    sign_rdata;
  logic                                                   sign_we;
  logic             [SignAddrBits-1:0]                    sign_waddr;
  logic             [       Lanes-1:0]                    sign_wdata;
  logic             [       Lanes-1:0][Cfg.PostWidth-1:0] shift_in;
  logic             [       Lanes-1:0][Cfg.PostWidth-1:0] shift_out;
  logic             [             6:0]                    shift_q;

  logic                                                   rd_valid;
  logic                                                   rd_ready;
  logic                                                   rd_first;
  logic                                                   rd_last;
  logic                                                   rd_deg1;
  logic             [             4:0]                    rd_edge;
  logic             [       Lanes-1:0]                    rd_sign;
  abj_pkg::cn_rec_t [       Lanes-1:0]                    rd_rec;
  logic             [     TagBits-1:0]                    rd_tag;
  logic                                                   wr_valid;
  logic                                                   wr_ready;
  logic                                                   wr_first;
  logic                                                   wr_last;
  logic                                                   wr_deg1;
  logic             [       Lanes-1:0][              7:0] wr_post;
  logic             [       Lanes-1:0]                    wr_sign;
  logic                                                   wr_changed;
  logic             [     TagBits-1:0]                    wr_tag;
  logic                                                   rec_valid;
  abj_pkg::cn_rec_t [       Lanes-1:0]                    rec;
  logic                                                   syn_valid;
  logic             [             7:0]                    syn_unsat;

  abj_ldpc_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .chunks_i       (cur_chunks_q),
      .lanes_i        (cur_lanes_q),
      .columns_i      (pool_columns),
      .core_cols_i    (core_cols),
      .num_layers_i   (cur_layers_q),
      .layer_o        (layer),
      .layer_deg_i    (layer_deg),
      .start_i        (sched_start),
      .maxit_i        (maxit_q),
      .stop_syn_i     (stop_syn_q),
      .stop_crc_i     (stop_crc_q),
      .busy_o         (sched_busy),
      .done_o         (sched_done),
      .iterations_o   (cb_iterations_o),
      .weight_o       (cb_weight_o),
      .decode_cycles_o(cb_decode_cycles_o),
      .edge_cycles_o  (cb_edge_cycles_o),
      .hazard_stalls_o(cb_hazard_stalls_o),
      .bank_stalls_o  (cb_bank_stalls_o),
      .crc_req_o      (crc_req_o),
      .crc_done_i     (crc_done_i),
      .crc_pass_i     (crc_pass_i),
      .out_ready_o    (out_ready_o),
      .out_valid_i    (out_valid_i),
      .out_col_i      (out_col_i),
      .out_chunk_i    (out_chunk_i),
      .out_valid_o    (out_valid_o),
      .edge_en_o      (sched_edge_en),
      .edge_addr_o    (sched_edge_addr),
      .edge_rdata_i   (sched_edge_rdata),
      .pool_en_o      (pool_en),
      .pool_we_o      (pool_we),
      .pool_keep_o    (pool_keep),
      .pool_row_o     (pool_row),
      .pool_wdata_o   (pool_wdata),
      .pool_rdata_i   (pool_rdata),
      .sign_re_o      (sign_re),
      .sign_raddr_o   (sign_raddr),
      .sign_we_o      (sign_we),
      .sign_waddr_o   (sign_waddr),
      .sign_wdata_o   (sign_wdata),
      .sign_rdata_i   (sign_rdata),
      .shift_data_o   (shift_in),
      .shift_q_o      (shift_q),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_first_o     (rd_first),
      .rd_last_o      (rd_last),
      .rd_deg1_o      (rd_deg1),
      .rd_edge_o      (rd_edge),
      .rd_sign_o      (rd_sign),
      .rd_rec_o       (rd_rec),
      .rd_tag_o       (rd_tag),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_last_i      (wr_last),
      .wr_deg1_i      (wr_deg1),
      .wr_post_i      (wr_post),
      .wr_sign_i      (wr_sign),
      .wr_changed_i   (wr_changed),
      .wr_tag_i       (wr_tag),
      .rec_valid_i    (rec_valid),
      .rec_i          (rec),
      .syn_valid_i    (syn_valid),
      .syn_unsat_i    (syn_unsat)
  );

  // ROTATOR
  abj_ldpc_shift #(
      .Cfg(Cfg)
  ) u_shift (
      .data_i(shift_in),
      .q_i   (shift_q),
      .m_i   (cur_gap_q),
      .data_o(shift_out)
  );

  for (genvar i = 0; i < Lanes; i++) begin : gen_hard
    assign out_hard_o[i] = shift_out[i][Cfg.PostWidth-1];
  end

  // CHECK-NODE ARRAY
  abj_cn_array #(
      .Cfg    (Cfg),
      .TagBits(TagBits)
  ) u_cn (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offset_i        (offset_q),
      .lanes_i         (cur_lanes_q),
      .rd_valid_i      (rd_valid),
      .rd_ready_o      (rd_ready),
      .rd_first_i      (rd_first),
      .rd_last_i       (rd_last),
      .rd_deg1_i       (rd_deg1),
      .rd_edge_i       (rd_edge),
      .rd_post_i       (shift_out),
      .rd_sign_i       (rd_sign),
      .rd_rec_i        (rd_rec),
      .rd_tag_i        (rd_tag),
      .wr_valid_o      (wr_valid),
      .wr_ready_i      (wr_ready),
      .wr_first_o      (wr_first),
      .wr_last_o       (wr_last),
      .wr_deg1_o       (wr_deg1),
      .wr_post_o       (wr_post),
      .wr_sign_o       (wr_sign),
      .wr_changed_o    (wr_changed),
      .wr_tag_o        (wr_tag),
      .rec_valid_o     (rec_valid),
      .rec_o           (rec),
      .syn_valid_o     (syn_valid),
      .syn_unsat_o     (syn_unsat),
      .turbo_sel_i     (turbo_sel_i),
      .turbo_qf_req_i  (turbo_qf_req_i),
      .turbo_qf_rdata_o(turbo_qf_rdata_o)
  );

  // MEMORIES
  abj_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .land_empty_o      (land_empty_o),
      .land_we_i         (land_we_i),
      .land_addr_i       (land_addr_i),
      .land_wdata_i      (land_wdata_i),
      .land_commit_i     (land_commit_i),
      .land_re_i         (land_re_i),
      .land_raddr_i      (land_raddr_i),
      .land_rdata_o      (land_rdata_o),
      .land_four_i       (land_four_i),
      .land_release_i    (copy_done || flush_release),
      .copy_start_i      (copy_start),
      .copy_chunks_i     (cur_chunks_q),
      .copy_landed_i     (landed_q),
      .copy_columns_i    (columns),
      .copy_core_cols_i  (core_cols),
      .copy_busy_o       (copy_busy),
      .copy_done_o       (copy_done),
      .dec_busy_i        (sched_busy),
      .pool_en_i         (pool_en),
      .pool_we_i         (pool_we),
      .pool_keep_i       (pool_keep),
      .pool_row_i        (pool_row),
      .pool_wdata_i      (pool_wdata),
      .pool_rdata_o      (pool_rdata),
      .sign_re_i         (sign_re),
      .sign_raddr_i      (sign_raddr),
      .sign_rdata_o      (sign_rdata),
      .sign_we_i         (sign_we),
      .sign_waddr_i      (sign_waddr),
      .sign_wdata_i      (sign_wdata),
      .edge_next_i       (edge_next_q),
      .edge_en_i         (intake_en),
      .edge_we_i         (intake_we),
      .edge_addr_i       (intake_addr),
      .edge_wdata_i      (intake_wdata),
      .edge_rdata_o      (intake_rdata),
      .list_en_i         (sched_edge_en),
      .list_pos_i        (sched_edge_addr),
      .list_rdata_o      (sched_edge_rdata),
      .turbo_sel_i       (turbo_sel_i),
      .turbo_pool_req_i  (turbo_pool_req_i),
      .turbo_pool_rdata_o(turbo_pool_rdata_o),
      .turbo_land_req_i  (turbo_land_req_i),
      .turbo_land_rdata_o(turbo_land_rdata_o)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  job_start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_i |-> !job_busy_o)
  else $error("abj_ldpc_core: job setup while the intake runs");

  cb_start_after_intake_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cb_start_i |-> !job_busy_o && cb_state_q == CbIdle)
  else $error("abj_ldpc_core: code block started during an intake or a decode");

  swap_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap |-> !sched_busy && !copy_busy)
  else $error("abj_ldpc_core: job tables changed under a decode");

  copy_apart_from_decode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(copy_busy && sched_busy))
  else $error("abj_ldpc_core: landing copy during a decode");

  copy_outside_decode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_busy |-> pool_en == '0)
  else $error("abj_ldpc_core: decoder touched the pool during the landing copy");

  turbo_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) turbo_sel_i |-> !sched_busy && !copy_busy)
  else $error("abj_ldpc_core: turbo decoder took the shared memories during a decode");

  wr_tag_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid && wr_first |-> !$isunknown(
      wr_tag
  ))
  else $error("abj_ldpc_core: unknown write tag");
`endif

endmodule
