// Turbo decoder engine with its job control, interleaver, SISO array and memory paths.
module abj_turbo_core
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg          = AbjDefaultCfg,
    parameter  int unsigned FetchLatency = 3,
    localparam int unsigned Slots        = Cfg.JobSlots,
    localparam int unsigned Lanes        = TurboStates,
    localparam int unsigned InBits       = TurboInBits,
    localparam int unsigned ExtBits      = TurboExtBits,
    localparam int unsigned LaneBits     = InBits * Lanes,
    localparam int unsigned RowBits      = TurboStepBits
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

    // DMA INPUT CLIENT
    output logic     in_req_valid_o,
    input  logic     in_req_ready_i,
    output dma_req_t in_req_o,
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  dma_rd_t  in_i,

    // DMA OUTPUT CLIENT
    output logic        out_req_valid_o,
    input  logic        out_req_ready_i,
    output dma_req_t    out_req_o,
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output dma_wr_t     out_o,
    input  logic        out_rsp_valid_i,
    output logic        out_rsp_ready_o,
    input  dma_wr_rsp_t out_rsp_i,

    // SHARED MACROS (turbo_sel_i from the dispatcher)
    input  logic                                       turbo_sel_i,
    output macro_req_t [PoolMacros-1:0]                turbo_pool_req_o,
    input  logic       [PoolMacros-1:0][MacroBits-1:0] turbo_pool_rdata_i,
    output macro_req_t [LandMacros-1:0]                turbo_land_req_o,
    input  logic       [LandMacros-1:0][MacroBits-1:0] turbo_land_rdata_i,
    output qfifo_req_t                                 turbo_qf_req_o,
    input  logic       [ QFifoBits-1:0]                turbo_qf_rdata_i
);

  localparam int unsigned NiiBits = 704;
  localparam int unsigned SisoBits = 2 * InBits + ExtBits;  // {ls, lp, la}
  localparam int unsigned WrBits = ExtBits + 1;  // {hard, le}
  localparam int unsigned Window = TurboWindow;

  if (FetchLatency != 3) begin : gen_latency_check
    $error("abj_turbo_core: the fetch path has three register stages");
  end

  typedef abj_turbo_il_pkg::lane_ctrl_t lane_ctrl_t;
  typedef logic [Lanes-1:0][ExtBits-1:0] ext_lanes_t;
  typedef logic [Lanes-1:0][WrBits-1:0] wr_lanes_t;

  // CONTROL
  logic [TurboKBits-1:0]                           k;
  logic [   RowBits-1:0]                           m;
  logic [           9:0]                           f1;
  logic [           9:0]                           f2;
  logic [           3:0]                           ext_scale;
  logic [           2:0][         1:0][InBits-1:0] tail;
  logic                                            qpp_start;
  logic                                            qpp_interleaved;
  logic                                            qpp_ready;
  logic                                            pass_start;
  logic                                            pass_done;
  logic                                            half_start;
  logic                                            decoder;
  logic                                            first_run;
  logic                                            hard_buffer;
  logic                                            half_done;
  logic [          31:0]                           half_cycles;

  logic                                            land_we;
  logic [           3:0]                           land_wmacro;
  logic [           7:0]                           land_waddr;
  logic [  LaneBits-1:0]                           land_wdata;
  logic [LandMacros-1:0]                           land_re;
  logic [LandMacros-1:0][         7:0]             land_raddr;
  logic [LandMacros-1:0][LaneBits-1:0]             land_rdata;
  logic [           2:0]                           copy_we;
  logic [           2:0][ RowBits-1:0]             copy_wrow;
  logic [           2:0][LaneBits-1:0]             copy_wdata;
  logic [           1:0]                           hard_re;
  logic [   RowBits-4:0]                           hard_rgroup;
  logic [     Lanes-1:0][   Lanes-1:0]             hard_rdata;
  logic                                            ctrl_busy;

  abj_turbo_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_valid_i    (start_valid_i),
      .start_ready_o    (start_ready_o),
      .start_i          (start_i),
      .result_valid_o   (result_valid_o),
      .result_o         (result_o),
      .job_kill_i       (job_kill_i),
      .busy_o           (ctrl_busy),
      .in_req_valid_o   (in_req_valid_o),
      .in_req_ready_i   (in_req_ready_i),
      .in_req_o         (in_req_o),
      .in_valid_i       (in_valid_i),
      .in_ready_o       (in_ready_o),
      .in_i             (in_i),
      .out_req_valid_o  (out_req_valid_o),
      .out_req_ready_i  (out_req_ready_i),
      .out_req_o        (out_req_o),
      .out_valid_o      (out_valid_o),
      .out_ready_i      (out_ready_i),
      .out_o            (out_o),
      .out_rsp_valid_i  (out_rsp_valid_i),
      .out_rsp_ready_o  (out_rsp_ready_o),
      .out_rsp_i        (out_rsp_i),
      .k_o              (k),
      .m_o              (m),
      .f1_o             (f1),
      .f2_o             (f2),
      .ext_scale_o      (ext_scale),
      .tail_o           (tail),
      .qpp_start_o      (qpp_start),
      .qpp_interleaved_o(qpp_interleaved),
      .qpp_ready_i      (qpp_ready),
      .pass_start_o     (pass_start),
      .pass_done_i      (pass_done),
      .half_start_o     (half_start),
      .decoder_o        (decoder),
      .first_run_o      (first_run),
      .hard_buffer_o    (hard_buffer),
      .half_done_i      (half_done),
      .half_cycles_i    (half_cycles),
      .land_we_o        (land_we),
      .land_wmacro_o    (land_wmacro),
      .land_waddr_o     (land_waddr),
      .land_wdata_o     (land_wdata),
      .land_re_o        (land_re),
      .land_raddr_o     (land_raddr),
      .land_rdata_i     (land_rdata),
      .col_we_o         (copy_we),
      .col_wrow_o       (copy_wrow),
      .col_wdata_o      (copy_wdata),
      .hard_re_o        (hard_re),
      .hard_rgroup_o    (hard_rgroup),
      .hard_rdata_i     (hard_rdata)
  );

  // INTERLEAVED SYSTEMATIC PASS
  // The pass walks the SISO fetch order (windows upward, steps downward inside a window),
  // because that is the order the interleaver steps through.
  logic               pass_run_q;
  logic [RowBits-1:0] pass_step_q;
  logic [RowBits-1:0] pass_low_q;
  logic               pass_first_q;
  logic [RowBits-1:0] pass_next_low;
  logic [RowBits-1:0] pass_next_high;
  logic               pass_last;

  assign pass_next_low = pass_low_q + RowBits'(Window);
  assign pass_next_high = (pass_next_low + RowBits'(Window - 1) < m) ?
      pass_next_low + RowBits'(Window - 1) : m - RowBits'(1);
  assign pass_last = pass_step_q == pass_low_q && pass_next_low >= m;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_run_q   <= 1'b0;
      pass_step_q  <= '0;
      pass_low_q   <= '0;
      pass_first_q <= 1'b0;
    end else if (pass_start) begin
      pass_run_q   <= 1'b1;
      pass_low_q   <= '0;
      pass_step_q  <= (m > RowBits'(Window)) ? RowBits'(Window - 1) : m - RowBits'(1);
      pass_first_q <= 1'b1;
    end else if (pass_run_q) begin
      pass_first_q <= pass_step_q == pass_low_q;
      if (pass_last) begin
        pass_run_q <= 1'b0;
      end else if (pass_step_q == pass_low_q) begin
        pass_low_q  <= pass_next_low;
        pass_step_q <= pass_next_high;
      end else begin
        pass_step_q <= pass_step_q - RowBits'(1);
      end
    end
  end

  // SISO ARRAY
  logic                                     siso_fetch_valid;
  logic       [  RowBits-1:0]               siso_fetch_step;
  logic                                     siso_fetch_first;
  logic                                     siso_in_valid;
  logic       [    Lanes-1:0][SisoBits-1:0] siso_in;
  logic                                     siso_out_valid;
  logic       [  RowBits-1:0]               siso_out_step;
  ext_lanes_t                               siso_out_le;
  logic       [    Lanes-1:0]               siso_out_hard;
  logic                                     siso_done;
  logic                                     wb_re;
  logic       [          4:0]               wb_raddr;
  logic       [QFifoBits-1:0]               wb_rdata;
  logic                                     wb_we;
  logic       [          4:0]               wb_waddr;
  logic       [QFifoBits-1:0]               wb_wdata;
  logic                                     nii_re;
  logic       [          5:0]               nii_raddr;
  logic       [  NiiBits-1:0]               nii_rdata;
  logic                                     nii_we;
  logic       [          5:0]               nii_waddr;
  logic       [  NiiBits-1:0]               nii_wdata;

  abj_turbo_siso #(
      .FetchLatency(FetchLatency)
  ) u_siso (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (half_start),
      .m_i          (m),
      .ext_scale_i  (ext_scale),
      .decoder_i    (decoder),
      .first_run_i  (first_run),
      .tail_i       (tail),
      .fetch_valid_o(siso_fetch_valid),
      .fetch_step_o (siso_fetch_step),
      .fetch_first_o(siso_fetch_first),
      .in_valid_i   (siso_in_valid),
      .in_i         (siso_in),
      .out_valid_o  (siso_out_valid),
      .out_step_o   (siso_out_step),
      .out_le_o     (siso_out_le),
      .out_hard_o   (siso_out_hard),
      .done_o       (siso_done),
      .wb_re_o      (wb_re),
      .wb_raddr_o   (wb_raddr),
      .wb_rdata_i   (wb_rdata),
      .wb_we_o      (wb_we),
      .wb_waddr_o   (wb_waddr),
      .wb_wdata_o   (wb_wdata),
      .nii_re_o     (nii_re),
      .nii_raddr_o  (nii_raddr),
      .nii_rdata_i  (nii_rdata),
      .nii_we_o     (nii_we),
      .nii_waddr_o  (nii_waddr),
      .nii_wdata_o  (nii_wdata)
  );

  // INTERLEAVER
  lane_ctrl_t               rd_ctrl;
  lane_ctrl_t               wr_ctrl;
  logic                     fetch_valid;
  logic       [RowBits-1:0] fetch_step;
  logic                     fetch_first;
  logic                     rd_valid;
  logic       [RowBits-1:0] rd_row;
  logic                     wr_valid;
  logic       [RowBits-1:0] wr_row;

  assign fetch_valid = pass_run_q || siso_fetch_valid;
  assign fetch_step  = pass_run_q ? pass_step_q : siso_fetch_step;
  assign fetch_first = pass_run_q ? pass_first_q : siso_fetch_first;

  abj_turbo_qpp u_qpp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (qpp_start),
      .k_i          (k),
      .m_i          (m),
      .f1_i         (f1),
      .f2_i         (f2),
      .interleaved_i(qpp_interleaved),
      .ready_o      (qpp_ready),
      .fetch_valid_i(fetch_valid),
      .fetch_step_i (fetch_step),
      .fetch_first_i(fetch_first),
      .rd_valid_o   (rd_valid),
      .rd_row_o     (rd_row),
      .rd_ctrl_o    (rd_ctrl),
      .wr_valid_i   (siso_out_valid),
      .wr_step_i    (siso_out_step),
      .wr_valid_o   (wr_valid),
      .wr_row_o     (wr_row),
      .wr_ctrl_o    (wr_ctrl)
  );

  // FETCH PIPELINE
  // Cycle 1 reads the channel columns at the step row and the extrinsic column at the
  // interleaver row. Cycle 2 gathers the extrinsic lanes through the read network, and cycle 3
  // presents the SISO inputs. The pass uses the same path on the Ls column.
  logic                                        f1_valid_q;
  logic                                        f1_pass_q;
  logic       [RowBits-1:0]                    f1_step_q;
  logic                                        f2_valid_q;
  logic                                        f2_pass_q;
  logic                                        f2_la_zero_q;
  logic       [RowBits-1:0]                    f2_step_q;
  lane_ctrl_t                                  f2_ctrl_q;
  logic                                        f3_valid_q;
  logic                                        f3_pass_q;
  logic       [RowBits-1:0]                    f3_step_q;
  logic       [  Lanes-1:0][     SisoBits-1:0] f3_in_q;
  logic       [  Lanes-1:0][       InBits-1:0] f3_ls_q;

  logic       [        3:0]                    col_re;
  logic       [        3:0][      RowBits-1:0] col_rrow;
  logic       [        3:0][     LaneBits-1:0] col_rdata;
  logic       [        3:0]                    col_we;
  logic       [        3:0][      RowBits-1:0] col_wrow;
  logic       [        3:0][     LaneBits-1:0] col_wdata;
  logic       [        1:0]                    ext_re;
  logic       [        1:0][      RowBits-1:0] ext_rrow;
  logic       [        1:0][Lanes*ExtBits-1:0] ext_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= fetch_valid;
      f2_valid_q <= f1_valid_q;
      f3_valid_q <= f2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    f1_pass_q    <= pass_run_q;
    f1_step_q    <= fetch_step;
    f2_pass_q    <= f1_pass_q;
    f2_step_q    <= f1_step_q;
    f2_ctrl_q    <= rd_ctrl;
    f2_la_zero_q <= !decoder && first_run;
    f3_pass_q    <= f2_pass_q;
    f3_step_q    <= f2_step_q;
  end

  // Column reads (0 Ls, 1 Lp1, 2 Lp2, 3 interleaved Ls)
  always_comb begin
    col_re   = '0;
    col_rrow = '0;
    ext_re   = '0;
    ext_rrow = '0;
    if (f1_valid_q && f1_pass_q) begin
      col_re[0]   = 1'b1;
      col_rrow[0] = rd_row;
    end else if (f1_valid_q && !decoder) begin
      col_re[0]   = 1'b1;
      col_rrow[0] = f1_step_q;
      col_re[1]   = 1'b1;
      col_rrow[1] = f1_step_q;
      ext_re[1]   = !first_run;
      ext_rrow[1] = rd_row;
    end else if (f1_valid_q) begin
      col_re[3]   = 1'b1;
      col_rrow[3] = f1_step_q;
      col_re[2]   = 1'b1;
      col_rrow[2] = f1_step_q;
      ext_re[0]   = 1'b1;
      ext_rrow[0] = rd_row;
    end
  end

  // READ NETWORK
  ext_lanes_t net_rd_in;
  ext_lanes_t net_rd_out;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      if (f2_pass_q) begin
        net_rd_in[j] = ExtBits'(col_rdata[0][j*InBits+:InBits]);
      end else if (f2_la_zero_q) begin
        net_rd_in[j] = '0;
      end else begin
        net_rd_in[j] = ext_rdata[decoder?0 : 1][j*ExtBits+:ExtBits];
      end
    end
  end

  abj_turbo_net #(
      .Width  (ExtBits),
      .Scatter(1'b0)
  ) u_rd_net (
      .ctrl_i(f2_ctrl_q),
      .data_i(net_rd_in),
      .data_o(net_rd_out)
  );

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      f3_ls_q[j] <= net_rd_out[j][InBits-1:0];
      if (!decoder) begin
        f3_in_q[j] <= {
          col_rdata[0][j*InBits+:InBits], col_rdata[1][j*InBits+:InBits], net_rd_out[j]
        };
      end else begin
        f3_in_q[j] <= {
          col_rdata[3][j*InBits+:InBits], col_rdata[2][j*InBits+:InBits], net_rd_out[j]
        };
      end
    end
  end

  assign siso_in_valid = f3_valid_q && !f3_pass_q;
  assign siso_in       = f3_in_q;

  // Column writes (copy to Ls, Lp1, Lp2, pass to interleaved Ls)
  always_comb begin
    for (int c = 0; c < 3; c++) begin
      col_we[c]    = copy_we[c];
      col_wrow[c]  = copy_wrow[c];
      col_wdata[c] = copy_wdata[c];
    end
    col_we[3]    = f3_valid_q && f3_pass_q;
    col_wrow[3]  = f3_step_q;
    col_wdata[3] = f3_ls_q;
  end

  // PASS COMPLETION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_done <= 1'b0;
    end else begin
      pass_done <= f3_valid_q && f3_pass_q && !f2_valid_q;
    end
  end

  // WRITE PIPELINE
  // Cycle 1 waits for the interleaver row. Cycle 2 scatters Le and the hard decision to their
  // memory lanes, and cycle 3 writes Le1 (decoder 1) or Le2 and the hard buffer (decoder 2).
  logic                                        w1_valid_q;
  wr_lanes_t                                   w1_data_q;
  logic                                        w2_valid_q;
  logic       [RowBits-1:0]                    w2_row_q;
  wr_lanes_t                                   w2_data_q;
  wr_lanes_t                                   net_wr_out;
  logic       [        1:0]                    ext_we;
  logic       [        1:0][      RowBits-1:0] ext_wrow;
  logic       [        1:0][Lanes*ExtBits-1:0] ext_wdata;
  logic       [        1:0]                    hard_we;
  logic       [  Lanes-1:0]                    hard_wdata;
  ext_lanes_t                                  w2_le;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= siso_out_valid;
      w2_valid_q <= wr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      w1_data_q[j] <= {siso_out_hard[j], siso_out_le[j]};
    end
    w2_row_q  <= wr_row;
    w2_data_q <= net_wr_out;
  end

  abj_turbo_net #(
      .Width  (WrBits),
      .Scatter(1'b1)
  ) u_wr_net (
      .ctrl_i(wr_ctrl),
      .data_i(w1_data_q),
      .data_o(net_wr_out)
  );

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      w2_le[j]      = w2_data_q[j][ExtBits-1:0];
      hard_wdata[j] = w2_data_q[j][ExtBits];
    end
    ext_we    = {w2_valid_q && decoder, w2_valid_q && !decoder};
    ext_wrow  = {w2_row_q, w2_row_q};
    ext_wdata = {w2_le, w2_le};
    hard_we   = {w2_valid_q && decoder && hard_buffer, w2_valid_q && decoder && !hard_buffer};
  end

  // HALF-ITERATION LENGTH
  // From the first fetch to the last extrinsic write, both included
  logic        half_run_q;
  logic        siso_done_q;
  logic [31:0] half_count_q;
  logic [31:0] half_last_q;

  assign half_done   = siso_done_q && !siso_out_valid && !w1_valid_q && !wr_valid && !w2_valid_q;
  assign half_cycles = half_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_run_q   <= 1'b0;
      siso_done_q  <= 1'b0;
      half_count_q <= '0;
      half_last_q  <= '0;
    end else begin
      if (half_start) begin
        half_run_q   <= 1'b0;
        half_count_q <= '0;
        half_last_q  <= '0;
      end else if (!half_run_q && siso_fetch_valid) begin
        half_run_q   <= 1'b1;
        half_count_q <= 32'd1;
      end else if (half_run_q) begin
        half_count_q <= half_count_q + 32'd1;
        if (w2_valid_q) half_last_q <= half_count_q + 32'd1;
      end
      if (siso_done) begin
        siso_done_q <= 1'b1;
      end else if (half_done) begin
        siso_done_q <= 1'b0;
        half_run_q  <= 1'b0;
      end
    end
  end

  // MEMORY MAP
  abj_turbo_mem u_mem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .land_we_i    (land_we),
      .land_wmacro_i(land_wmacro),
      .land_waddr_i (land_waddr),
      .land_wdata_i (land_wdata),
      .land_re_i    (land_re),
      .land_raddr_i (land_raddr),
      .land_rdata_o (land_rdata),
      .col_we_i     (col_we),
      .col_wrow_i   (col_wrow),
      .col_wdata_i  (col_wdata),
      .col_re_i     (col_re),
      .col_rrow_i   (col_rrow),
      .col_rdata_o  (col_rdata),
      .ext_we_i     (ext_we),
      .ext_wrow_i   (ext_wrow),
      .ext_wdata_i  (ext_wdata),
      .ext_re_i     (ext_re),
      .ext_rrow_i   (ext_rrow),
      .ext_rdata_o  (ext_rdata),
      .hard_we_i    (hard_we),
      .hard_wrow_i  (w2_row_q),
      .hard_wdata_i (hard_wdata),
      .hard_re_i    (hard_re),
      .hard_rgroup_i(hard_rgroup),
      .hard_rdata_o (hard_rdata),
      .nii_re_i     (nii_re),
      .nii_raddr_i  (nii_raddr),
      .nii_rdata_o  (nii_rdata),
      .nii_we_i     (nii_we),
      .nii_waddr_i  (nii_waddr),
      .nii_wdata_i  (nii_wdata),
      .wb_re_i      (wb_re),
      .wb_raddr_i   (wb_raddr),
      .wb_rdata_o   (wb_rdata),
      .wb_we_i      (wb_we),
      .wb_waddr_i   (wb_waddr),
      .wb_wdata_i   (wb_wdata),
      .pool_req_o   (turbo_pool_req_o),
      .pool_rdata_i (turbo_pool_rdata_i),
      .land_req_o   (turbo_land_req_o),
      .land_rdata_i (turbo_land_rdata_i),
      .qf_req_o     (turbo_qf_req_o),
      .qf_rdata_i   (turbo_qf_rdata_i)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  macros_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_busy || start_valid_i |-> turbo_sel_i)
  else $error("abj_turbo_core: turbo job while the LDPC engine owns the macros");

  fetch_sources_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pass_run_q && siso_fetch_valid))
  else $error("abj_turbo_core: pass and SISO fetch in one cycle");

  read_row_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f1_valid_q == rd_valid)
  else $error("abj_turbo_core: interleaver read row missing or extra");

  write_row_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w1_valid_q == wr_valid)
  else $error("abj_turbo_core: interleaver write row missing or extra");

`endif

endmodule
