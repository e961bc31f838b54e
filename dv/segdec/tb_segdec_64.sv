module tb_segdec_64 #(
    parameter int STORE_LANES = 16
);

  tb_segdec #(
      .PES        (64),
      .STORE_LANES(STORE_LANES)
  ) u_bench ();

endmodule
