module msw_pass_result_chk
  import msw_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       clear,
    input logic       zdrop_on,
    input logic       last_core,
    input pass_t      passes,
    input logic       reduce_start,
    input pass_t      rows_sent,
    input logic       sum_valid,
    input logic       sum_ready,
    input zdrop_sum_t sum,
    input logic       sum_send,
    input zdrop_sum_t sum_held,
    input logic       sum_done,
    input zdrop_sum_t end_sum,
    input logic       tx_valid,
    input logic       tx_ready,
    input flit_hdr_t  tx_hdr,
    input logic       evt_valid,
    input core_evt_t  evt
);

  // summaries taken from the drop unit and band events sent since the start
  pass_t sums_taken;
  pass_t bands_sent;
  always_ff @(posedge clk) begin
    if (!rst_n || start || clear) begin
      sums_taken <= '0;
      bands_sent <= '0;
    end else begin
      if (sum_valid && sum_ready) sums_taken <= sums_taken + 1'b1;
      if (evt_valid && evt.kind == CORE_EVT_BAND) bands_sent <= bands_sent + 1'b1;
    end
  end

  summary_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) (sum_valid && sum_ready) |->
      (sum.pass == sums_taken))
  else $error("%m: summary of pass %0d taken as number %0d", sum.pass, sums_taken);

  nothing_after_last_summary :
  assert property (@(posedge clk) disable iff (!rst_n) sum_done |-> !(sum_valid && sum_ready))
  else $error("%m: summary taken after the last one");

  summary_after_rows :
  assert property (@(posedge clk) disable iff (!rst_n) (sum_valid && sum_ready && !last_core) |->
      (rows_sent > sum.pass))
  else $error("%m: summary of pass %0d ahead of its rows", sum.pass);

  summary_held :
  assert property (@(posedge clk) disable iff (!rst_n) (sum_send && !tx_ready) |=>
      (sum_send && $stable(
      sum_held
  )))
  else $error("%m: summary flit changed before it was taken");

  summary_not_from_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_valid && tx_hdr.ftype == FLIT_SUMMARY) |-> !last_core)
  else $error("%m: summary flit from the group's last core");

  // every pass's rows have left before the reduction
  rows_before_reduction :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reduce_start && !last_core && !zdrop_on) |-> (rows_sent == passes))
  else $error("%m: reduction after %0d of %0d passes of rows", rows_sent, passes);

  rows_before_zdrop_reduction :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reduce_start && sum_done && !last_core && zdrop_on) |-> (rows_sent == end_sum.pass + 1'b1))
  else
    $error(
        "%m: reduction after %0d passes of rows, last summary of pass %0d", rows_sent, end_sum.pass
    );

  // band events of a job with Z above 0 carry their pass's summary, and the result the last one
  band_summary_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (evt_valid && evt.kind == CORE_EVT_BAND && zdrop_on) |-> (evt.summary.pass == bands_sent))
  else
    $error(
        "%m: band event with the summary of pass %0d as number %0d", evt.summary.pass, bands_sent
    );

  result_after_last_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
      (evt_valid && evt.kind == CORE_EVT_RESULT && zdrop_on) |-> sum_done)
  else $error("%m: result before the last summary");

  // no band event after the one that reports the drop, and none for the last pass
  logic drop_sent;
  always_ff @(posedge clk) begin
    if (!rst_n || start || clear) drop_sent <= 1'b0;
    else if (evt_valid && evt.kind == CORE_EVT_BAND && evt.summary.dropped) drop_sent <= 1'b1;
  end

  band_until_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (evt_valid && evt.kind == CORE_EVT_BAND && zdrop_on) |->
      (!drop_sent && evt.summary.pass + 1'b1 < passes))
  else $error("%m: band event of pass %0d after the drop or at the last pass", evt.summary.pass);

endmodule

bind msw_pass_result msw_pass_result_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .clear       (clear),
    .zdrop_on    (zdrop_on),
    .last_core   (plan.last_core),
    .passes      (job.passes),
    .reduce_start(reduce_start),
    .rows_sent   (rows_sent),
    .sum_valid   (sum_valid),
    .sum_ready   (sum_ready),
    .sum         (sum),
    .sum_send    (sum_send),
    .sum_held    (sum_held),
    .sum_done    (sum_done),
    .end_sum     (end_sum),
    .tx_valid    (cw_tx.valid),
    .tx_ready    (cw_tx.ready),
    .tx_hdr      (cw_tx.hdr),
    .evt_valid   (evt_valid),
    .evt         (evt)
);
