// ksv_ntt_bfly in the test configuration, built against a copy of ksv_ntt_pkg with other latencies.
module stop_ntt_bfly_latency;

  ksv_ntt_bfly #(.Cfg(ksv_ntt_pkg::KsvNttTestCfg)) dut ();

endmodule
