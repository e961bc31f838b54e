module tb_lane_core_64;
  tb_lane_core #(.PES(64)) u_bench ();
endmodule
