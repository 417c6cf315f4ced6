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
    localparam int unsigned EdgeWordBits = $clog2(Cfg.EdgeListRows)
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
    input  logic                    land_commit_i, // last row of the code block written

    // landing copy
    input  logic       copy_start_i,
    input  logic [2:0] copy_chunks_i,
    input  logic [6:0] copy_landed_i,   // columns held by the landing buffer, from column 2
    input  logic [6:0] copy_columns_i,  // pool columns to fill
    output logic       copy_busy_o,
    output logic       copy_done_o,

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
    output logic [            31:0] list_rdata_o
);

  localparam int unsigned MacroBits = 64;
  localparam int unsigned PoolMacros = PoolBits / MacroBits;
  localparam int unsigned LandMacros = LandBits / MacroBits;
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
    end else if (copy_done_o) begin
      land_full_q <= 1'b0;
    end
  end

  // LANDING COPY
  // Columns 0 and 1 are punctured and columns past the landed ones were not written by the
  // loader, so the copy writes zero rows for both instead of reading the landing buffer.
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

  assign copy_busy_o = copy_state_q != CopyIdle;
  assign copy_zero = (copy_col_q < 7'd2) || (copy_col_q >= copy_landed_i + 7'd2);
  assign copy_read = copy_state_q == CopyRun && !copy_zero;
  assign copy_step_last = copy_col_q == copy_columns_i - 7'd1 &&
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
    end else if (copy_state_q == CopyRun) begin
      if (copy_chunk_q == copy_chunks_i - 3'd1) begin
        copy_chunk_q <= '0;
        copy_col_q   <= copy_col_q + 7'd1;
      end else begin
        copy_chunk_q <= copy_chunk_q + 3'd1;
      end
      if (copy_col_q >= 7'd2) copy_land_q <= copy_land_q + 1'b1;
      copy_pool_q <= copy_pool_q + 1'b1;
    end
    copy_wr_zero_q <= copy_zero;
    copy_wr_addr_q <= copy_pool_q;
  end

  // LANDING BUFFER
  logic [LandBits-1:0] land_rdata;
  logic [PoolBits-1:0] copy_row;

  for (genvar g = 0; g < LandMacros; g++) begin : gen_land
    abj_ram_sp #(
        .Words(Cfg.LandingRows),
        .Bits (MacroBits)
    ) u_land (
        .clk_i  (clk_i),
        .en_i   (land_we_i || copy_read),
        .we_i   (land_we_i),
        .addr_i (land_we_i ? land_addr_i : copy_land_q),
        .wdata_i(land_wdata_i[g*MacroBits+:MacroBits]),
        .rdata_o(land_rdata[g*MacroBits+:MacroBits])
    );
  end

  for (genvar i = 0; i < Lanes; i++) begin : gen_extend
    localparam int unsigned Lw = Cfg.LlrWidth;
    localparam int unsigned Pw = Cfg.PostWidth;
    assign copy_row[i*Pw+:Pw] = copy_wr_zero_q ? '0 :
        {{(Pw - Lw) {land_rdata[i*Lw+Lw-1]}}, land_rdata[i*Lw+:Lw]};
  end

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
    assign wdata = copy_bank_en[b] ? copy_row : pool_wdata_i[b];

    for (genvar g = 0; g < PoolMacros; g++) begin : gen_macro
      abj_ram_sp #(
          .Words(BankRows),
          .Bits (MacroBits)
      ) u_pool (
          .clk_i  (clk_i),
          .en_i   (en),
          .we_i   (we),
          .addr_i (row),
          .wdata_i(wdata[g*MacroBits+:MacroBits]),
          .rdata_o(pool_rdata_o[b][g*MacroBits+:MacroBits])
      );
    end
  end

  // SIGN MEMORY
  logic [SignGroupBits-1:0] sign_group_q;
  logic [SignGroups-1:0][Lanes-1:0] sign_group_rdata;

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
  bank_one_client_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (copy_bank_en & pool_en_i) == '0)
  else $error("abj_mem: copy and decoder selected one bank in the same cycle");

  land_write_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_we_i |-> !land_full_q)
  else $error("abj_mem: landing write while the buffer is full");

  land_one_client_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(land_we_i && copy_read))
  else $error("abj_mem: loader and copy met on the landing buffer");

  copy_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_start_i |-> land_full_q)
  else $error("abj_mem: copy started on an empty landing buffer");

  sign_group_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sign_re_i |-> 32'(sign_raddr_i) < Cfg.SignRows)
  else $error("abj_mem: sign read beyond the sign memory");
`endif

endmodule
