module tb_common_ram;

  logic clk = 0;
  int errors[5];
  logic done[5];

  always #5 clk = ~clk;

  // flop sizes
  tb_common_ram_case #(
      .DEPTH(16),
      .WIDTH(8),
      .LANES(1)
  ) u_small (
      .clk   (clk),
      .errors(errors[0]),
      .done  (done[0])
  );

  tb_common_ram_case #(
      .DEPTH(64),
      .WIDTH(64),
      .LANES(2)
  ) u_flop_limit (
      .clk   (clk),
      .errors(errors[1]),
      .done  (done[1])
  );

  // macro sizes
  tb_common_ram_case #(
      .DEPTH(2048),
      .WIDTH(312),
      .LANES(8)
  ) u_bank (
      .clk   (clk),
      .errors(errors[2]),
      .done  (done[2])
  );

  tb_common_ram_case #(
      .DEPTH(3000),
      .WIDTH(64),
      .LANES(2)
  ) u_two_rows (
      .clk   (clk),
      .errors(errors[3]),
      .done  (done[3])
  );

  tb_common_ram_case #(
      .DEPTH(8192),
      .WIDTH(100),
      .LANES(1)
  ) u_wide_deep (
      .clk   (clk),
      .errors(errors[4]),
      .done  (done[4])
  );

  initial begin
    int total;
    #10;
    wait (done[0] && done[1] && done[2] && done[3] && done[4]);
    #20;
    wait (done[0] && done[1] && done[2] && done[3] && done[4]);
    total = errors.sum();
    if (total == 0) $display("TEST common_ram PASS");
    else begin
      $display("TEST common_ram FAIL %0d mismatches", total);
      $error("common_ram failed");
    end
    $finish;
  end

endmodule
