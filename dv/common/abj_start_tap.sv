// Job starts of each instance to the front-end model, bound into the queue.
module abj_start_tap
  import abj_dpi_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        start_fire_i,
    input logic [ 1:0] start_ring_i,
    input logic [15:0] start_index_i
);

  // The instance number is taken from the path, abj_top_tb.g_inst[N].u_dut.u_queue.
  function automatic int instance_number(string path);
    for (int i = 0; i + 7 < path.len(); i++)
      if (path.substr(i, i + 6) == "g_inst[") return int'(path.getc(i + 7)) - int'("0");
    return 0;
  endfunction

  int inst;

  initial inst = instance_number($sformatf("%m"));

  // Sampled between the clock edges and stamped with the cycle count of the memory port at the
  // edge that takes the start.
  initial begin
    forever begin
      @(negedge clk_i);
      #2ns;
      if (rst_ni && start_fire_i && abj_top_tb.u_mem.fe_model[inst])
        abj_model_job_start(inst, int'(start_ring_i), int'(start_index_i), abj_top_tb.u_mem.cycle[inst] + 1);
    end
  end

endmodule

// No port shows when a job starts, so the start handshake is taken from inside the queue.
bind abj_queue abj_start_tap u_start_tap (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_fire_i (start_valid && start_ready),
    .start_ring_i (2'(start_ring)),
    .start_index_i(ring_index[start_ring])
);
