module tb_tbcode_16;
  tb_tbcode #(.PES(16)) u_bench ();
endmodule

module tb_tbcode_32;
  tb_tbcode #(.PES(32)) u_bench ();
endmodule

module tb_tbcode_64;
  tb_tbcode #(.PES(64)) u_bench ();
endmodule

module tb_tbcode_64_narrow;
  tb_tbcode #(
      .PES(64),
      .TB_STORE_KIB(32)
  ) u_bench ();
endmodule

module tb_tbcode_16_narrow;
  tb_tbcode #(
      .PES(16),
      .TB_STORE_KIB(32)
  ) u_bench ();
endmodule

module tb_tbcode_64_store64;
  tb_tbcode #(
      .PES(64),
      .TB_STORE_KIB(64)
  ) u_bench ();
endmodule

module tb_tbcode_32_narrow;
  tb_tbcode #(
      .PES(32),
      .TB_STORE_KIB(32)
  ) u_bench ();
endmodule
