module msw_core_evt_merge_chk (
    input logic clk,
    input logic rst_n,
    input logic first_valid,
    input logic second_valid,
    input logic first_in_ready,
    input logic second_in_ready
);

  // events carry no ready, so a full queue would lose one
  first_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid |-> first_in_ready);
  second_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) second_valid |-> second_in_ready);

endmodule

bind msw_core_evt_merge msw_core_evt_merge_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .first_valid(first_valid),
    .second_valid(second_valid),
    .first_in_ready(first_in_ready),
    .second_in_ready(second_in_ready)
);
