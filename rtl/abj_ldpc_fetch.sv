// Edge fetch of the LDPC scheduler, from the edge-list read to the issue-stage registers.
module abj_ldpc_fetch #(
    parameter abj_pkg::abj_cfg_t Cfg = abj_pkg::AbjDefaultCfg,
    parameter int unsigned SubBits = 8,
    localparam int unsigned AddrBits = $clog2(Cfg.PoolRows),
    localparam int unsigned SignAddrBits = $clog2(Cfg.SignRows),
    localparam int unsigned PosBits = $clog2(2 * Cfg.EdgeListRows),
    localparam int unsigned LayerBits = $clog2(abj_pkg::Bg1Rows)
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // job tables
    input  logic [          2:0] chunks_i,
    input  logic [          7:0] lanes_i,       // L from 1 to 128
    input  logic [          6:0] core_cols_i,
    input  logic [  LayerBits:0] num_layers_i,
    output logic [LayerBits-1:0] layer_o,
    input  logic [          4:0] layer_deg_i,
    input  logic [ AddrBits-1:0] rec_base_i,

    // control
    input  logic       start_i,
    input  logic       resume_i,
    input  logic [4:0] maxit_i,
    input  logic       stop_any_i,
    output logic       active_o,    // the walk has edges left in this iteration
    output logic [4:0] fetch_it_o,  // iterations fetched
    output logic       pending_o,   // an edge is in the D stage

    // edge list
    output logic               edge_en_o,
    output logic [PosBits-1:0] edge_addr_o,
    // The row field and the spare bits of an entry are not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [       31:0] edge_rdata_i,
    // verilator lint_on UNUSEDSIGNAL

    // issue stage
    output logic                    valid_o,
    input  logic                    issue_i,
    output logic                    it0_o,
    output logic                    first_o,
    output logic                    last_o,
    output logic                    deg1_o,
    output logic                    land_o,       // degree-1 row in a record row
    output logic [             4:0] edge_o,
    output logic [    AddrBits-1:0] addr_o,
    output logic [             6:0] frame_o,
    output logic [SignAddrBits-1:0] sign_o,
    output logic [    AddrBits-1:0] rec_o,
    output logic                    next_load_o,  // the issue stage takes next_addr_o
    output logic [    AddrBits-1:0] next_addr_o
);

  typedef struct packed {
    logic [5:0] row;
    logic [6:0] col;
    logic [6:0] sq;
    logic [1:0] sr;
    logic [8:0] base;  // col C, from the intake
  } edge_entry_t;

  // WALK
  logic [          4:0] it_q;
  logic [LayerBits-1:0] layer_q;
  logic [          2:0] chunk_q;
  logic [          4:0] edge_q;
  logic [  PosBits-1:0] start_q;  // position of the layer's first edge
  logic [  SubBits-1:0] sub_q;
  logic                 active_q;
  logic                 read;
  logic                 edge_last;
  logic                 layer_end;
  logic                 iter_end;

  logic                 d_valid_q;
  logic                 d_free;
  logic                 d_advance;
  logic                 i_valid_q;

  assign layer_o = layer_q;
  assign active_o = active_q;
  assign fetch_it_o = it_q;
  assign pending_o = d_valid_q;
  assign valid_o = i_valid_q;
  assign read = active_q && d_free;
  assign edge_en_o = read;
  assign edge_addr_o = start_q + PosBits'(edge_q);
  assign edge_last = edge_q == layer_deg_i - 5'd1;
  assign layer_end = edge_last && chunk_q == chunks_i - 3'd1;
  assign iter_end = layer_end && {1'b0, layer_q} == num_layers_i - 1'b1;

  // D STAGE
  logic               d_it0_q;
  logic               d_first_q;
  logic               d_last_q;
  logic [        4:0] d_edge_q;
  logic [        2:0] d_chunk_q;
  logic [SubBits-1:0] d_sub_q;
  logic [PosBits-1:0] d_pos_q;

  always_ff @(posedge clk_i) begin
    if (read) begin
      d_it0_q   <= it_q == '0;
      d_first_q <= edge_q == '0;
      d_last_q  <= edge_last;
      d_edge_q  <= edge_q;
      d_chunk_q <= chunk_q;
      d_sub_q   <= sub_q;
      d_pos_q   <= edge_addr_o;
    end
  end

  // The RAM returns X in a cycle without an access, so a waiting D stage keeps its entry.
  logic        d_fresh_q;  // the edge RAM output belongs to the D stage
  edge_entry_t d_hold_q;
  edge_entry_t d_entry;

  assign d_entry = d_fresh_q ? edge_entry_t'(edge_rdata_i[$bits(edge_entry_t)-1:0]) : d_hold_q;

  always_ff @(posedge clk_i) begin
    if (d_fresh_q && !d_advance) d_hold_q <= d_entry;
  end

  // ADDRESSES AND FRAME
  logic [         2:0] d_sum;
  logic                d_wrap;
  logic [         2:0] d_row;
  logic [         7:0] d_frame;
  logic [AddrBits-1:0] d_addr;
  logic                d_deg1;
  logic                d_land;

  assign d_sum   = {1'b0, d_entry.sr} + d_chunk_q;
  assign d_wrap  = d_sum >= chunks_i;
  assign d_row   = d_wrap ? d_sum - chunks_i : d_sum;
  assign d_frame = {1'b0, d_entry.sq} + 8'(d_wrap);
  assign d_deg1  = d_entry.col >= core_cols_i;
  assign d_land  = d_deg1 && chunks_i == 3'd4;

  // At four chunks degree-1 row r of column col sits in the second row of record
  // (col - core_cols) 4 + r, at pool address core_cols 4 + 2 ((col - core_cols) 4 + r) + 1.
  logic [6:0] d_slot;

  assign d_slot = 7'({d_entry.col, 1'b0} - {1'b0, core_cols_i} + 8'(d_row[1]));

  always_comb begin
    if (d_land) begin
      d_addr = AddrBits'({d_slot, d_row[0], 1'b1});
    end else begin
      d_addr = AddrBits'(d_entry.base) + AddrBits'(d_row);
    end
  end

  assign next_load_o = d_advance;
  assign next_addr_o = d_addr;

  assign d_free = !d_valid_q || d_advance;
  assign d_advance = d_valid_q && (!i_valid_q || issue_i);

  // ISSUE STAGE
  always_ff @(posedge clk_i) begin
    if (d_advance) begin
      it0_o   <= d_it0_q;
      first_o <= d_first_q;
      last_o  <= d_last_q;
      deg1_o  <= d_deg1;
      land_o  <= d_land;
      edge_o  <= d_edge_q;
      addr_o  <= d_addr;
      frame_o <= (d_frame == lanes_i) ? '0 : d_frame[6:0];
      sign_o  <= SignAddrBits'(d_pos_q) * SignAddrBits'(chunks_i) + SignAddrBits'(d_chunk_q);
      rec_o   <= rec_base_i + {d_sub_q, 1'b0};
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      d_valid_q <= 1'b0;
      d_fresh_q <= 1'b0;
      i_valid_q <= 1'b0;
    end else begin
      d_fresh_q <= read;
      if (read) d_valid_q <= 1'b1;
      else if (d_advance) d_valid_q <= 1'b0;
      if (d_advance) i_valid_q <= 1'b1;
      else if (issue_i) i_valid_q <= 1'b0;

      if (resume_i) active_q <= 1'b1;
      if (read) begin
        if (edge_last) begin
          edge_q <= '0;
          sub_q  <= sub_q + 1'b1;
          if (chunk_q == chunks_i - 3'd1) begin
            chunk_q <= '0;
            layer_q <= layer_q + 1'b1;
            start_q <= edge_addr_o + 1'b1;
            if (iter_end) begin
              layer_q <= '0;
              start_q <= '0;
              sub_q   <= '0;
              it_q    <= it_q + 1'b1;
              if (stop_any_i || it_q == maxit_i - 5'd1) active_q <= 1'b0;
            end
          end else begin
            chunk_q <= chunk_q + 3'd1;
          end
        end else begin
          edge_q <= edge_q + 5'd1;
        end
      end

      if (start_i) begin
        active_q <= 1'b1;
        it_q     <= '0;
        layer_q  <= '0;
        chunk_q  <= '0;
        edge_q   <= '0;
        start_q  <= '0;
        sub_q    <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  issue_when_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> i_valid_q)
  else $error("abj_ldpc_fetch: issue without an edge");

  walk_in_layer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read |-> edge_q < layer_deg_i && 32'(edge_addr_o) < 2 * Cfg.EdgeListRows)
  else $error("abj_ldpc_fetch: edge read outside its layer");

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q && !d_valid_q)
  else $error("abj_ldpc_fetch: code block started with edges in flight");
`endif

endmodule
