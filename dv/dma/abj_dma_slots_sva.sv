// Concurrent forms of the read-buffer slot properties of the formal harness abj_dma_slots_check.
module abj_dma_slots_sva #(
    parameter int unsigned BufBeats = 128,
    parameter int unsigned NumClients = abj_pkg::DmaClients,
    localparam int unsigned SlotBits = $clog2(BufBeats),
    localparam int unsigned FillBits = $clog2(BufBeats + 1),
    localparam int unsigned ClientBits = $clog2(NumClients)
) (
    input logic clk_i,
    // The lint counts the disable iff of the assertions as a synchronous use of the reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic r0_valid_i,
    input logic [NumClients-1:0] r0_hit_i,
    input logic [SlotBits-1:0] alloc_slot_i,
    input logic [BufBeats-1:0] free_map_i,
    input logic pop_valid_i,
    input logic [NumClients-1:0] pop_hit_i,
    input logic [SlotBits-1:0] pop_slot_i,
    input logic [NumClients-1:0][FillBits-1:0] list_count_i,
    output logic [31:0] pops_o
);

  localparam int unsigned SeqBits = SlotBits + 2;

  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [ClientBits-1:0] client_t;

  // SLOT RECORDS
  client_t land_client;
  client_t pop_client;
  client_t slot_client_q[BufBeats];
  seq_t slot_seq_q[BufBeats];
  seq_t [NumClients-1:0] landed_q;
  seq_t [NumClients-1:0] popped_q;
  int unsigned used_slots;
  int unsigned listed_beats;

  always_comb begin
    land_client = '0;
    pop_client  = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (r0_hit_i[c]) begin
        land_client = client_t'(c);
      end
      if (pop_hit_i[c]) begin
        pop_client = client_t'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
      popped_q <= '0;
      pops_o   <= '0;
    end else begin
      if (r0_valid_i) begin
        landed_q[land_client] <= landed_q[land_client] + 1'b1;
      end
      if (pop_valid_i) begin
        popped_q[pop_client] <= popped_q[pop_client] + 1'b1;
        pops_o               <= pops_o + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r0_valid_i) begin
      slot_client_q[alloc_slot_i] <= land_client;
      slot_seq_q[alloc_slot_i]    <= landed_q[land_client];
    end
  end

  always_comb begin
    used_slots   = BufBeats - $countones(free_map_i);
    listed_beats = 0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      listed_beats += 32'(list_count_i[c]);
    end
  end

  // PROPERTIES
  // verilator lint_off SYNCASYNCNET
  land_one_client_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r0_valid_i |-> $onehot(r0_hit_i))
  else $error("abj_dma_slots_sva: landed beat without exactly one client");
  land_free_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r0_valid_i |-> free_map_i[alloc_slot_i])
  else $error("abj_dma_slots_sva: slot %0d given while in use", alloc_slot_i);
  pop_used_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_i |-> !free_map_i[pop_slot_i])
  else $error("abj_dma_slots_sva: free slot %0d popped", pop_slot_i);
  pop_one_client_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_i |-> $onehot(pop_hit_i))
  else $error("abj_dma_slots_sva: pop without exactly one client");
  pop_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_i |-> slot_client_q[pop_slot_i] == pop_client)
  else $error("abj_dma_slots_sva: client %0d popped slot %0d of client %0d",
              pop_client, pop_slot_i, slot_client_q[pop_slot_i]);
  pop_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_i |-> slot_seq_q[pop_slot_i] == popped_q[pop_client])
  else $error("abj_dma_slots_sva: client %0d popped beat %0d, expected %0d",
              pop_client, slot_seq_q[pop_slot_i], popped_q[pop_client]);
  slots_listed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_slots == listed_beats)
  else $error("abj_dma_slots_sva: %0d slots in use, %0d beats listed", used_slots, listed_beats);

  for (genvar c = 0; c < NumClients; c++) begin : g_held
    held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_t'(landed_q[c] - popped_q[c]) == seq_t'(list_count_i[c]))
    else $error("abj_dma_slots_sva: client %0d holds %0d beats, %0d landed and not popped",
                c, list_count_i[c], seq_t'(landed_q[c] - popped_q[c]));
  end
  // verilator lint_on SYNCASYNCNET

endmodule
