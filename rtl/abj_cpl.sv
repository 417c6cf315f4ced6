// Completion ring writer and coalesced completion interrupt.
module abj_cpl
  import abj_pkg::*;
#(
    parameter  abj_cfg_t    Cfg   = AbjDefaultCfg,
    localparam int unsigned Slots = Cfg.JobSlots
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CONTROL
    input logic             fatal_i,
    input axi_addr_t        base_i,
    input logic      [ 3:0] size_i,
    input logic      [15:0] cons_i,
    input logic             cons_write_i,
    input logic             enable_i,
    input logic             restart_i,
    input logic      [15:0] irq_threshold_i,
    input logic      [31:0] irq_timer_i,
    input logic             bus_b_valid_i,    // B handshake of an entry write on m_axi
    input logic             bus_b_error_i,

    // JOBS IN THE ORDER THEIR ENTRIES ARE READY
    input  job_id_t    [     Slots-1:0] order_job_i,
    input  logic       [JobIdWidth:0]   order_end_i,
    input  cpl_entry_t [     Slots-1:0] entry_i,
    output logic                        free_valid_o,
    output job_id_t                     free_job_o,

    // COMPLETION DMA CLIENT
    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output dma_req_t    wr_req_o,
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output dma_wr_t     wr_o,
    input  logic        wr_rsp_valid_i,
    output logic        wr_rsp_ready_o,
    input  dma_wr_rsp_t wr_rsp_i,

    // STATUS
    output logic [15:0] prod_o,
    output logic        stopped_o,
    output logic        err_write_o,
    output logic        irq_cpl_o
);

  localparam int unsigned CountBits = $clog2(Slots + 1);

  typedef logic [JobIdWidth:0] order_ptr_t;

  // POINTERS INTO THE READY ORDER
  order_ptr_t               req_ptr_q;
  order_ptr_t               data_ptr_q;
  order_ptr_t               ack_ptr_q;
  logic     [         15:0] req_idx_q;
  logic     [         15:0] prod_q;
  logic     [CountBits-1:0] inflight_q;
  logic     [CountBits-1:0] data_credit_q;
  logic                     err_mode_q;
  logic                     stopped_q;

  // REQUEST
  logic                     space;
  logic                     can_issue;
  logic                     req_load;
  logic                     req_fire;
  logic     [         11:0] index_mask;
  logic     [         16:0] offset;
  logic                     req_valid_q;
  dma_req_t                 req_q;

  // The entry count is taken modulo 2^16 before the compare, so that the ring keeps its space
  // when the index wraps ahead of CPL_CONS.
  assign space = 17'(16'(req_idx_q - cons_i)) < (17'd1 << size_i);
  assign can_issue  = req_ptr_q != order_end_i && enable_i && !stopped_q && !err_mode_q && !fatal_i
                      && 32'(inflight_q) < Slots && space;
  assign req_load = can_issue && (!req_valid_q || wr_req_ready_i);
  assign req_fire = req_valid_q && wr_req_ready_i;
  assign index_mask = 12'((13'd1 << size_i) - 13'd1);
  assign offset = {req_idx_q[11:0] & index_mask, 5'd0};

  // ENTRY ADDRESS
  // Only the low bits wait for the ring offset, and their carry selects the upper base bits
  // or their increment.
  localparam int unsigned OffsetBits = $bits(offset);

  logic      [            OffsetBits:0] addr_low;
  logic      [AxiAddrBits-1:OffsetBits] addr_high_step;
  axi_addr_t                            entry_addr;

  assign addr_low = {1'b0, base_i[OffsetBits-1:0]} + {1'b0, offset};
  assign addr_high_step = base_i[AxiAddrBits-1:OffsetBits] + 1'b1;
  assign entry_addr = addr_low[OffsetBits] ? {addr_high_step, addr_low[OffsetBits-1:0]} :
                      {base_i[AxiAddrBits-1:OffsetBits], addr_low[OffsetBits-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (wr_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q.addr <= entry_addr;
      req_q.len  <= DmaLenWidth'(CplBytes);
      req_q.job  <= order_job_i[req_ptr_q[JobIdWidth-1:0]];
    end
  end

  assign wr_req_valid_o = req_valid_q;
  assign wr_req_o       = req_q;

  // DATA
  logic    data_load;
  logic    data_valid_q;
  dma_wr_t data_q;

  assign data_load = data_credit_q != '0 && (!data_valid_q || wr_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else if (data_load) begin
      data_valid_q <= 1'b1;
    end else if (wr_ready_i) begin
      data_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_load) begin
      data_q.data <= AxiDataBits'(entry_i[order_job_i[data_ptr_q[JobIdWidth-1:0]]]);
      data_q.last <= 1'b1;
    end
  end

  assign wr_valid_o = data_valid_q;
  assign wr_o       = data_q;

  // RESPONSES
  logic rsp_ok;
  logic rsp_bad;
  logic drained;

  assign wr_rsp_ready_o = 1'b1;
  assign rsp_ok         = wr_rsp_valid_i && !err_mode_q && !wr_rsp_i.resp[1] && !wr_rsp_i.killed;
  assign rsp_bad        = wr_rsp_valid_i && !err_mode_q && (wr_rsp_i.resp[1] || wr_rsp_i.killed);
  assign drained        = inflight_q == '0 && data_credit_q == '0 && !data_valid_q;

  // After a failed entry the later writes drain and every pointer returns to the failed
  // entry, so that a restart writes it and its followers again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ptr_q     <= '0;
      data_ptr_q    <= '0;
      ack_ptr_q     <= '0;
      req_idx_q     <= '0;
      prod_q        <= '0;
      inflight_q    <= '0;
      data_credit_q <= '0;
      err_mode_q    <= 1'b0;
      stopped_q     <= 1'b0;
      err_write_o   <= 1'b0;
    end else begin
      err_write_o <= rsp_bad;

      if (req_load) begin
        req_ptr_q <= req_ptr_q + 1'b1;
        req_idx_q <= req_idx_q + 16'd1;
      end
      if (data_load) begin
        data_ptr_q <= data_ptr_q + 1'b1;
      end
      inflight_q    <= inflight_q + CountBits'(req_load) - CountBits'(wr_rsp_valid_i);
      data_credit_q <= data_credit_q + CountBits'(req_fire) - CountBits'(data_load);

      if (rsp_ok) begin
        prod_q    <= prod_q + 16'd1;
        ack_ptr_q <= ack_ptr_q + 1'b1;
      end
      if (rsp_bad) begin
        err_mode_q <= 1'b1;
        stopped_q  <= 1'b1;
      end else if (restart_i) begin
        stopped_q <= 1'b0;
      end

      if (err_mode_q && drained) begin
        err_mode_q <= 1'b0;
        req_ptr_q  <= ack_ptr_q;
        data_ptr_q <= ack_ptr_q;
        req_idx_q  <= prod_q;
      end
    end
  end

  assign free_valid_o = rsp_ok;
  assign free_job_o   = order_job_i[ack_ptr_q[JobIdWidth-1:0]];
  assign prod_o       = prod_q;
  assign stopped_o    = stopped_q;

  // INTERRUPT COUNT
  // The count takes an entry two cycles after the B handshake of its write, which is when a
  // CPL_CONS write accepted in the same cycle arrives. CPL_PROD takes the entry one or two
  // cycles later, behind the response path of the DMA, so a count from CPL_PROD would dip for a
  // cycle when both handshakes meet. Responses after a failed entry are left out, as in CPL_PROD.
  logic        bus_ok_q;
  logic        bus_bad_q;
  logic        bus_err_mode_q;
  logic [15:0] irq_prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_ok_q       <= 1'b0;
      bus_bad_q      <= 1'b0;
      bus_err_mode_q <= 1'b0;
      irq_prod_q     <= '0;
    end else begin
      bus_ok_q  <= bus_b_valid_i && !bus_b_error_i;
      bus_bad_q <= bus_b_valid_i && bus_b_error_i;
      if (bus_bad_q) begin
        bus_err_mode_q <= 1'b1;
      end else if (err_mode_q && drained) begin
        bus_err_mode_q <= 1'b0;
      end
      if (bus_ok_q && !bus_err_mode_q) begin
        irq_prod_q <= irq_prod_q + 16'd1;
      end
    end
  end

  // INTERRUPT COALESCING
  logic [15:0] unacked;
  logic [31:0] timer_q;
  logic        expired_q;
  logic        irq_q;

  assign unacked = irq_prod_q - cons_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q   <= '0;
      expired_q <= 1'b0;
      irq_q     <= 1'b0;
    end else begin
      if (cons_write_i) begin
        timer_q   <= '0;
        expired_q <= 1'b0;
      end else begin
        if (unacked != '0 && !expired_q && timer_q != '1) begin
          timer_q <= timer_q + 32'd1;
        end
        if (irq_timer_i != '0 && timer_q >= irq_timer_i) begin
          expired_q <= 1'b1;
        end
      end
      irq_q <= (irq_threshold_i != '0 && unacked >= irq_threshold_i) || expired_q;
    end
  end

  assign irq_cpl_o = irq_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  req_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("abj_cpl: completion request changed before it was taken");

  data_stable_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("abj_cpl: completion data changed before it was taken");

  inflight_bound_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    32'(inflight_q) <= Slots && !(wr_rsp_valid_i && inflight_q == '0)
  )
  else $error("abj_cpl: completion write count out of range");

  data_credit_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_credit_q <= inflight_q)
  else $error("abj_cpl: more data owed than writes open");

  free_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o |-> ack_ptr_q != order_end_i)
  else $error("abj_cpl: completion of a job whose entry is not ready");

  order_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(order_ptr_t'(order_end_i - ack_ptr_q)) <= Slots
                   && 32'(order_ptr_t'(req_ptr_q - ack_ptr_q))
                      <= 32'(order_ptr_t'(order_end_i - ack_ptr_q)))
  else $error("abj_cpl: ready order pointers out of range");

  never_killed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> !wr_rsp_i.killed)
  else $error("abj_cpl: completion write of a killed job");

  prod_only_on_okay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prod_q != $past(
      prod_q
  ) |-> $past(
      rsp_ok
  ) && prod_q == $past(
      prod_q
  ) + 16'd1)
  else $error("abj_cpl: CPL_PROD moved without an OKAY response");

  irq_count_settles_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q == '0 |-> irq_prod_q == prod_q)
  else $error("abj_cpl: interrupt count %0d differs from CPL_PROD %0d with no entry write open",
              irq_prod_q, prod_q);

  irq_count_ahead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(16'(irq_prod_q - prod_q)) <= Slots)
  else $error("abj_cpl: interrupt count behind CPL_PROD or too far ahead");
`endif

endmodule
