// SISO testbench at a fetch latency of six cycles.
module abj_turbo_siso_lat6_tb;

  abj_turbo_siso_tb #(.FetchLatency(6)) u_tb ();

endmodule
