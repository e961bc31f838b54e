module msw_formal_ring_link
  import msw_pkg::*;
#(
    parameter int TAG_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             push_vc,
    input logic [TAG_W-1:0] push_tag,
    input logic [      1:0] pop,
    input logic             drop_forward,
    input logic             drop_return,
    input logic             mark
);

  localparam int VC_DEPTH = 8;
  localparam int COUNT_W = 6;

  typedef logic [LINK_SEQ_W-1:0] seq_t;
  typedef logic [LINK_CREDIT_W-1:0] credit_t;

  // stop a transmits on the forward link and receives the return link,
  // stop b receives the forward link and sends only link fields back
  logic                           a_window_open;
  logic      [               1:0] a_credit_ok;
  logic                           a_push;
  flit_hdr_t                      a_push_hdr;
  logic      [FLIT_PAYLOAD_W-1:0] a_push_payload;
  flit_t                          forward_out;
  flit_t                          forward_in;
  flit_t                          return_out;
  flit_t                          return_in;
  logic                           a_peer_valid;
  seq_t                           a_peer_ack;
  logic                           a_peer_nak;
  credit_t                        a_peer_credit0;
  credit_t                        a_peer_credit1;
  seq_t                           a_give_ack;
  logic                           a_give_nak;
  credit_t                        a_give_credit0;
  credit_t                        a_give_credit1;
  logic                           b_peer_valid;
  seq_t                           b_peer_ack;
  logic                           b_peer_nak;
  credit_t                        b_peer_credit0;
  credit_t                        b_peer_credit1;
  seq_t                           b_give_ack;
  logic                           b_give_nak;
  credit_t                        b_give_credit0;
  credit_t                        b_give_credit1;
  logic      [               1:0] head_valid;
  flit_hdr_t                      head_hdr          [2];
  logic      [FLIT_PAYLOAD_W-1:0] head_payload      [2];
  logic      [               1:0] a_head_valid;
  flit_hdr_t                      a_head_hdr        [2];
  logic      [FLIT_PAYLOAD_W-1:0] a_head_payload    [2];
  logic                           b_window_open;
  logic      [               1:0] b_credit_ok;
  logic      [               1:0] forward_crc_error;
  logic      [               1:0] return_crc_error;
  logic                           a_replay_fail;
  logic                           b_replay_fail;

  // pushes obey the window and the credits, as the router does
  assign a_push = push && a_window_open && a_credit_ok[push_vc];

  always_comb begin
    a_push_hdr = '0;
    a_push_hdr.vc = push_vc;
    a_push_payload = FLIT_PAYLOAD_W'(push_tag);
  end

  msw_ring_link_tx #(
      .VC_DEPTH(VC_DEPTH)
  ) u_a_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .up            (1'b1),
      .gen           (1'b0),
      .seen          (1'b0),
      .answer        (1'b0),
      .down_open     (1'b0),
      .push_valid    (a_push),
      .push_hdr      (a_push_hdr),
      .push_payload  (a_push_payload),
      .window_open   (a_window_open),
      .credit_ok     (a_credit_ok),
      .peer_valid    (a_peer_valid),
      .peer_ack      (a_peer_ack),
      .peer_nak      (a_peer_nak),
      .peer_credit0  (a_peer_credit0),
      .peer_credit1  (a_peer_credit1),
      .return_ack    (a_give_ack),
      .return_nak    (a_give_nak),
      .return_credit0(a_give_credit0),
      .return_credit1(a_give_credit1),
      .drain_valid   (),
      .drain_hdr     (),
      .drain_go      (1'b0),
      .link_out      (forward_out),
      .replay_fail   (a_replay_fail)
  );

  // a lost flit arrives with a bad check word
  always_comb begin
    forward_in = forward_out;
    if (drop_forward) forward_in.crc = ~forward_out.crc;
    return_in = return_out;
    if (drop_return) return_in.crc = ~return_out.crc;
  end

  // the check word generators are cut, and a receiver finds a bad check word
  // exactly on the flits lost on its link
  logic forward_lost;
  logic return_lost;

  always_ff @(posedge clk) begin
    forward_lost <= drop_forward;
    return_lost  <= drop_return;
  end

  always_comb begin
    assume ((u_b_rx.rx_crc == u_b_rx.rx_flit.crc) == !forward_lost);
    assume ((u_a_rx.rx_crc == u_a_rx.rx_flit.crc) == !return_lost);
  end

  msw_ring_link_rx #(
      .VC_DEPTH(VC_DEPTH)
  ) u_b_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .up            (1'b1),
      .gen           (1'b0),
      .link_in       (forward_in),
      .flit_good     (),
      .flit_rst      (),
      .flit_gen      (),
      .flit_seen     (),
      .peer_valid    (b_peer_valid),
      .peer_ack      (b_peer_ack),
      .peer_nak      (b_peer_nak),
      .peer_credit0  (b_peer_credit0),
      .peer_credit1  (b_peer_credit1),
      .return_ack    (b_give_ack),
      .return_nak    (b_give_nak),
      .return_credit0(b_give_credit0),
      .return_credit1(b_give_credit1),
      .head_valid    (head_valid),
      .head_hdr      (head_hdr),
      .head_payload  (head_payload),
      .head_pop      (pop),
      .held_valid    (),
      .drain_pop     (2'b00),
      .crc_error     (forward_crc_error)
  );

  msw_ring_link_tx #(
      .VC_DEPTH(VC_DEPTH)
  ) u_b_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .up            (1'b1),
      .gen           (1'b0),
      .seen          (1'b0),
      .answer        (1'b0),
      .down_open     (1'b0),
      .push_valid    (1'b0),
      .push_hdr      ('0),
      .push_payload  ('0),
      .window_open   (b_window_open),
      .credit_ok     (b_credit_ok),
      .peer_valid    (b_peer_valid),
      .peer_ack      (b_peer_ack),
      .peer_nak      (b_peer_nak),
      .peer_credit0  (b_peer_credit0),
      .peer_credit1  (b_peer_credit1),
      .return_ack    (b_give_ack),
      .return_nak    (b_give_nak),
      .return_credit0(b_give_credit0),
      .return_credit1(b_give_credit1),
      .drain_valid   (),
      .drain_hdr     (),
      .drain_go      (1'b0),
      .link_out      (return_out),
      .replay_fail   (b_replay_fail)
  );

  msw_ring_link_rx #(
      .VC_DEPTH(VC_DEPTH)
  ) u_a_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .up            (1'b1),
      .gen           (1'b0),
      .link_in       (return_in),
      .flit_good     (),
      .flit_rst      (),
      .flit_gen      (),
      .flit_seen     (),
      .peer_valid    (a_peer_valid),
      .peer_ack      (a_peer_ack),
      .peer_nak      (a_peer_nak),
      .peer_credit0  (a_peer_credit0),
      .peer_credit1  (a_peer_credit1),
      .return_ack    (a_give_ack),
      .return_nak    (a_give_nak),
      .return_credit0(a_give_credit0),
      .return_credit1(a_give_credit1),
      .head_valid    (a_head_valid),
      .head_hdr      (a_head_hdr),
      .head_payload  (a_head_payload),
      .head_pop      (2'b00),
      .held_valid    (),
      .drain_pop     (2'b00),
      .crc_error     (return_crc_error)
  );

  // reset in the first two cycles, so the input registers of the receivers settle
  logic [1:0] started = 2'b00;

  always_ff @(posedge clk) started <= {started[0], 1'b1};

  always_comb begin
    if (!started[1]) assume (!rst_n);
  end

  // flits of every vc sent and delivered
  logic [1:0]              delivered;
  logic [1:0][COUNT_W-1:0] in_flight;

  for (genvar v = 0; v < 2; v++) begin : gen_vc
    assign delivered[v] = head_valid[v] && pop[v];

    always_ff @(posedge clk) begin
      if (!rst_n) in_flight[v] <= '0;
      else
        in_flight[v] <= in_flight[v] + COUNT_W'(a_push && (push_vc == v)) - COUNT_W'(delivered[v]);
    end

    delivery_owed :
    assert property (@(posedge clk) !rst_n || !delivered[v] || (in_flight[v] != '0));

    delivered_on_own_vc :
    assert property (@(posedge clk) !rst_n || !head_valid[v] || (head_hdr[v].vc == v));
  end

  // one flit picked by the free input mark, with the flits of its vc ahead of it
  logic               tracked;
  logic               tracked_vc;
  logic [  TAG_W-1:0] tracked_tag;
  logic [COUNT_W-1:0] ahead;
  logic               tracked_out;

  assign tracked_out = tracked && delivered[tracked_vc] && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
    end else if (tracked) begin
      if (tracked_out) tracked <= 1'b0;
      else if (delivered[tracked_vc]) ahead <= ahead - 1'b1;
    end else if (a_push && mark) begin
      tracked <= 1'b1;
      tracked_vc <= push_vc;
      tracked_tag <= push_tag;
      ahead <= in_flight[push_vc] - COUNT_W'(delivered[push_vc]);
    end
  end

  tracked_flit_held :
  assert property (@(posedge clk) !rst_n || !tracked || (ahead < in_flight[tracked_vc]));

  tracked_flit_in_order :
  assert property (@(posedge clk) !rst_n || !tracked_out
      || (head_payload[tracked_vc] == FLIT_PAYLOAD_W'(tracked_tag)));

endmodule
