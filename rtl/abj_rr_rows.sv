// Landing-row writer of rate recovery: column queue, row assembly and read-modify-write.
module abj_rr_rows #(
    parameter int unsigned Slots = 8,  // queue entries, each with its own column
    parameter int unsigned Lanes = 128,
    parameter int unsigned Elements = 384,
    parameter int unsigned LlrBits = 6,
    parameter int unsigned RowAddrBits = 9,
    parameter int unsigned PosBits = 15,
    localparam int unsigned ElemBits = $clog2(Elements)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,  // new block or abort
    input logic [2:0] chunks_i,  // C
    input logic [7:0] lanes_i,  // L
    input logic [7:0] active_i,  // M
    input logic [PosBits-1:0] z_i,
    input logic [PosBits-1:0] fill_lo_i,  // first filler position
    input logic [PosBits-1:0] fill_hi_i,  // first position after the filler
    // CLOSED COLUMNS
    input logic [Slots-1:0] close_i,
    input logic [6:0] close_col_i[Slots],
    input logic [PosBits-1:0] close_base_i[Slots],  // position of element 0
    output logic [Slots-1:0] free_o,  // the slot may close a column now
    output logic [Slots-1:0] release_o,  // last read of the slot's closed column
    input logic [LlrBits-1:0] columns_i[Slots][Elements],
    // ROWS NO COLUMN TOUCHED
    input logic default_i,
    input logic [6:0] default_col_i,
    input logic [PosBits-1:0] default_base_i,
    output logic default_ready_o,  // the default column is taken or skipped now
    output logic drained_o,  // no column or row left
    // LANDING BUFFER, READ DATA ONE CYCLE AFTER A READ
    output logic lb_en_o,
    output logic lb_we_o,
    output logic [RowAddrBits-1:0] lb_addr_o,
    output logic [Lanes-1:0][LlrBits-1:0] lb_wdata_o,
    input logic [Lanes-1:0][LlrBits-1:0] lb_rdata_i
);

  localparam int unsigned RowCount = 2 ** RowAddrBits;  // full map, so no row index leaves it
  localparam logic signed [LlrBits-1:0] LlrLimit = LlrBits'(abj_pkg::LlrMax);
  localparam logic signed [LlrBits:0] SumLimit = (LlrBits + 1)'(abj_pkg::LlrMax);

  typedef logic [Lanes-1:0][LlrBits-1:0] row_t;
  typedef logic [PosBits-1:0] pos_t;

  typedef enum logic [1:0] {
    RmwRead,
    RmwAdd,
    RmwWrite
  } rmw_e;

  function automatic logic [LlrBits-1:0] sat_add(input logic [LlrBits-1:0] a,
                                                 input logic [LlrBits-1:0] b);
    logic signed [LlrBits:0] sum = $signed({a[LlrBits-1], a}) + $signed({b[LlrBits-1], b});
    if (sum > SumLimit) return LlrLimit;
    if (sum < -SumLimit) return -LlrLimit;
    return sum[LlrBits-1:0];
  endfunction

  function automatic logic [ElemBits:0] filler_start(input pos_t base, input pos_t fill_lo,
                                                     input pos_t fill_hi, input pos_t z);
    if (base >= fill_lo && base < fill_hi) return '0;
    if (base < fill_lo && fill_lo < base + z) return (ElemBits + 1)'(fill_lo - base);
    return '1;
  endfunction

  function automatic logic [RowAddrBits-1:0] row_base(input logic [6:0] col,
                                                      input logic [2:0] chunks);
    logic [RowAddrBits-1:0] index = RowAddrBits'(col - 7'd2);
    case (chunks)
      3'd2:    return index << 1;
      3'd3:    return (index << 1) + index;
      3'd4:    return index << 2;
      default: return index;
    endcase
  endfunction

  // PENDING COLUMNS
  // Columns are served oldest first. older_q[i][j] is set when the column of slot i closed
  // before that of slot j, and simultaneous closes are taken in slot order. Slots are picked by
  // one-hot vectors, so no index passes the end of an array.
  logic [Slots-1:0] pending_q;
  logic [      6:0] pending_col_q [Slots];
  pos_t             pending_base_q[Slots];
  logic [Slots-1:0] older_q       [Slots];
  logic [Slots-1:0] oldest;
  logic [      6:0] oldest_col;
  pos_t             oldest_base;

  always_comb begin
    oldest_col  = '0;
    oldest_base = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      logic blocked;
      blocked = 1'b0;
      for (int unsigned j = 0; j < Slots; j++) begin
        if (j != i && pending_q[j] && older_q[j][i]) blocked = 1'b1;
      end
      oldest[i] = pending_q[i] && !blocked;
      oldest_col |= oldest[i] ? pending_col_q[i] : '0;
      oldest_base |= oldest[i] ? pending_base_q[i] : '0;
    end
  end

  // JOB
  // A job is one column of a slot, or the unwritten rows of one column in the default pass.
  logic                   job_valid_q;
  logic                   job_zero_q;  // default rows, no column behind them
  logic [      Slots-1:0] job_pick_q;
  logic [RowAddrBits-1:0] job_row_q;
  logic [     ElemBits:0] job_fill_q;
  logic [            3:0] job_mask_q;  // chunks still to assemble
  logic [            1:0] job_chunk;
  logic                   job_last;
  logic [            3:0] chunk_mask;
  logic [            3:0] default_mask;
  logic [RowAddrBits-1:0] default_row;
  logic                   assemble;
  logic                   job_free;
  logic                   load_slot;
  logic                   load_default;
  logic                   out_accept;
  logic [   RowCount-1:0] written_q;  // rows of this block already written
  logic [RowAddrBits-1:0] row_addr;
  row_t                   row;
  logic [    LlrBits-1:0] job_column                                         [Elements];

  assign chunk_mask = 4'((5'd1 << chunks_i) - 5'd1);

  always_comb begin
    job_chunk = '0;
    for (int c = 3; c >= 0; c--) begin
      if (job_mask_q[c]) job_chunk = 2'(c);
    end
  end

  assign job_last    = (job_mask_q & ~(4'd1 << job_chunk)) == '0;
  assign assemble    = job_valid_q && out_accept;
  assign job_free    = !job_valid_q || (assemble && job_last);
  assign load_slot   = job_free && (pending_q != '0);
  assign default_row = row_base(default_col_i, chunks_i);

  always_comb begin
    for (int unsigned c = 0; c < 4; c++) begin
      default_mask[c] = chunk_mask[c] && !written_q[default_row+RowAddrBits'(c)];
    end
  end

  assign default_ready_o = default_i && job_free && (pending_q == '0);
  assign load_default    = default_ready_o && (default_mask != '0);

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      release_o[s] = assemble && job_last && !job_zero_q && job_pick_q[s];
      free_o[s] = release_o[s] || (!pending_q[s] && !(job_valid_q && !job_zero_q && job_pick_q[s]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      job_valid_q <= 1'b0;
    end else if (clear_i) begin
      pending_q   <= '0;
      job_valid_q <= 1'b0;
    end else begin
      pending_q <= (pending_q & ~(load_slot ? oldest : '0)) | close_i;
      if (load_slot || load_default) job_valid_q <= 1'b1;
      else if (job_free) job_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) begin
      if (close_i[i]) begin
        pending_col_q[i]  <= close_col_i[i];
        pending_base_q[i] <= close_base_i[i];
        for (int unsigned j = 0; j < Slots; j++) begin
          older_q[i][j] <= close_i[j] ? (i < j) : !pending_q[j];
        end
      end else begin
        for (int unsigned j = 0; j < Slots; j++) begin
          if (close_i[j]) older_q[i][j] <= pending_q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_slot) begin
      job_zero_q <= 1'b0;
      job_pick_q <= oldest;
      job_row_q  <= row_base(oldest_col, chunks_i);
      job_fill_q <= filler_start(oldest_base, fill_lo_i, fill_hi_i, z_i);
      job_mask_q <= chunk_mask;
    end else if (load_default) begin
      job_zero_q <= 1'b1;
      job_row_q  <= default_row;
      job_fill_q <= filler_start(default_base_i, fill_lo_i, fill_hi_i, z_i);
      job_mask_q <= default_mask;
    end else if (assemble) begin
      job_mask_q[job_chunk] <= 1'b0;
    end
  end

  // ROW ASSEMBLY
  always_comb begin
    for (int unsigned x = 0; x < Elements; x++) begin
      job_column[x] = '0;
      for (int unsigned s = 0; s < Slots; s++)
      job_column[x] |= job_pick_q[s] ? columns_i[s][x] : '0;
    end
  end

  abj_rr_row #(
      .Lanes   (Lanes),
      .Elements(Elements),
      .LlrBits (LlrBits)
  ) u_row (
      .column_i(job_column),
      .zero_i  (job_zero_q),
      .filler_i(job_fill_q),
      .chunks_i(chunks_i),
      .chunk_i (job_chunk),
      .lanes_i (lanes_i),
      .active_i(active_i),
      .row_o   (row)
  );

  assign row_addr = job_row_q + RowAddrBits'(job_chunk);

  // ROW PORT
  // A row already written in this block is read, added and written back, which holds the
  // assembly for two cycles.
  logic                   out_valid_q;
  logic                   out_rmw_q;
  rmw_e                   rmw_q;
  row_t                   row_q;
  logic [RowAddrBits-1:0] row_addr_q;

  assign out_accept = !out_valid_q || !out_rmw_q || (rmw_q == RmwWrite);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      written_q   <= '0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
      written_q   <= '0;
    end else begin
      if (assemble) begin
        out_valid_q <= 1'b1;
        written_q[row_addr] <= 1'b1;
      end else if (out_accept) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (assemble) begin
      row_q      <= row;
      row_addr_q <= row_addr;
      out_rmw_q  <= written_q[row_addr];
      rmw_q      <= RmwRead;
    end else if (out_valid_q && out_rmw_q) begin
      case (rmw_q)
        RmwRead: rmw_q <= RmwAdd;
        RmwAdd: begin
          rmw_q <= RmwWrite;
          for (int unsigned i = 0; i < Lanes; i++) row_q[i] <= sat_add(row_q[i], lb_rdata_i[i]);
        end
        default: ;
      endcase
    end
  end

  assign lb_en_o    = out_valid_q && (!out_rmw_q || rmw_q != RmwAdd);
  assign lb_we_o    = out_valid_q && (!out_rmw_q || rmw_q == RmwWrite);
  assign lb_addr_o  = row_addr_q;
  assign lb_wdata_o = row_q;
  assign drained_o  = !job_valid_q && !out_valid_q && (pending_q == '0);

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  close_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (close_i & ~free_o) == '0)
  else $error("abj_rr_rows: column closed on a slot whose previous column is still queued");
  one_oldest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q != '0 |-> $onehot(oldest))
  else $error("abj_rr_rows: %b oldest among pending %b", oldest, pending_q);
  rmw_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_q && out_rmw_q && rmw_q == RmwRead |=> rmw_q == RmwAdd && !assemble)
  else $error("abj_rr_rows: read data not added in the next cycle");
  default_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) default_i |-> pending_q == '0)
  else $error("abj_rr_rows: default rows while columns are queued");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
