module msw_formal_sbuf_wr_mux
  import msw_pkg::*;
#(
    parameter int OUTSTANDING = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        first_valid,
    input sbuf_addr_t  first_addr,
    input sbuf_data_t  first_data,
    input sbuf_lanes_t first_lanes,
    input logic        first_spill,
    input logic        second_valid,
    input sbuf_addr_t  second_addr,
    input sbuf_data_t  second_data,
    input sbuf_lanes_t second_lanes,
    input logic        second_spill,
    input logic        merged_ready,
    input logic        merged_ack,
    input logic        mark
);

  localparam int COUNT_W = $clog2(OUTSTANDING + 1) + 1;

  msw_sbuf_wr_if first ();
  msw_sbuf_wr_if second ();
  msw_sbuf_wr_if merged ();

  assign first.req_valid = first_valid;
  assign first.req_addr = first_addr;
  assign first.req_data = first_data;
  assign first.req_lanes = first_lanes;
  assign first.req_spill = first_spill;
  assign second.req_valid = second_valid;
  assign second.req_addr = second_addr;
  assign second.req_data = second_data;
  assign second.req_lanes = second_lanes;
  assign second.req_spill = second_spill;
  assign merged.req_ready = merged_ready;
  assign merged.ack = merged_ack;

  msw_sbuf_wr_mux #(
      .OUTSTANDING(OUTSTANDING)
  ) u_mux (
      .clk   (clk),
      .rst_n (rst_n),
      .first (first),
      .second(second),
      .merged(merged),
      .in_flight()
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  logic first_fire;
  logic second_fire;
  logic issue;

  assign first_fire  = first.req_valid && first.req_ready;
  assign second_fire = second.req_valid && second.req_ready;
  assign issue       = merged.req_valid && merged.req_ready;

  // writes in flight, in total and per client
  logic [COUNT_W-1:0] pending;
  logic [COUNT_W-1:0] first_pending;
  logic [COUNT_W-1:0] second_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      first_pending <= '0;
      second_pending <= '0;
    end else begin
      pending <= pending + COUNT_W'(issue) - COUNT_W'(merged.ack);
      first_pending <= first_pending + COUNT_W'(first_fire) - COUNT_W'(first.ack);
      second_pending <= second_pending + COUNT_W'(second_fire) - COUNT_W'(second.ack);
    end
  end

  // the buffer acknowledges only writes it has taken
  always_comb begin
    if (rst_n && (pending == '0)) assume (!merged.ack);
  end

  // one write picked by the free input mark, with the count of acks due ahead of it
  logic               tracked;
  logic               tracked_second;
  logic [COUNT_W-1:0] ahead;
  logic               tracked_ack;

  assign tracked_ack = tracked && merged.ack && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      tracked_second <= 1'b0;
      ahead <= '0;
    end else if (tracked) begin
      if (tracked_ack) tracked <= 1'b0;
      else if (merged.ack) ahead <= ahead - 1'b1;
    end else if (issue && mark) begin
      tracked <= 1'b1;
      tracked_second <= second_fire;
      ahead <= pending - COUNT_W'(merged.ack);
    end
  end

  closed_in_reset :
  assert property (@(posedge clk) rst_n || (!first.req_ready && !second.req_ready
      && !merged.req_valid));

  issue_from_one_client :
  assert property (@(posedge clk) !rst_n || (issue == (first_fire || second_fire))
      && !(first_fire && second_fire));

  first_has_priority :
  assert property (@(posedge clk) !rst_n || !second_fire || !first.req_valid);

  payload_of_issuer :
  assert property (@(posedge clk) !rst_n || !issue || (first_fire ?
      (merged.req_addr == first.req_addr && merged.req_data == first.req_data
      && merged.req_lanes == first.req_lanes && merged.req_spill == first.req_spill) :
      (merged.req_addr == second.req_addr && merged.req_data == second.req_data
      && merged.req_lanes == second.req_lanes && merged.req_spill == second.req_spill)));

  pending_bound :
  assert property (@(posedge clk) !rst_n || (32'(pending) <= OUTSTANDING));

  ack_to_one_client :
  assert property (@(posedge clk) !rst_n || ((first.ack || second.ack) == merged.ack)
      && !(first.ack && second.ack));

  pending_split :
  assert property (@(posedge clk) !rst_n || (pending == first_pending + second_pending));

  first_ack_owed :
  assert property (@(posedge clk) !rst_n || !first.ack || (first_pending != '0));

  second_ack_owed :
  assert property (@(posedge clk) !rst_n || !second.ack || (second_pending != '0));

  tracked_write_held :
  assert property (@(posedge clk) !rst_n || !tracked || (ahead < pending));

  tracked_ack_to_issuer :
  assert property (@(posedge clk) !rst_n || !tracked_ack || (tracked_second ? second.ack :
      first.ack));

endmodule
