module msw_formal_ring_router
  import msw_pkg::*;
#(
    parameter int TAG_W = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input core_id_t              core_id,
    input logic                  isolated,
    input logic                  dateline,
    input logic      [      1:0] head_valid,
    input flit_hdr_t             head_hdr_0,
    input flit_hdr_t             head_hdr_1,
    input logic      [TAG_W-1:0] head_tag_0,
    input logic      [TAG_W-1:0] head_tag_1,
    input logic                  inject_valid,
    input flit_hdr_t             inject_hdr,
    input logic      [TAG_W-1:0] inject_tag,
    input logic                  deliver_ready,
    input logic                  window_open,
    input logic      [      1:0] credit_ok,
    input logic      [(1 << (SLOT_W + EPOCH_W))-1:0] blocked
);

  flit_hdr_t                      head_hdr       [2];
  logic      [FLIT_PAYLOAD_W-1:0] head_payload   [2];
  logic      [               1:0] head_pop;
  logic                           inject_ready;
  logic                           deliver_valid;
  flit_hdr_t                      deliver_hdr;
  logic      [FLIT_PAYLOAD_W-1:0] deliver_payload;
  logic                           push_valid;
  flit_hdr_t                      push_hdr;
  logic      [FLIT_PAYLOAD_W-1:0] push_payload;
  logic                           drop;
  flit_type_e                     drop_type;
  core_id_t                       drop_dest;

  assign head_hdr[0] = head_hdr_0;
  assign head_hdr[1] = head_hdr_1;
  assign head_payload[0] = FLIT_PAYLOAD_W'(head_tag_0);
  assign head_payload[1] = FLIT_PAYLOAD_W'(head_tag_1);

  msw_ring_router u_router (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_id        (core_id),
      .isolated       (isolated),
      .dateline       (dateline),
      .head_valid     (head_valid),
      .head_hdr       (head_hdr),
      .head_payload   (head_payload),
      .head_pop       (head_pop),
      .inject_valid   (inject_valid),
      .inject_ready   (inject_ready),
      .inject_hdr     (inject_hdr),
      .inject_payload (FLIT_PAYLOAD_W'(inject_tag)),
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
      .blocked        (blocked)
  );

  // reset in the first cycle, and the stop's position is fixed
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  core_id_t core_id_prev;
  logic     dateline_prev;

  always_ff @(posedge clk) begin
    core_id_prev  <= core_id;
    dateline_prev <= dateline;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume ((core_id == core_id_prev) && (dateline == dateline_prev));
    // the link layer opens only out of reset
    if (!rst_n) assume (!window_open && (credit_ok == '0));
  end

  // the vc buffer heads and the injection source hold until taken
  flit_hdr_t              head_hdr_prev    [2];
  logic      [ TAG_W-1:0] head_tag_prev    [2];
  logic      [       1:0] head_waiting;
  logic                   inject_waiting;
  flit_hdr_t              inject_hdr_prev;
  logic      [ TAG_W-1:0] inject_tag_prev;

  always_ff @(posedge clk) begin
    head_waiting <= rst_n ? (head_valid & ~head_pop) : '0;
    head_hdr_prev[0] <= head_hdr_0;
    head_hdr_prev[1] <= head_hdr_1;
    head_tag_prev[0] <= head_tag_0;
    head_tag_prev[1] <= head_tag_1;
    inject_waiting <= rst_n && inject_valid && !inject_ready;
    inject_hdr_prev <= inject_hdr;
    inject_tag_prev <= inject_tag;
  end

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      if (head_waiting[v]) begin
        assume (head_valid[v]);
        assume (head_hdr[v] == head_hdr_prev[v]);
      end
    end
    if (head_waiting[0]) assume (head_tag_0 == head_tag_prev[0]);
    if (head_waiting[1]) assume (head_tag_1 == head_tag_prev[1]);
    if (inject_waiting) assume (inject_valid && (inject_hdr == inject_hdr_prev)
        && (inject_tag == inject_tag_prev));
  end

  // where each head goes this cycle
  logic [1:0] local_head;
  logic [1:0] to_delivery;
  logic [1:0] to_link;
  logic [1:0] to_drop;
  logic       injected;
  logic [2:0] stale;
  logic [2:0] sent;

  for (genvar v = 0; v < 2; v++) begin : gen_fate
    assign local_head[v]  = head_valid[v] && !isolated && (head_hdr[v].dest == core_id);
    assign to_delivery[v] = u_router.deliver_load && u_router.deliver_grant[v];
    assign to_link[v]     = u_router.forward_grant[v];
    assign to_drop[v]     = (v == 1) && drop;

    // every head leaves exactly once, by delivery, by the link or by the drop
    pop_has_one_fate :
    assert property (@(posedge clk) !rst_n
        || (head_pop[v] == (32'(to_delivery[v]) + 32'(to_link[v]) + 32'(to_drop[v]) == 1))
        && ((32'(to_delivery[v]) + 32'(to_link[v]) + 32'(to_drop[v])) <= 1));

    pop_needs_head :
    assert property (@(posedge clk) !rst_n || !head_pop[v] || head_valid[v]);

    // a head for this core is delivered here and nowhere else
    delivered_only_here :
    assert property (@(posedge clk) !rst_n || !to_delivery[v] || local_head[v]);

    local_head_stays :
    assert property (@(posedge clk) !rst_n || !local_head[v] || (!to_link[v] && !to_drop[v]));
  end

  assign injected = u_router.forward_grant[2];

  // a flit of a blocked run leaves its queue without a push
  assign stale = {blocked[{inject_hdr.slot, inject_hdr.epoch}],
                  blocked[{head_hdr_1.slot, head_hdr_1.epoch}],
                  blocked[{head_hdr_0.slot, head_hdr_0.epoch}]};
  assign sent = {injected, to_link} & ~stale;

  // a forwarded flit keeps its header and payload and leaves on vc1 after the dateline
  push_has_one_source :
  assert property (@(posedge clk) !rst_n
      || (push_valid == ((32'(sent[0]) + 32'(sent[1]) + 32'(sent[2])) == 1))
      && ((32'(to_link[0]) + 32'(to_link[1]) + 32'(injected)) <= 1));

  blocked_run_kept_out :
  assert property (@(posedge clk) !rst_n || !push_valid
      || !blocked[{push_hdr.slot, push_hdr.epoch}]);

  push_obeys_link :
  assert property (@(posedge clk) !rst_n || !push_valid
      || (window_open && credit_ok[push_hdr.vc]));

  vc0_forward :
  assert property (@(posedge clk) !rst_n || !to_link[0]
      || ((push_hdr.vc == dateline) && (push_hdr.dest == head_hdr_0.dest)
      && (push_hdr.ftype == head_hdr_0.ftype) && (push_hdr.slot == head_hdr_0.slot)
      && (push_hdr.epoch == head_hdr_0.epoch)
      && (push_payload == FLIT_PAYLOAD_W'(head_tag_0))));

  vc1_forward :
  assert property (@(posedge clk) !rst_n || !to_link[1]
      || ((push_hdr.vc == 1'b1) && !dateline && (push_hdr.dest == head_hdr_1.dest)
      && (push_hdr.ftype == head_hdr_1.ftype) && (push_hdr.slot == head_hdr_1.slot)
      && (push_hdr.epoch == head_hdr_1.epoch)
      && (push_payload == FLIT_PAYLOAD_W'(head_tag_1))));

  injection :
  assert property (@(posedge clk) !rst_n || !injected
      || (inject_valid && inject_ready && !isolated && (push_hdr.vc == dateline)
      && (push_hdr.dest == inject_hdr.dest) && (push_hdr.ftype == inject_hdr.ftype)
      && (push_hdr.slot == inject_hdr.slot) && (push_hdr.epoch == inject_hdr.epoch)
      && (push_payload == FLIT_PAYLOAD_W'(inject_tag))));

  injection_taken :
  assert property (@(posedge clk) !rst_n || !(inject_valid && inject_ready) || injected);

  // only a vc1 flit at the dateline that is not for this core is dropped
  drop_only_circled :
  assert property (@(posedge clk) !rst_n || !drop
      || (head_valid[1] && dateline && !local_head[1] && (drop_dest == head_hdr_1.dest)
      && (drop_type == head_hdr_1.ftype)));

  // the delivery register holds a flit for this core until it is taken
  logic                      deliver_hold;
  flit_hdr_t                 deliver_hdr_prev;
  logic [FLIT_PAYLOAD_W-1:0] deliver_payload_prev;

  always_ff @(posedge clk) begin
    deliver_hold <= rst_n && deliver_valid && !deliver_ready;
    deliver_hdr_prev <= deliver_hdr;
    deliver_payload_prev <= deliver_payload;
  end

  delivery_held :
  assert property (@(posedge clk) !rst_n || !deliver_hold
      || (deliver_valid && (deliver_hdr == deliver_hdr_prev)
      && (deliver_payload == deliver_payload_prev)));

  delivery_for_this_core :
  assert property (@(posedge clk) !rst_n || !deliver_valid || (deliver_hdr.dest == core_id));

  // the delivered flit is the head that was granted
  logic                      loaded;
  flit_hdr_t                 loaded_hdr;
  logic [FLIT_PAYLOAD_W-1:0] loaded_payload;

  always_ff @(posedge clk) begin
    loaded <= rst_n && (to_delivery != '0);
    loaded_hdr <= to_delivery[1] ? head_hdr_1 : head_hdr_0;
    loaded_payload <= FLIT_PAYLOAD_W'(to_delivery[1] ? head_tag_1 : head_tag_0);
  end

  delivery_is_granted_head :
  assert property (@(posedge clk) !rst_n || !loaded
      || (deliver_valid && (deliver_hdr == loaded_hdr) && (deliver_payload == loaded_payload)));

  closed_in_reset :
  assert property (@(posedge clk) rst_n || (!inject_ready && !push_valid));

endmodule
