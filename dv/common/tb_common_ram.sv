module tb_common_ram;

  localparam int CASES = 12;

  logic clk = 0;
  int errors[CASES];
  logic [CASES-1:0] done;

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
      .LANES(8),
      .MACRO_DEPTH(2048),
      .MACRO_WIDTH(39)
  ) u_bank (
      .clk   (clk),
      .errors(errors[2]),
      .done  (done[2])
  );

  tb_common_ram_case #(
      .DEPTH(3000),
      .WIDTH(64),
      .LANES(2),
      .MACRO_DEPTH(2048),
      .MACRO_WIDTH(39)
  ) u_two_rows (
      .clk   (clk),
      .errors(errors[3]),
      .done  (done[3])
  );

  tb_common_ram_case #(
      .DEPTH(8192),
      .WIDTH(100),
      .LANES(1),
      .MACRO_DEPTH(2048),
      .MACRO_WIDTH(39)
  ) u_wide_deep (
      .clk   (clk),
      .errors(errors[4]),
      .done  (done[4])
  );

  // other platform shapes
  tb_common_ram_case #(
      .DEPTH(256),
      .WIDTH(256),
      .LANES(1),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(256)
  ) u_square (
      .clk   (clk),
      .errors(errors[5]),
      .done  (done[5])
  );

  tb_common_ram_case #(
      .DEPTH(64),
      .WIDTH(256),
      .LANES(2),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(128)
  ) u_wide_lanes (
      .clk   (clk),
      .errors(errors[6]),
      .done  (done[6])
  );

  tb_common_ram_case #(
      .DEPTH(128),
      .WIDTH(64),
      .LANES(1),
      .MACRO_DEPTH(128),
      .MACRO_WIDTH(64)
  ) u_one_macro (
      .clk   (clk),
      .errors(errors[7]),
      .done  (done[7])
  );

  tb_common_ram_case #(
      .DEPTH(256),
      .WIDTH(32),
      .LANES(1),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(32)
  ) u_narrow (
      .clk   (clk),
      .errors(errors[8]),
      .done  (done[8])
  );

  tb_common_ram_case #(
      .DEPTH(64),
      .WIDTH(84),
      .LANES(4),
      .MACRO_DEPTH(64),
      .MACRO_WIDTH(21)
  ) u_small_lanes (
      .clk   (clk),
      .errors(errors[9]),
      .done  (done[9])
  );

  tb_common_ram_case #(
      .DEPTH(512),
      .WIDTH(16),
      .LANES(2),
      .MACRO_DEPTH(512),
      .MACRO_WIDTH(8)
  ) u_bytes (
      .clk   (clk),
      .errors(errors[10]),
      .done  (done[10])
  );

  // side by side and in depth
  tb_common_ram_case #(
      .DEPTH(600),
      .WIDTH(192),
      .LANES(2),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(128)
  ) u_tiled (
      .clk   (clk),
      .errors(errors[11]),
      .done  (done[11])
  );

  initial begin
    int total;
    #10;
    wait (&done);
    #20;
    wait (&done);
    total = errors.sum();
    if (total == 0) $display("TEST common_ram PASS");
    else begin
      $display("TEST common_ram FAIL %0d mismatches", total);
      $error("common_ram failed");
    end
    $finish;
  end

endmodule
