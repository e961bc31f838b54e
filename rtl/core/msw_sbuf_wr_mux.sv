module msw_sbuf_wr_mux #(
    parameter int OUTSTANDING = 32
) (
    input logic clk,
    input logic rst_n,

    msw_sbuf_wr_if.server first,
    msw_sbuf_wr_if.server second,
    msw_sbuf_wr_if.client merged,

    output logic in_flight
);
  import msw_pkg::*;

  localparam int COUNT_W = $clog2(OUTSTANDING + 1);

  logic               pick_second;
  logic               issue;
  logic               owner_in_ready;
  logic               owner_out_valid;
  logic               owner_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] owner_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // first client wins, second waits
  assign pick_second = !first.req_valid;

  assign merged.req_valid = owner_in_ready && (first.req_valid || second.req_valid);
  assign merged.req_addr = pick_second ? second.req_addr : first.req_addr;
  assign merged.req_data = pick_second ? second.req_data : first.req_data;
  assign merged.req_lanes = pick_second ? second.req_lanes : first.req_lanes;
  assign merged.req_spill = pick_second ? second.req_spill : first.req_spill;

  assign first.req_ready = owner_in_ready && merged.req_ready;
  assign second.req_ready = owner_in_ready && merged.req_ready && pick_second;

  assign issue = merged.req_valid && merged.req_ready;

  // owner of each write in flight, acks return in order
  msw_fifo #(
      .WIDTH(1),
      .DEPTH(OUTSTANDING)
  ) u_owner (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(owner_in_ready),
      .in_data(pick_second),
      .out_valid(owner_out_valid),
      .out_ready(merged.ack),
      .out_data(owner_out_data),
      .level(owner_level)
  );

  assign first.ack  = merged.ack && owner_out_valid && !owner_out_data;
  assign second.ack = merged.ack && owner_out_valid && owner_out_data;

  assign in_flight  = owner_out_valid;

endmodule
