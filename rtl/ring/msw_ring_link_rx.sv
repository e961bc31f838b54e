module msw_ring_link_rx
  import msw_pkg::*;
#(
    parameter int VC_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic up,
    input logic gen,

    input flit_t link_in,

    output logic flit_good,
    output logic flit_rst,
    output logic flit_gen,
    output logic flit_seen,

    output logic                     peer_valid,
    output logic [   LINK_SEQ_W-1:0] peer_ack,
    output logic                     peer_nak,
    output logic [LINK_CREDIT_W-1:0] peer_credit0,
    output logic [LINK_CREDIT_W-1:0] peer_credit1,

    output logic [   LINK_SEQ_W-1:0] return_ack,
    output logic                     return_nak,
    output logic [LINK_CREDIT_W-1:0] return_credit0,
    output logic [LINK_CREDIT_W-1:0] return_credit1,

    output logic      [               1:0] head_valid,
    output flit_hdr_t                      head_hdr    [2],
    output logic      [FLIT_PAYLOAD_W-1:0] head_payload[2],
    input  logic      [               1:0] head_pop,

    output logic [1:0] held_valid,
    input  logic [1:0] drain_pop,

    output logic crc_error
);

  localparam int ENTRY_W = $bits(flit_hdr_t) + FLIT_PAYLOAD_W;

  typedef logic [LINK_SEQ_W-1:0] seq_t;

  flit_t rx_flit;
  logic rx_live;
  logic [CRC_W-1:0] rx_crc;
  logic crc_ok;
  logic current;
  seq_t expected;
  seq_t distance;
  logic in_gap;
  logic nak_pending;
  logic accept;
  logic gap;
  logic [1:0][LINK_CREDIT_W-1:0] freed;
  logic [1:0] fifo_in_ready;
  // levels are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][$clog2(VC_DEPTH+1)-1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // input register
  always_ff @(posedge clk) rx_flit <= link_in;

  always_ff @(posedge clk) begin
    if (!rst_n) rx_live <= 1'b0;
    else rx_live <= 1'b1;
  end

  msw_crc16 #(
      .DATA_W(FLIT_BODY_W)
  ) u_crc (
      .data(rx_flit.body),
      .crc (rx_crc)
  );

  // sequence check
  assign crc_ok = rx_live && (rx_crc == rx_flit.crc);
  assign crc_error = rx_live && !crc_ok;
  assign distance = rx_flit.body.seq - expected;

  // handshake fields to the end, and only non-reset flits of the current generation
  // count while up
  assign flit_good = crc_ok;
  assign flit_rst = rx_flit.body.rst;
  assign flit_gen = rx_flit.body.gen;
  assign flit_seen = rx_flit.body.seen;
  assign current = crc_ok && up && !rx_flit.body.rst && (rx_flit.body.gen == gen);

  // a flit that finds its buffer full is left unacknowledged and comes back in a replay
  assign accept = current && rx_flit.body.data && (distance == '0) &&
      fifo_in_ready[rx_flit.body.hdr.vc];

  // a resent flit can trail the expected sequence by a whole window, so a data
  // flit that far ahead is a duplicate, while an idle flit that far ahead is a loss
  always_comb begin
    if (rx_flit.body.data) gap = current && (distance != '0) && (distance < seq_t'(REPLAY_DEPTH));
    else gap = current && (distance != '0) && (distance <= seq_t'(REPLAY_DEPTH));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !up) begin
      expected <= '0;
      in_gap <= 1'b0;
      nak_pending <= 1'b0;
    end else begin
      nak_pending <= gap && !in_gap;
      if (accept) begin
        expected <= expected + 1'b1;
        in_gap   <= 1'b0;
      end else if (gap) begin
        in_gap <= 1'b1;
      end
    end
  end

  // link fields of every good flit go to the paired transmitter
  assign peer_valid = current;
  assign peer_ack = rx_flit.body.ack;
  assign peer_nak = rx_flit.body.nak;
  assign peer_credit0 = rx_flit.body.credit0;
  assign peer_credit1 = rx_flit.body.credit1;

  assign return_ack = expected;
  assign return_nak = nak_pending;
  assign return_credit0 = freed[0];
  assign return_credit1 = freed[1];

  // vc buffers, hidden from the router and emptied while down
  for (genvar v = 0; v < 2; v++) begin : gen_vc
    logic [ENTRY_W-1:0] out_data;
    logic               out_ready;

    assign out_ready = up ? head_pop[v] : drain_pop[v];

    msw_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(VC_DEPTH)
    ) u_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(accept && (rx_flit.body.hdr.vc == v)),
        .in_ready(fifo_in_ready[v]),
        .in_data({rx_flit.body.hdr, rx_flit.body.payload}),
        .out_valid(held_valid[v]),
        .out_ready(out_ready),
        .out_data(out_data),
        .level(fifo_level[v])
    );

    assign head_valid[v] = held_valid[v] && up;
    assign {head_hdr[v], head_payload[v]} = out_data;

    always_ff @(posedge clk) begin
      if (!rst_n || !up) freed[v] <= '0;
      else if (head_pop[v] && head_valid[v]) freed[v] <= freed[v] + 1'b1;
    end
  end

endmodule
