module tb_tb_active_16;
  tb_tb_active #(.PES(16)) u_bench ();
endmodule
