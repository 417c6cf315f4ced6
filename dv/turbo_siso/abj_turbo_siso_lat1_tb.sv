// SISO testbench at the shortest fetch latency, where the first NII read leaves with the fetch.
module abj_turbo_siso_lat1_tb;

  abj_turbo_siso_tb #(.FetchLatency(1)) u_tb ();

endmodule
