module tb_lane_core_32;
  tb_lane_core #(.PES(32)) u_bench ();
endmodule
