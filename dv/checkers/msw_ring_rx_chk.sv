module msw_ring_rx_chk
  import msw_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   up,
    input logic                   gen,
    input logic                   crc_ok,
    input logic                   current,
    input logic                   accept,
    input flit_t                  rx_flit,
    input logic  [LINK_SEQ_W-1:0] distance,
    input logic  [           1:0] fifo_in_ready,
    input logic  [           1:0] head_valid,
    input logic  [           1:0] held_valid,
    input logic                   peer_valid
);

  logic in_sequence;

  assign in_sequence = current && rx_flit.body.data && (distance == '0);

  in_sequence_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_sequence |-> fifo_in_ready[rx_flit.body.hdr.vc])
  else
    $error(
        "%m: flit %0d arrived on vc %0d with its buffer full", rx_flit.body.seq, rx_flit.body.hdr.vc
    );

  idle_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (current && !rx_flit.body.data) |-> distance <= LINK_SEQ_W'(REPLAY_DEPTH))
  else
    $error(
        "%m: idle flit with sequence %0d, %0d ahead of the receiver", rx_flit.body.seq, distance
    );

  // a down end delivers nothing and takes nothing
  down_delivers_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !up |-> (head_valid == '0) && !accept && !peer_valid)
  else $error("%m: a down end passed a flit on");

  // a restarted end holds nothing of the earlier generation, and takes only its own
  restart_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(!up) && up) |-> (held_valid == '0))
  else $error("%m: flits of the earlier generation held at the restart");

  accepts_own_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept || peer_valid) |-> crc_ok && !rx_flit.body.rst && (rx_flit.body.gen == gen))
  else $error("%m: flit of generation %0d taken in %0d", rx_flit.body.gen, gen);

endmodule

bind msw_ring_link_rx msw_ring_rx_chk u_ring_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .up(up),
    .gen(gen),
    .crc_ok(crc_ok),
    .current(current),
    .accept(accept),
    .rx_flit(rx_flit),
    .distance(distance),
    .fifo_in_ready(fifo_in_ready),
    .head_valid(head_valid),
    .held_valid(held_valid),
    .peer_valid(peer_valid)
);
