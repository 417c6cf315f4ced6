// Parity columns of one LDPC code block, solved row by row from the edge list in the store.
module abj_enc_parity (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i, // drop the block

    input  logic                    start_i,
    input  abj_enc_pkg::enc_block_t block_i,  // holds until done_o
    output logic                    done_o,

    // STORE READS, DATA ONE CYCLE AFTER THE READ
    output logic                     rd_en_o,
    output abj_enc_pkg::store_addr_t rd_addr_o,
    input  abj_enc_pkg::store_row_t  rd_data_i,

    // STORE WRITES
    output logic                     wr_valid_o,
    input  logic                     wr_ready_i,
    output abj_enc_pkg::store_addr_t wr_addr_o,
    output abj_enc_pkg::store_row_t  wr_data_o
);

  import abj_enc_pkg::*;

  localparam int unsigned CoreRows = 4;
  localparam int unsigned CoreCols = 4;
  localparam int unsigned Bg1Sys = 22;
  localparam int unsigned Bg2Sys = 10;
  localparam int unsigned ScratchBase = ParityBase + CoreCols;  // row sums of core rows 0 to 2
  localparam int unsigned IndexBits = $clog2(EdgesPerRow + 1);
  localparam int unsigned FetchBits = $clog2(EdgeRows + 1);
  localparam int unsigned RowBits = 6;
  localparam int unsigned NoCol = (1 << ColBits) - 1;

  typedef logic [ShiftBits-1:0] shift_t;
  typedef logic [ColBits-1:0] col_t;
  typedef logic [CoreCols-1:0] core_mask_t;
  typedef logic [$clog2(CoreCols)-1:0] core_idx_t;

  typedef enum logic [1:0] {
    StIdle,
    StEdges,
    StSolve,
    StDrain
  } state_e;

  // Work of one rotator cycle: a store row or the last result into the sum, or the sum out
  typedef enum logic [1:0] {
    OpRead,
    OpHeld,
    OpFinal
  } op_e;

  state_e      state_q;

  // BLOCK CONSTANTS
  shift_t      z;
  col_t        sys_cols;
  store_addr_t sys_base;
  store_row_t  z_mask;  // bits below Z

  assign z        = block_i.z;
  assign sys_cols = block_i.bg2 ? col_t'(Bg2Sys) : col_t'(Bg1Sys);
  assign sys_base = block_i.sys_bank ? store_addr_t'(SysBase1) : store_addr_t'(SysBase0);

  for (genvar k = 0; k < StoreBits; k++) begin : gen_mask
    assign z_mask[k] = (k < 32'(z));
  end

  function automatic store_addr_t column_addr(input col_t col, input col_t sys,
                                              input store_addr_t base);
    store_addr_t parity_addr;
    parity_addr = store_addr_t'(ParityBase) + store_addr_t'(col - sys);
    return (col < sys) ? base + store_addr_t'(col) : parity_addr;
  endfunction

  // Right shift that undoes a rotation by s
  function automatic shift_t inverse(input shift_t s, input shift_t size);
    return (s == '0) ? '0 : size - s;
  endfunction

  // ROTATOR STAGE
  logic        d_valid_q;
  op_e         d_op_q;
  shift_t      d_right_q;
  shift_t      d_left_q;  // Z - right
  store_addr_t d_dest_q;
  col_t        d_col_q;  // column of a result, NoCol for a scratch row

  store_row_t  acc_q;  // XOR of the rotated columns of the current row
  store_row_t  wr_data_q;  // last result, kept after its write for the next core row
  store_addr_t wr_addr_q;
  col_t        wr_col_q;
  logic        wr_valid_q;
  store_row_t  rot_in;
  store_row_t  rotated;

  always_comb begin
    case (d_op_q)
      OpRead:  rot_in = rd_data_i;
      OpHeld:  rot_in = wr_data_q;
      default: rot_in = acc_q;
    endcase
    rot_in  = rot_in & z_mask;
    rotated = (rot_in >> d_right_q) | (rot_in << d_left_q);
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      acc_q <= '0;
    end else if (d_valid_q) begin
      if (d_op_q == OpFinal) begin
        acc_q     <= '0;
        wr_data_q <= rotated & z_mask;
        wr_addr_q <= d_dest_q;
        wr_col_q  <= d_col_q;
      end else begin
        acc_q <= acc_q ^ rotated;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else if (clear_i) begin
      wr_valid_q <= 1'b0;
    end else if (d_valid_q && d_op_q == OpFinal) begin
      wr_valid_q <= 1'b1;
    end else if (wr_ready_i) begin
      wr_valid_q <= 1'b0;
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_addr_o  = wr_addr_q;
  assign wr_data_o  = wr_data_q;

  // HAZARDS
  // A read waits for a pending write of its row, and a result waits until the last one has
  // left, so the rotator stage never holds.
  logic write_busy;

  assign write_busy = wr_valid_q || (d_valid_q && d_op_q == OpFinal);

  function automatic logic pending(input store_addr_t addr, input logic wr_valid,
                                   input store_addr_t wr_addr, input logic final_valid,
                                   input store_addr_t final_addr);
    return (wr_valid && wr_addr == addr) || (final_valid && final_addr == addr);
  endfunction

  // EDGE LIST
  edge_rec_t [EdgesPerRow-1:0] edges_q;
  logic      [  IndexBits-1:0] edge_index_q;  // EdgesPerRow when the row is used up
  logic      [  FetchBits-1:0] edge_fetch_q;  // next edge row
  logic                        fresh_q;  // edge row on the read data this cycle
  logic      [    RowBits-1:0] row_q;  // base-graph row of the current record
  edge_rec_t                   rec;
  logic                        need_fetch;
  logic                        core_phase;
  logic                        rec_sys;
  logic                        rec_ext;
  core_idx_t                   rec_core;

  edge_rec_t                   held_rec;

  // The index reaches EdgesPerRow only when the row is used up, and no record is read then.
  always_comb begin
    held_rec = '0;
    for (int i = 0; i < EdgesPerRow; i++) begin
      if (edge_index_q == IndexBits'(i)) held_rec = edges_q[i];
    end
  end

  assign rec        = fresh_q ? edge_rec_t'(rd_data_i[EdgeRecBits-1:0]) : held_rec;
  assign need_fetch = !fresh_q && (edge_index_q == IndexBits'(EdgesPerRow));
  assign core_phase = (row_q < RowBits'(CoreRows));
  assign rec_sys    = (rec.col < sys_cols);
  assign rec_ext    = (rec.col >= sys_cols + col_t'(CoreCols));
  assign rec_core   = core_idx_t'(rec.col - sys_cols);

  always_ff @(posedge clk_i) begin
    if (fresh_q) edges_q <= rd_data_i[EdgesPerRow*EdgeRecBits-1:0];
  end

  // CORE ROWS
  // The first pass over rows 0 to 3 leaves the sums of the systematic columns of rows 0 to 2
  // in scratch rows and of row 3 in the sum, and records the shifts of the core columns.
  shift_t core_shift_q[CoreRows][CoreCols];
  core_mask_t core_has_q[CoreRows];
  core_mask_t p0_rows;
  shift_t p0_shift;  // the shift of column 0 that the other two do not cancel

  for (genvar r = 0; r < CoreRows; r++) begin : gen_p0_rows
    assign p0_rows[r] = core_has_q[r][0];
  end

  always_comb begin
    shift_t shifts[3];
    int     found;
    shifts = '{default: '0};
    found  = 0;
    for (int r = 0; r < CoreRows; r++) begin
      if (p0_rows[r] && found < 3) begin
        shifts[found] = core_shift_q[r][0];
        found++;
      end
    end
    if (shifts[0] == shifts[1]) p0_shift = shifts[2];
    else if (shifts[0] == shifts[2]) p0_shift = shifts[1];
    else p0_shift = shifts[0];
  end

  // SOLVE
  // Pass P0 adds the three scratch rows to the sum of row 3, which gives column 0 rotated by
  // p0_shift. Each core row with one unknown column then gives that column from its scratch
  // row and the columns already solved. The column solved last is taken from the write
  // register, the others from the store.
  localparam int unsigned OpsBits = CoreRows - 1 + CoreCols;

  typedef logic [OpsBits-1:0] ops_t;  // scratch rows 0 to 2, then core columns

  logic             p0_pass_q;
  logic       [2:0] solve_row_q;  // CoreRows when every row is done
  ops_t             ops_q;
  core_mask_t       solved_q;
  core_idx_t        held_q;  // core column in the write register
  core_mask_t       row_has;
  core_mask_t       unknown;
  core_idx_t        unknown_idx;
  core_idx_t        operand;
  logic       [1:0] scratch;
  ops_t             next_ops;
  core_mask_t       next_solved;

  assign row_has = (solve_row_q < 3'(CoreRows)) ? core_has_q[solve_row_q[1:0]] : '0;
  assign unknown = row_has & ~solved_q;

  always_comb begin
    unknown_idx = '0;
    operand     = '0;
    scratch     = '0;
    for (int k = CoreCols - 1; k >= 0; k--) begin
      if (unknown[k]) unknown_idx = core_idx_t'(k);
      if (ops_q[CoreRows-1+k]) operand = core_idx_t'(k);
    end
    for (int r = CoreRows - 2; r >= 0; r--) begin
      if (ops_q[r]) scratch = 2'(r);
    end
  end

  // Operands of the row after the current one
  always_comb begin
    logic [2:0] row;
    next_solved = solved_q | ((p0_pass_q) ? core_mask_t'(1) : unknown);
    row         = p0_pass_q ? 3'd0 : solve_row_q + 3'd1;
    next_ops    = '0;
    if (row < 3'(CoreRows)) begin
      next_ops[OpsBits-1-:CoreCols] = core_has_q[row[1:0]] & next_solved;
      if (row < 3'(CoreRows - 1)) next_ops[row] = 1'b1;
    end
  end

  // ISSUE
  logic        issue;
  op_e         issue_op;
  store_addr_t issue_addr;
  col_t        issue_col;
  shift_t      issue_right;
  logic        edge_read;
  logic        advance;
  logic        solve_step;
  logic        solve_done;

  always_comb begin
    issue       = 1'b0;
    issue_op    = OpRead;
    issue_addr  = '0;
    issue_col   = col_t'(NoCol);
    issue_right = '0;
    edge_read   = 1'b0;
    advance     = 1'b0;
    solve_step  = 1'b0;
    solve_done  = 1'b0;

    case (state_q)
      StEdges: begin
        if (need_fetch) begin
          edge_read = 1'b1;
        end else if (core_phase && !rec_sys) begin
          // Core columns are unknown here. The last record of rows 0 to 2 writes the row sum.
          if (rec.row_end && row_q != RowBits'(CoreRows - 1)) begin
            issue      = !write_busy;
            issue_op   = OpFinal;
            issue_addr = store_addr_t'(ScratchBase) + store_addr_t'(row_q);
            advance    = !write_busy;
          end else begin
            advance = 1'b1;
          end
        end else if (rec_ext) begin
          issue       = !write_busy;
          issue_op    = OpFinal;
          issue_addr  = column_addr(rec.col, sys_cols, sys_base);
          issue_col   = rec.col;
          issue_right = inverse(rec.shift, z);
          advance     = !write_busy;
        end else begin
          // Compared by column, which is ready before the row address
          issue_addr = column_addr(rec.col, sys_cols, sys_base);
          issue_right = rec.shift;
          issue = !((wr_valid_q && wr_col_q == rec.col)
                    || (d_valid_q && d_op_q == OpFinal && d_col_q == rec.col));
          advance = issue;
        end
      end

      StSolve: begin
        if (p0_pass_q && ops_q != '0) begin
          issue_addr = store_addr_t'(ScratchBase) + store_addr_t'(scratch);
          issue =
              !pending(issue_addr, wr_valid_q, wr_addr_q, d_valid_q && d_op_q == OpFinal, d_dest_q);
          solve_step = issue;
        end else if (p0_pass_q) begin
          issue       = !write_busy;
          issue_op    = OpFinal;
          issue_addr  = store_addr_t'(ParityBase);
          issue_col   = sys_cols;
          issue_right = inverse(p0_shift, z);
          solve_step  = issue;
        end else if (unknown == '0) begin
          // A row with no unknown column is a check row and needs no pass.
          solve_step = 1'b1;
          solve_done = (solve_row_q >= 3'(CoreRows - 1));
        end else if (ops_q[CoreRows-2:0] != '0) begin
          issue_addr = store_addr_t'(ScratchBase) + store_addr_t'(scratch);
          issue =
              !pending(issue_addr, wr_valid_q, wr_addr_q, d_valid_q && d_op_q == OpFinal, d_dest_q);
          solve_step = issue;
        end else if (ops_q != '0) begin
          issue_right = core_shift_q[solve_row_q[1:0]][operand];
          if (operand == held_q) begin
            issue_op = OpHeld;
            issue    = 1'b1;
          end else begin
            issue_addr = store_addr_t'(ParityBase) + store_addr_t'(operand);
            issue = !pending(issue_addr, wr_valid_q, wr_addr_q, d_valid_q && d_op_q == OpFinal,
                             d_dest_q);
          end
          solve_step = issue;
        end else begin
          issue       = !write_busy;
          issue_op    = OpFinal;
          issue_addr  = store_addr_t'(ParityBase) + store_addr_t'(unknown_idx);
          issue_col   = sys_cols + col_t'(unknown_idx);
          issue_right = inverse(core_shift_q[solve_row_q[1:0]][unknown_idx], z);
          solve_step  = issue;
        end
      end

      default: ;
    endcase
  end

  assign rd_en_o = edge_read || (issue && issue_op == OpRead);
  assign rd_addr_o = edge_read ? store_addr_t'(EdgeBase) + store_addr_t'(edge_fetch_q) : issue_addr;

  // PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_op_q    <= OpRead;
      d_right_q <= '0;
      d_left_q  <= '0;
      d_dest_q  <= '0;
      d_col_q   <= '0;
    end else if (clear_i) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= issue;
      if (issue) begin
        d_op_q    <= issue_op;
        d_right_q <= issue_right;
        d_left_q  <= z - issue_right;
        d_dest_q  <= issue_addr;
        d_col_q   <= issue_col;
      end
    end
  end

  // SEQUENCE
  logic ext_ends;  // the next extension row solves a column past last_col
  logic core_ends;

  assign ext_ends  = (sys_cols + col_t'(row_q) + col_t'(1) > block_i.last_col);
  assign core_ends = (sys_cols + col_t'(CoreCols) > block_i.last_col);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      done_o       <= 1'b0;
      edge_index_q <= '0;
      edge_fetch_q <= '0;
      fresh_q      <= 1'b0;
      row_q        <= '0;
      p0_pass_q    <= 1'b0;
      solve_row_q  <= '0;
      ops_q        <= '0;
      solved_q     <= '0;
      held_q       <= '0;
      for (int r = 0; r < CoreRows; r++) core_has_q[r] <= '0;
    end else if (clear_i) begin
      state_q <= StIdle;
      done_o  <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      done_o  <= 1'b0;
      fresh_q <= edge_read;

      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q      <= StEdges;
            edge_index_q <= IndexBits'(EdgesPerRow);
            edge_fetch_q <= '0;
            row_q        <= '0;
            for (int r = 0; r < CoreRows; r++) core_has_q[r] <= '0;
          end
        end

        StEdges: begin
          if (edge_read) begin
            edge_index_q <= '0;
            edge_fetch_q <= edge_fetch_q + FetchBits'(1);
          end else if (advance) begin
            edge_index_q <= edge_index_q + IndexBits'(1);
            if (core_phase && !rec_sys) core_has_q[row_q[1:0]][rec_core] <= 1'b1;
            if (rec.row_end) begin
              row_q <= row_q + RowBits'(1);
              if (row_q == RowBits'(CoreRows - 1)) begin
                state_q     <= StSolve;
                p0_pass_q   <= 1'b1;
                solve_row_q <= '0;
                ops_q       <= ops_t'((1 << (CoreRows - 1)) - 1);
                solved_q    <= '0;
              end else if (!core_phase && ext_ends) begin
                state_q <= StDrain;
              end
            end
          end
        end

        StSolve: begin
          if (solve_step) begin
            if (issue && issue_op == OpFinal) begin
              solved_q  <= next_solved;
              held_q    <= p0_pass_q ? core_idx_t'(0) : unknown_idx;
              ops_q     <= next_ops;
              p0_pass_q <= 1'b0;
              if (!p0_pass_q) solve_row_q <= solve_row_q + 3'd1;
            end else if (issue) begin
              if (p0_pass_q || ops_q[CoreRows-2:0] != '0) ops_q[3'(scratch)] <= 1'b0;
              else ops_q[3'(CoreRows-1)+3'(operand)] <= 1'b0;
            end else begin
              solve_row_q <= solve_row_q + 3'd1;
              ops_q       <= next_ops;
            end
            if (solve_done) state_q <= core_ends ? StDrain : StEdges;
          end
        end

        StDrain: begin
          if (!d_valid_q && !wr_valid_q) begin
            state_q <= StIdle;
            done_o  <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StEdges && advance && core_phase && !rec_sys) begin
      core_shift_q[row_q[1:0]][rec_core] <= rec.shift;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample the reset in their clocked disable condition, which builds no flop.
  // verilator lint_off SYNCASYNCNET
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle)
  else $error("abj_enc_parity: start while busy");

  lifting_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != StIdle |-> z >= shift_t'(2) && 32'(z) <= StoreBits)
  else $error("abj_enc_parity: lifting size %0d", z);

  shift_below_z_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StEdges && !need_fetch |-> rec.shift < z)
  else
    $error("abj_enc_parity: shift %0d of column %0d not reduced modulo %0d", rec.shift, rec.col, z);

  core_row_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StEdges && !need_fetch && core_phase |-> !rec_ext && (!rec.row_end || !rec_sys))
  else $error("abj_enc_parity: core row %0d ends on column %0d", row_q, rec.col);

  ext_row_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StEdges && !need_fetch && !core_phase |-> rec_ext == rec.row_end)
  else
    $error(
        "abj_enc_parity: extension row %0d has column %0d at its end flag %0d",
        row_q,
        rec.col,
        rec.row_end
    );

  ext_column_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StEdges && !need_fetch && !core_phase && rec_ext |->
      rec.col == sys_cols + col_t'(row_q))
  else $error("abj_enc_parity: row %0d solves column %0d", row_q, rec.col);

  edge_rows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    edge_read |-> 32'(edge_fetch_q) < EdgeRows)
  else $error("abj_enc_parity: edge list runs past %0d store rows", EdgeRows);

  p0_structure_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StSolve && p0_pass_q |-> $countones(
      p0_rows
  ) == 3)
  else $error("abj_enc_parity: core column 0 sits in rows %b", p0_rows);

  one_unknown_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StSolve && !p0_pass_q |-> $onehot0(
      unknown
  ))
  else $error("abj_enc_parity: core row %0d has unknown columns %b", solve_row_q, unknown);

  check_row_has_scratch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StSolve && !p0_pass_q && unknown != '0 |-> solve_row_q < 3'(CoreRows - 1))
  else $error("abj_enc_parity: core row 3 has an unknown column");

  core_solved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StSolve && solve_done |-> next_solved == '1)
  else $error("abj_enc_parity: core columns %b left unsolved", ~next_solved);

  result_register_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_valid_q && d_op_q == OpFinal |-> !wr_valid_q)
  else $error("abj_enc_parity: result overwrites a pending write");

  no_read_of_pending_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en_o && wr_valid_q |-> rd_addr_o != wr_addr_q)
  else $error("abj_enc_parity: read of row %0d while its write is pending", rd_addr_o);

  block_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StIdle && !clear_i |-> $stable(
      block_i
  ))
  else $error("abj_enc_parity: block parameters changed while running");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
