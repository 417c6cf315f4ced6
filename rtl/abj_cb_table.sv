// Edge-list and order-table reads of the decoder side, cut into words for the core.
module abj_cb_table
  import abj_pkg::*;
#(
    parameter int unsigned CountBits = 9
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // PASS
    input  logic                      load_i,
    input  logic      [CountBits-1:0] load_words_i,
    input  logic                      load_unit16_i,  // order entries of 16 bits
    input  logic                      run_i,
    input  logic                      count_i,        // count words, feed none to the core
    input  logic      [          5:0] rows_i,
    input  axi_addr_t                 addr_i,
    input  job_id_t                   job_i,
    input  logic                      stop_i,
    output logic                      done_o,
    output logic                      open_o,         // read issued, last beat not taken
    output logic      [CountBits-1:0] counted_o,      // words of rows below rows_i

    // DMA TABLE CLIENT
    output logic           tbl_req_valid_o,
    input  logic           tbl_req_ready_i,
    output dma_req_t       tbl_req_o,
    input  logic           tbl_valid_i,
    output logic           tbl_ready_o,
    input  dma_rd_t        tbl_i,
    output logic           err_valid_o,
    output logic     [1:0] err_resp_o,

    // DECODER EDGE LIST
    output logic        core_valid_o,
    input  logic        core_ready_i,
    output logic [31:0] core_data_o,
    output logic        core_last_o
);

  // WORDS OF A BEAT
  // After a stop the remaining words are fed as zeros without a read, so the intake still ends.
  logic [  CountBits-1:0] words_total_q;
  logic [  CountBits-1:0] words_done_q;
  logic [  CountBits-1:0] counted_q;
  logic                   unit16_q;
  logic                   req_pending_q;
  logic                   req_open_q;
  logic                   beat_valid_q;
  logic                   beat_failed_q;  // SLVERR or DECERR, data not used
  logic [AxiDataBits-1:0] beat_q;
  logic [            5:0] beat_bytes_q;
  logic [            3:0] unit_q;
  logic                   unit_valid;
  logic [           31:0] unit_data;
  logic                   unit_take;
  logic                   unit_last;
  logic                   beat_end;
  logic [            5:0] unit_end;

  assign tbl_req_valid_o = run_i && req_pending_q && !stop_i;
  assign tbl_req_o = '{
          addr: addr_i,
          len: DmaLenWidth'({words_total_q, 2'b00}) >> unit16_q,
          job: job_i
      };
  assign tbl_ready_o = !beat_valid_q;
  assign err_valid_o = tbl_valid_i && tbl_ready_o && !tbl_i.killed && tbl_i.resp[1];
  assign err_resp_o = tbl_i.resp;

  assign unit_end = unit16_q ? 6'({unit_q, 1'b0}) + 6'd2 : 6'({unit_q[2:0], 2'b00}) + 6'd4;
  assign beat_end = unit_end >= beat_bytes_q;
  // A failing beat is taken, so that its error is seen at once, but none of its words leaves
  // before the stop that the error brings. They then leave as zeros, as after any stop.
  assign unit_valid = run_i && words_done_q != words_total_q &&
      ((beat_valid_q && (!beat_failed_q || stop_i)) || (stop_i && !req_open_q));
  assign unit_last = words_done_q == words_total_q - 1'b1;
  assign unit_data = (!beat_valid_q || beat_failed_q) ? '0 :
      unit16_q ? 32'(beat_q[{unit_q, 4'd0}+:16]) : beat_q[{unit_q[2:0], 5'd0}+:32];
  assign unit_take = unit_valid && (count_i || core_ready_i);

  assign core_valid_o = unit_valid && !count_i;
  assign core_data_o = unit_data;
  assign core_last_o = unit_last;

  assign done_o = words_done_q == words_total_q && !req_open_q && !beat_valid_q;
  assign open_o = req_open_q;
  assign counted_o = counted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_total_q <= '0;
      words_done_q  <= '0;
      counted_q     <= '0;
      unit16_q      <= 1'b0;
      req_pending_q <= 1'b0;
      req_open_q    <= 1'b0;
      beat_valid_q  <= 1'b0;
      beat_failed_q <= 1'b0;
      unit_q        <= '0;
    end else begin
      if (tbl_req_valid_o && tbl_req_ready_i) begin
        req_pending_q <= 1'b0;
        req_open_q    <= 1'b1;
      end
      if (tbl_valid_i && tbl_ready_o) begin
        beat_valid_q  <= 1'b1;
        beat_failed_q <= !tbl_i.killed && tbl_i.resp[1];
        unit_q        <= '0;
        if (tbl_i.last) req_open_q <= 1'b0;
      end
      if (unit_take) begin
        words_done_q <= words_done_q + 1'b1;
        if (beat_valid_q) begin
          unit_q <= unit_q + 4'd1;
          if (beat_end || unit_last) beat_valid_q <= 1'b0;
        end
        if (count_i && unit_data[29:24] < rows_i) counted_q <= counted_q + 1'b1;
      end

      if (load_i) begin
        words_done_q  <= '0;
        words_total_q <= load_words_i;
        counted_q     <= '0;
        unit16_q      <= load_unit16_i;
        req_pending_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_valid_i && tbl_ready_o) begin
      beat_q       <= tbl_i.data;
      beat_bytes_q <= tbl_i.bytes;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  beat_only_when_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_valid_i |-> req_open_q)
  else $error("abj_cb_table: table beat without an open read");

  load_after_pass_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !req_open_q && !beat_valid_q)
  else $error("abj_cb_table: pass started while a read is open");
`endif

endmodule
