// Landing-row writer of rate recovery: column snapshots, row assembly and read-modify-write.
module abj_rr_rows #(
    parameter int unsigned Slots = 8,
    parameter int unsigned Lanes = 128,
    parameter int unsigned Elements = 384,
    parameter int unsigned LlrBits = 6,
    parameter int unsigned RowAddrBits = 9,
    localparam int unsigned ElemBits = $clog2(Elements)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,  // new block or abort
    input logic [2:0] chunks_i,  // C
    input logic [7:0] lanes_i,  // L
    input logic [7:0] active_i,  // M
    // closed columns
    input logic grant_i,
    input logic [2:0] grant_slot_i,
    input logic [RowAddrBits-1:0] grant_row_i,  // row of chunk 0
    input logic [ElemBits:0] grant_fill_i,  // first filler element
    output logic free_o,  // a grant is taken now
    output logic load_o,  // slot copied this cycle
    output logic [2:0] load_slot_o,
    input logic [Slots-1:0][Elements-1:0][LlrBits-1:0] columns_i,
    // rows no column touched
    input logic default_i,
    input logic [RowAddrBits-1:0] default_row_i,
    input logic [ElemBits:0] default_fill_i,
    output logic default_start_o,
    output logic drained_o,  // no column or row left
    // landing buffer, read data one cycle after a read
    output logic lb_en_o,
    output logic lb_we_o,
    output logic [RowAddrBits-1:0] lb_addr_o,
    output logic [Lanes-1:0][LlrBits-1:0] lb_wdata_o,
    input logic [Lanes-1:0][LlrBits-1:0] lb_rdata_i
);

  localparam int unsigned RowCount = 2 ** RowAddrBits;  // full map, so no row index leaves it
  localparam logic signed [LlrBits-1:0] LlrLimit = LlrBits'(abj_pkg::LlrMax);
  localparam logic signed [LlrBits:0] SumLimit = (LlrBits + 1)'(abj_pkg::LlrMax);

  typedef logic [Elements-1:0][LlrBits-1:0] column_t;
  typedef logic [Lanes-1:0][LlrBits-1:0] row_t;

  typedef enum logic [2:0] {
    WoIdle,
    WoAssemble,
    WoRead,
    WoCombine,
    WoWrite
  } wo_state_e;

  function automatic logic [LlrBits-1:0] sat_add(input logic [LlrBits-1:0] a,
                                                 input logic [LlrBits-1:0] b);
    logic signed [LlrBits:0] sum = $signed({a[LlrBits-1], a}) + $signed({b[LlrBits-1], b});
    if (sum > SumLimit) return LlrLimit;
    if (sum < -SumLimit) return -LlrLimit;
    return sum[LlrBits-1:0];
  endfunction

  // Two snapshots let a second column close while the rows of the first are written.
  wo_state_e                   wo_state_q;
  column_t   [            1:0] snap_q;
  logic      [            1:0] full_q;
  logic                        wr_ptr_q;  // snapshot of the next grant
  logic                        rd_ptr_q;  // snapshot the engine takes next
  logic                        cur_buf_q;  // snapshot being written
  logic                        load_q;
  logic                        load_buf_q;
  logic      [            2:0] load_slot_q;
  logic      [RowAddrBits-1:0] meta_row_q                                       [2];
  logic      [     ElemBits:0] meta_fill_q                                      [2];
  row_t                        row_q;
  row_t                        row;
  logic      [RowAddrBits-1:0] row_addr_q;
  logic      [RowAddrBits-1:0] wo_base_q;
  logic      [     ElemBits:0] wo_fill_q;
  logic      [            3:0] wo_mask_q;
  logic                        wo_zero_q;
  logic      [            1:0] wo_chunk;
  logic      [   RowCount-1:0] written_q;  // rows of this block already written
  logic      [            3:0] chunk_mask;
  logic      [            3:0] default_mask;
  logic                        default_start;
  logic                        snap_start;
  logic                        engine_free;
  logic                        last_write;
  logic                        more_rows;
  logic                        next_combines;
  logic                        assemble;
  logic      [RowAddrBits-1:0] row_addr_next;

  assign more_rows = (wo_mask_q != '0);
  assign last_write = (wo_state_q == WoWrite) && !more_rows;
  assign engine_free = (wo_state_q == WoIdle) || last_write;
  assign free_o = !full_q[wr_ptr_q] || (last_write && !wo_zero_q && cur_buf_q == wr_ptr_q);
  assign drained_o   = engine_free && !load_q && (full_q == '0 || (full_q == 2'(1) << cur_buf_q &&
                       last_write && !wo_zero_q));
  assign snap_start = engine_free && full_q[rd_ptr_q] && !(last_write && cur_buf_q == rd_ptr_q);
  assign chunk_mask = 4'((5'd1 << chunks_i) - 5'd1);
  assign load_o = load_q;
  assign load_slot_o = load_slot_q;

  always_comb begin
    wo_chunk = '0;
    for (int c = 3; c >= 0; c--) begin
      if (wo_mask_q[c]) wo_chunk = 2'(c);
    end
  end

  abj_rr_row #(
      .Lanes   (Lanes),
      .Elements(Elements),
      .LlrBits (LlrBits)
  ) u_row (
      .column_i(snap_q[cur_buf_q]),
      .zero_i  (wo_zero_q),
      .filler_i(wo_fill_q),
      .chunks_i(chunks_i),
      .chunk_i (wo_chunk),
      .lanes_i (lanes_i),
      .active_i(active_i),
      .row_o   (row)
  );

  assign row_addr_next = wo_base_q + RowAddrBits'(wo_chunk);

  always_comb begin
    for (int unsigned c = 0; c < 4; c++) begin
      default_mask[c] = chunk_mask[c] && !written_q[default_row_i+RowAddrBits'(c)];
    end
  end

  assign default_start   = default_i && drained_o && (default_mask != '0);
  assign default_start_o = default_start;
  assign next_combines   = written_q[row_addr_next];
  assign assemble        = (wo_state_q == WoAssemble) || (wo_state_q == WoWrite && more_rows);

  // SNAPSHOT LOADS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q    <= '0;
      wr_ptr_q  <= 1'b0;
      rd_ptr_q  <= 1'b0;
      cur_buf_q <= 1'b0;
      load_q    <= 1'b0;
    end else if (clear_i) begin
      full_q    <= '0;
      wr_ptr_q  <= 1'b0;
      rd_ptr_q  <= 1'b0;
      cur_buf_q <= 1'b0;
      load_q    <= 1'b0;
    end else begin
      load_q <= grant_i;
      if (grant_i) wr_ptr_q <= !wr_ptr_q;
      if (last_write && !wo_zero_q) full_q[cur_buf_q] <= 1'b0;
      if (load_q) full_q[load_buf_q] <= 1'b1;
      if (snap_start) begin
        cur_buf_q <= rd_ptr_q;
        rd_ptr_q  <= !rd_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_i) begin
      load_buf_q            <= wr_ptr_q;
      load_slot_q           <= grant_slot_i;
      meta_row_q[wr_ptr_q]  <= grant_row_i;
      meta_fill_q[wr_ptr_q] <= grant_fill_i;
    end
    if (load_q) begin
      snap_q[load_buf_q] <= columns_i[load_slot_q];
    end
  end

  // ROW ENGINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wo_state_q <= WoIdle;
      written_q  <= '0;
    end else if (clear_i) begin
      wo_state_q <= WoIdle;
      written_q  <= '0;
    end else begin
      if (wo_state_q == WoWrite) written_q[row_addr_q] <= 1'b1;
      if (snap_start || default_start) begin
        wo_state_q <= WoAssemble;
      end else begin
        case (wo_state_q)
          WoAssemble: wo_state_q <= next_combines ? WoRead : WoWrite;
          WoRead:     wo_state_q <= WoCombine;
          WoCombine:  wo_state_q <= WoWrite;
          WoWrite: begin
            if (!more_rows) wo_state_q <= WoIdle;
            else wo_state_q <= next_combines ? WoRead : WoWrite;
          end
          default:    wo_state_q <= WoIdle;
        endcase
      end
    end
  end

  // WoWrite assembles the next row of the column while it writes the current one.
  always_ff @(posedge clk_i) begin
    if (snap_start) begin
      wo_base_q <= meta_row_q[rd_ptr_q];
      wo_fill_q <= meta_fill_q[rd_ptr_q];
      wo_mask_q <= chunk_mask;
      wo_zero_q <= 1'b0;
    end else if (default_start) begin
      wo_base_q <= default_row_i;
      wo_fill_q <= default_fill_i;
      wo_mask_q <= default_mask;
      wo_zero_q <= 1'b1;
    end else if (assemble) begin
      wo_mask_q[wo_chunk] <= 1'b0;
    end
    if (assemble) begin
      row_q      <= row;
      row_addr_q <= row_addr_next;
    end else if (wo_state_q == WoCombine) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        row_q[i] <= sat_add(row_q[i], lb_rdata_i[i]);
      end
    end
  end

  assign lb_en_o    = (wo_state_q == WoWrite) || (wo_state_q == WoRead);
  assign lb_we_o    = (wo_state_q == WoWrite);
  assign lb_addr_o  = row_addr_q;
  assign lb_wdata_o = row_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  grant_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> free_o)
  else $error("abj_rr_rows: column granted with no free snapshot");
  one_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lb_en_o |-> wo_state_q inside {WoRead, WoWrite})
  else $error("abj_rr_rows: landing access outside a read or write");
  combine_after_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wo_state_q == WoRead |=> wo_state_q == WoCombine)
  else $error("abj_rr_rows: read data not combined in the next cycle");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
