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
    input core_id_t  core_id,

    // pair ends, index 0 the clockwise end
    input logic [1:0] down,
    input logic [1:0] drained,
    input logic [1:0] push_valid,
    input logic [1:0] drain_go,
    input logic [1:0] capture,
    input logic [1:0] report_valid,
    input logic [1:0] last_valid,
    input logic [5:0] last_tag       [2],
    input logic [5:0] push_tag       [2],
    input logic [5:0] drain_tag      [2],
    input logic [1:0] link_down,
    input logic       link_fail_valid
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

  // every discarded flit's slot and epoch is reported once per down period
  for (genvar d = 0; d < 2; d++) begin : gen_end
    push_discard_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        (down[d] && push_valid[d]) |-> capture[d] || (last_valid[d] && (push_tag[d] == last_tag[d])))
    else $error("%m: end %0d discarded a flit unreported", d);

    drain_discard_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_go[d] |-> capture[d] || (last_valid[d] && (drain_tag[d] == last_tag[d])))
    else $error("%m: end %0d emptied a buffer entry unreported", d);

    report_kept :
    assert property (@(posedge clk) disable iff (!rst_n) capture[d] |-> !report_valid[d])
    else $error("%m: end %0d report overwritten", d);

    restart_after_discards :
    assert property (@(posedge clk) disable iff (!rst_n) (down[d] && !drained[d]) |=> down[d])
    else $error("%m: end %0d restarted with flits held", d);

    down_shown :
    assert property (@(posedge clk) disable iff (!rst_n) link_down[d] == down[d])
    else $error("%m: end %0d state not on link_down", d);
  end

  report_sent :
  assert property (@(posedge clk) disable iff (!rst_n) (report_valid != '0) |=> link_fail_valid)
  else $error("%m: waiting report not sent");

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
    .core_id(core_id),
    .down({gen_dir[1].u_end.down, gen_dir[0].u_end.down}),
    .drained({gen_dir[1].u_end.drained, gen_dir[0].u_end.drained}),
    .push_valid({gen_dir[1].u_end.push_valid, gen_dir[0].u_end.push_valid}),
    .drain_go({gen_dir[1].u_end.drain_go, gen_dir[0].u_end.drain_go}),
    .capture({gen_dir[1].u_end.capture, gen_dir[0].u_end.capture}),
    .report_valid({gen_dir[1].u_end.report_valid, gen_dir[0].u_end.report_valid}),
    .last_valid({gen_dir[1].u_end.last_valid, gen_dir[0].u_end.last_valid}),
    .last_tag('{gen_dir[0].u_end.last_tag, gen_dir[1].u_end.last_tag}),
    .push_tag('{gen_dir[0].u_end.push_tag, gen_dir[1].u_end.push_tag}),
    .drain_tag('{gen_dir[0].u_end.drain_tag, gen_dir[1].u_end.drain_tag}),
    .link_down(link_down),
    .link_fail_valid(link_fail.valid)
);
