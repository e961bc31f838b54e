module msw_formal_fifo_chk #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [LEVEL_W-1:0] level
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // shadow copy of the words held, kept by its own pointers
  logic        [WIDTH-1:0] shadow      [DEPTH];
  int unsigned             write_index;
  int unsigned             read_index;
  int unsigned             held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= 0;
      read_index <= 0;
      held <= 0;
    end else begin
      if (push) begin
        shadow[write_index] <= in_data;
        write_index <= (write_index == DEPTH - 1) ? 0 : write_index + 1;
      end
      if (pop) read_index <= (read_index == DEPTH - 1) ? 0 : read_index + 1;
      held <= held + 32'(push) - 32'(pop);
    end
  end

  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid)
  else $error("%m: handshake open in reset");

  level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> 32'(level) <= DEPTH)
  else $error("%m: level %0d above depth", level);

  level_counts_words :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> 32'(level) == held)
  else $error("%m: level %0d, %0d words held", level, held);

  ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> in_ready == (32'(level) != DEPTH))
  else $error("%m: in_ready disagrees with level");

  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> out_valid == (level != '0))
  else $error("%m: out_valid disagrees with level");

  word_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pop && (held != 0) |->
      out_data == shadow[read_index])
  else $error("%m: popped %0h, expected %0h", out_data, shadow[read_index]);

endmodule

bind msw_fifo msw_formal_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W($clog2(DEPTH + 1))
) u_formal_fifo_chk (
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
