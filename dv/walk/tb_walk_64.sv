module tb_walk_64 #(
    parameter int TB_STORE_KIB = 32
);

  tb_walk #(
      .PES         (64),
      .TB_STORE_KIB(TB_STORE_KIB)
  ) bench ();

endmodule
