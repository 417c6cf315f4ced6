// Turbo views of the shared pool, landing and Q FIFO macros.
module abj_turbo_mem
  import abj_pkg::*;
#(
    localparam int unsigned RowBits = TurboStepBits,
    localparam int unsigned LaneBits = TurboInBits * TurboStates,  // eight channel values
    localparam int unsigned ExtRowBits = TurboExtBits * TurboStates,  // eight extrinsic values
    localparam int unsigned Columns = 4,  // Ls, Lp1, Lp2, interleaved Ls
    localparam int unsigned NiiBits = 704,
    localparam int unsigned HardGroups = 7  // address bits of a hard group
) (
    input logic clk_i,
    // Assertions are disabled on the reset, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // LANDING BUFFER
    input  logic                                land_we_i,
    input  logic [           3:0]               land_wmacro_i,
    input  logic [           7:0]               land_waddr_i,
    input  logic [  LaneBits-1:0]               land_wdata_i,
    input  logic [LandMacros-1:0]               land_re_i,
    input  logic [LandMacros-1:0][         7:0] land_raddr_i,
    output logic [LandMacros-1:0][LaneBits-1:0] land_rdata_o,

    // CHANNEL COLUMNS
    input  logic [Columns-1:0]               col_we_i,
    input  logic [Columns-1:0][ RowBits-1:0] col_wrow_i,
    input  logic [Columns-1:0][LaneBits-1:0] col_wdata_i,
    input  logic [Columns-1:0]               col_re_i,
    input  logic [Columns-1:0][ RowBits-1:0] col_rrow_i,
    output logic [Columns-1:0][LaneBits-1:0] col_rdata_o,

    // EXTRINSIC COLUMNS (0: Le1, 1: Le2)
    input  logic [1:0]                 ext_we_i,
    input  logic [1:0][   RowBits-1:0] ext_wrow_i,
    input  logic [1:0][ExtRowBits-1:0] ext_wdata_i,
    input  logic [1:0]                 ext_re_i,
    input  logic [1:0][   RowBits-1:0] ext_rrow_i,
    output logic [1:0][ExtRowBits-1:0] ext_rdata_o,

    // HARD DECISIONS, TWO BUFFERS OF EIGHT ROWS PER GROUP
    input  logic [            1:0]                  hard_we_i,
    input  logic [    RowBits-1:0]                  hard_wrow_i,
    input  logic [TurboStates-1:0]                  hard_wdata_i,
    input  logic [            1:0]                  hard_re_i,
    input  logic [ HardGroups-1:0]                  hard_rgroup_i,
    output logic [TurboStates-1:0][TurboStates-1:0] hard_rdata_o,   // [row in group][lane]

    // NEXT-ITERATION METRICS
    input  logic               nii_re_i,
    input  logic [        5:0] nii_raddr_i,
    output logic [NiiBits-1:0] nii_rdata_o,
    input  logic               nii_we_i,
    input  logic [        5:0] nii_waddr_i,
    input  logic [NiiBits-1:0] nii_wdata_i,

    // WINDOW BUFFER
    input  logic                 wb_re_i,
    input  logic [          4:0] wb_raddr_i,
    output logic [QFifoBits-1:0] wb_rdata_o,
    input  logic                 wb_we_i,
    input  logic [          4:0] wb_waddr_i,
    input  logic [QFifoBits-1:0] wb_wdata_i,

    // SHARED MACROS
    output macro_req_t [PoolMacros-1:0]                pool_req_o,
    input  logic       [PoolMacros-1:0][MacroBits-1:0] pool_rdata_i,
    output macro_req_t [LandMacros-1:0]                land_req_o,
    input  logic       [LandMacros-1:0][MacroBits-1:0] land_rdata_i,
    output qfifo_req_t                                 qf_req_o,
    input  logic       [ QFifoBits-1:0]                qf_rdata_i
);

  // POOL MAP
  // Row r of a column sits in macro r / 128 of the column, word r mod 128. A hard buffer keeps
  // row r in macro r mod 8, word r / 8, so that one access reads eight consecutive rows.
  localparam int unsigned ColMacros = 6;
  localparam int unsigned ColBase = 0;
  localparam int unsigned ExtBase = ColBase + Columns * ColMacros;
  localparam int unsigned HardBase = ExtBase + 2 * ColMacros;
  localparam int unsigned NiiBase = HardBase + 2 * TurboStates;
  localparam int unsigned NiiMacros = NiiBits / MacroBits;
  localparam int unsigned UsedMacros = NiiBase + NiiMacros;
  localparam int unsigned MacroRow = 7;

  if (UsedMacros > PoolMacros) begin : gen_map_check
    $error("abj_turbo_mem: the turbo map needs %0d pool macros", UsedMacros);
  end

  macro_req_t [PoolMacros-1:0] pool_req;

  always_comb begin
    pool_req = '0;

    // Channel columns
    for (int c = 0; c < Columns; c++) begin
      for (int m = 0; m < ColMacros; m++) begin
        if (col_we_i[c] && 32'(col_wrow_i[c][RowBits-1:MacroRow]) == m) begin
          pool_req[ColBase+c*ColMacros+m].en    = 1'b1;
          pool_req[ColBase+c*ColMacros+m].we    = 1'b1;
          pool_req[ColBase+c*ColMacros+m].addr  = 8'(col_wrow_i[c][MacroRow-1:0]);
          pool_req[ColBase+c*ColMacros+m].wdata = MacroBits'(col_wdata_i[c]);
        end else if (col_re_i[c] && 32'(col_rrow_i[c][RowBits-1:MacroRow]) == m) begin
          pool_req[ColBase+c*ColMacros+m].en   = 1'b1;
          pool_req[ColBase+c*ColMacros+m].addr = 8'(col_rrow_i[c][MacroRow-1:0]);
        end
      end
    end

    // Extrinsic columns
    for (int e = 0; e < 2; e++) begin
      for (int m = 0; m < ColMacros; m++) begin
        if (ext_we_i[e] && 32'(ext_wrow_i[e][RowBits-1:MacroRow]) == m) begin
          pool_req[ExtBase+e*ColMacros+m].en    = 1'b1;
          pool_req[ExtBase+e*ColMacros+m].we    = 1'b1;
          pool_req[ExtBase+e*ColMacros+m].addr  = 8'(ext_wrow_i[e][MacroRow-1:0]);
          pool_req[ExtBase+e*ColMacros+m].wdata = ext_wdata_i[e];
        end else if (ext_re_i[e] && 32'(ext_rrow_i[e][RowBits-1:MacroRow]) == m) begin
          pool_req[ExtBase+e*ColMacros+m].en   = 1'b1;
          pool_req[ExtBase+e*ColMacros+m].addr = 8'(ext_rrow_i[e][MacroRow-1:0]);
        end
      end
    end

    // Hard decisions
    for (int b = 0; b < 2; b++) begin
      for (int m = 0; m < TurboStates; m++) begin
        if (hard_we_i[b] && 32'(hard_wrow_i[2:0]) == m) begin
          pool_req[HardBase+b*TurboStates+m].en    = 1'b1;
          pool_req[HardBase+b*TurboStates+m].we    = 1'b1;
          pool_req[HardBase+b*TurboStates+m].addr  = 8'(hard_wrow_i[RowBits-1:3]);
          pool_req[HardBase+b*TurboStates+m].wdata = MacroBits'(hard_wdata_i);
        end else if (hard_re_i[b]) begin
          pool_req[HardBase+b*TurboStates+m].en   = 1'b1;
          pool_req[HardBase+b*TurboStates+m].addr = 8'(hard_rgroup_i);
        end
      end
    end

    // Next-iteration metrics, never read and written in one cycle
    for (int m = 0; m < NiiMacros; m++) begin
      pool_req[NiiBase+m].en    = nii_re_i || nii_we_i;
      pool_req[NiiBase+m].we    = nii_we_i;
      pool_req[NiiBase+m].addr  = 8'(nii_we_i ? nii_waddr_i : nii_raddr_i);
      pool_req[NiiBase+m].wdata = nii_wdata_i[m*MacroBits+:MacroBits];
    end
  end

  assign pool_req_o = pool_req;

  // POOL READ DATA
  logic [Columns-1:0][RowBits-MacroRow-1:0] col_sel_q;
  logic [        1:0][RowBits-MacroRow-1:0] ext_sel_q;
  logic                                     hard_sel_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Columns; c++) begin
      if (col_re_i[c]) col_sel_q[c] <= col_rrow_i[c][RowBits-1:MacroRow];
    end
    for (int e = 0; e < 2; e++) begin
      if (ext_re_i[e]) ext_sel_q[e] <= ext_rrow_i[e][RowBits-1:MacroRow];
    end
    if (|hard_re_i) hard_sel_q <= hard_re_i[1];
  end

  for (genvar c = 0; c < Columns; c++) begin : gen_col_rdata
    assign col_rdata_o[c] = LaneBits'(pool_rdata_i[ColBase+c*ColMacros+32'(col_sel_q[c])]);
  end

  for (genvar e = 0; e < 2; e++) begin : gen_ext_rdata
    assign ext_rdata_o[e] = pool_rdata_i[ExtBase+e*ColMacros+32'(ext_sel_q[e])];
  end

  for (genvar m = 0; m < TurboStates; m++) begin : gen_hard_rdata
    assign hard_rdata_o[m] = TurboStates'(pool_rdata_i[HardBase+32'(hard_sel_q)*TurboStates+m]);
  end

  for (genvar m = 0; m < NiiMacros; m++) begin : gen_nii_rdata
    assign nii_rdata_o[m*MacroBits+:MacroBits] = pool_rdata_i[NiiBase+m];
  end

  // LANDING BUFFER
  for (genvar g = 0; g < LandMacros; g++) begin : gen_land
    always_comb begin
      land_req_o[g] = '0;
      if (land_we_i && 32'(land_wmacro_i) == g) begin
        land_req_o[g].en    = 1'b1;
        land_req_o[g].we    = 1'b1;
        land_req_o[g].addr  = land_waddr_i;
        land_req_o[g].wdata = MacroBits'(land_wdata_i);
      end else if (land_re_i[g]) begin
        land_req_o[g].en   = 1'b1;
        land_req_o[g].addr = land_raddr_i[g];
      end
    end
    assign land_rdata_o[g] = LaneBits'(land_rdata_i[g]);
  end

  // WINDOW BUFFER
  // The register file returns X for a read of the word written in the same cycle, while the
  // window buffer must return the old word. Each write is held one cycle, and a read of the
  // held word is answered from the hold register.
  logic                 hold_valid_q;
  logic [          4:0] hold_addr_q;
  logic [QFifoBits-1:0] hold_data_q;
  logic                 bypass;
  logic                 bypass_q;
  logic [QFifoBits-1:0] bypass_data_q;

  assign bypass = wb_re_i && hold_valid_q && hold_addr_q == wb_raddr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      bypass_q     <= 1'b0;
    end else begin
      hold_valid_q <= wb_we_i;
      if (wb_re_i) bypass_q <= bypass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_we_i) begin
      hold_addr_q <= wb_waddr_i;
      hold_data_q <= wb_wdata_i;
    end
    if (bypass) bypass_data_q <= hold_data_q;
  end

  assign qf_req_o = '{
          re: wb_re_i && !bypass,
          raddr: wb_raddr_i,
          we: hold_valid_q,
          waddr: hold_addr_q,
          wdata: hold_data_q
      };

  assign wb_rdata_o = bypass_q ? bypass_data_q : qf_rdata_i;

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar c = 0; c < Columns; c++) begin : gen_col_checks
    col_one_access_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     col_we_i[c] && col_re_i[c] |->
                     col_wrow_i[c][RowBits-1:MacroRow] != col_rrow_i[c][RowBits-1:MacroRow])
    else $error("abj_turbo_mem: column %0d read and written in one macro", c);
  end

  for (genvar e = 0; e < 2; e++) begin : gen_ext_checks
    ext_one_access_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ext_we_i[e] && ext_re_i[e] |->
                     ext_wrow_i[e][RowBits-1:MacroRow] != ext_rrow_i[e][RowBits-1:MacroRow])
    else $error("abj_turbo_mem: extrinsic column %0d read and written in one macro", e);
  end

  hard_one_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hard_we_i & hard_re_i) == '0)
  else $error("abj_turbo_mem: hard buffer read and written in one cycle");

  hard_one_reader_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&hard_re_i))
  else $error("abj_turbo_mem: both hard buffers read in one cycle");

  nii_one_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(nii_re_i && nii_we_i))
  else $error("abj_turbo_mem: metric store read and written in one cycle");

  land_one_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(land_we_i && land_re_i != '0))
  else $error("abj_turbo_mem: landing buffer read and written in one cycle");

  land_macro_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   land_we_i |-> 32'(land_wmacro_i) < LandMacros)
  else $error("abj_turbo_mem: landing write to macro %0d", land_wmacro_i);

  for (genvar c = 0; c < Columns; c++) begin : gen_row_checks
    col_row_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (col_we_i[c] |-> 32'(col_wrow_i[c]) < TurboMaxK / TurboStates) and
                     (col_re_i[c] |-> 32'(col_rrow_i[c]) < TurboMaxK / TurboStates))
    else $error("abj_turbo_mem: column %0d row beyond the last segment step", c);
  end

`endif

endmodule
