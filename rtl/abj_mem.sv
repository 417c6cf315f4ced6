// Shared LDPC memories: pool, landing buffer, sign memory and edge list.
module abj_mem #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    localparam int unsigned Lanes = Cfg.Lanes,
    localparam int unsigned Banks = Cfg.PoolBanks,
    localparam int unsigned BankRows = Cfg.PoolRows / Cfg.PoolBanks,
    localparam int unsigned RowBits = $clog2(BankRows),
    localparam int unsigned PoolBits = Lanes * Cfg.PostWidth,
    localparam int unsigned LandBits = Lanes * Cfg.LlrWidth,
    localparam int unsigned LandAddrBits = $clog2(Cfg.LandingRows),
    localparam int unsigned SignAddrBits = $clog2(Cfg.SignRows),
    localparam int unsigned EdgeAddrBits = $clog2(2 * Cfg.EdgeListRows),
    localparam int unsigned EdgeWordBits = $clog2(Cfg.EdgeListRows),
    localparam int unsigned MacroBits = abj_pkg::MacroBits,
    localparam int unsigned PoolMacros = Banks * PoolBits / MacroBits,
    localparam int unsigned LandMacros = LandBits / MacroBits
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // loader side of the landing buffer
    output logic                    land_empty_o,
    input  logic                    land_we_i,
    input  logic [LandAddrBits-1:0] land_addr_i,
    input  logic [    LandBits-1:0] land_wdata_i,
    input  logic                    land_commit_i,  // last row of the code block written
    input  logic                    land_re_i,
    input  logic [LandAddrBits-1:0] land_raddr_i,
    output logic [    LandBits-1:0] land_rdata_o,   // one cycle after land_re_i
    input  logic                    land_pool_i,    // the access goes to that pool row instead
    input  logic                    land_release_i, // the landed rows are no longer needed

    // landing copy
    input  logic       copy_start_i,
    input  logic [2:0] copy_chunks_i,
    input  logic [6:0] copy_landed_i,     // columns held by the landing buffer, from column 2
    input  logic [6:0] copy_columns_i,    // pool columns to fill
    input  logic [6:0] copy_core_cols_i,
    output logic       copy_busy_o,
    output logic       copy_done_o,

    // degree-1 rows read by the decoder at four chunks
    input  logic                    dec_busy_i,        // the decoder may write the pool
    input  logic                    dec_land_re_i,
    input  logic [LandAddrBits-1:0] dec_land_raddr_i,
    output logic [    LandBits-1:0] dec_land_rdata_o,

    // decoder pool port, one command per bank
    input  logic [Banks-1:0]               pool_en_i,
    input  logic [Banks-1:0]               pool_we_i,
    input  logic [Banks-1:0][ RowBits-1:0] pool_row_i,
    input  logic [Banks-1:0][PoolBits-1:0] pool_wdata_i,
    output logic [Banks-1:0][PoolBits-1:0] pool_rdata_o,

    // sign memory
    input  logic                    sign_re_i,
    input  logic [SignAddrBits-1:0] sign_raddr_i,
    output logic [       Lanes-1:0] sign_rdata_o,
    input  logic                    sign_we_i,
    input  logic [SignAddrBits-1:0] sign_waddr_i,
    input  logic [       Lanes-1:0] sign_wdata_i,

    // edge lists: the intake fills one RAM while the scheduler reads the other
    input  logic                    edge_next_i,   // RAM of the intake
    input  logic                    edge_en_i,
    input  logic                    edge_we_i,
    input  logic [EdgeWordBits-1:0] edge_addr_i,
    input  logic [            63:0] edge_wdata_i,
    output logic [            63:0] edge_rdata_o,
    input  logic                    list_en_i,
    input  logic [EdgeAddrBits-1:0] list_pos_i,    // two entries per word
    output logic [            31:0] list_rdata_o,

    // turbo decoder override of the pool and landing macros
    input  logic                                                turbo_sel_i,
    input  abj_pkg::macro_req_t [PoolMacros-1:0]                turbo_pool_req_i,
    output logic                [PoolMacros-1:0][MacroBits-1:0] turbo_pool_rdata_o,
    input  abj_pkg::macro_req_t [LandMacros-1:0]                turbo_land_req_i,
    output logic                [LandMacros-1:0][MacroBits-1:0] turbo_land_rdata_o
);

  localparam int unsigned BankMacros = PoolBits / MacroBits;
  localparam int unsigned SignWords = 128;
  localparam int unsigned SignGroups = Cfg.SignRows / SignWords;
  localparam int unsigned SignHalves = Lanes / MacroBits;
  localparam int unsigned SignGroupBits = SignAddrBits - $clog2(SignWords);
  localparam int unsigned PoolAddrBits = $clog2(Cfg.PoolRows);
  localparam int unsigned BankBits = $clog2(Banks);

  // LANDING HANDSHAKE
  logic land_full_q;

  assign land_empty_o = !land_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_full_q <= 1'b0;
    end else if (land_commit_i) begin
      land_full_q <= 1'b1;
    end else if (land_release_i) begin
      land_full_q <= 1'b0;
    end
  end

  // LANDING COPY
  // Columns 0 and 1 are punctured and columns past the landed ones were not written by the
  // loader, so the copy writes zero rows for both instead of reading the landing buffer.
  // At four chunks the loader writes the core columns straight into the pool and the degree-1
  // columns stay in the landing buffer, so the copy writes only the zero rows, core rows into
  // the pool and degree-1 rows into the landing buffer.
  typedef enum logic [1:0] {
    CopyIdle,
    CopyRun,
    CopyLast
  } copy_state_e;

  copy_state_e                    copy_state_q;
  logic        [             6:0] copy_col_q;
  logic        [             2:0] copy_chunk_q;
  logic        [LandAddrBits-1:0] copy_land_q;
  logic        [PoolAddrBits-1:0] copy_pool_q;
  logic                           copy_read;
  logic                           copy_zero;
  logic                           copy_wr_valid_q;
  logic                           copy_wr_zero_q;
  logic        [PoolAddrBits-1:0] copy_wr_addr_q;
  logic                           copy_step_last;
  logic                           copy_four;
  logic                           copy_core;
  logic                           copy_land_wr_q;
  logic        [LandAddrBits-1:0] copy_wr_land_q;

  assign copy_busy_o = copy_state_q != CopyIdle;
  assign copy_zero = (copy_col_q < 7'd2) || (copy_col_q >= copy_landed_i + 7'd2);
  assign copy_four = copy_chunks_i == 3'd4;
  assign copy_core = copy_col_q < copy_core_cols_i;
  assign copy_read = copy_state_q == CopyRun && !copy_zero && !copy_four;
  assign copy_step_last = copy_col_q == copy_columns_i - 7'd1 &&
      copy_chunk_q == copy_chunks_i - 3'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_state_q    <= CopyIdle;
      copy_wr_valid_q <= 1'b0;
      copy_land_wr_q  <= 1'b0;
      copy_done_o     <= 1'b0;
    end else begin
      copy_done_o     <= 1'b0;
      copy_wr_valid_q <= copy_state_q == CopyRun && (!copy_four || (copy_zero && copy_core));
      copy_land_wr_q  <= copy_state_q == CopyRun && copy_four && copy_zero && !copy_core;
      unique case (copy_state_q)
        CopyIdle: begin
          if (copy_start_i) copy_state_q <= CopyRun;
        end
        CopyRun: begin
          if (copy_step_last) copy_state_q <= CopyLast;
        end
        default: begin
          copy_state_q <= CopyIdle;
          copy_done_o  <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_state_q == CopyIdle) begin
      copy_col_q   <= '0;
      copy_chunk_q <= '0;
      copy_land_q  <= '0;
      copy_pool_q  <= '0;
    end else if (copy_state_q == CopyRun) begin
      if (copy_chunk_q == copy_chunks_i - 3'd1) begin
        copy_chunk_q <= '0;
        copy_col_q   <= copy_col_q + 7'd1;
      end else begin
        copy_chunk_q <= copy_chunk_q + 3'd1;
      end
      if (copy_col_q >= (copy_four ? copy_core_cols_i : 7'd2)) copy_land_q <= copy_land_q + 1'b1;
      copy_pool_q <= copy_pool_q + 1'b1;
    end
    copy_wr_zero_q <= copy_zero || copy_four;
    copy_wr_addr_q <= copy_pool_q;
    copy_wr_land_q <= copy_land_q;
  end

  // LANDING BUFFER
  logic                land_write;
  logic                land_read;
  logic                land_ldpc_en;
  logic [LandBits-1:0] land_rdata;
  logic [PoolBits-1:0] copy_row;

  assign land_write = land_we_i && !land_pool_i;
  assign land_read = land_re_i && !land_pool_i;
  assign land_ldpc_en = land_write || land_read || copy_read || copy_land_wr_q || dec_land_re_i;
  assign dec_land_rdata_o = land_rdata;

  for (genvar g = 0; g < LandMacros; g++) begin : gen_land
    logic                    en;
    logic                    we;
    logic [LandAddrBits-1:0] addr;
    logic [   MacroBits-1:0] wdata;

    always_comb begin
      if (turbo_sel_i) begin
        en    = turbo_land_req_i[g].en;
        we    = turbo_land_req_i[g].we;
        addr  = LandAddrBits'(turbo_land_req_i[g].addr);
        wdata = turbo_land_req_i[g].wdata;
      end else begin
        en = land_ldpc_en;
        we = land_write || copy_land_wr_q;
        if (land_write) addr = land_addr_i;
        else if (land_read) addr = land_raddr_i;
        else if (copy_land_wr_q) addr = copy_wr_land_q;
        else if (dec_land_re_i) addr = dec_land_raddr_i;
        else addr = copy_land_q;
        wdata = copy_land_wr_q ? '0 : land_wdata_i[g*MacroBits+:MacroBits];
      end
    end

    abj_ram_sp #(
        .Words(Cfg.LandingRows),
        .Bits (MacroBits)
    ) u_land (
        .clk_i  (clk_i),
        .en_i   (en),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(land_rdata[g*MacroBits+:MacroBits])
    );

    assign turbo_land_rdata_o[g] = land_rdata[g*MacroBits+:MacroBits];
  end

  // LOADER ROWS OF THE POOL
  // A loader row is sign-extended on its way into the pool, and a pool row read by the
  // loader returns the low bits of each lane, which hold the whole value.
  logic [LandAddrBits-1:0] load_addr;
  logic [       Banks-1:0] load_bank_en;
  logic [    PoolBits-1:0] side_row;
  logic                    load_read_q;
  logic [    BankBits-1:0] load_bank_q;
  logic [    LandBits-1:0] load_rdata;

  assign load_addr = land_we_i ? land_addr_i : land_raddr_i;

  for (genvar b = 0; b < Banks; b++) begin : gen_load_bank
    assign load_bank_en[b] = land_pool_i && (land_we_i || land_re_i) &&
        load_addr[BankBits-1:0] == BankBits'(b);
  end

  always_ff @(posedge clk_i) begin
    if (land_re_i) begin
      load_read_q <= land_pool_i;
      load_bank_q <= land_raddr_i[BankBits-1:0];
    end
  end

  for (genvar i = 0; i < Lanes; i++) begin : gen_extend
    localparam int unsigned Lw = Cfg.LlrWidth;
    localparam int unsigned Pw = Cfg.PostWidth;
    assign copy_row[i*Pw+:Pw] = copy_wr_zero_q ? '0 :
        {{(Pw - Lw) {land_rdata[i*Lw+Lw-1]}}, land_rdata[i*Lw+:Lw]};
    assign side_row[i*Pw+:Pw] = copy_wr_valid_q ? copy_row[i*Pw+:Pw] :
        {{(Pw - Lw) {land_wdata_i[i*Lw+Lw-1]}}, land_wdata_i[i*Lw+:Lw]};
    assign load_rdata[i*Lw+:Lw] = pool_rdata_o[load_bank_q][i*Pw+:Lw];
  end

  assign land_rdata_o = load_read_q ? load_rdata : land_rdata;

  // POOL CLIENT MUX
  logic [Banks-1:0] copy_bank_en;

  for (genvar b = 0; b < Banks; b++) begin : gen_pool
    logic                en;
    logic                we;
    logic [ RowBits-1:0] row;
    logic [PoolBits-1:0] wdata;

    assign copy_bank_en[b] = copy_wr_valid_q && (copy_wr_addr_q[BankBits-1:0] == BankBits'(b));
    // The write data follows the decoder state, a register, instead of the client enables,
    // so that the late loader and drain enables do not select 1,024 data bits.
    assign en = copy_bank_en[b] || load_bank_en[b] || pool_en_i[b];
    assign we = copy_bank_en[b] || (load_bank_en[b] && land_we_i) || pool_we_i[b];
    assign row = copy_bank_en[b] ? RowBits'(copy_wr_addr_q >> BankBits) :
        load_bank_en[b] ? RowBits'(load_addr >> BankBits) : pool_row_i[b];
    assign wdata = dec_busy_i ? pool_wdata_i[b] : side_row;

    for (genvar g = 0; g < BankMacros; g++) begin : gen_macro
      localparam int unsigned M = b * BankMacros + g;

      logic                 macro_en;
      logic                 macro_we;
      logic [  RowBits-1:0] macro_row;
      logic [MacroBits-1:0] macro_wdata;

      always_comb begin
        if (turbo_sel_i) begin
          macro_en    = turbo_pool_req_i[M].en;
          macro_we    = turbo_pool_req_i[M].we;
          macro_row   = RowBits'(turbo_pool_req_i[M].addr);
          macro_wdata = turbo_pool_req_i[M].wdata;
        end else begin
          macro_en    = en;
          macro_we    = we;
          macro_row   = row;
          macro_wdata = wdata[g*MacroBits+:MacroBits];
        end
      end

      abj_ram_sp #(
          .Words(BankRows),
          .Bits (MacroBits)
      ) u_pool (
          .clk_i  (clk_i),
          .en_i   (macro_en),
          .we_i   (macro_we),
          .addr_i (macro_row),
          .wdata_i(macro_wdata),
          .rdata_o(pool_rdata_o[b][g*MacroBits+:MacroBits])
      );

      assign turbo_pool_rdata_o[M] = pool_rdata_o[b][g*MacroBits+:MacroBits];
    end
  end

  // SIGN MEMORY
  logic [SignGroupBits-1:0] sign_group_q;
  logic [2**SignGroupBits-1:0][Lanes-1:0] sign_group_rdata;  // padded to the select range

  always_ff @(posedge clk_i) begin
    if (sign_re_i) sign_group_q <= sign_raddr_i[SignAddrBits-1-:SignGroupBits];
  end

  for (genvar r = 0; r < SignGroups; r++) begin : gen_sign
    logic re;
    logic we;

    assign re = sign_re_i && (sign_raddr_i[SignAddrBits-1-:SignGroupBits] == SignGroupBits'(r));
    assign we = sign_we_i && (sign_waddr_i[SignAddrBits-1-:SignGroupBits] == SignGroupBits'(r));

    for (genvar h = 0; h < SignHalves; h++) begin : gen_half
      abj_ram_1r1w #(
          .Words(SignWords),
          .Bits (MacroBits)
      ) u_sign (
          .clk_i  (clk_i),
          .re_i   (re),
          .raddr_i(sign_raddr_i[$clog2(SignWords)-1:0]),
          .rdata_o(sign_group_rdata[r][h*MacroBits+:MacroBits]),
          .we_i   (we),
          .waddr_i(sign_waddr_i[$clog2(SignWords)-1:0]),
          .wdata_i(sign_wdata_i[h*MacroBits+:MacroBits])
      );
    end
  end

  for (genvar r = SignGroups; r < 2 ** SignGroupBits; r++) begin : gen_sign_pad
    assign sign_group_rdata[r] = '0;
  end

  assign sign_rdata_o = sign_group_rdata[sign_group_q];

  // EDGE LISTS
  logic [1:0][63:0] edge_rdata;
  logic             edge_sel_q;
  logic             list_sel_q;
  logic             list_half_q;

  always_ff @(posedge clk_i) begin
    if (edge_en_i && !edge_we_i) edge_sel_q <= edge_next_i;
    if (list_en_i) begin
      list_sel_q  <= !edge_next_i;
      list_half_q <= list_pos_i[0];
    end
  end

  for (genvar m = 0; m < 2; m++) begin : gen_edge
    logic intake;

    assign intake = edge_next_i == 1'(m);

    abj_ram_sp #(
        .Words(Cfg.EdgeListRows),
        .Bits (64)
    ) u_edge (
        .clk_i  (clk_i),
        .en_i   (intake ? edge_en_i : list_en_i),
        .we_i   (intake && edge_we_i),
        .addr_i (intake ? edge_addr_i : list_pos_i[EdgeAddrBits-1:1]),
        .wdata_i(edge_wdata_i),
        .rdata_o(edge_rdata[m])
    );
  end

  assign edge_rdata_o = edge_rdata[edge_sel_q];
  assign list_rdata_o = list_half_q ? edge_rdata[list_sel_q][63:32] : edge_rdata[list_sel_q][31:0];

`ifndef SYNTHESIS
  // ASSERTIONS
  land_write_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_we_i |-> !land_full_q)
  else $error("abj_mem: landing write while the buffer is full");

  land_read_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(land_re_i && land_we_i))
  else $error("abj_mem: landing read and write in the same cycle");

  // Turbo ownership
  turbo_ldpc_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   turbo_sel_i |-> !land_ldpc_en && copy_bank_en == '0 && load_bank_en == '0 &&
                   pool_en_i == '0)
  else $error("abj_mem: LDPC access to a shared macro while the turbo decoder owns them");

  // One access per single-port macro
  for (genvar b = 0; b < Banks; b++) begin : gen_pool_checks
    for (genvar g = 0; g < BankMacros; g++) begin : gen_macro_checks
      localparam int unsigned M = b * BankMacros + g;

      pool_one_access_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
          {copy_bank_en[b], load_bank_en[b], pool_en_i[b], turbo_sel_i && turbo_pool_req_i[M].en}
      ))
      else $error("abj_mem: two accesses to pool macro %0d in one cycle", M);

      pool_turbo_addr_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       turbo_sel_i && turbo_pool_req_i[M].en |->
                       (turbo_pool_req_i[M].addr >> RowBits) == '0)
      else $error("abj_mem: turbo address %0d beyond pool macro %0d", turbo_pool_req_i[M].addr, M);
    end
  end

  for (genvar g = 0; g < LandMacros; g++) begin : gen_land_checks
    land_one_access_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {
          land_write,
          land_read,
          copy_read,
          copy_land_wr_q,
          dec_land_re_i,
          turbo_sel_i && turbo_land_req_i[g].en
        }
    ))
    else $error("abj_mem: two accesses to landing macro %0d in one cycle", g);
  end

  decoder_write_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_we_i != '0 |-> dec_busy_i)
  else $error("abj_mem: decoder pool write outside a decode");

  side_write_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   copy_wr_valid_q || (land_pool_i && land_we_i) |-> !dec_busy_i)
  else $error("abj_mem: copy or loader pool write during a decode");

  copy_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_start_i |-> land_full_q)
  else $error("abj_mem: copy started on an empty landing buffer");

  sign_group_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sign_re_i |-> 32'(sign_raddr_i) < Cfg.SignRows)
  else $error("abj_mem: sign read beyond the sign memory");
`endif

endmodule
