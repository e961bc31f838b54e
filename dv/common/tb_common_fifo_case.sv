module tb_common_fifo_case #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic full_rate,
    output int   errors,
    output int   popped
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [LEVEL_W-1:0] level;
  logic [  WIDTH-1:0] expected    [$];
  int                 in_percent;
  int                 out_percent;

  msw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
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

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom();
    return word;
  endfunction

  // source holds its word until taken, sink checks order
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 0;
      out_ready <= 0;
      popped <= 0;
      expected.delete();
      if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
        errors++;
        $display("%m: handshake open in reset");
      end
    end else begin
      if (32'(level) != expected.size()) begin
        errors++;
        $display("%m: level %0d, model holds %0d", level, expected.size());
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0 || out_data !== expected[0]) begin
          errors++;
          if (errors <= 10) $display("%m: popped %h, expected %h", out_data, expected[0]);
        end
        if (expected.size() != 0) void'(expected.pop_front());
        popped <= popped + 1;
      end
      if (in_valid && in_ready) expected.push_back(in_data);
      if (!in_valid || in_ready) begin
        in_valid <= full_rate || ($urandom_range(99) < in_percent);
        in_data  <= random_word();
      end
      out_ready <= full_rate || ($urandom_range(99) < out_percent);
    end
  end

  // traffic mix changes every thousand cycles
  always @(posedge clk) begin
    if (!rst_n || ($urandom_range(999) == 0)) begin
      in_percent  <= $urandom_range(100, 10);
      out_percent <= $urandom_range(100, 10);
    end
  end

  initial errors = 0;

endmodule
