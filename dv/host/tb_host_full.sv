module tb_host_full;

  // the default build, for the tests that do not depend on the core count
  tb_host #(
      .NUM_CORES   (16),
      .PES_PER_CORE(64),
      .TB_STORE_KIB(128)
  ) u_tb ();

endmodule
