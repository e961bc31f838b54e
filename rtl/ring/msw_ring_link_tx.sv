module msw_ring_link_tx
  import msw_pkg::*;
#(
    parameter int VC_DEPTH = 8,
    parameter int TIMEOUT = REPLAY_TIMEOUT,
    parameter int FAIL_LIMIT = REPLAY_FAIL_LIMIT
) (
    input logic clk,
    input logic rst_n,

    input logic up,
    input logic gen,
    input logic seen,
    input logic answer,
    input logic down_open,

    input  logic                           push_valid,
    input  flit_hdr_t                      push_hdr,
    input  logic      [FLIT_PAYLOAD_W-1:0] push_payload,
    output logic                           window_open,
    output logic      [               1:0] credit_ok,

    input logic                     peer_valid,
    input logic [   LINK_SEQ_W-1:0] peer_ack,
    input logic                     peer_nak,
    input logic [LINK_CREDIT_W-1:0] peer_credit0,
    input logic [LINK_CREDIT_W-1:0] peer_credit1,

    input logic [   LINK_SEQ_W-1:0] return_ack,
    input logic                     return_nak,
    input logic [LINK_CREDIT_W-1:0] return_credit0,
    input logic [LINK_CREDIT_W-1:0] return_credit1,

    output logic      drain_valid,
    output flit_hdr_t drain_hdr,
    input  logic      drain_go,

    output flit_t link_out,
    output logic  replay_fail
);

  localparam int INDEX_W = $clog2(REPLAY_DEPTH);
  localparam int ENTRY_W = $bits(flit_hdr_t) + FLIT_PAYLOAD_W;
  localparam int COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int TIMER_W = $clog2(TIMEOUT);
  localparam int FAIL_W = $clog2(FAIL_LIMIT + 1);

  typedef logic [LINK_SEQ_W-1:0] seq_t;

  // the flit a transmitter sends out of reset is an idle flit with sequence zero
  function automatic logic [CRC_W-1:0] zero_body_crc();
    logic [CRC_W-1:0] crc;
    crc = CRC_INIT;
    for (int i = 0; i < FLIT_BODY_W; i++) begin
      if (crc[CRC_W-1]) crc = {crc[CRC_W-2:0], 1'b0} ^ CRC_POLY;
      else crc = {crc[CRC_W-2:0], 1'b0};
    end
    return crc;
  endfunction

  localparam logic [CRC_W-1:0] RESET_CRC = zero_body_crc();

  logic [ENTRY_W-1:0] replay_entry[REPLAY_DEPTH];
  seq_t next_seq;
  seq_t ack_seq;
  seq_t tx_ptr;
  logic [1:0][COUNT_W-1:0] credits;
  logic [1:0][LINK_CREDIT_W-1:0] credit_seen;
  logic [TIMER_W-1:0] timer;
  logic [FAIL_W-1:0] fail_count;

  seq_t outstanding;
  seq_t ack_delta;
  logic ack_ok;
  logic progress;
  logic rewind;
  logic timeout;
  seq_t ack_next;
  seq_t tx_ptr_next;
  logic sending;
  logic [LINK_CREDIT_W-1:0] peer_credit[2];
  logic [LINK_CREDIT_W-1:0] credit_return[2];
  flit_body_t body;
  logic [CRC_W-1:0] body_crc;

  logic written;
  logic drained;

  // a down end takes every push and discards it
  assign outstanding = next_seq - ack_seq;
  assign window_open = rst_n && (up ? (outstanding < seq_t'(REPLAY_DEPTH)) : down_open);
  assign credit_ok[0] = rst_n && (!up || (credits[0] != '0));
  assign credit_ok[1] = rst_n && (!up || (credits[1] != '0));
  assign written = push_valid && up;

  // discard of the unacknowledged entries, oldest first
  assign drained = (ack_seq == next_seq);
  assign drain_valid = !up && !drained;
  assign drain_hdr = flit_hdr_t'(replay_entry[ack_seq[INDEX_W-1:0]][ENTRY_W-1-:$bits(flit_hdr_t)]);

  // acknowledgement from the paired receiver
  assign ack_delta = peer_ack - ack_seq;
  assign ack_ok = peer_valid && (ack_delta <= outstanding);
  assign progress = ack_ok && (ack_delta != '0);
  assign rewind = ack_ok && peer_nak;
  assign ack_next = ack_ok ? peer_ack : ack_seq;
  assign timeout = !progress && !rewind && (ack_next != next_seq) &&
      (timer == TIMER_W'(TIMEOUT - 1));
  assign sending = up && !answer && (tx_ptr != next_seq);

  // a rewind or an acknowledgement past the replay pointer wins over the advance
  always_comb begin
    tx_ptr_next = sending ? tx_ptr + 1'b1 : tx_ptr;
    if (rewind || timeout) tx_ptr_next = ack_next;
    else if (ack_ok && ((tx_ptr - ack_seq) < ack_delta)) tx_ptr_next = peer_ack;
  end

  // replay buffer
  always_ff @(posedge clk) begin
    if (written) replay_entry[next_seq[INDEX_W-1:0]] <= {push_hdr, push_payload};
  end

  // sequence state and timer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
      ack_seq <= '0;
      tx_ptr <= '0;
      timer <= '0;
      fail_count <= '0;
      replay_fail <= 1'b0;
    end else if (!up) begin
      if (drained) begin
        next_seq <= '0;
        ack_seq  <= '0;
      end else if (drain_go) begin
        ack_seq <= ack_seq + 1'b1;
      end
      tx_ptr <= '0;
      timer <= '0;
      fail_count <= '0;
      replay_fail <= 1'b0;
    end else begin
      if (written) next_seq <= next_seq + 1'b1;
      ack_seq <= ack_next;
      tx_ptr  <= tx_ptr_next;

      if (progress || rewind || timeout || (ack_next == next_seq)) timer <= '0;
      else timer <= timer + 1'b1;

      replay_fail <= 1'b0;
      if (progress) begin
        fail_count <= '0;
      end else if (timeout) begin
        if (fail_count == FAIL_W'(FAIL_LIMIT - 1)) begin
          fail_count  <= '0;
          replay_fail <= 1'b1;
        end else begin
          fail_count <= fail_count + 1'b1;
        end
      end
    end
  end

  // credits per vc
  assign peer_credit[0] = peer_credit0;
  assign peer_credit[1] = peer_credit1;

  for (genvar v = 0; v < 2; v++) begin : gen_credit
    assign credit_return[v] = peer_valid ? peer_credit[v] - credit_seen[v] : '0;

    always_ff @(posedge clk) begin
      if (!rst_n || !up) begin
        credits[v] <= COUNT_W'(VC_DEPTH);
        credit_seen[v] <= '0;
      end else begin
        credits[v] <= credits[v] + COUNT_W'(credit_return[v])
            - COUNT_W'(written && (push_hdr.vc == v));
        if (peer_valid) credit_seen[v] <= peer_credit[v];
      end
    end
  end

  // transmit stage
  // a down end sends reset flits, and an up end answers a reset flit of its own
  // generation that lacks peer-seen with one reset flit in place of the next flit
  always_comb begin
    body = '0;
    body.gen = gen;
    body.seq = tx_ptr;
    body.ack = return_ack;
    body.nak = return_nak;
    body.credit0 = return_credit0;
    body.credit1 = return_credit1;
    if (sending) begin
      body.data = 1'b1;
      {body.hdr, body.payload} = replay_entry[tx_ptr[INDEX_W-1:0]];
    end
    if (!up || answer) begin
      body = '0;
      body.gen = gen;
      body.rst = 1'b1;
      body.seen = up || seen;
    end
  end

  msw_crc16 #(
      .DATA_W(FLIT_BODY_W)
  ) u_crc (
      .data(body),
      .crc (body_crc)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_out.body <= '0;
      link_out.crc  <= RESET_CRC;
    end else begin
      link_out.body <= body;
      link_out.crc  <= body_crc;
    end
  end

endmodule
