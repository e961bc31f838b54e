module msw_ring_router
  import msw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input core_id_t core_id,
    input logic     isolated,
    input logic     dateline,

    input  logic      [               1:0] head_valid,
    input  flit_hdr_t                      head_hdr    [2],
    input  logic      [FLIT_PAYLOAD_W-1:0] head_payload[2],
    output logic      [               1:0] head_pop,

    input  logic                           inject_valid,
    output logic                           inject_ready,
    input  flit_hdr_t                      inject_hdr,
    input  logic      [FLIT_PAYLOAD_W-1:0] inject_payload,

    output logic                           deliver_valid,
    input  logic                           deliver_ready,
    output flit_hdr_t                      deliver_hdr,
    output logic      [FLIT_PAYLOAD_W-1:0] deliver_payload,

    input  logic                           window_open,
    input  logic      [               1:0] credit_ok,
    output logic                           push_valid,
    output flit_hdr_t                      push_hdr,
    output logic      [FLIT_PAYLOAD_W-1:0] push_payload,

    output logic       drop,
    output flit_type_e drop_type,
    output core_id_t   drop_dest,

    input logic [(1 << (SLOT_W + EPOCH_W))-1:0] blocked
);

  localparam int LOCAL = 2;

  logic [1:0] local_head;
  logic [1:0] through_head;
  logic [1:0] through_vc;
  logic       inject_vc;
  logic [1:0] deliver_request;
  logic [1:0] deliver_grant;
  logic       deliver_load;
  logic [1:0] forward_request;
  logic [2:0] forward_grant;
  logic       circled;
  logic [1:0] through_grant;
  logic       local_open;
  logic       local_turn;
  logic       local_take;

  logic [1:0] head_stale;
  logic       inject_stale;
  logic [2:0] stale;

  // heads for this core, heads passing through
  for (genvar v = 0; v < 2; v++) begin : gen_head
    assign local_head[v]   = head_valid[v] && !isolated && (head_hdr[v].dest == core_id);
    assign through_head[v] = head_valid[v] && !local_head[v];
  end

  // a flit leaves on vc1 once it crosses the dateline
  assign through_vc[0] = dateline;
  assign through_vc[1] = 1'b1;
  assign inject_vc = dateline;

  // a vc1 flit at the dateline has passed every stop without finding its core, so it
  // is dropped to keep it from holding vc1 for ever
  assign circled = through_head[1] && dateline;

  // local delivery
  assign deliver_request = local_head;
  assign deliver_load = !deliver_valid || deliver_ready;

  msw_rr_arb #(
      .N(2)
  ) u_deliver_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(deliver_request),
      .advance(deliver_load),
      .grant(deliver_grant)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) deliver_valid <= 1'b0;
    else if (deliver_load) deliver_valid <= |deliver_grant;
  end

  always_ff @(posedge clk) begin
    if (deliver_load && deliver_grant[1]) begin
      deliver_hdr <= head_hdr[1];
      deliver_payload <= head_payload[1];
    end else if (deliver_load && deliver_grant[0]) begin
      deliver_hdr <= head_hdr[0];
      deliver_payload <= head_payload[0];
    end
  end

  // forwarding and injection share the link; injection takes its turn after a through
  // flit passed it, and its ready never looks at its own valid, so a source may hold
  // valid back until ready without forming a loop
  assign forward_request[0] = through_head[0] && window_open && credit_ok[through_vc[0]];
  assign forward_request[1] = through_head[1] && !dateline && window_open && credit_ok[1];

  assign local_open = !isolated && rst_n && window_open && credit_ok[inject_vc];
  assign inject_ready = local_open && (local_turn || (forward_request == '0));
  assign local_take = inject_valid && inject_ready;

  msw_rr_arb #(
      .N(2)
  ) u_forward_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(forward_request),
      .advance(!local_take),
      .grant(through_grant)
  );

  assign forward_grant[1:0]   = local_take ? 2'b00 : through_grant;
  assign forward_grant[LOCAL] = local_take;

  always_ff @(posedge clk) begin
    if (!rst_n) local_turn <= 1'b0;
    else if (local_take) local_turn <= 1'b0;
    else if (inject_valid && (through_grant != '0)) local_turn <= 1'b1;
  end

  // a flit of a blocked run is taken from its queue and never reaches the transmitter
  for (genvar v = 0; v < 2; v++) begin : gen_stale
    assign head_stale[v] = blocked[{head_hdr[v].slot, head_hdr[v].epoch}];
  end
  assign inject_stale = blocked[{inject_hdr.slot, inject_hdr.epoch}];
  assign stale = {inject_stale, head_stale};

  assign push_valid = |(forward_grant & ~stale);

  always_comb begin
    push_hdr = inject_hdr;
    push_payload = inject_payload;
    push_hdr.vc = inject_vc;
    for (int v = 0; v < 2; v++) begin
      if (forward_grant[v]) begin
        push_hdr = head_hdr[v];
        push_payload = head_payload[v];
        push_hdr.vc = through_vc[v];
      end
    end
  end

  assign drop = circled;
  assign drop_type = head_hdr[1].ftype;
  assign drop_dest = head_hdr[1].dest;

  for (genvar v = 0; v < 2; v++) begin : gen_pop
    assign head_pop[v] = (deliver_load && deliver_grant[v]) || forward_grant[v] ||
        ((v == 1) && circled);
  end

endmodule
