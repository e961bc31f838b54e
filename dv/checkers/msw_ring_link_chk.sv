module msw_ring_link_chk
  import msw_pkg::*;
#(
    parameter int VC_DEPTH = 8,
    parameter int FIRST_BOUND = 3,
    parameter int ERROR_BOUND = 7,
    parameter int REPLAY_TIMEOUT = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [LINK_SEQ_W-1:0] next_seq,
    input logic [LINK_SEQ_W-1:0] tx_ptr,
    input logic [3:0] credits0,
    input logic [3:0] credits1,
    input logic [LINK_CREDIT_W-1:0] credit_seen0,
    input logic [LINK_CREDIT_W-1:0] credit_seen1,
    input logic [$bits(flit_hdr_t)+FLIT_PAYLOAD_W-1:0] replay_entry[REPLAY_DEPTH],

    input logic [LINK_SEQ_W-1:0] expected,
    input logic accept,
    input flit_t rx_flit,
    input logic [$clog2(VC_DEPTH+1)-1:0] level0,
    input logic [$clog2(VC_DEPTH+1)-1:0] level1,
    input logic [LINK_CREDIT_W-1:0] freed0,
    input logic [LINK_CREDIT_W-1:0] freed1,

    // corrupted flits seen by the receivers of this link and of its return link
    input logic forward_error,
    input logic return_error,

    // pair ends of the sender and of the receiver
    input logic sender_down,
    input logic receiver_down
);

  localparam int ENTRY_W = $bits(flit_hdr_t) + FLIT_PAYLOAD_W;
  localparam int INDEX_W = $clog2(REPLAY_DEPTH);

  // flits sent once and not yet taken by the receiver, per vc
  function automatic int unaccepted(input int vc);
    flit_hdr_t hdr;
    int count;
    count = 0;
    for (logic [LINK_SEQ_W-1:0] s = expected; s != next_seq; s++) begin
      hdr = replay_entry[s[INDEX_W-1:0]][ENTRY_W-1-:$bits(flit_hdr_t)];
      if (hdr.vc == vc[0]) count++;
    end
    return count;
  endfunction

  int held[2];
  logic pair_up;

  // counts hold per generation, once both ends are up
  assign pair_up = !sender_down && !receiver_down;

  always_comb begin
    held[0] = int'(credits0) + unaccepted(0) + int'(level0) +
        int'(LINK_CREDIT_W'(freed0 - credit_seen0));
    held[1] = int'(credits1) + unaccepted(1) + int'(level1) +
        int'(LINK_CREDIT_W'(freed1 - credit_seen1));
  end

  receiver_behind_sender :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_up |-> LINK_SEQ_W'(next_seq - expected) <= LINK_SEQ_W'(REPLAY_DEPTH))
  else $error("%m: receiver expects %0d, sender next is %0d", expected, next_seq);

  credits_conserved_vc0 :
  assert property (@(posedge clk) disable iff (!rst_n) pair_up |-> held[0] == VC_DEPTH)
  else $error("%m: vc0 holds %0d credits", held[0]);

  credits_conserved_vc1 :
  assert property (@(posedge clk) disable iff (!rst_n) pair_up |-> held[1] == VC_DEPTH)
  else $error("%m: vc1 holds %0d credits", held[1]);

  accepted_as_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pair_up && accept) |-> ({rx_flit.body.hdr, rx_flit.body.payload} ==
                  replay_entry[expected[INDEX_W-1:0]]))
  else $error("%m: flit %0d taken with other contents than were sent", expected);

  // link progress: a pushed flit is accepted FIRST_BOUND cycles after its push
  // plus one cycle for every flit still to be sent ahead of it. Each corrupted
  // flit on the pair near the transfer may add a replay (ERROR_BOUND), the
  // replay timer and the resending of a full window ahead of the flit. A cycle
  // with an end down counts as a corrupted flit, and a flit pushed while the
  // sender is down is not tracked.
  localparam int HISTORY = 1024;
  localparam int PER_ERROR = ERROR_BOUND + REPLAY_TIMEOUT + REPLAY_DEPTH - 1;
  localparam int LOOKBACK = REPLAY_TIMEOUT + FIRST_BOUND + ERROR_BOUND;

  int                    cycle;
  int                    errors_total;
  int                    error_history[      HISTORY];
  int                    push_cycle   [1<<LINK_SEQ_W];
  int                    push_ahead   [1<<LINK_SEQ_W];
  logic [LINK_SEQ_W-1:0] next_seq_q;
  logic [LINK_SEQ_W-1:0] tx_ptr_q;
  int                    age;
  int                    errors_near;
  int                    bound;
  logic                  progress_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      errors_total = 0;
      next_seq_q = '0;
      tx_ptr_q = '0;
      foreach (error_history[k]) error_history[k] = 0;
    end else begin
      if (!sender_down && (next_seq != next_seq_q)) begin
        push_cycle[next_seq_q] = cycle - 1;
        push_ahead[next_seq_q] = int'(LINK_SEQ_W'(next_seq_q - tx_ptr_q));
      end
      next_seq_q = next_seq;
      tx_ptr_q   = tx_ptr;
      errors_total += int'(forward_error) + int'(return_error) + int'(!pair_up);
      error_history[cycle%HISTORY] = errors_total;
      cycle++;
    end
  end

  always_comb begin
    age = 0;
    errors_near = 0;
    bound = 0;
    progress_ok = 1'b1;
    if (accept) begin
      int since;
      age = cycle - push_cycle[expected] - 1;
      since = push_cycle[expected] - LOOKBACK;
      errors_near = errors_total + int'(forward_error) + int'(return_error) + int'(!pair_up) -
          ((since > 0) ? error_history[since%HISTORY] : 0);
      bound = FIRST_BOUND + push_ahead[expected] + PER_ERROR * errors_near;
      progress_ok = (age < HISTORY - LOOKBACK) && (age < bound);
    end
  end

  flit_accepted_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pair_up |-> progress_ok)
  else
    $error(
        "%m: flit %0d accepted %0d cycles after its push, bound %0d with %0d errors near",
        expected,
        age,
        bound,
        errors_near
    );

endmodule
