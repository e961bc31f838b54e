module tb_lane_core_16;
  tb_lane_core #(
      .PES      (16),
      .NUM_CORES(16)
  ) u_bench ();
endmodule
