module msw_handshake_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  // the first reset edge clears the source, so valid is checked from the next; the
  // sequence keeps no flop that a random start could set
  no_valid_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !valid)
  else $error("%m: valid asserted in reset");

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(valid))
  else $error("%m: valid unknown");

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n && valid && !ready) |=> valid)
  else $error("%m: valid dropped before ready");

  payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n && valid && !ready) |=> $stable(
      payload
  ))
  else $error("%m: payload changed while waiting for ready");

endmodule
