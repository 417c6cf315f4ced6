// Unit testbench traffic with the read-buffer slot checker attached to the read path.
module abj_dma_slots_tb;

  abj_dma_tb u_tb ();

  logic [31:0] pops;

  abj_dma_slots_sva #(
      .BufBeats(abj_pkg::AbjDefaultCfg.ReadBufBeats)
  ) u_slots (
      .clk_i       (u_tb.clk),
      .rst_ni      (u_tb.rst_ni),
      .r0_valid_i  (u_tb.u_dut.u_rd.r0_valid),
      .r0_hit_i    (u_tb.u_dut.u_rd.r0_hit),
      .alloc_slot_i(u_tb.u_dut.u_rd.alloc_slot),
      .free_map_i  (u_tb.u_dut.u_rd.free_q),
      .pop_valid_i (u_tb.u_dut.u_rd.pop_valid),
      .pop_hit_i   (u_tb.u_dut.u_rd.pop_hit),
      .pop_slot_i  (u_tb.u_dut.u_rd.pop_slot),
      .list_count_i(u_tb.u_dut.u_rd.count_q),
      .pops_o      (pops)
  );

  // The checker must have seen traffic, so a run that pops nothing fails.
  final begin
    if (pops == 0) begin
      $display("FAIL slot checker saw no beat leave the read buffer");
    end else begin
      $display("slot checker: %0d beats left the read buffer", pops);
    end
  end

endmodule
