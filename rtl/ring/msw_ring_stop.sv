module msw_ring_stop
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input logic clk,
    input logic rst_n,

    input core_id_t core_id,
    input logic     isolated,

    input logic   run_start,
    input slot_t  run_slot,
    input epoch_t run_epoch,

    input  flit_t cw_in,
    input  flit_t ccw_in,
    output flit_t cw_out,
    output flit_t ccw_out,

    msw_flit_stream_if.sink   cw_tx,
    msw_flit_stream_if.sink   ccw_tx,
    msw_flit_stream_if.source cw_rx,
    msw_flit_stream_if.source ccw_rx,

    output logic       [1:0] link_down,
    output link_fail_t       link_fail,
    output ras_evt_t         ras
);

  localparam int VC_DEPTH = 8;

  typedef struct packed {
    logic [LINK_SEQ_W-1:0]    ack;
    logic                     nak;
    logic [LINK_CREDIT_W-1:0] credit0;
    logic [LINK_CREDIT_W-1:0] credit1;
  } link_fields_t;

  // one bit per slot and epoch
  typedef logic [(1 << (SLOT_W + EPOCH_W))-1:0] run_mask_t;

  // index 0 is the clockwise direction, 1 the counter-clockwise one
  flit_t                             link_in        [2];
  flit_t                             link_out       [2];
  logic                              peer_valid     [2];
  link_fields_t                      peer           [2];
  link_fields_t                      give_back      [2];
  logic         [               1:0] head_valid     [2];
  flit_hdr_t                         head_hdr       [2] [2];
  logic         [FLIT_PAYLOAD_W-1:0] head_payload   [2] [2];
  logic         [               1:0] head_pop       [2];
  logic                              window_open    [2];
  logic         [               1:0] credit_ok      [2];
  logic                              push_valid     [2];
  flit_hdr_t                         push_hdr       [2];
  logic         [FLIT_PAYLOAD_W-1:0] push_payload   [2];
  logic         [               1:0] dateline;
  logic         [               1:0] crc_error;
  logic         [               1:0] replay_fail;
  logic         [               1:0] end_up;
  logic         [               1:0] end_gen;
  logic         [               1:0] end_seen;
  logic         [               1:0] end_answer;
  logic         [               1:0] down_open;
  logic         [               1:0] flit_good;
  logic         [               1:0] flit_rst;
  logic         [               1:0] flit_gen;
  logic         [               1:0] flit_seen;
  logic         [               1:0] tx_drain_valid;
  flit_hdr_t                         tx_drain_hdr   [2];
  logic         [               1:0] tx_drain_go;
  logic         [               1:0] rx_held_valid  [2];
  logic         [               1:0] rx_drain_pop   [2];
  logic         [               1:0] report_valid;
  slot_t                             report_slot    [2];
  epoch_t                            report_epoch   [2];
  core_id_t                          report_pair    [2];
  logic         [               1:0] report_take;
  logic         [               1:0] drop;
  flit_type_e                        drop_type      [2];
  core_id_t                          drop_dest      [2];
  run_mask_t                         blocked        [2];

  logic                              inject_valid   [2];
  logic                              inject_ready   [2];
  flit_hdr_t                         inject_hdr     [2];
  logic         [FLIT_PAYLOAD_W-1:0] inject_payload [2];
  logic                              deliver_valid  [2];
  logic                              deliver_ready  [2];
  flit_hdr_t                         deliver_hdr    [2];
  logic         [FLIT_PAYLOAD_W-1:0] deliver_payload[2];

  assign link_in[0] = cw_in;
  assign link_in[1] = ccw_in;
  assign cw_out = link_out[0];
  assign ccw_out = link_out[1];

  assign dateline[0] = (core_id == core_id_t'(NUM_CORES - 1));
  assign dateline[1] = (core_id == '0);

  // local ports
  assign inject_valid[0] = cw_tx.valid;
  assign inject_hdr[0] = cw_tx.hdr;
  assign inject_payload[0] = cw_tx.payload;
  assign cw_tx.ready = inject_ready[0];
  assign inject_valid[1] = ccw_tx.valid;
  assign inject_hdr[1] = ccw_tx.hdr;
  assign inject_payload[1] = ccw_tx.payload;
  assign ccw_tx.ready = inject_ready[1];

  assign cw_rx.valid = deliver_valid[0];
  assign cw_rx.hdr = deliver_hdr[0];
  assign cw_rx.payload = deliver_payload[0];
  assign deliver_ready[0] = cw_rx.ready;
  assign ccw_rx.valid = deliver_valid[1];
  assign ccw_rx.hdr = deliver_hdr[1];
  assign ccw_rx.payload = deliver_payload[1];
  assign deliver_ready[1] = ccw_rx.ready;

  assign report_pair[0] = core_id;
  assign report_pair[1] = (core_id == '0) ? core_id_t'(NUM_CORES - 1) : core_id - 1'b1;

  // a flit arriving in one direction acknowledges the other direction's link,
  // so every receiver is paired with the transmitter of the opposite direction,
  // and end d of a link pair holds transmitter d and receiver 1-d
  for (genvar d = 0; d < 2; d++) begin : gen_dir
    msw_ring_link_rx #(
        .VC_DEPTH(VC_DEPTH)
    ) u_rx (
        .clk(clk),
        .rst_n(rst_n),
        .up(end_up[1-d]),
        .gen(end_gen[1-d]),
        .link_in(link_in[d]),
        .flit_good(flit_good[d]),
        .flit_rst(flit_rst[d]),
        .flit_gen(flit_gen[d]),
        .flit_seen(flit_seen[d]),
        .peer_valid(peer_valid[d]),
        .peer_ack(peer[d].ack),
        .peer_nak(peer[d].nak),
        .peer_credit0(peer[d].credit0),
        .peer_credit1(peer[d].credit1),
        .return_ack(give_back[d].ack),
        .return_nak(give_back[d].nak),
        .return_credit0(give_back[d].credit0),
        .return_credit1(give_back[d].credit1),
        .head_valid(head_valid[d]),
        .head_hdr(head_hdr[d]),
        .head_payload(head_payload[d]),
        .head_pop(head_pop[d]),
        .held_valid(rx_held_valid[d]),
        .drain_pop(rx_drain_pop[1-d]),
        .crc_error(crc_error[d])
    );

    msw_ring_router u_router (
        .clk(clk),
        .rst_n(rst_n),
        .core_id(core_id),
        .isolated(isolated),
        .dateline(dateline[d]),
        .head_valid(head_valid[d]),
        .head_hdr(head_hdr[d]),
        .head_payload(head_payload[d]),
        .head_pop(head_pop[d]),
        .inject_valid(inject_valid[d]),
        .inject_ready(inject_ready[d]),
        .inject_hdr(inject_hdr[d]),
        .inject_payload(inject_payload[d]),
        .deliver_valid(deliver_valid[d]),
        .deliver_ready(deliver_ready[d]),
        .deliver_hdr(deliver_hdr[d]),
        .deliver_payload(deliver_payload[d]),
        .window_open(window_open[d]),
        .credit_ok(credit_ok[d]),
        .push_valid(push_valid[d]),
        .push_hdr(push_hdr[d]),
        .push_payload(push_payload[d]),
        .drop(drop[d]),
        .drop_type(drop_type[d]),
        .drop_dest(drop_dest[d]),
        .blocked(blocked[d])
    );

    msw_ring_link_tx #(
        .VC_DEPTH(VC_DEPTH),
        .TIMEOUT(REPLAY_TIMEOUT),
        .FAIL_LIMIT(REPLAY_FAIL_LIMIT)
    ) u_tx (
        .clk(clk),
        .rst_n(rst_n),
        .up(end_up[d]),
        .gen(end_gen[d]),
        .seen(end_seen[d]),
        .answer(end_answer[d]),
        .down_open(down_open[d]),
        .push_valid(push_valid[d]),
        .push_hdr(push_hdr[d]),
        .push_payload(push_payload[d]),
        .window_open(window_open[d]),
        .credit_ok(credit_ok[d]),
        .peer_valid(peer_valid[1-d]),
        .peer_ack(peer[1-d].ack),
        .peer_nak(peer[1-d].nak),
        .peer_credit0(peer[1-d].credit0),
        .peer_credit1(peer[1-d].credit1),
        .return_ack(give_back[1-d].ack),
        .return_nak(give_back[1-d].nak),
        .return_credit0(give_back[1-d].credit0),
        .return_credit1(give_back[1-d].credit1),
        .drain_valid(tx_drain_valid[d]),
        .drain_hdr(tx_drain_hdr[d]),
        .drain_go(tx_drain_go[d]),
        .link_out(link_out[d]),
        .replay_fail(replay_fail[d])
    );

    // the counter-clockwise end follows the peer's generation in a handshake
    msw_ring_link_end u_end (
        .clk(clk),
        .rst_n(rst_n),
        .replay_fail(replay_fail[d]),
        .flit_good(flit_good[1-d]),
        .flit_rst(flit_rst[1-d]),
        .flit_gen(flit_gen[1-d]),
        .flit_seen(flit_seen[1-d]),
        .down(link_down[d]),
        .up(end_up[d]),
        .gen(end_gen[d]),
        .seen(end_seen[d]),
        .answer(end_answer[d]),
        .down_open(down_open[d]),
        .tx_drain_valid(tx_drain_valid[d]),
        .tx_drain_hdr(tx_drain_hdr[d]),
        .tx_drain_go(tx_drain_go[d]),
        .rx_held_valid(rx_held_valid[1-d]),
        .rx_head_hdr(head_hdr[1-d]),
        .rx_drain_pop(rx_drain_pop[d]),
        .push_valid(push_valid[d]),
        .push_hdr(push_hdr[d]),
        .report_valid(report_valid[d]),
        .report_slot(report_slot[d]),
        .report_epoch(report_epoch[d]),
        .report_take(report_take[d]),
        .run_start(run_start),
        .run_slot(run_slot),
        .run_epoch(run_epoch),
        .blocked(blocked[d])
    );
  end

  // link events
  msw_ring_ras u_ras (
      .clk(clk),
      .rst_n(rst_n),
      .core_id(core_id),
      .crc_error(crc_error),
      .receiver_up({end_up[0], end_up[1]}),
      .drop(drop),
      .drop_type(drop_type),
      .drop_dest(drop_dest),
      .fail_valid(report_valid),
      .fail_slot(report_slot),
      .fail_epoch(report_epoch),
      .fail_pair(report_pair),
      .fail_take(report_take),
      .ras(ras),
      .link_fail(link_fail)
  );

endmodule
