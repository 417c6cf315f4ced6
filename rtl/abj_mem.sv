// LDPC pool, landing buffer, sign memory and edge lists, which the turbo decoder shares.
module abj_mem #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    localparam int unsigned Lanes = Cfg.Lanes,
    localparam int unsigned Banks = Cfg.PoolBanks,
    localparam int unsigned BankRows = Cfg.PoolRows / Cfg.PoolBanks,
    localparam int unsigned RowBits = $clog2(BankRows),
    localparam int unsigned PoolBits = Lanes * Cfg.PostWidth,
    localparam int unsigned LandBits = Lanes * Cfg.LlrWidth,
    localparam int unsigned LandAddrBits = $clog2(Cfg.LandingRows),
    localparam int unsigned LandRowBits = LandAddrBits + 1,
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
    output logic                   land_empty_o,
    input  logic                   land_we_i,
    input  logic [LandRowBits-1:0] land_addr_i,
    input  logic [   LandBits-1:0] land_wdata_i,
    input  logic                   land_commit_i,  // last row of the code block written
    input  logic                   land_re_i,
    input  logic [LandRowBits-1:0] land_raddr_i,
    output logic [   LandBits-1:0] land_rdata_o,   // one cycle after land_re_i
    input  logic                   land_four_i,    // the loader's block has four chunks
    input  logic                   land_release_i, // the landed rows are no longer needed

    // landing copy
    input  logic       copy_start_i,
    input  logic [2:0] copy_chunks_i,
    input  logic [6:0] copy_landed_i,     // columns held by the landing buffer, from column 2
    input  logic [6:0] copy_columns_i,
    input  logic [6:0] copy_core_cols_i,
    output logic       copy_busy_o,
    output logic       copy_done_o,

    // decoder pool port, one command per bank
    input  logic                           dec_busy_i,    // the decoder may write the pool
    input  logic [Banks-1:0]               pool_en_i,
    input  logic [Banks-1:0]               pool_we_i,
    input  logic [Banks-1:0]               pool_keep_i,   // leave the degree-1 macros of the row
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

  // FOUR-CHUNK LANDING MAP
  // At four chunks a landing row holds at most 88 lanes, nine slices of 64 bits. Row r keeps its
  // slices rotated by 3 (r mod 4) macros, so the three free macros of a row move with r mod 4.
  // The eight rows from 256 up (columns 66 and 67 at BG1) use those free macros: slices 3j to
  // 3j + 2 of row 256 + o sit in row 4o + 1 + j. Every row is then one access of the macros.
  localparam int unsigned LandSlices = LandMacros;
  localparam int unsigned FourSlices = 9;
  localparam int unsigned TurnSlices = 3;

  typedef struct packed {
    logic                    over;  // a row from 256 up
    logic [1:0]              turn;  // rotation in steps of three slices
    logic [LandAddrBits-1:0] row;
  } land_map_t;

  function automatic land_map_t land_map(logic [LandRowBits-1:0] addr, logic four);
    land_map_t map;
    map.over = four && addr[LandRowBits-1];
    map.turn = (four && !addr[LandRowBits-1]) ? addr[1:0] : 2'd0;
    map.row  = addr[LandAddrBits-1:0];
    return map;
  endfunction

  // Slice held by macro g of a row with rotation turn.
  function automatic int unsigned slice_of(int unsigned g, logic [1:0] turn);
    return (g + LandSlices - TurnSlices * int'(turn)) % LandSlices;
  endfunction

  // LANDING COPY
  // Columns 0 and 1 are punctured and columns past the landed ones were not written by the
  // loader, so the copy writes zero rows for both instead of reading the landing buffer.
  // At four chunks a degree-1 row goes into the free macros of a record row, the second row of
  // record (col - core_cols) 4 + chunk, where the decoder reads it as six-bit values. The
  // decoder never writes those macros.
  typedef enum logic [1:0] {
    CopyIdle,
    CopyRun,
    CopyLast
  } copy_state_e;

  // A record row holds lanes 64 and up in its second row, 24 of them at most at four chunks.
  localparam int unsigned DegMacro = (88 - Lanes / 2) * $bits(abj_pkg::cn_rec_t) / MacroBits;
  localparam int unsigned DegBit = DegMacro * MacroBits;

  copy_state_e                    copy_state_q;
  logic        [             6:0] copy_col_q;
  logic        [             2:0] copy_chunk_q;
  logic        [ LandRowBits-1:0] copy_land_q;
  logic        [PoolAddrBits-1:0] copy_pool_q;
  logic        [PoolAddrBits-1:0] copy_deg_q;
  logic                           copy_read;
  logic                           copy_zero;
  logic                           copy_wr_valid_q;
  logic                           copy_wr_zero_q;
  logic                           copy_wr_deg_q;
  logic        [PoolAddrBits-1:0] copy_wr_addr_q;
  logic                           copy_step_last;
  logic                           copy_four;
  logic                           copy_deg;

  assign copy_busy_o = copy_state_q != CopyIdle;
  assign copy_zero = (copy_col_q < 7'd2) || (copy_col_q >= copy_landed_i + 7'd2);
  assign copy_four = copy_chunks_i == 3'd4;
  assign copy_deg = copy_four && copy_col_q >= copy_core_cols_i;
  assign copy_read = copy_state_q == CopyRun && !copy_zero;
  // At four chunks the copy runs four columns past the last one, so that the record rows of the
  // four layers without a degree-1 column also start with zeros in their degree-1 macros.
  assign copy_step_last =
      copy_col_q == (copy_four ? copy_columns_i + 7'd3 : copy_columns_i - 7'd1) &&
      copy_chunk_q == copy_chunks_i - 3'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_state_q    <= CopyIdle;
      copy_wr_valid_q <= 1'b0;
      copy_done_o     <= 1'b0;
    end else begin
      copy_done_o     <= 1'b0;
      copy_wr_valid_q <= copy_state_q == CopyRun;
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
      copy_deg_q   <= PoolAddrBits'({copy_core_cols_i, 2'b01});
    end else if (copy_state_q == CopyRun) begin
      if (copy_chunk_q == copy_chunks_i - 3'd1) begin
        copy_chunk_q <= '0;
        copy_col_q   <= copy_col_q + 7'd1;
      end else begin
        copy_chunk_q <= copy_chunk_q + 3'd1;
      end
      if (copy_col_q >= 7'd2) copy_land_q <= copy_land_q + 1'b1;
      if (copy_deg) copy_deg_q <= copy_deg_q + PoolAddrBits'(2);
      copy_pool_q <= copy_pool_q + 1'b1;
    end
    copy_wr_zero_q <= copy_zero;
    copy_wr_deg_q  <= copy_deg;
    copy_wr_addr_q <= copy_deg ? copy_deg_q : copy_pool_q;
  end

  // LANDING BUFFER
  logic                                       land_write;
  logic                                       land_read;
  logic                                       land_ldpc_en;
  logic      [LandRowBits-1:0]                access_addr;
  land_map_t                                  access_map;
  logic      [            1:0]                land_turn_q;  // rotation of the last read
  logic                                       land_four_q;
  logic      [ LandSlices-1:0][MacroBits-1:0] land_raw;
  logic      [ LandSlices-1:0][MacroBits-1:0] land_rdata;
  logic      [ LandSlices-1:0][MacroBits-1:0] land_wslices;
  logic      [   PoolBits-1:0]                copy_row;

  assign land_write = land_we_i;
  assign land_read = land_re_i;
  assign land_ldpc_en = land_write || land_read || copy_read;
  assign access_addr = land_we_i ? land_addr_i : land_re_i ? land_raddr_i : copy_land_q;
  assign access_map = land_map(access_addr, (land_we_i || land_re_i) ? land_four_i : copy_four);
  assign land_wslices = land_wdata_i;

  always_ff @(posedge clk_i) begin
    if (land_ldpc_en) begin
      land_turn_q <= access_map.turn;
      land_four_q <= (land_we_i || land_re_i) ? land_four_i : copy_four;
    end
  end

  for (genvar g = 0; g < LandMacros; g++) begin : gen_land
    logic                    en;
    logic                    we;
    logic [LandAddrBits-1:0] addr;
    logic [   MacroBits-1:0] wdata;
    logic                    slot_used;  // the macro holds a slice of the accessed row
    logic [LandAddrBits-1:0] slot_row;
    logic [   MacroBits-1:0] slot_wdata;

    always_comb begin
      slot_used  = 1'b1;
      slot_row   = access_map.row;
      slot_wdata = land_wslices[0];
      for (int t = 0; t < 4; t++) begin
        if (access_map.turn == 2'(t)) begin
          slot_used  = !land_four_i || slice_of(g, 2'(t)) < FourSlices;
          slot_wdata = land_wslices[slice_of(g, 2'(t))];
        end
      end
      if (access_map.over) begin
        slot_used = g < FourSlices;
        slot_row  = LandAddrBits'({access_map.row[2:0], 2'(g / TurnSlices + 1)});
      end
    end

    always_comb begin
      if (turbo_sel_i) begin
        en    = turbo_land_req_i[g].en;
        we    = turbo_land_req_i[g].we;
        addr  = LandAddrBits'(turbo_land_req_i[g].addr);
        wdata = turbo_land_req_i[g].wdata;
      end else begin
        en    = land_read || copy_read || (land_write && slot_used);
        we    = land_write;
        addr  = slot_row;
        wdata = slot_wdata;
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
        .rdata_o(land_raw[g])
    );

    assign turbo_land_rdata_o[g] = land_raw[g];
  end

  // Slices past the ninth are not part of a four-chunk row and read as 0.
  always_comb begin
    land_rdata = land_raw;
    for (int t = 0; t < 4; t++) begin
      if (land_turn_q == 2'(t)) begin
        for (int s = 0; s < LandSlices; s++) begin
          land_rdata[s] = land_raw[(s+TurnSlices*t)%LandSlices];
        end
      end
    end
    if (land_four_q) begin
      for (int s = FourSlices; s < LandSlices; s++) land_rdata[s] = '0;
    end
  end

  // POOL ROWS OF THE COPY
  // A core row is sign-extended on its way into the pool. A degree-1 row at four chunks keeps
  // its six-bit values and lands in the macros of the record row from DegMacro up.
  logic [LandBits-1:0] land_flat;

  assign land_flat = land_rdata;

  for (genvar i = 0; i < Lanes; i++) begin : gen_extend
    localparam int unsigned LlrBits = Cfg.LlrWidth;
    localparam int unsigned PostBits = Cfg.PostWidth;
    logic [PostBits-1:0] extended;

    assign extended = PostBits'($signed(land_flat[i*LlrBits+:LlrBits]));
    if (i * PostBits < DegBit) begin : gen_low
      assign copy_row[i*PostBits+:PostBits] = (copy_wr_zero_q || copy_wr_deg_q) ? '0 : extended;
    end else begin : gen_high
      assign copy_row[i*PostBits+:PostBits] = copy_wr_zero_q ? '0 :
          copy_wr_deg_q ? land_flat[i*PostBits-DegBit+:PostBits] : extended;
    end
  end

  assign land_rdata_o = land_rdata;

  // POOL CLIENT MUX
  logic [Banks-1:0] copy_bank_en;

  for (genvar b = 0; b < Banks; b++) begin : gen_pool
    logic                en;
    logic                we;
    logic [ RowBits-1:0] row;
    logic [PoolBits-1:0] wdata;

    assign copy_bank_en[b] = copy_wr_valid_q && (copy_wr_addr_q[BankBits-1:0] == BankBits'(b));
    assign en = copy_bank_en[b] || pool_en_i[b];
    assign we = copy_bank_en[b] || pool_we_i[b];
    assign row = copy_bank_en[b] ? RowBits'(copy_wr_addr_q >> BankBits) : pool_row_i[b];
    // The write data follows the decoder state, a register, instead of the client enables,
    // so that the late drain enables do not select 1,024 data bits.
    assign wdata = dec_busy_i ? pool_wdata_i[b] : copy_row;

    for (genvar g = 0; g < BankMacros; g++) begin : gen_macro
      localparam int unsigned M = b * BankMacros + g;

      logic                 macro_en;
      logic                 macro_we;
      logic [  RowBits-1:0] macro_row;
      logic [MacroBits-1:0] macro_wdata;
      logic                 keep;

      if (g >= DegMacro) begin : gen_keep
        assign keep = pool_keep_i[b];
      end else begin : gen_no_keep
        assign keep = 1'b0;
      end

      always_comb begin
        if (turbo_sel_i) begin
          macro_en    = turbo_pool_req_i[M].en;
          macro_we    = turbo_pool_req_i[M].we;
          macro_row   = RowBits'(turbo_pool_req_i[M].addr);
          macro_wdata = turbo_pool_req_i[M].wdata;
        end else begin
          macro_en    = en && !(we && keep);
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

  // turbo ownership
  turbo_ldpc_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   turbo_sel_i |-> !land_ldpc_en && copy_bank_en == '0 && pool_en_i == '0)
  else $error("abj_mem: LDPC access to a shared macro while the turbo decoder owns them");

  // one access per single-port macro
  for (genvar b = 0; b < Banks; b++) begin : gen_pool_checks
    for (genvar g = 0; g < BankMacros; g++) begin : gen_macro_checks
      localparam int unsigned M = b * BankMacros + g;

      pool_one_access_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
          {copy_bank_en[b], pool_en_i[b], turbo_sel_i && turbo_pool_req_i[M].en}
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
        {land_write, land_read, copy_read, turbo_sel_i && turbo_land_req_i[g].en}
    ))
    else $error("abj_mem: two accesses to landing macro %0d in one cycle", g);
  end

  land_row_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   land_ldpc_en |-> !access_addr[LandRowBits-1] ||
                   (access_map.over && access_addr[LandAddrBits-1:3] == '0))
  else $error("abj_mem: landing row %0d beyond the buffer", access_addr);

  decoder_write_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_we_i != '0 |-> dec_busy_i)
  else $error("abj_mem: decoder pool write outside a decode");

  side_write_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_wr_valid_q |-> !dec_busy_i)
  else $error("abj_mem: copy write to the pool during a decode");

  copy_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_start_i |-> land_full_q)
  else $error("abj_mem: copy started on an empty landing buffer");

  sign_group_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sign_re_i |-> 32'(sign_raddr_i) < Cfg.SignRows)
  else $error("abj_mem: sign read beyond the sign memory");
`endif

endmodule
