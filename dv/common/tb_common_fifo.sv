module tb_common_fifo;

  localparam int WIDTH = 16;
  localparam int CYCLES = 20000;

  logic clk = 0;
  logic rst_n;
  int   errors = 0;

  always #5 clk = ~clk;

  // one fifo per depth, each with its own traffic
  for (genvar d = 1; d <= 5; d++) begin : gen_depth
    localparam int LEVEL_W = $clog2(d + 1);

    logic               in_valid;
    logic               in_ready;
    logic [  WIDTH-1:0] in_data;
    logic               out_valid;
    logic               out_ready;
    logic [  WIDTH-1:0] out_data;
    logic [LEVEL_W-1:0] level;
    logic [  WIDTH-1:0] expected    [$];
    logic [  WIDTH-1:0] next_data;
    int                 in_percent;
    int                 out_percent;
    int                 popped;

    msw_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(d)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .level    (level)
    );

    msw_handshake_chk #(
        .WIDTH(WIDTH)
    ) u_in_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (in_valid),
        .ready  (in_ready),
        .payload(in_data)
    );

    msw_handshake_chk #(
        .WIDTH(WIDTH)
    ) u_out_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (out_valid),
        .ready  (out_ready),
        .payload(out_data)
    );

    // source holds its word until taken, sink checks order
    always @(posedge clk) begin
      if (!rst_n) begin
        in_valid <= 0;
        out_ready <= 0;
        next_data <= WIDTH'(d << 12);
        popped <= 0;
        expected.delete();
        if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
          errors++;
          $display("depth %0d: handshake open in reset", d);
        end
      end else begin
        if (32'(level) != expected.size()) begin
          errors++;
          $display("depth %0d: level %0d, model holds %0d", d, level, expected.size());
        end
        if (out_valid && out_ready) begin
          if (expected.size() == 0 || out_data !== expected[0]) begin
            errors++;
            $display("depth %0d: popped %h, expected %p", d, out_data, expected);
          end
          if (expected.size() != 0) void'(expected.pop_front());
          popped <= popped + 1;
        end
        if (in_valid && in_ready) begin
          expected.push_back(in_data);
          next_data <= next_data + 1'b1;
        end
        if (!in_valid || in_ready) begin
          in_valid <= ($urandom_range(99) < in_percent);
          in_data  <= (in_valid && in_ready) ? next_data + 1'b1 : next_data;
        end
        out_ready <= ($urandom_range(99) < out_percent);
      end
    end

    // traffic mix changes every thousand cycles
    always @(posedge clk) begin
      if (!rst_n || ($urandom_range(999) == 0)) begin
        in_percent  <= $urandom_range(100, 10);
        out_percent <= $urandom_range(100, 10);
      end
    end
  end

  initial begin
    int total;
    rst_n = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (CYCLES) @(posedge clk);

    // reset in the middle of traffic
    rst_n <= 0;
    @(posedge clk);
    rst_n <= 1;
    repeat (CYCLES) @(posedge clk);

    total = gen_depth[1].popped + gen_depth[2].popped + gen_depth[3].popped +
        gen_depth[4].popped + gen_depth[5].popped;
    if (total < CYCLES) begin
      errors++;
      $display("only %0d words moved", total);
    end
    if (errors == 0) $display("TEST common_fifo PASS");
    else begin
      $display("TEST common_fifo FAIL %0d mismatches", errors);
      $error("common_fifo failed");
    end
    $finish;
  end

endmodule
