// Concurrent form of the descriptor prefetch ring-order property.
module abj_fetch_sva #(
    parameter int unsigned Queues = 4
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    rd_req_fire_i,
    input logic                    rd_valid_i,
    input logic                    rd_last_i,
    input logic [Queues-1:0]       ready_i,
    input logic [Queues-1:0][15:0] index_i,
    input logic [Queues-1:0]       pop_i
);

  // DESCRIPTOR READS
  logic [3:0] reads_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + 4'(rd_req_fire_i) - 4'(rd_valid_i && rd_last_i);
    end
  end

  // RING ORDER
  logic [Queues-1:0][15:0] next_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        if (pop_i[q]) begin
          next_index_q[q] <= next_index_q[q] + 16'd1;
        end
      end
    end
  end

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  read_open_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> reads_open_q != '0)
  else $error("abj_fetch_sva: descriptor data with no read outstanding");
  pop_ready_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (pop_i & ~ready_i) == '0)
  else $error("abj_fetch_sva: start of a ring that has no descriptor ready");

  for (genvar q = 0; q < Queues; q++) begin : g_ring
    in_ring_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[q] |-> index_i[q] == next_index_q[q])
    else
      $error(
          "abj_fetch_sva: ring %0d started index %0d, expected %0d", q, index_i[q], next_index_q[q]
      );
  end
  // verilator lint_on SYNCASYNCNET

endmodule
