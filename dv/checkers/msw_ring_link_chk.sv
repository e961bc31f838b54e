module msw_ring_link_chk
  import msw_pkg::*;
#(
    parameter int VC_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [LINK_SEQ_W-1:0] next_seq,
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
    input logic [LINK_CREDIT_W-1:0] freed1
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

  always_comb begin
    held[0] = int'(credits0) + unaccepted(0) + int'(level0) +
        int'(LINK_CREDIT_W'(freed0 - credit_seen0));
    held[1] = int'(credits1) + unaccepted(1) + int'(level1) +
        int'(LINK_CREDIT_W'(freed1 - credit_seen1));
  end

  receiver_behind_sender :
  assert property (@(posedge clk) disable iff (!rst_n)
      LINK_SEQ_W'(next_seq - expected) <= LINK_SEQ_W'(REPLAY_DEPTH))
  else $error("%m: receiver expects %0d, sender next is %0d", expected, next_seq);

  credits_conserved_vc0 :
  assert property (@(posedge clk) disable iff (!rst_n) held[0] == VC_DEPTH)
  else $error("%m: vc0 holds %0d credits", held[0]);

  credits_conserved_vc1 :
  assert property (@(posedge clk) disable iff (!rst_n) held[1] == VC_DEPTH)
  else $error("%m: vc1 holds %0d credits", held[1]);

  accepted_as_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> ({rx_flit.body.hdr, rx_flit.body.payload} ==
                  replay_entry[expected[INDEX_W-1:0]]))
  else $error("%m: flit %0d taken with other contents than were sent", expected);

endmodule
