module msw_ring_tx_chk
  import msw_pkg::*;
#(
    parameter int VC_DEPTH = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       up,
    input logic                       answer,
    input logic                       push_valid,
    input flit_hdr_t                  push_hdr,
    input logic                       window_open,
    input logic      [           1:0] credit_ok,
    input logic                       peer_valid,
    input logic      [LINK_SEQ_W-1:0] peer_ack,
    input logic      [LINK_SEQ_W-1:0] next_seq,
    input logic      [LINK_SEQ_W-1:0] ack_seq,
    input logic      [LINK_SEQ_W-1:0] tx_ptr,
    input logic      [           3:0] credits0,
    input logic      [           3:0] credits1,
    input flit_t                      link_out
);

  logic [LINK_SEQ_W-1:0] outstanding;

  assign outstanding = next_seq - ack_seq;

  push_needs_window :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> window_open)
  else $error("%m: flit written into a full replay buffer");

  push_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (push_valid && up) |-> credit_ok[push_hdr.vc])
  else $error("%m: flit sent on vc %0d without a credit", push_hdr.vc);

  window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= LINK_SEQ_W'(REPLAY_DEPTH))
  else $error("%m: %0d flits outstanding", outstanding);

  pointer_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) up |-> (tx_ptr - ack_seq) <= outstanding)
  else $error("%m: replay pointer %0d outside the window %0d..%0d", tx_ptr, ack_seq, next_seq);

  ack_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_valid |-> LINK_SEQ_W'(peer_ack - ack_seq) <= outstanding)
  else $error("%m: acknowledgement %0d outside the window %0d..%0d", peer_ack, ack_seq, next_seq);

  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (credits0 <= 4'(VC_DEPTH)) && (credits1 <= 4'(VC_DEPTH)))
  else $error("%m: credit count above the buffer depth");

  // link failure
  no_counts_while_down :
  assert property (@(posedge clk) disable iff (!rst_n) !up |-> !peer_valid)
  else $error("%m: counts taken while down");

  down_sends_resets :
  assert property (@(posedge clk) disable iff (!rst_n)
      !up |=> link_out.body.rst && !link_out.body.data && (link_out.body.hdr == '0))
  else $error("%m: a down end sent other than a reset flit");

  only_answer_resets_when_up :
  assert property (@(posedge clk) disable iff (!rst_n) (up && !answer) |=> !link_out.body.rst)
  else $error("%m: an up end sent a reset flit unasked");

  restart_from_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      !up
  ) && up) |-> (next_seq == '0) && (ack_seq == '0) && (tx_ptr == '0) &&
      (credits0 == 4'(VC_DEPTH)) && (credits1 == 4'(VC_DEPTH)))
  else $error("%m: restart with sequence %0d, credits %0d and %0d", next_seq, credits0, credits1);

endmodule

bind msw_ring_link_tx msw_ring_tx_chk #(
    .VC_DEPTH(VC_DEPTH)
) u_ring_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .up(up),
    .answer(answer),
    .push_valid(push_valid),
    .push_hdr(push_hdr),
    .window_open(window_open),
    .credit_ok(credit_ok),
    .peer_valid(peer_valid),
    .peer_ack(peer_ack),
    .next_seq(next_seq),
    .ack_seq(ack_seq),
    .tx_ptr(tx_ptr),
    .credits0(credits[0]),
    .credits1(credits[1]),
    .link_out(link_out)
);
