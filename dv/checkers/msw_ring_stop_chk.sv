module msw_ring_stop_chk
  import msw_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      isolated,
    input logic      cw_tx_ready,
    input logic      ccw_tx_ready,
    input logic      cw_rx_valid,
    input logic      cw_rx_ready,
    input flit_hdr_t cw_rx_hdr,
    input logic      ccw_rx_valid,
    input logic      ccw_rx_ready,
    input flit_hdr_t ccw_rx_hdr,
    input core_id_t  core_id
);

  no_injection_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cw_tx_ready && !ccw_tx_ready)
  else $error("%m: injection accepted in reset");

  no_injection_when_isolated :
  assert property (@(posedge clk) disable iff (!rst_n) isolated |-> !cw_tx_ready && !ccw_tx_ready)
  else $error("%m: injection accepted by an isolated stop");

  no_new_delivery_when_isolated :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      isolated
  ) && isolated) |-> !$rose(
      cw_rx_valid
  ) && !$rose(
      ccw_rx_valid
  ))
  else $error("%m: delivery by an isolated stop");

  delivered_here :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_rx_valid -> cw_rx_hdr.dest == core_id) && (ccw_rx_valid -> ccw_rx_hdr.dest == core_id))
  else $error("%m: flit for another core delivered");

  msw_handshake_chk #(
      .WIDTH($bits(flit_hdr_t))
  ) u_cw_rx_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(cw_rx_valid),
      .ready(cw_rx_ready),
      .payload(cw_rx_hdr)
  );

  msw_handshake_chk #(
      .WIDTH($bits(flit_hdr_t))
  ) u_ccw_rx_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ccw_rx_valid),
      .ready(ccw_rx_ready),
      .payload(ccw_rx_hdr)
  );

endmodule

bind msw_ring_stop msw_ring_stop_chk u_ring_stop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .isolated(isolated),
    .cw_tx_ready(cw_tx.ready),
    .ccw_tx_ready(ccw_tx.ready),
    .cw_rx_valid(cw_rx.valid),
    .cw_rx_ready(cw_rx.ready),
    .cw_rx_hdr(cw_rx.hdr),
    .ccw_rx_valid(ccw_rx.valid),
    .ccw_rx_ready(ccw_rx.ready),
    .ccw_rx_hdr(ccw_rx.hdr),
    .core_id(core_id)
);
