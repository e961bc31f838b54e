module msw_fifo_chk #(
    parameter int DEPTH   = 4,
    parameter int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [LEVEL_W-1:0] level
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;


  // registered handshakes settle one edge into reset
  no_transfer_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !in_ready && !out_valid)
  else $error("%m: handshake open in reset");

  level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> 32'(level) <= DEPTH)
  else $error("%m: level %0d above depth", level);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n && push) |-> 32'(level) < DEPTH)
  else $error("%m: push while full");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n && pop) |-> level != '0)
  else $error("%m: pop while empty");

  level_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n && $past(
      rst_n
  )) |-> level == $past(
      level
  ) + LEVEL_W'($past(
      push
  )) - LEVEL_W'($past(
      pop
  )))
  else $error("%m: level does not follow pushes and pops");

  out_valid_matches_level :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> out_valid == (level != '0))
  else $error("%m: out_valid disagrees with level");

endmodule
