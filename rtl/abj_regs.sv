// AXI4-Lite register file of the decoder.
module abj_regs
  import abj_pkg::*;
#(
    parameter abj_cfg_t Cfg = AbjDefaultCfg,
    parameter type axil_req_t = abj_pkg::axil_req_t,
    parameter type axil_rsp_t = abj_pkg::axil_rsp_t,
    localparam int unsigned Queues = Cfg.Queues,
    localparam int unsigned AddrBits = Cfg.AxilAddrWidth
) (
    input  logic      clk_i,
    // The reset also gates the ready outputs, which lint counts as a synchronous use. No access is
    // accepted while it is asserted, and the first is accepted right after its release.
    /* verilator lint_off SYNCASYNCNET */
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  axil_req_t s_axil_req_i,
    output axil_rsp_t s_axil_rsp_o,
    output logic      irq_o,

    // GLOBAL CONTROL
    output logic        quiesce_o,
    output logic [31:0] job_timeout_o,
    output logic [31:0] drain_timeout_o,
    output logic [15:0] irq_threshold_o,
    output logic [31:0] irq_timer_o,

    // COMPLETION RING
    output logic [AxiAddrBits-1:0] cpl_base_o,
    output logic [            3:0] cpl_size_o,        // log2 entries, 1 to 12
    output logic [           15:0] cpl_cons_o,
    output logic                   cpl_cons_write_o,
    output logic                   cpl_enable_o,
    output logic                   cpl_restart_o,

    // SUBMISSION RINGS
    output logic [Queues-1:0][AxiAddrBits-1:0] q_base_o,
    output logic [Queues-1:0][            3:0] q_size_o,       // log2 entries, 1 to 12
    output logic [Queues-1:0][           15:0] q_head_o,
    output logic [Queues-1:0]                  q_enable_o,
    output logic [Queues-1:0][            1:0] q_priority_o,
    output logic [Queues-1:0]                  q_abort_o,
    output logic [Queues-1:0]                  q_enable_set_o,

    // STATUS
    input logic [Queues-1:0][15:0] q_tail_i,
    input logic [Queues-1:0]       q_aborting_i,
    input logic [Queues-1:0]       q_fetch_stopped_i,
    input logic [      15:0]       cpl_prod_i,
    input logic                    cpl_stopped_i,
    input logic                    dma_idle_i,
    input logic                    fatal_i,
    input logic [       1:0]       table_loaded_i,       // [0] BG1, [1] BG2
    input logic                    busy_i,
    input logic                    irq_cpl_i,
    input logic                    err_cpl_write_i,
    input logic                    err_drain_timeout_i,
    input logic [Queues-1:0]       err_fetch_i,
    input logic [Queues-1:0]       err_axi_job_i,

    // PERFORMANCE
    input  logic [31:0] loader_wait_i,
    output logic        loader_wait_clear_o
);

  // REGISTER MAP
  localparam logic [AddrBits-1:0] AddrId = 'h000;
  localparam logic [AddrBits-1:0] AddrCaps = 'h004;
  localparam logic [AddrBits-1:0] AddrCtrl = 'h008;
  localparam logic [AddrBits-1:0] AddrStatus = 'h00C;
  localparam logic [AddrBits-1:0] AddrErrStatus = 'h010;
  localparam logic [AddrBits-1:0] AddrIrqStatus = 'h014;
  localparam logic [AddrBits-1:0] AddrIrqEnable = 'h018;
  localparam logic [AddrBits-1:0] AddrJobTimeout = 'h01C;
  localparam logic [AddrBits-1:0] AddrDrainTimeout = 'h020;
  localparam logic [AddrBits-1:0] AddrIrqThreshold = 'h024;
  localparam logic [AddrBits-1:0] AddrIrqTimer = 'h028;
  localparam logic [AddrBits-1:0] AddrCplBaseLo = 'h040;
  localparam logic [AddrBits-1:0] AddrCplBaseHi = 'h044;
  localparam logic [AddrBits-1:0] AddrCplSize = 'h048;
  localparam logic [AddrBits-1:0] AddrCplProd = 'h04C;
  localparam logic [AddrBits-1:0] AddrCplCons = 'h050;
  localparam logic [AddrBits-1:0] AddrCplCtrl = 'h054;
  localparam logic [AddrBits-1:0] AddrLoaderWait = 'h060;
  localparam logic [AddrBits-1:0] AddrLoaderWaitClr = 'h064;
  localparam logic [AddrBits-1:0] AddrQueueBase = 'h100;

  localparam int unsigned QueueStride = 'h20;

  typedef enum logic [2:0] {
    QRegBaseLo = 3'd0,
    QRegBaseHi = 3'd1,
    QRegSize   = 3'd2,
    QRegHead   = 3'd3,
    QRegTail   = 3'd4,
    QRegCtrl   = 3'd5,
    QRegStatus = 3'd6
  } queue_reg_e;

  localparam logic [31:0] IdValue = 32'h414A_4201;
  localparam logic [31:0] CapsValue = {16'(Cfg.Lanes), 8'(Cfg.Sisos), 8'(Cfg.Queues)};

  localparam int unsigned ErrBits = 12;

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlRestartBit = 1;
  localparam int unsigned QCtrlAbortBit = 8;

  localparam logic [3:0] SizeMin = 4'd1;
  localparam logic [3:0] SizeMax = 4'd12;

  // STATE
  logic                                    quiesce_q;
  logic [    ErrBits-1:0]                  err_q;
  logic [            1:0]                  irq_enable_q;
  logic [           31:0]                  job_timeout_q;
  logic [           31:0]                  drain_timeout_q;
  logic [           15:0]                  irq_threshold_q;
  logic [           31:0]                  irq_timer_q;
  logic [AxiAddrBits-1:5]                  cpl_base_q;
  logic [            3:0]                  cpl_size_q;
  logic [           15:0]                  cpl_cons_q;
  logic                                    cpl_enable_q;
  logic [     Queues-1:0][AxiAddrBits-1:6] q_base_q;
  logic [     Queues-1:0][            3:0] q_size_q;
  logic [     Queues-1:0][           15:0] q_head_q;
  logic [     Queues-1:0]                  q_enable_q;
  logic [     Queues-1:0][            1:0] q_priority_q;
  logic                                    irq_q;

  logic                                    b_valid_q;
  logic [            1:0]                  b_resp_q;
  logic                                    r_valid_q;
  logic [           31:0]                  r_data_q;
  logic [            1:0]                  r_resp_q;

  // HELPERS
  function automatic logic [31:0] apply_strobe(logic [31:0] old_value, logic [31:0] data,
                                               logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [3:0] effective_size(logic [3:0] raw);
    if (raw < SizeMin) begin
      return SizeMin;
    end else if (raw > SizeMax) begin
      return SizeMax;
    end
    return raw;
  endfunction

  // ADDRESS DECODE
  typedef struct packed {
    logic                hit;
    logic                queue_hit;
    logic [1:0]          ring;
    queue_reg_e          queue_reg;
    logic [AddrBits-1:0] global_addr;
  } decode_t;

  function automatic decode_t decode(logic [AddrBits-1:2] word);
    decode_t result;
    logic [AddrBits-1:0] word_addr;
    logic [AddrBits-1:0] queue_offset;
    word_addr = {word, 2'b00};
    queue_offset = word_addr - AddrQueueBase;
    result = '0;
    result.global_addr = word_addr;
    if (word_addr >= AddrQueueBase && 32'(queue_offset) < Queues * QueueStride) begin
      result.ring = queue_offset[6:5];
      result.queue_reg = queue_reg_e'(queue_offset[4:2]);
      result.queue_hit = queue_offset[4:2] <= 3'(QRegStatus);
      result.hit = result.queue_hit;
    end else begin
      unique case (word_addr)
        AddrId, AddrCaps, AddrCtrl, AddrStatus, AddrErrStatus, AddrIrqStatus, AddrIrqEnable,
        AddrJobTimeout, AddrDrainTimeout, AddrIrqThreshold, AddrIrqTimer, AddrCplBaseLo,
        AddrCplBaseHi, AddrCplSize, AddrCplProd, AddrCplCons, AddrCplCtrl, AddrLoaderWait,
        AddrLoaderWaitClr:
        result.hit = 1'b1;
        default: result.hit = 1'b0;
      endcase
    end
    return result;
  endfunction

  // READ VALUES
  logic [31:0] status_value;
  logic [31:0] err_value;
  logic [Queues-1:0][31:0] q_ctrl_value;

  assign status_value = {
    26'd0,
    busy_i,
    table_loaded_i[1],
    table_loaded_i[0],
    cpl_stopped_i,
    fatal_i,
    quiesce_q & dma_idle_i
  };
  assign err_value = {20'd0, err_q};

  for (genvar q = 0; q < Queues; q++) begin : gen_ctrl_value
    assign q_ctrl_value[q] = {26'd0, q_priority_q[q], 3'd0, q_enable_q[q]};
  end

  function automatic logic [31:0] read_value(decode_t dec);
    logic [31:0] value;
    value = '0;
    if (dec.queue_hit) begin
      unique case (dec.queue_reg)
        QRegBaseLo: value = {q_base_q[dec.ring][31:6], 6'd0};
        QRegBaseHi: value = {16'd0, q_base_q[dec.ring][AxiAddrBits-1:32]};
        QRegSize: value = {28'd0, q_size_q[dec.ring]};
        QRegHead: value = {16'd0, q_head_q[dec.ring]};
        QRegTail: value = {16'd0, q_tail_i[dec.ring]};
        QRegCtrl: value = q_ctrl_value[dec.ring];
        QRegStatus:
        value = {29'd0, q_fetch_stopped_i[dec.ring], q_aborting_i[dec.ring], q_enable_q[dec.ring]};
        default: value = '0;
      endcase
    end else if (dec.hit) begin
      unique case (dec.global_addr)
        AddrId:           value = IdValue;
        AddrCaps:         value = CapsValue;
        AddrCtrl:         value = {31'd0, quiesce_q};
        AddrStatus:       value = status_value;
        AddrErrStatus:    value = err_value;
        AddrIrqStatus:    value = {30'd0, |err_q, irq_cpl_i};
        AddrIrqEnable:    value = {30'd0, irq_enable_q};
        AddrJobTimeout:   value = job_timeout_q;
        AddrDrainTimeout: value = drain_timeout_q;
        AddrIrqThreshold: value = {16'd0, irq_threshold_q};
        AddrIrqTimer:     value = irq_timer_q;
        AddrCplBaseLo:    value = {cpl_base_q[31:5], 5'd0};
        AddrCplBaseHi:    value = {16'd0, cpl_base_q[AxiAddrBits-1:32]};
        AddrCplSize:      value = {28'd0, cpl_size_q};
        AddrCplProd:      value = {16'd0, cpl_prod_i};
        AddrCplCons:      value = {16'd0, cpl_cons_q};
        AddrCplCtrl:      value = {31'd0, cpl_enable_q};
        AddrLoaderWait:   value = loader_wait_i;
        default:          value = '0;
      endcase
    end
    return value;
  endfunction

  // AXI4-LITE HANDSHAKE
  // Accepted accesses are registered before the decode, so that the decode and the read
  // multiplexer start from flops rather than from the bus inputs.
  logic                   write_accept;
  logic                   read_accept;
  logic                   write_pending_q;
  logic                   read_pending_q;
  logic    [AddrBits-1:2] write_addr_q;
  logic    [AddrBits-1:2] read_addr_q;
  logic    [        31:0] write_data_q;
  logic    [         3:0] write_strb_q;
  logic                   write_fire;
  logic                   read_fire;
  decode_t                write_dec;
  decode_t                read_dec;
  logic    [        31:0] write_data;
  logic    [         3:0] write_strb;

  assign write_accept = rst_ni && !b_valid_q && !write_pending_q && s_axil_req_i.aw_valid
                        && s_axil_req_i.w_valid;
  assign read_accept = rst_ni && !r_valid_q && !read_pending_q && s_axil_req_i.ar_valid;
  assign write_fire = write_pending_q;
  assign read_fire = read_pending_q;
  assign write_dec = decode(write_addr_q);
  assign read_dec = decode(read_addr_q);
  assign write_data = write_data_q;
  assign write_strb = write_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pending_q <= 1'b0;
      read_pending_q  <= 1'b0;
    end else begin
      write_pending_q <= write_accept;
      read_pending_q  <= read_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_accept) begin
      write_addr_q <= s_axil_req_i.aw.addr[AddrBits-1:2];
      write_data_q <= s_axil_req_i.w.data;
      write_strb_q <= s_axil_req_i.w.strb;
    end
    if (read_accept) begin
      read_addr_q <= s_axil_req_i.ar.addr[AddrBits-1:2];
    end
  end

  always_comb begin
    s_axil_rsp_o          = '0;
    s_axil_rsp_o.aw_ready = write_accept;
    s_axil_rsp_o.w_ready  = write_accept;
    s_axil_rsp_o.b_valid  = b_valid_q;
    s_axil_rsp_o.b_resp   = b_resp_q;
    s_axil_rsp_o.ar_ready = rst_ni && !r_valid_q && !read_pending_q;
    s_axil_rsp_o.r_valid  = r_valid_q;
    s_axil_rsp_o.r.data   = r_data_q;
    s_axil_rsp_o.r.resp   = r_resp_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= AxiRespOkay;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= AxiRespOkay;
    end else begin
      if (write_fire) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_dec.hit ? AxiRespOkay : AxiRespSlvErr;
      end else if (s_axil_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
      if (read_fire) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_value(read_dec);
        r_resp_q  <= read_dec.hit ? AxiRespOkay : AxiRespSlvErr;
      end else if (s_axil_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // WRITE DECODE
  logic global_write;
  logic [Queues-1:0] queue_write;

  assign global_write = write_fire && write_dec.hit && !write_dec.queue_hit;

  for (genvar q = 0; q < Queues; q++) begin : gen_queue_write
    assign queue_write[q] = write_fire && write_dec.queue_hit && (32'(write_dec.ring) == q);
  end

  // Byte strobe merge
  logic [31:0] write_merged;

  always_comb write_merged = apply_strobe(read_value(write_dec), write_data, write_strb);

  // GLOBAL REGISTERS
  logic [       15:0] cpl_ring_entries;
  logic               cpl_cons_ok;
  logic [ErrBits-1:0] err_set;
  logic [ErrBits-1:0] err_clear;

  // The consumer check merges the strobes into CPL_CONS directly, because the path through
  // the decode and read multiplexer leaves no time for the subtract and compare.
  logic [       15:0] cpl_cons_merged;

  assign cpl_cons_merged = 16'(apply_strobe({16'd0, cpl_cons_q}, write_data, write_strb));
  assign cpl_ring_entries = 16'd1 << effective_size(cpl_size_q);
  assign cpl_cons_ok = (cpl_prod_i - cpl_cons_merged) <= cpl_ring_entries;
  assign err_set = {err_axi_job_i, err_fetch_i, 2'b00, err_drain_timeout_i, err_cpl_write_i};
  assign err_clear        = (global_write && write_dec.global_addr == AddrErrStatus)
                            ? write_data[ErrBits-1:0] & {{4{write_strb[1]}}, {4{write_strb[0]}},
                                                         2'b00, {2{write_strb[0]}}}
                            : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiesce_q           <= 1'b0;
      err_q               <= '0;
      irq_enable_q        <= '0;
      job_timeout_q       <= '0;
      drain_timeout_q     <= '0;
      irq_threshold_q     <= 16'd1;
      irq_timer_q         <= '0;
      cpl_base_q          <= '0;
      cpl_size_q          <= 4'd1;
      cpl_cons_q          <= '0;
      cpl_enable_q        <= 1'b0;
      cpl_cons_write_o    <= 1'b0;
      cpl_restart_o       <= 1'b0;
      loader_wait_clear_o <= 1'b0;
      irq_q               <= 1'b0;
    end else begin
      cpl_cons_write_o    <= 1'b0;
      cpl_restart_o       <= 1'b0;
      loader_wait_clear_o <= 1'b0;

      // A hardware set in the same cycle as a clear leaves the bit set.
      err_q               <= (err_q & ~err_clear) | err_set;

      if (global_write) begin
        unique case (write_dec.global_addr)
          AddrCtrl:          quiesce_q <= write_merged[0];
          AddrIrqEnable:     irq_enable_q <= write_merged[1:0];
          AddrJobTimeout:    job_timeout_q <= write_merged;
          AddrDrainTimeout:  drain_timeout_q <= write_merged;
          AddrIrqThreshold:  irq_threshold_q <= write_merged[15:0];
          AddrIrqTimer:      irq_timer_q <= write_merged;
          AddrCplBaseLo: begin
            if (!cpl_enable_q) begin
              cpl_base_q[31:5] <= write_merged[31:5];
            end
          end
          AddrCplBaseHi: begin
            if (!cpl_enable_q) begin
              cpl_base_q[AxiAddrBits-1:32] <= write_merged[15:0];
            end
          end
          AddrCplSize: begin
            if (!cpl_enable_q) begin
              cpl_size_q <= write_merged[3:0];
            end
          end
          AddrCplCons: begin
            if (cpl_cons_ok) begin
              cpl_cons_q       <= cpl_cons_merged;
              cpl_cons_write_o <= 1'b1;
            end
          end
          AddrCplCtrl: begin
            cpl_enable_q  <= write_merged[CtrlEnableBit];
            cpl_restart_o <= write_strb[0] && write_data[CtrlRestartBit];
          end
          AddrLoaderWaitClr: loader_wait_clear_o <= 1'b1;
          default:           ;
        endcase
      end

      irq_q <= |({|err_q, irq_cpl_i} & irq_enable_q);
    end
  end

  // RING REGISTERS
  for (genvar q = 0; q < Queues; q++) begin : gen_queue_regs
    logic abort_write;
    logic base_locked;

    assign abort_write = write_strb[1] && write_data[QCtrlAbortBit];
    assign base_locked = q_enable_q[q] || q_aborting_i[q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        q_base_q[q]       <= '0;
        q_size_q[q]       <= 4'd1;
        q_head_q[q]       <= '0;
        q_enable_q[q]     <= 1'b0;
        q_priority_q[q]   <= '0;
        q_abort_o[q]      <= 1'b0;
        q_enable_set_o[q] <= 1'b0;
      end else begin
        q_abort_o[q]      <= 1'b0;
        q_enable_set_o[q] <= 1'b0;
        if (queue_write[q]) begin
          unique case (write_dec.queue_reg)
            QRegBaseLo: begin
              if (!base_locked) begin
                q_base_q[q][31:6] <= write_merged[31:6];
              end
            end
            QRegBaseHi: begin
              if (!base_locked) begin
                q_base_q[q][AxiAddrBits-1:32] <= write_merged[15:0];
              end
            end
            QRegSize: begin
              if (!base_locked) begin
                q_size_q[q] <= write_merged[3:0];
              end
            end
            QRegHead: begin
              q_head_q[q] <= write_merged[15:0];
            end
            QRegCtrl: begin
              q_priority_q[q] <= write_merged[5:4];
              // A second abort while one is running is ignored, and so is ENABLE.
              if (!q_aborting_i[q]) begin
                if (abort_write) begin
                  q_enable_q[q] <= 1'b0;
                  q_abort_o[q]  <= 1'b1;
                end else begin
                  q_enable_q[q]     <= write_merged[CtrlEnableBit];
                  q_enable_set_o[q] <= write_strb[0] && write_data[CtrlEnableBit];
                end
              end
            end
            default: ;
          endcase
        end
      end
    end

    assign q_base_o[q]     = {q_base_q[q], 6'd0};
    assign q_size_o[q]     = effective_size(q_size_q[q]);
    assign q_head_o[q]     = q_head_q[q];
    assign q_enable_o[q]   = q_enable_q[q];
    assign q_priority_o[q] = q_priority_q[q];
  end

  // OUTPUTS
  assign irq_o           = irq_q;
  assign quiesce_o       = quiesce_q;
  assign job_timeout_o   = job_timeout_q;
  assign drain_timeout_o = drain_timeout_q;
  assign irq_threshold_o = irq_threshold_q;
  assign irq_timer_o     = irq_timer_q;
  assign cpl_base_o      = {cpl_base_q, 5'd0};
  assign cpl_size_o      = effective_size(cpl_size_q);
  assign cpl_cons_o      = cpl_cons_q;
  assign cpl_enable_o    = cpl_enable_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  no_accept_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !s_axil_rsp_o.aw_ready && !s_axil_rsp_o.ar_ready)
  else $error("abj_regs: access accepted during reset");

  b_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    s_axil_rsp_o.b_valid && !s_axil_req_i.b_ready |=> s_axil_rsp_o.b_valid && $stable(
      s_axil_rsp_o.b_resp
  ))
  else $error("abj_regs: B response changed before it was taken");

  r_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    s_axil_rsp_o.r_valid && !s_axil_req_i.r_ready |=> s_axil_rsp_o.r_valid && $stable(
      s_axil_rsp_o.r
  ))
  else $error("abj_regs: R response changed before it was taken");

  aw_w_together_a :
  assert property (@(posedge clk_i) s_axil_rsp_o.aw_ready == s_axil_rsp_o.w_ready)
  else $error("abj_regs: AWREADY and WREADY differ");

  err_set_wins_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |err_set |=> (err_q & $past(
      err_set
  )) == $past(
      err_set
  ))
  else $error("abj_regs: ERR_STATUS set lost");
`endif

endmodule
