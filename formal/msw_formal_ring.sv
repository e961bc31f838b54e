module msw_formal_ring
  import msw_pkg::*;
#(
    parameter int STOPS = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [STOPS-1:0]      isolated,
    input logic [STOPS-1:0]      inject_valid,
    input logic [STOPS-1:0][1:0] inject_dest,
    input logic [STOPS-1:0]      deliver_ready,
    input logic [STOPS-1:0]      window_open,
    input logic [STOPS-1:0]      mark
);

  localparam int ENTRY_W = $bits(flit_hdr_t) + FLIT_PAYLOAD_W;
  localparam int LAST = STOPS - 1;

  // stop s feeds the vc buffers of stop s+1, one buffer per vc, as the links do
  logic      [STOPS-1:0][               1:0] head_valid;
  logic      [STOPS-1:0][               1:0] head_pop;
  logic      [STOPS-1:0][               1:0] buffer_ready;
  logic      [STOPS-1:0]                     push_valid;
  flit_hdr_t [STOPS-1:0]                     push_hdr;
  logic      [STOPS-1:0][FLIT_PAYLOAD_W-1:0] push_payload;
  logic      [STOPS-1:0]                     inject_ready;
  logic      [STOPS-1:0]                     deliver_valid;
  flit_hdr_t [STOPS-1:0]                     deliver_hdr;
  logic      [STOPS-1:0][FLIT_PAYLOAD_W-1:0] deliver_payload;
  logic      [STOPS-1:0]                     drop;
  logic      [STOPS-1:0]                     drop_marked;
  logic                                      marked_sent;

  for (genvar s = 0; s < STOPS; s++) begin : gen_stop
    localparam int PREV = (s + STOPS - 1) % STOPS;

    flit_hdr_t                      head_hdr    [2];
    logic      [FLIT_PAYLOAD_W-1:0] head_payload[2];
    flit_hdr_t                      inject_hdr;
    flit_type_e                     drop_type;
    core_id_t                       drop_dest;
    logic      [               1:0] credit_ok;

    // the flit picked by mark carries a one in bit 0 of its payload
    always_comb begin
      inject_hdr = '0;
      inject_hdr.dest = core_id_t'(inject_dest[s]);
    end

    for (genvar v = 0; v < 2; v++) begin : gen_vc
      logic [ENTRY_W-1:0] out_data;

      msw_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(2)
      ) u_buffer (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (push_valid[PREV] && (push_hdr[PREV].vc == v)),
          .in_ready (buffer_ready[PREV][v]),
          .in_data  ({push_hdr[PREV], push_payload[PREV]}),
          .out_valid(head_valid[s][v]),
          .out_ready(head_pop[s][v]),
          .out_data (out_data),
          /* verilator lint_off PINCONNECTEMPTY */
          .level    ()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      assign {head_hdr[v], head_payload[v]} = out_data;
    end

    assign credit_ok = rst_n ? buffer_ready[s] : '0;

    msw_ring_router u_router (
        .clk            (clk),
        .rst_n          (rst_n),
        .core_id        (core_id_t'(s)),
        .isolated       (isolated[s]),
        .dateline       (s == LAST),
        .head_valid     (head_valid[s]),
        .head_hdr       (head_hdr),
        .head_payload   (head_payload),
        .head_pop       (head_pop[s]),
        .inject_valid   (inject_valid[s]),
        .inject_ready   (inject_ready[s]),
        .inject_hdr     (inject_hdr),
        .inject_payload (FLIT_PAYLOAD_W'(mark[s] && !marked_sent)),
        .deliver_valid  (deliver_valid[s]),
        .deliver_ready  (deliver_ready[s]),
        .deliver_hdr    (deliver_hdr[s]),
        .deliver_payload(deliver_payload[s]),
        .window_open    (rst_n && window_open[s]),
        .credit_ok      (credit_ok),
        .push_valid     (push_valid[s]),
        .push_hdr       (push_hdr[s]),
        .push_payload   (push_payload[s]),
        .drop           (drop[s]),
        .drop_type      (drop_type),
        .drop_dest      (drop_dest),
        .blocked        ('0)
    );

    assign drop_marked[s] = drop[s] && head_payload[1][0];
  end

  // reset in the first cycle, and isolation does not change while flits travel
  logic                 started = 1'b0;
  logic [STOPS-1:0]     isolated_prev;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    isolated_prev <= isolated;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (isolated == isolated_prev);
    assume ((mark & (mark - 1'b1)) == '0);
  end

  // the one marked flit, from its injection on
  logic             [STOPS-1:0] marked_inject;
  logic             [STOPS-1:0] marked_push;
  logic             [STOPS-1:0] marked_deliver;
  logic                         marked_gone;
  logic                         marked_crossed;
  logic             [      1:0] marked_dest;
  logic                         marked_dest_healthy;

  for (genvar s = 0; s < STOPS; s++) begin : gen_marked
    assign marked_inject[s] = inject_valid[s] && inject_ready[s] && mark[s] && !marked_sent;
    assign marked_push[s] = push_valid[s] && push_payload[s][0];
    assign marked_deliver[s] = deliver_valid[s] && deliver_ready[s] && deliver_payload[s][0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_sent <= 1'b0;
      marked_gone <= 1'b0;
      marked_crossed <= 1'b0;
      marked_dest <= '0;
    end else begin
      if (marked_inject != '0) begin
        marked_sent <= 1'b1;
        for (int s = 0; s < STOPS; s++) if (marked_inject[s]) marked_dest <= inject_dest[s];
      end
      if ((marked_deliver != '0) || (drop_marked != '0)) marked_gone <= 1'b1;
      if (marked_push[LAST]) marked_crossed <= 1'b1;
    end
  end

  assign marked_dest_healthy = (32'(marked_dest) < STOPS) && !isolated[marked_dest];

  // delivered once, to its destination, or dropped once when its destination is
  // missing or isolated, and on vc1 exactly after the dateline link
  for (genvar s = 0; s < STOPS; s++) begin : gen_check
    marked_delivered_once :
    assert property (@(posedge clk) !rst_n || !marked_deliver[s] || (marked_sent && !marked_gone));

    marked_delivered_at_destination :
    assert property (@(posedge clk) !rst_n || !marked_deliver[s] || ((32'(marked_dest) == s) && !isolated[s]));

    marked_dropped_once :
    assert property (@(posedge clk) !rst_n || !drop_marked[s] || (marked_sent && !marked_gone));

    marked_never_dropped_while_healthy :
    assert property (@(posedge clk) !rst_n || !drop_marked[s] || !marked_dest_healthy);

    marked_vc_after_dateline :
    assert property (@(posedge clk) !rst_n || !marked_push[s] || (marked_inject[s] && !marked_sent)
        || (marked_sent && !marked_gone && (push_hdr[s].vc == (marked_crossed || (s == LAST)))));

    marked_injected_on_own_vc :
    assert property (@(posedge clk) !rst_n || !marked_inject[s] || (push_hdr[s].vc == (s == LAST)));
  end

  one_fate :
  assert property (@(posedge clk) !rst_n
      || ($countones(marked_deliver) + $countones(drop_marked) <= 1));

endmodule
