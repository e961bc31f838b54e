module tb_segdec_16 #(
    parameter int STORE_LANES = 16
);

  tb_segdec #(
      .PES        (16),
      .STORE_LANES(STORE_LANES)
  ) u_bench ();

endmodule
