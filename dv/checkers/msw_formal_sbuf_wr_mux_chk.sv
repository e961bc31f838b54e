module msw_formal_sbuf_wr_mux_chk #(
    parameter int OUTSTANDING = 32
) (
    input logic clk,
    input logic rst_n,
    input logic first_valid,
    input logic first_ready,
    input logic first_ack,
    input logic second_valid,
    input logic second_ready,
    input logic second_ack,
    input logic merged_valid,
    input logic merged_ready,
    input logic merged_ack,
    input logic payload_of_issuer
);

  logic first_fire;
  logic second_fire;
  logic issue;

  assign first_fire  = first_valid && first_ready;
  assign second_fire = second_valid && second_ready;
  assign issue       = merged_valid && merged_ready;

  // issuer of every write in flight, oldest first
  logic        issuer         [OUTSTANDING];
  int unsigned write_index;
  int unsigned read_index;
  int unsigned pending;
  int unsigned first_pending;
  int unsigned second_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= 0;
      read_index <= 0;
      pending <= 0;
      first_pending <= 0;
      second_pending <= 0;
    end else begin
      if (issue) begin
        issuer[write_index] <= second_fire;
        write_index <= (write_index == OUTSTANDING - 1) ? 0 : write_index + 1;
      end
      if (merged_ack) read_index <= (read_index == OUTSTANDING - 1) ? 0 : read_index + 1;
      pending <= pending + 32'(issue) - 32'(merged_ack);
      first_pending <= first_pending + 32'(first_fire) - 32'(first_ack);
      second_pending <= second_pending + 32'(second_fire) - 32'(second_ack);
    end
  end

  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !first_ready && !second_ready && !merged_valid)
  else $error("%m: handshake open in reset");

  issue_from_one_client :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> (issue == (first_fire
      || second_fire)) && !(first_fire && second_fire))
  else $error("%m: merged write without exactly one client write");

  first_has_priority :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && second_fire |-> !first_valid)
  else $error("%m: second client taken while the first waits");

  payload_from_issuer :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && issue |-> payload_of_issuer)
  else $error("%m: merged write carries another client's fields");

  pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> pending <= OUTSTANDING)
  else $error("%m: %0d writes in flight", pending);

  ack_to_one_client :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (pending != 0) |->
      ((first_ack || second_ack) == merged_ack) && !(first_ack && second_ack))
  else $error("%m: ack not passed to exactly one client");

  pending_split :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> pending == first_pending
      + second_pending)
  else $error("%m: client counts do not add up");

  ack_to_issuer :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && merged_ack && (pending != 0) |->
      (issuer[read_index] ? second_ack : first_ack))
  else $error("%m: ack sent to the wrong client");

endmodule

bind msw_sbuf_wr_mux msw_formal_sbuf_wr_mux_chk #(
    .OUTSTANDING(OUTSTANDING)
) u_formal_sbuf_wr_mux_chk (
    .clk(clk),
    .rst_n(rst_n),
    .first_valid(first.req_valid),
    .first_ready(first.req_ready),
    .first_ack(first.ack),
    .second_valid(second.req_valid),
    .second_ready(second.req_ready),
    .second_ack(second.ack),
    .merged_valid(merged.req_valid),
    .merged_ready(merged.req_ready),
    .merged_ack(merged.ack),
    .payload_of_issuer(
        (first.req_valid && first.req_ready) ?
        ((merged.req_addr == first.req_addr) && (merged.req_data == first.req_data)
            && (merged.req_lanes == first.req_lanes) && (merged.req_spill == first.req_spill)) :
        ((merged.req_addr == second.req_addr) && (merged.req_data == second.req_data)
            && (merged.req_lanes == second.req_lanes) && (merged.req_spill == second.req_spill)))
);
