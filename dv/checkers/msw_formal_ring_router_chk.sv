module msw_formal_ring_router_chk
  import msw_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input core_id_t                        core_id,
    input logic                            isolated,
    input logic                            dateline,
    input logic       [               1:0] head_valid,
    input flit_hdr_t                       head_hdr_0,
    input flit_hdr_t                       head_hdr_1,
    input logic       [FLIT_PAYLOAD_W-1:0] head_payload_0,
    input logic       [FLIT_PAYLOAD_W-1:0] head_payload_1,
    input logic       [               1:0] head_pop,
    input logic                            inject_valid,
    input logic                            inject_ready,
    input flit_hdr_t                       inject_hdr,
    input logic       [FLIT_PAYLOAD_W-1:0] inject_payload,
    input logic                            deliver_valid,
    input logic                            deliver_ready,
    input flit_hdr_t                       deliver_hdr,
    input logic       [FLIT_PAYLOAD_W-1:0] deliver_payload,
    input logic                            window_open,
    input logic       [               1:0] credit_ok,
    input logic                            push_valid,
    input flit_hdr_t                       push_hdr,
    input logic       [FLIT_PAYLOAD_W-1:0] push_payload,
    input logic                            drop,
    input flit_type_e                      drop_type,
    input core_id_t                        drop_dest,
    input logic                            deliver_load,
    input logic       [               1:0] deliver_grant,
    input logic       [               2:0] forward_grant,

    input logic [(1 << (SLOT_W + EPOCH_W))-1:0] blocked
);

  // where each head goes this cycle
  logic [1:0] local_head;
  logic [1:0] to_delivery;
  logic [1:0] to_link;
  logic [1:0] to_drop;
  logic       injected;
  logic [2:0] stale;
  logic [2:0] sent;

  assign local_head[0] = head_valid[0] && !isolated && (head_hdr_0.dest == core_id);
  assign local_head[1] = head_valid[1] && !isolated && (head_hdr_1.dest == core_id);
  assign to_delivery = deliver_load ? deliver_grant : '0;
  assign to_link = forward_grant[1:0];
  assign to_drop = {drop, 1'b0};
  assign injected = forward_grant[2];
  assign stale = {
    blocked[{inject_hdr.slot, inject_hdr.epoch}],
    blocked[{head_hdr_1.slot, head_hdr_1.epoch}],
    blocked[{head_hdr_0.slot, head_hdr_0.epoch}]
  };
  assign sent = {injected, to_link} & ~stale;

  for (genvar v = 0; v < 2; v++) begin : gen_fate
    pop_has_one_fate :
    assert property (@(posedge clk) disable iff (!rst_n) head_pop[v] == $onehot(
        {to_delivery[v], to_link[v], to_drop[v]}
    ) && $onehot0(
        {to_delivery[v], to_link[v], to_drop[v]}
    ))
    else $error("%m: vc%0d head popped without exactly one destination", v);

    pop_needs_head :
    assert property (@(posedge clk) disable iff (!rst_n) head_pop[v] |-> head_valid[v])
    else $error("%m: vc%0d popped while empty", v);

    delivered_only_here :
    assert property (@(posedge clk) disable iff (!rst_n) to_delivery[v] |-> local_head[v])
    else $error("%m: vc%0d head delivered at the wrong core", v);

    local_head_stays :
    assert property (@(posedge clk) disable iff (!rst_n) local_head[v] |-> !to_link[v] && !to_drop[v])
    else $error("%m: vc%0d head for this core sent on or dropped", v);
  end

  push_has_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid == $onehot(
      sent
  ) && $onehot0(
      {to_link, injected}
  ))
  else $error("%m: push without exactly one source");

  blocked_run_kept_out :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !blocked[{
    push_hdr.slot, push_hdr.epoch
  }])
  else $error("%m: flit of a blocked run pushed to the link");

  push_obeys_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> window_open && credit_ok[push_hdr.vc])
  else $error("%m: push without window or credit");

  vc0_forward :
  assert property (@(posedge clk) disable iff (!rst_n) to_link[0] |->
      (push_hdr.vc == dateline) && (push_hdr.dest == head_hdr_0.dest)
      && (push_hdr.ftype == head_hdr_0.ftype) && (push_hdr.slot == head_hdr_0.slot)
      && (push_hdr.epoch == head_hdr_0.epoch) && (push_payload == head_payload_0))
  else $error("%m: vc0 flit changed on its way through");

  vc1_forward :
  assert property (@(posedge clk) disable iff (!rst_n) to_link[1] |->
      push_hdr.vc && !dateline && (push_hdr.dest == head_hdr_1.dest)
      && (push_hdr.ftype == head_hdr_1.ftype) && (push_hdr.slot == head_hdr_1.slot)
      && (push_hdr.epoch == head_hdr_1.epoch) && (push_payload == head_payload_1))
  else $error("%m: vc1 flit changed on its way through or passed the dateline");

  injection :
  assert property (@(posedge clk) disable iff (!rst_n) injected |->
      inject_valid && inject_ready && !isolated && (push_hdr.vc == dateline)
      && (push_hdr.dest == inject_hdr.dest) && (push_hdr.ftype == inject_hdr.ftype)
      && (push_hdr.slot == inject_hdr.slot) && (push_hdr.epoch == inject_hdr.epoch)
      && (push_payload == inject_payload))
  else $error("%m: injected flit differs from the port");

  injection_taken :
  assert property (@(posedge clk) disable iff (!rst_n) inject_valid && inject_ready |-> injected)
  else $error("%m: injection accepted but not sent");

  drop_only_circled :
  assert property (@(posedge clk) disable iff (!rst_n) drop |->
      head_valid[1] && dateline && !local_head[1] && (drop_dest == head_hdr_1.dest)
      && (drop_type == head_hdr_1.ftype))
  else $error("%m: flit dropped that has not circled");

  delivery_held :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_valid && !deliver_ready |=>
      deliver_valid && $stable(
      deliver_hdr
  ) && $stable(
      deliver_payload
  ))
  else $error("%m: delivery changed before it was taken");

  delivery_for_this_core :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_valid |-> deliver_hdr.dest == core_id)
  else $error("%m: delivery for core %0d", deliver_hdr.dest);

  delivery_is_granted_head :
  assert property (@(posedge clk) disable iff (!rst_n) (to_delivery != '0) |=>
      deliver_valid && (deliver_hdr == $past(
      to_delivery[1] ? head_hdr_1 : head_hdr_0
  )) && (deliver_payload == $past(
      to_delivery[1] ? head_payload_1 : head_payload_0
  )))
  else $error("%m: delivery is not the granted head");

  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !inject_ready && !push_valid)
  else $error("%m: router open in reset");

endmodule

bind msw_ring_router msw_formal_ring_router_chk u_formal_ring_router_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_id        (core_id),
    .isolated       (isolated),
    .dateline       (dateline),
    .head_valid     (head_valid),
    .head_hdr_0     (head_hdr[0]),
    .head_hdr_1     (head_hdr[1]),
    .head_payload_0 (head_payload[0]),
    .head_payload_1 (head_payload[1]),
    .head_pop       (head_pop),
    .inject_valid   (inject_valid),
    .inject_ready   (inject_ready),
    .inject_hdr     (inject_hdr),
    .inject_payload (inject_payload),
    .deliver_valid  (deliver_valid),
    .deliver_ready  (deliver_ready),
    .deliver_hdr    (deliver_hdr),
    .deliver_payload(deliver_payload),
    .window_open    (window_open),
    .credit_ok      (credit_ok),
    .push_valid     (push_valid),
    .push_hdr       (push_hdr),
    .push_payload   (push_payload),
    .drop           (drop),
    .drop_type      (drop_type),
    .drop_dest      (drop_dest),
    .deliver_load   (deliver_load),
    .deliver_grant  (deliver_grant),
    .forward_grant  (forward_grant),
    .blocked        (blocked)
);
