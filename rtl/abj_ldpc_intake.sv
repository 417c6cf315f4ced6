// Edge-list intake with lifting-size setup, shift reduction, order table and layer table.
module abj_ldpc_intake #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    localparam int unsigned MaxEdges = abj_pkg::Bg1Edges,
    localparam int unsigned MaxLayers = abj_pkg::Bg1Rows,
    localparam int unsigned PosBits = $clog2(2 * Cfg.EdgeListRows),
    localparam int unsigned WordBits = $clog2(Cfg.EdgeListRows),
    localparam int unsigned LayerBits = $clog2(MaxLayers)
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // job setup
    input logic       start_i,
    input logic       bg2_i,
    input logic [8:0] z_i,
    input logic [7:0] layers_i,  // 0 means every row
    input logic       order_i,   // an order table precedes the code-table words

    // order words (index in [15:0], last one flagged), then the job's code-table words
    input  logic        tbl_valid_i,
    output logic        tbl_ready_o,
    input  logic [31:0] tbl_data_i,
    input  logic        tbl_last_i,

    // edge list RAM of the next job, two entries per word
    output logic                edge_en_o,
    output logic                edge_we_o,
    output logic [WordBits-1:0] edge_addr_o,
    output logic [        63:0] edge_wdata_o,
    input  logic [        63:0] edge_rdata_i,

    // job tables
    output logic                      busy_o,
    output logic                      done_o,
    output logic                      error_o,       // order table rejected
    output logic [          2:0]      chunks_o,
    output logic [          6:0]      lanes_o,       // L, 0 stands for 128
    output logic [          2:0]      gap_o,         // (128 - M) / 8
    output logic                      bg2_o,
    output logic [  LayerBits:0]      num_layers_o,
    output logic [MaxLayers-1:0][4:0] layer_deg_o
);

  localparam int unsigned ModStages = 9;
  localparam int unsigned DivStages = 7;
  localparam int unsigned Stages = ModStages + DivStages;
  localparam int unsigned WideBits = 17;

  typedef struct packed {
    logic [5:0] row;
    logic [6:0] col;
    logic [6:0] sq;
    logic [1:0] sr;
    logic [8:0] base;  // pool address of chunk 0 of the column, col C
  } edge_entry_t;

  typedef enum logic [2:0] {
    StIdle,
    StDivide,
    StActive,
    StOrder,
    StEdges,
    StDrain,
    StLayers,
    StDone
  } state_e;

  state_e       state_q;
  logic         bg2_q;
  logic   [8:0] z_q;
  logic   [5:0] rows_q;  // decoded rows
  logic         order_q;
  logic         error_q;
  logic   [8:0] count_q;
  logic   [8:0] total_edges;
  logic   [5:0] all_rows;  // rows of the base graph of the job being set up

  assign total_edges = bg2_q ? 9'(abj_pkg::Bg2Edges) : 9'(abj_pkg::Bg1Edges);
  assign all_rows = bg2_i ? 6'(abj_pkg::Bg2Rows) : 6'(abj_pkg::Bg1Rows);
  assign busy_o = state_q != StIdle && state_q != StDone;
  assign error_o = error_q;
  assign bg2_o = bg2_q;

  // CHUNKS, LANES AND ACTIVE LANES
  logic [2:0] chunks_q;
  // Bit 8 takes the first quotient bit of the division by three, which is never set.
  // verilator lint_off UNUSEDSIGNAL
  logic [8:0] lanes_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [8:0] rem_q;
  logic [3:0] div_step_q;
  logic [7:0] period_q;
  logic [7:0] active_q;

  assign chunks_o = chunks_q;
  assign lanes_o = lanes_q[6:0];  // 128 wraps to 0

  assign gap_o = 3'((8'd128 - active_q) >> 3);

  // SHIFT REDUCTION PIPELINE
  // Stage k < 9 subtracts Z << (8 - k) when it fits, which leaves V mod Z. The next seven
  // stages divide by three the same way; other chunk counts only need shifts.
  logic [Stages:0]               valid_s;
  logic [Stages:0][WideBits-1:0] val_s;
  logic [Stages:0][         6:0] quot_s;
  logic [Stages:0][         8:0] index_s;
  logic [Stages:0][         5:0] row_s;
  logic [Stages:0][         6:0] col_s;
  logic                          take;

  assign take = tbl_valid_i && tbl_ready_o && state_q == StEdges;
  assign valid_s[0] = take;
  assign val_s[0] = WideBits'(tbl_data_i[8:0]);
  assign quot_s[0] = '0;
  assign index_s[0] = count_q;
  assign row_s[0] = tbl_data_i[29:24];
  assign col_s[0] = tbl_data_i[22:16];

  for (genvar k = 0; k < Stages; k++) begin : gen_stage
    logic [WideBits-1:0] step;
    logic                fits;

    if (k < ModStages) begin : gen_mod
      assign step = WideBits'(z_q) << (ModStages - 1 - k);
    end else begin : gen_div
      assign step = WideBits'(3) << (Stages - 1 - k);
    end
    assign fits = val_s[k] >= step;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) valid_s[k+1] <= 1'b0;
      else valid_s[k+1] <= valid_s[k];
    end

    always_ff @(posedge clk_i) begin
      if (valid_s[k]) begin
        val_s[k+1]   <= fits ? val_s[k] - step : val_s[k];
        index_s[k+1] <= index_s[k];
        row_s[k+1]   <= row_s[k];
        col_s[k+1]   <= col_s[k];
      end
    end

    if (k < ModStages) begin : gen_mod_quot
      always_ff @(posedge clk_i) begin
        if (valid_s[k]) quot_s[k+1] <= '0;
      end
    end else begin : gen_div_quot
      always_ff @(posedge clk_i) begin
        if (valid_s[k]) begin
          quot_s[k+1] <= {quot_s[k][5:0], fits};
        end
      end
    end
  end

  // reduced shift beside the division stages
  logic [DivStages:0][8:0] shift_d;

  assign shift_d[0] = val_s[ModStages][8:0];

  for (genvar k = 0; k < DivStages; k++) begin : gen_shift
    always_ff @(posedge clk_i) begin
      if (valid_s[ModStages+k]) shift_d[k+1] <= shift_d[k];
    end
  end

  edge_entry_t entry_out;
  logic [8:0] shift_out;

  assign shift_out = shift_d[DivStages];
  assign entry_out.row = row_s[Stages];
  assign entry_out.col = col_s[Stages];

  always_comb begin
    unique case (chunks_q)
      3'd1: begin
        entry_out.sq   = shift_out[6:0];
        entry_out.sr   = 2'd0;
        entry_out.base = 9'(col_s[Stages]);
      end
      3'd2: begin
        entry_out.sq   = shift_out[7:1];
        entry_out.sr   = {1'b0, shift_out[0]};
        entry_out.base = {1'b0, col_s[Stages], 1'b0};
      end
      3'd3: begin
        entry_out.sq   = quot_s[Stages];
        entry_out.sr   = val_s[Stages][1:0];
        entry_out.base = 9'(col_s[Stages]) + {1'b0, col_s[Stages], 1'b0};
      end
      default: begin
        entry_out.sq   = 7'(shift_out[8:2]);
        entry_out.sr   = shift_out[1:0];
        entry_out.base = {col_s[Stages], 2'b00};
      end
    endcase
  end

  // ORDER TABLE
  logic [MaxEdges-1:0][PosBits-1:0] position_q;
  logic [MaxEdges-1:0]              seen_q;
  logic [ PosBits-1:0]              place_q;  // next position in row order
  logic                             decoded_out;
  logic [ PosBits-1:0]              out_pos;
  logic [         8:0]              out_index;
  logic                             out_seen;
  logic [ PosBits-1:0]              out_place;
  logic                             order_seen;

  // The index never passes the edge count, but the guard keeps the read defined in the netlist.
  assign out_index = index_s[Stages];
  assign out_seen = (out_index < 9'(MaxEdges)) && seen_q[out_index];
  assign out_place = (out_index < 9'(MaxEdges)) ? position_q[out_index] : '0;
  assign decoded_out = entry_out.row < rows_q;
  assign out_pos = order_q ? out_place : place_q;
  assign order_seen = (tbl_data_i[8:0] < 9'(MaxEdges)) && seen_q[tbl_data_i[8:0]];

  // EDGE RAM PORT
  // Two entries share a word and the RAM has no write mask, so each entry is a read followed
  // by a write of the merged word. Code-table words are taken every other cycle for this.
  logic        [PosBits-1:0] scan_q;
  logic                      scan_read;
  logic                      scan_valid_q;
  logic        [PosBits-1:0] scan_pos_q;
  logic        [PosBits-1:0] decoded_q;
  logic                      merge_read;
  logic                      merge_q;
  logic        [PosBits-1:0] merge_pos_q;
  edge_entry_t               merge_entry_q;
  logic                      took_q;

  assign scan_read = state_q == StLayers && scan_q < decoded_q;
  // An edge missing from the order table has no position, which already fails the job.
  assign merge_read = valid_s[Stages] && decoded_out && (!order_q || out_seen);
  assign edge_en_o = merge_read || merge_q || scan_read;
  assign edge_we_o = merge_q;
  assign edge_addr_o = merge_q ? merge_pos_q[PosBits-1:1] :
      scan_read ? scan_q[PosBits-1:1] : out_pos[PosBits-1:1];
  assign edge_wdata_o = merge_pos_q[0] ? {32'(merge_entry_q), edge_rdata_i[31:0]} :
      {edge_rdata_i[63:32], 32'(merge_entry_q)};

  always_ff @(posedge clk_i) begin
    if (merge_read) begin
      merge_pos_q   <= out_pos;
      merge_entry_q <= entry_out;
    end
  end

  // LAYER TABLE
  logic [MaxLayers-1:0][4:0] deg_q;
  logic [MaxLayers-1:0]      row_seen_q;
  logic [  LayerBits:0]      layer_count_q;
  logic [          5:0]      scan_row_q;
  logic [          5:0]      scan_entry_row;
  logic                      scan_row_seen;
  logic [LayerBits-1:0]      last_layer;
  logic [          4:0]      last_deg;
  // Only the row field of an entry is read back.
  // verilator lint_off UNUSEDSIGNAL
  logic [         31:0]      scan_half;
  // verilator lint_on UNUSEDSIGNAL

  assign scan_half = scan_pos_q[0] ? edge_rdata_i[63:32] : edge_rdata_i[31:0];
  assign scan_entry_row = scan_half[$bits(edge_entry_t)-1-:6];
  assign scan_row_seen = scan_entry_row < 6'(MaxLayers) && row_seen_q[scan_entry_row];
  assign last_layer = layer_count_q[LayerBits-1:0] - 1'b1;
  assign last_deg = (last_layer < LayerBits'(MaxLayers)) ? deg_q[last_layer] : '0;
  assign num_layers_o = layer_count_q;
  assign layer_deg_o = deg_q;

  // CONTROL
  assign tbl_ready_o = state_q == StOrder || (state_q == StEdges && !took_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      error_q       <= 1'b0;
      done_o        <= 1'b0;
      count_q       <= '0;
      seen_q        <= '0;
      place_q       <= '0;
      decoded_q     <= '0;
      scan_q        <= '0;
      scan_valid_q  <= 1'b0;
      merge_q       <= 1'b0;
      took_q        <= 1'b0;
      bg2_q         <= 1'b0;
      layer_count_q <= '0;
      row_seen_q    <= '0;
      chunks_q      <= 3'd1;
      lanes_q       <= '0;
      active_q      <= 8'd128;
    end else begin
      done_o       <= 1'b0;
      scan_valid_q <= scan_read;
      merge_q      <= merge_read;
      took_q       <= take;
      unique case (state_q)
        StIdle, StDone: begin
          if (start_i) begin
            state_q       <= StDivide;
            bg2_q         <= bg2_i;
            z_q           <= z_i;
            rows_q        <= (layers_i == '0) ? all_rows : 6'(layers_i);
            order_q       <= order_i;
            error_q       <= 1'b0;
            count_q       <= '0;
            seen_q        <= '0;
            place_q       <= '0;
            decoded_q     <= '0;
            scan_q        <= '0;
            layer_count_q <= '0;
            row_seen_q    <= '0;
            rem_q         <= z_i;
            lanes_q       <= '0;
            div_step_q    <= 4'd8;
            if (z_i <= 9'd128) chunks_q <= 3'd1;
            else if (z_i <= 9'd256) chunks_q <= 3'd2;
            else if (z_i == 9'd320 || z_i == 9'd352) chunks_q <= 3'd4;
            else chunks_q <= 3'd3;
          end
        end
        StDivide: begin
          // L = Z / 3, one quotient bit per cycle
          if (chunks_q == 3'd3) begin
            if ({3'd0, rem_q} >= (12'd3 << div_step_q)) begin
              rem_q <= 9'({3'd0, rem_q} - (12'd3 << div_step_q));
              lanes_q[div_step_q] <= 1'b1;
            end
            if (div_step_q == '0) state_q <= StActive;
            div_step_q <= div_step_q - 4'd1;
          end else begin
            lanes_q <= (chunks_q == 3'd1) ? z_q : (chunks_q == 3'd2) ? (z_q >> 1) : (z_q >> 2);
            state_q <= StActive;
          end
          period_q <= '0;
          active_q <= '0;
        end
        StActive: begin
          // M is the largest multiple of lcm(L, 8) up to 128, found by repeated addition.
          if (period_q == '0) begin
            period_q <= lanes_q[0] ? 8'(lanes_q) << 3 : lanes_q[1] ? 8'(lanes_q) << 2 :
                        lanes_q[2] ? 8'(lanes_q) << 1 : 8'(lanes_q);
          end else if ({1'b0, active_q} + {1'b0, period_q} <= 9'd128) begin
            active_q <= active_q + period_q;
          end else begin
            state_q <= order_q ? StOrder : StEdges;
          end
        end
        StOrder: begin
          if (tbl_valid_i) begin
            if (tbl_data_i[15:0] >= 16'(total_edges) || order_seen) begin
              error_q <= 1'b1;
            end else begin
              seen_q[tbl_data_i[8:0]] <= 1'b1;
              position_q[tbl_data_i[8:0]] <= place_q;
            end
            place_q <= place_q + 1'b1;
            if (tbl_last_i) state_q <= StEdges;
          end
        end
        StEdges: begin
          if (take) begin
            count_q <= count_q + 9'd1;
            if (count_q == total_edges - 9'd1) state_q <= StDrain;
          end
        end
        StDrain: begin
          if (valid_s == '0 && !merge_q) state_q <= StLayers;
        end
        StLayers: begin
          if (scan_read) scan_q <= scan_q + 1'b1;
          if (!scan_read && !scan_valid_q) state_q <= StDone;
          if (scan_valid_q) begin
            if (scan_pos_q == '0 || scan_entry_row != scan_row_q) begin
              if (scan_row_seen) error_q <= 1'b1;
              row_seen_q[scan_entry_row] <= 1'b1;
              deg_q[layer_count_q[LayerBits-1:0]] <= 5'd1;
              layer_count_q <= layer_count_q + 1'b1;
            end else begin
              deg_q[last_layer] <= last_deg + 5'd1;
            end
            scan_row_q <= scan_entry_row;
          end
        end
        default: ;
      endcase

      if (state_q == StLayers && !scan_read && !scan_valid_q) done_o <= 1'b1;

      // place each code-table word and check it against the order table
      if (valid_s[Stages]) begin
        if (decoded_out) begin
          decoded_q <= decoded_q + 1'b1;
          if (!order_q) place_q <= place_q + 1'b1;
        end
        if (order_q && (decoded_out != out_seen)) error_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_read) scan_pos_q <= scan_q;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  table_handshake_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tbl_valid_i && !tbl_ready_o && busy_o |=> tbl_valid_i && $stable(
      tbl_data_i
  ))
  else $error("abj_ldpc_intake: table word changed while stalled");

  decoded_fit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(decoded_q) <= MaxEdges)
  else $error("abj_ldpc_intake: more decoded edges than the edge list holds");
`endif

endmodule
