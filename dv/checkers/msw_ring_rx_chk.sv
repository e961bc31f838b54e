module msw_ring_rx_chk
  import msw_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   crc_ok,
    input flit_t                  rx_flit,
    input logic  [LINK_SEQ_W-1:0] distance,
    input logic  [           1:0] fifo_in_ready
);

  logic in_sequence;

  assign in_sequence = crc_ok && rx_flit.body.data && (distance == '0);

  in_sequence_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_sequence |-> fifo_in_ready[rx_flit.body.hdr.vc])
  else
    $error(
        "%m: flit %0d arrived on vc %0d with its buffer full", rx_flit.body.seq, rx_flit.body.hdr.vc
    );

  idle_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (crc_ok && !rx_flit.body.data) |-> distance <= LINK_SEQ_W'(REPLAY_DEPTH))
  else
    $error(
        "%m: idle flit with sequence %0d, %0d ahead of the receiver", rx_flit.body.seq, distance
    );

endmodule

bind msw_ring_link_rx msw_ring_rx_chk u_ring_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .crc_ok(crc_ok),
    .rx_flit(rx_flit),
    .distance(distance),
    .fifo_in_ready(fifo_in_ready)
);
