module tb_common_fifo;

  localparam int CYCLES = 20000;
  localparam int FULL_RATE_CYCLES = 200;
  localparam int FLOP_CASES = 5;
  localparam int RAM_CASES = 3;
  localparam int CASES = FLOP_CASES + RAM_CASES;

  logic clk = 0;
  logic rst_n;
  logic full_rate;
  int   errors      [CASES];
  int   popped      [CASES];
  int   rate_errors;

  always #5 clk = ~clk;

  // register fifos, one per depth
  for (genvar d = 1; d <= FLOP_CASES; d++) begin : gen_depth
    tb_common_fifo_case #(
        .WIDTH(16),
        .DEPTH(d)
    ) u_case (
        .clk      (clk),
        .rst_n    (rst_n),
        .full_rate(full_rate),
        .errors   (errors[d-1]),
        .popped   (popped[d-1])
    );
  end

  // fifos over the register limit, on the RAM wrapper
  tb_common_fifo_case #(
      .WIDTH(528),
      .DEPTH(16)
  ) u_descriptors (
      .clk      (clk),
      .rst_n    (rst_n),
      .full_rate(full_rate),
      .errors   (errors[FLOP_CASES]),
      .popped   (popped[FLOP_CASES])
  );

  tb_common_fifo_case #(
      .WIDTH(300),
      .DEPTH(14)
  ) u_odd_depth (
      .clk      (clk),
      .rst_n    (rst_n),
      .full_rate(full_rate),
      .errors   (errors[FLOP_CASES+1]),
      .popped   (popped[FLOP_CASES+1])
  );

  tb_common_fifo_case #(
      .WIDTH(2100),
      .DEPTH(3)
  ) u_shallow (
      .clk      (clk),
      .rst_n    (rst_n),
      .full_rate(full_rate),
      .errors   (errors[FLOP_CASES+2]),
      .popped   (popped[FLOP_CASES+2])
  );

  initial begin
    int total;
    int started[CASES];
    rst_n = 0;
    full_rate = 0;
    rate_errors = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (CYCLES) @(posedge clk);

    // reset in the middle of traffic
    rst_n <= 0;
    @(posedge clk);
    rst_n <= 1;
    repeat (CYCLES) @(posedge clk);

    // every fifo of two or more entries moves a word a cycle at full rate
    full_rate <= 1;
    repeat (10) @(posedge clk);
    started = popped;
    repeat (FULL_RATE_CYCLES) @(posedge clk);
    for (int c = 1; c < CASES; c++) begin
      if (popped[c] - started[c] != FULL_RATE_CYCLES) begin
        rate_errors++;
        $display("case %0d: %0d words in %0d cycles at full rate", c, popped[c] - started[c],
                 FULL_RATE_CYCLES);
      end
    end

    total = popped.sum();
    if (total < CYCLES) begin
      rate_errors++;
      $display("only %0d words moved", total);
    end
    if (errors.sum() + rate_errors == 0) $display("TEST common_fifo PASS");
    else begin
      $display("TEST common_fifo FAIL %0d mismatches", errors.sum() + rate_errors);
      $error("common_fifo failed");
    end
    $finish;
  end

endmodule
