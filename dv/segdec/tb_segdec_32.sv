module tb_segdec_32 #(
    parameter int STORE_LANES = 16
);

  tb_segdec #(
      .PES        (32),
      .STORE_LANES(STORE_LANES)
  ) u_bench ();

endmodule
