module msw_formal_ring_pair
  import msw_pkg::*;
#(
    parameter int TIMEOUT = 4,
    parameter int FAIL_LIMIT = 1,
    parameter bit FOLLOW_COVER = 1'b0
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] push,
    input logic [1:0] push_vc,
    input logic [1:0] push_tag,
    input logic [1:0] pop_a,
    input logic [1:0] pop_b,
    input logic       drop_forward,
    input logic       drop_return,
    input logic [1:0] take
);

  localparam int VC_DEPTH = 8;
  localparam int COUNT_W = 6;

  typedef logic [LINK_SEQ_W-1:0] seq_t;
  typedef logic [LINK_CREDIT_W-1:0] credit_t;

  // end a is the clockwise end of the pair and sends on the forward link, end b the
  // counter-clockwise end, which follows the peer's generation
  logic                           a_window_open;
  logic      [               1:0] a_credit_ok;
  logic                           a_push;
  flit_hdr_t                      a_push_hdr;
  logic      [FLIT_PAYLOAD_W-1:0] a_push_payload;
  logic                           b_window_open;
  logic      [               1:0] b_credit_ok;
  logic                           b_push;
  flit_hdr_t                      b_push_hdr;
  logic      [FLIT_PAYLOAD_W-1:0] b_push_payload;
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
  logic      [               1:0] a_head_valid;
  flit_hdr_t                      a_head_hdr     [2];
  logic      [FLIT_PAYLOAD_W-1:0] a_head_payload [2];
  logic      [               1:0] b_head_valid;
  flit_hdr_t                      b_head_hdr     [2];
  logic      [FLIT_PAYLOAD_W-1:0] b_head_payload [2];
  logic      [               1:0] a_held_valid;
  logic      [               1:0] b_held_valid;
  logic      [               1:0] a_drain_pop;
  logic      [               1:0] b_drain_pop;
  logic                           a_crc_error;
  logic                           b_crc_error;
  logic                           a_replay_fail;
  logic                           b_replay_fail;
  logic                           a_flit_good;
  logic                           a_flit_rst;
  logic                           a_flit_gen;
  logic                           a_flit_seen;
  logic                           b_flit_good;
  logic                           b_flit_rst;
  logic                           b_flit_gen;
  logic                           b_flit_seen;
  logic                           a_down;
  logic                           a_up;
  logic                           a_gen;
  logic                           a_seen;
  logic                           a_answer;
  logic                           a_down_open;
  logic                           b_down;
  logic                           b_up;
  logic                           b_gen;
  logic                           b_seen;
  logic                           b_answer;
  logic                           b_down_open;
  logic                           a_drain_valid;
  flit_hdr_t                      a_drain_hdr;
  logic                           a_drain_go;
  logic                           b_drain_valid;
  flit_hdr_t                      b_drain_hdr;
  logic                           b_drain_go;
  logic                           a_report_valid;
  slot_t                          a_report_slot;
  epoch_t                         a_report_epoch;
  logic                           b_report_valid;
  slot_t                          b_report_slot;
  epoch_t                         b_report_epoch;

  // pushes obey the window and the credits, as the router does, and carry the
  // sender's generation in the payload
  assign a_push = push[0] && a_window_open && a_credit_ok[push_vc[0]];
  assign b_push = push[1] && b_window_open && b_credit_ok[push_vc[1]];

  always_comb begin
    a_push_hdr = '0;
    a_push_hdr.vc = push_vc[0];
    a_push_hdr.slot = slot_t'(push_tag);
    a_push_payload = FLIT_PAYLOAD_W'(a_gen);
    b_push_hdr = '0;
    b_push_hdr.vc = push_vc[1];
    b_push_hdr.slot = slot_t'(push_tag);
    b_push_payload = FLIT_PAYLOAD_W'(b_gen);
  end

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

  // end a
  msw_ring_link_tx #(
      .VC_DEPTH  (VC_DEPTH),
      .TIMEOUT   (TIMEOUT),
      .FAIL_LIMIT(FAIL_LIMIT)
  ) u_a_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .up            (a_up),
      .gen           (a_gen),
      .seen          (a_seen),
      .answer        (a_answer),
      .down_open     (a_down_open),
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
      .drain_valid   (a_drain_valid),
      .drain_hdr     (a_drain_hdr),
      .drain_go      (a_drain_go),
      .link_out      (forward_out),
      .replay_fail   (a_replay_fail)
  );

  msw_ring_link_rx #(
      .VC_DEPTH(VC_DEPTH)
  ) u_a_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .up            (a_up),
      .gen           (a_gen),
      .link_in       (return_in),
      .flit_good     (a_flit_good),
      .flit_rst      (a_flit_rst),
      .flit_gen      (a_flit_gen),
      .flit_seen     (a_flit_seen),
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
      .head_pop      (pop_a),
      .held_valid    (a_held_valid),
      .drain_pop     (a_drain_pop),
      .crc_error     (a_crc_error)
  );

  msw_ring_link_end u_a_end (
      .clk           (clk),
      .rst_n         (rst_n),
      .replay_fail   (a_replay_fail),
      .flit_good     (a_flit_good),
      .flit_rst      (a_flit_rst),
      .flit_gen      (a_flit_gen),
      .flit_seen     (a_flit_seen),
      .down          (a_down),
      .up            (a_up),
      .gen           (a_gen),
      .seen          (a_seen),
      .answer        (a_answer),
      .down_open     (a_down_open),
      .tx_drain_valid(a_drain_valid),
      .tx_drain_hdr  (a_drain_hdr),
      .tx_drain_go   (a_drain_go),
      .rx_held_valid (a_held_valid),
      .rx_head_hdr   (a_head_hdr),
      .rx_drain_pop  (a_drain_pop),
      .push_valid    (a_push),
      .push_hdr      (a_push_hdr),
      .report_valid  (a_report_valid),
      .report_slot   (a_report_slot),
      .report_epoch  (a_report_epoch),
      .report_take   (take[0]),
      .run_start     (1'b0),
      .run_slot      ('0),
      .run_epoch     ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .blocked       ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // end b
  msw_ring_link_tx #(
      .VC_DEPTH  (VC_DEPTH),
      .TIMEOUT   (TIMEOUT),
      .FAIL_LIMIT(FAIL_LIMIT)
  ) u_b_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .up            (b_up),
      .gen           (b_gen),
      .seen          (b_seen),
      .answer        (b_answer),
      .down_open     (b_down_open),
      .push_valid    (b_push),
      .push_hdr      (b_push_hdr),
      .push_payload  (b_push_payload),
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
      .drain_valid   (b_drain_valid),
      .drain_hdr     (b_drain_hdr),
      .drain_go      (b_drain_go),
      .link_out      (return_out),
      .replay_fail   (b_replay_fail)
  );

  msw_ring_link_rx #(
      .VC_DEPTH(VC_DEPTH)
  ) u_b_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .up            (b_up),
      .gen           (b_gen),
      .link_in       (forward_in),
      .flit_good     (b_flit_good),
      .flit_rst      (b_flit_rst),
      .flit_gen      (b_flit_gen),
      .flit_seen     (b_flit_seen),
      .peer_valid    (b_peer_valid),
      .peer_ack      (b_peer_ack),
      .peer_nak      (b_peer_nak),
      .peer_credit0  (b_peer_credit0),
      .peer_credit1  (b_peer_credit1),
      .return_ack    (b_give_ack),
      .return_nak    (b_give_nak),
      .return_credit0(b_give_credit0),
      .return_credit1(b_give_credit1),
      .head_valid    (b_head_valid),
      .head_hdr      (b_head_hdr),
      .head_payload  (b_head_payload),
      .head_pop      (pop_b),
      .held_valid    (b_held_valid),
      .drain_pop     (b_drain_pop),
      .crc_error     (b_crc_error)
  );

  msw_ring_link_end u_b_end (
      .clk           (clk),
      .rst_n         (rst_n),
      .replay_fail   (b_replay_fail),
      .flit_good     (b_flit_good),
      .flit_rst      (b_flit_rst),
      .flit_gen      (b_flit_gen),
      .flit_seen     (b_flit_seen),
      .down          (b_down),
      .up            (b_up),
      .gen           (b_gen),
      .seen          (b_seen),
      .answer        (b_answer),
      .down_open     (b_down_open),
      .tx_drain_valid(b_drain_valid),
      .tx_drain_hdr  (b_drain_hdr),
      .tx_drain_go   (b_drain_go),
      .rx_held_valid (b_held_valid),
      .rx_head_hdr   (b_head_hdr),
      .rx_drain_pop  (b_drain_pop),
      .push_valid    (b_push),
      .push_hdr      (b_push_hdr),
      .report_valid  (b_report_valid),
      .report_slot   (b_report_slot),
      .report_epoch  (b_report_epoch),
      .report_take   (take[1]),
      .run_start     (1'b0),
      .run_slot      ('0),
      .run_epoch     ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .blocked       ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // reset in the first two cycles, so the input registers of the receivers settle
  logic [1:0] started = 2'b00;

  always_ff @(posedge clk) started <= {started[0], 1'b1};

  always_comb begin
    if (!started[1]) assume (!rst_n);
  end

  // flits written and not yet accepted, per direction and vc, counted from the
  // sender's restart
  logic [1:0][COUNT_W-1:0] forward_open;
  logic [1:0][COUNT_W-1:0] return_open;
  logic [1:0]              b_accept_vc;
  logic [1:0]              a_accept_vc;
  logic                    pair_up;

  assign pair_up = a_up && b_up;

  for (genvar v = 0; v < 2; v++) begin : gen_vc
    assign b_accept_vc[v] = u_b_rx.accept && (u_b_rx.rx_flit.body.hdr.vc == v);
    assign a_accept_vc[v] = u_a_rx.accept && (u_a_rx.rx_flit.body.hdr.vc == v);

    always_ff @(posedge clk) begin
      if (!rst_n || a_down) forward_open[v] <= '0;
      else
        forward_open[v] <= forward_open[v] + COUNT_W'(a_push && (push_vc[0] == v)) -
            COUNT_W'(b_accept_vc[v]);
      if (!rst_n || b_down) return_open[v] <= '0;
      else
        return_open[v] <= return_open[v] + COUNT_W'(b_push && (push_vc[1] == v)) -
            COUNT_W'(a_accept_vc[v]);
    end

    forward_credits_conserved :
    assert property (@(posedge clk) !rst_n || !pair_up ||
        (COUNT_W'(u_a_tx.credits[v]) + forward_open[v] + COUNT_W'(u_b_rx.fifo_level[v]) +
         COUNT_W'(credit_t'(u_b_rx.freed[v] - u_a_tx.credit_seen[v])) == COUNT_W'(VC_DEPTH)));

    return_credits_conserved :
    assert property (@(posedge clk) !rst_n || !pair_up ||
        (COUNT_W'(u_b_tx.credits[v]) + return_open[v] + COUNT_W'(u_a_rx.fifo_level[v]) +
         COUNT_W'(credit_t'(u_a_rx.freed[v] - u_b_tx.credit_seen[v])) == COUNT_W'(VC_DEPTH)));

    // a delivered flit was written in the receiver's own generation
    b_delivers_own_generation :
    assert property (@(posedge clk) !rst_n || !b_head_valid[v] || (b_head_payload[v][0] == b_gen));

    a_delivers_own_generation :
    assert property (@(posedge clk) !rst_n || !a_head_valid[v] || (a_head_payload[v][0] == a_gen));
  end

  // a down end delivers nothing and takes no counts
  a_down_silent :
  assert property (@(posedge clk) !rst_n || a_up || ((a_head_valid == '0) && !a_peer_valid));

  b_down_silent :
  assert property (@(posedge clk) !rst_n || b_up || ((b_head_valid == '0) && !b_peer_valid));

  // two ends that are up agree on the generation
  same_generation :
  assert property (@(posedge clk) !rst_n || !pair_up || (a_gen == b_gen));

  // the handshake is reached: both ends down and up again, with a flit delivered after it
  logic a_was_down;
  logic b_was_down;
  logic delivered_after;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_was_down <= 1'b0;
      b_was_down <= 1'b0;
      delivered_after <= 1'b0;
    end else begin
      if (a_down) a_was_down <= 1'b1;
      if (b_down) b_was_down <= 1'b1;
      if (pair_up && a_was_down && b_was_down && ((b_head_valid & pop_b) != '0))
        delivered_after <= 1'b1;
    end
  end

  // a shorter timer fails the pair again while the peer is still down, which the
  // follow of a fresh reset needs, but it leaves no time for a delivery
  if (FOLLOW_COVER) begin : gen_follow_cover
    generation_followed :
    cover property (@(posedge clk) rst_n &&
        ((a_down && a_flit_good && a_flit_rst && (a_flit_gen != a_gen) && !a_flit_seen) ||
         (b_down && b_flit_good && b_flit_rst && (b_flit_gen != b_gen) && !b_flit_seen)));
  end else begin : gen_cover
    pair_restarted :
    cover property (@(posedge clk) rst_n && pair_up && a_was_down && b_was_down);

    delivery_after_restart :
    cover property (@(posedge clk) rst_n && delivered_after);

    report_raised :
    cover property (@(posedge clk) rst_n && a_report_valid && b_report_valid);
  end

endmodule
