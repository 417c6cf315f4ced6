// Two requesters sharing one in-order DMA read client.
module abj_dma_rd_share #(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // REQUESTERS
    input  logic              [1:0] req_valid_i,
    output logic              [1:0] req_ready_o,
    input  abj_pkg::dma_req_t [1:0] req_i,
    output logic              [1:0] rd_valid_o,
    input  logic              [1:0] rd_ready_i,
    output abj_pkg::dma_rd_t  [1:0] rd_o,

    // SHARED CLIENT
    output logic              client_req_valid_o,
    input  logic              client_req_ready_i,
    output abj_pkg::dma_req_t client_req_o,
    input  logic              client_valid_i,
    output logic              client_ready_o,
    input  abj_pkg::dma_rd_t  client_i
);

  // REQUEST ARBITRATION
  // Requester 0 wins a tie, and the owner of every issued request is queued.
  logic owner_full;
  logic owner_empty;
  logic owner_head;
  logic pick;
  logic issue;
  logic beat_done;

  assign pick = !req_valid_i[0];
  assign client_req_valid_o = (req_valid_i[0] || req_valid_i[1]) && !owner_full;
  assign client_req_o = req_i[pick];
  assign issue = client_req_valid_o && client_req_ready_i;
  assign req_ready_o[0] = client_req_ready_i && !owner_full;
  assign req_ready_o[1] = client_req_ready_i && !owner_full && !req_valid_i[0];

  abj_fifo #(
      .data_t(logic),
      .Depth (Depth)
  ) u_owner (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue),
      .data_i (pick),
      .pop_i  (beat_done),
      .data_o (owner_head),
      .empty_o(owner_empty),
      .full_o (owner_full)
  );

  // RESPONSE ROUTING
  assign rd_valid_o[0] = client_valid_i && !owner_empty && !owner_head;
  assign rd_valid_o[1] = client_valid_i && !owner_empty && owner_head;
  assign rd_o[0] = client_i;
  assign rd_o[1] = client_i;
  assign client_ready_o = !owner_empty && rd_ready_i[owner_head];
  assign beat_done = client_valid_i && client_ready_o && client_i.last;

`ifndef SYNTHESIS
  // ASSERTIONS
  beat_has_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) client_valid_i |-> !owner_empty)
  else $error("abj_dma_rd_share: read beat with no request open");

  // Each requester must receive exactly the bytes of its own requests, request by request, so a
  // beat handed to the wrong requester shows up as a length mismatch. Killed reads are skipped.
  for (genvar r = 0; r < 2; r++) begin : gen_route_check
    typedef logic [abj_pkg::DmaLenWidth-1:0] len_t;

    len_t len_head;
    logic len_empty;
    logic unused_len_full;
    len_t got_q;
    logic killed_q;
    logic take;
    logic take_last;
    len_t got;

    assign take = rd_valid_o[r] && rd_ready_i[r];
    assign take_last = take && rd_o[r].last;
    assign got = got_q + len_t'(rd_o[r].bytes);

    abj_fifo #(
        .data_t(len_t),
        .Depth (Depth)
    ) u_len (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (req_valid_i[r] && req_ready_o[r]),
        .data_i (req_i[r].len),
        .pop_i  (take_last),
        .data_o (len_head),
        .empty_o(len_empty),
        .full_o (unused_len_full)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        got_q    <= '0;
        killed_q <= 1'b0;
      end else if (take_last) begin
        got_q    <= '0;
        killed_q <= 1'b0;
      end else if (take) begin
        got_q    <= got;
        killed_q <= killed_q || rd_o[r].killed;
      end
    end

    beat_to_requester_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !len_empty)
    else $error("abj_dma_rd_share: requester %0d got a beat it did not ask for", r);

    request_bytes_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     take_last && !killed_q && !rd_o[r].killed |-> got == len_head)
    else
      $error("abj_dma_rd_share: requester %0d got %0d bytes for a %0d-byte read", r, got, len_head);
  end
`endif

endmodule
