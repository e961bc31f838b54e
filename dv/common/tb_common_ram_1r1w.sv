module tb_common_ram_1r1w;

  localparam int CASES = 7;

  logic clk = 0;
  int errors[CASES];
  logic [CASES-1:0] done;

  always #5 clk = ~clk;

  // flops
  tb_common_ram_1r1w_case #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_small (
      .clk   (clk),
      .errors(errors[0]),
      .done  (done[0])
  );

  tb_common_ram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_flop_limit (
      .clk   (clk),
      .errors(errors[1]),
      .done  (done[1])
  );

  // one macro
  tb_common_ram_1r1w_case #(
      .DEPTH      (128),
      .WIDTH      (64),
      .MACRO_DEPTH(128),
      .MACRO_WIDTH(64)
  ) u_one_macro (
      .clk   (clk),
      .errors(errors[2]),
      .done  (done[2])
  );

  // macros side by side
  tb_common_ram_1r1w_case #(
      .DEPTH      (64),
      .WIDTH      (65),
      .MACRO_DEPTH(64),
      .MACRO_WIDTH(64)
  ) u_over_limit (
      .clk   (clk),
      .errors(errors[3]),
      .done  (done[3])
  );

  tb_common_ram_1r1w_case #(
      .DEPTH      (64),
      .WIDTH      (256),
      .MACRO_DEPTH(64),
      .MACRO_WIDTH(64)
  ) u_rows (
      .clk   (clk),
      .errors(errors[4]),
      .done  (done[4])
  );

  tb_common_ram_1r1w_case #(
      .DEPTH      (32),
      .WIDTH      (138),
      .MACRO_DEPTH(32),
      .MACRO_WIDTH(46)
  ) u_narrow (
      .clk   (clk),
      .errors(errors[5]),
      .done  (done[5])
  );

  // macros side by side and in depth
  tb_common_ram_1r1w_case #(
      .DEPTH      (300),
      .WIDTH      (100),
      .MACRO_DEPTH(128),
      .MACRO_WIDTH(64)
  ) u_deep (
      .clk   (clk),
      .errors(errors[6]),
      .done  (done[6])
  );

  initial begin
    int total;
    #10;
    wait (&done);
    total = errors.sum();
    if (total == 0) $display("TEST common_ram_1r1w PASS");
    else begin
      $display("TEST common_ram_1r1w FAIL %0d mismatches", total);
      $error("common_ram_1r1w failed");
    end
    $finish;
  end

endmodule
