module msw_formal_ring_link_progress
  import msw_pkg::*;
#(
    parameter int VC_DEPTH = 8,
    parameter int REPLAY_TIMEOUT = 16,
    parameter int MAX_ERRORS = 0,
    parameter int FIRST_BOUND = 3,
    parameter int ERROR_BOUND = 7
) (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic       push_vc,
    input logic [1:0] pop,
    input logic       drop_forward,
    input logic       drop_return,
    input logic       mark
);

  localparam int AGE_W = 8;
  localparam int ERROR_W = 4;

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
    a_push_payload = '0;
  end

  msw_ring_link_tx #(
      .VC_DEPTH(VC_DEPTH),
      .TIMEOUT (REPLAY_TIMEOUT)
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
      .VC_DEPTH(VC_DEPTH),
      .TIMEOUT (REPLAY_TIMEOUT)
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

  // the receiver's buffers drain every cycle. A pushed flit already holds the
  // credit for its buffer entry, so this only keeps the search shallow.
  always_comb assume (pop == 2'b11);

  // corrupted flits on either link, at most MAX_ERRORS of them since reset
  logic [ERROR_W-1:0] errors;

  always_ff @(posedge clk) begin
    if (!rst_n) errors <= '0;
    else errors <= errors + ERROR_W'(drop_forward) + ERROR_W'(drop_return);
  end

  always_comb begin
    if (32'(errors) + 32'(drop_forward) + 32'(drop_return) > MAX_ERRORS) begin
      assume (!drop_forward && !drop_return);
    end
  end

  // one flit picked by mark is tracked by its sequence number from its push to
  // its acceptance into the receiver's buffer
  logic                  tracked;
  logic [LINK_SEQ_W-1:0] tracked_seq;
  logic [     AGE_W-1:0] age;
  logic                  arrived;

  assign arrived = tracked && u_b_rx.accept && (u_b_rx.rx_flit.body.seq == tracked_seq);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      age <= '0;
    end else if (tracked) begin
      if (arrived) tracked <= 1'b0;
      else if (age != '1) age <= age + 1'b1;
    end else if (a_push && mark) begin
      tracked <= 1'b1;
      tracked_seq <= u_a_tx.next_seq;
      age <= '0;
    end
  end

  // arrival within the first bound, plus a bound for every corrupted flit
  delivered_in_bound :
  assert property (@(posedge clk) !rst_n || !tracked
      || (32'(age) < FIRST_BOUND + ERROR_BOUND * 32'(errors)));

endmodule
