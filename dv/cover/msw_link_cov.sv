module msw_link_rx_cov
  import msw_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input flit_t rx_flit,
    input logic  crc_error,
    input logic  return_nak
);

  // credit counts of the last good flit
  logic [LINK_CREDIT_W-1:0] credit0;
  logic [LINK_CREDIT_W-1:0] credit1;
  logic                     credit_moved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit0 <= '0;
      credit1 <= '0;
    end else if (!crc_error) begin
      credit0 <= rx_flit.body.credit0;
      credit1 <= rx_flit.body.credit1;
    end
  end

  // a single flipped bit leaves at most one credit field changed, so a
  // changed field in a corrupted flit is taken as a credit return it carried
  assign credit_moved = (rx_flit.body.credit0 != credit0) || (rx_flit.body.credit1 != credit1);

  cov_crc_error: cover property (@(posedge clk) rst_n && crc_error);
  cov_crc_consecutive: cover property (@(posedge clk) rst_n && crc_error ##1 crc_error);
  cov_crc_credit_return: cover property (@(posedge clk)
    rst_n && crc_error && credit_moved ##[1:32] return_nak);

endmodule

module msw_link_tx_cov (
    input logic clk,
    input logic rst_n,
    input logic rewind,
    input logic timeout
);

  cov_replay_nak: cover property (@(posedge clk) rst_n && rewind);
  cov_replay_timeout: cover property (@(posedge clk) rst_n && timeout);

endmodule

bind msw_ring_link_rx msw_link_rx_cov u_link_rx_cov (
    .clk(clk),
    .rst_n(rst_n),
    .rx_flit(rx_flit),
    .crc_error(crc_error),
    .return_nak(return_nak)
);

bind msw_ring_link_tx msw_link_tx_cov u_link_tx_cov (
    .clk(clk),
    .rst_n(rst_n),
    .rewind(rewind),
    .timeout(timeout)
);

module msw_router_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       isolated,
    input logic [1:0] head_valid,
    input logic [1:0] head_pop
);

  cov_isolated_bypass: cover property (@(posedge clk) rst_n && isolated && |(head_valid & head_pop));

endmodule

bind msw_ring_router msw_router_cov u_router_cov (
    .clk(clk),
    .rst_n(rst_n),
    .isolated(isolated),
    .head_valid(head_valid),
    .head_pop(head_pop)
);
