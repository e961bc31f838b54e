module msw_slot_cov
  import msw_pkg::*;
  import msw_sched_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        host_abort,
    input slot_state_e state,
    input logic        dispatch,
    input logic        dispatch_retry,
    input logic        wdog_expired,
    input logic        settled
);

  // abort by the host in each phase of a job
  logic aborted;
  assign aborted = rst_n && host_abort;

  cov_abort_run: cover property (@(posedge clk) aborted && state == SLOT_RUN);
  cov_abort_walk: cover property (@(posedge clk) aborted && state == SLOT_WALK);
  cov_abort_flush: cover property (@(posedge clk) aborted && state == SLOT_FLUSH);
  cov_abort_flushed: cover property (@(posedge clk) aborted && state == SLOT_FLUSHED);
  cov_abort_stopping: cover property (@(posedge clk)
    aborted && (state == SLOT_STOP || state == SLOT_STOPPING || state == SLOT_QUIESCE));
  cov_abort_retry: cover property (@(posedge clk) aborted && state == SLOT_RETRY);
  cov_abort_complete: cover property (@(posedge clk) aborted && state == SLOT_COMPLETE);
  cov_abort_settle: cover property (@(posedge clk) aborted && state == SLOT_SETTLE);

  cov_retry_dispatch: cover property (@(posedge clk) rst_n && dispatch && dispatch_retry);
  cov_watchdog_walk: cover property (@(posedge clk) rst_n && wdog_expired && state == SLOT_WALK);
  cov_settle_wait: cover property (@(posedge clk) rst_n && state == SLOT_SETTLE && !settled);

endmodule

bind msw_sched_slot msw_slot_cov u_slot_cov (
    .clk(clk),
    .rst_n(rst_n),
    .host_abort(host_abort),
    .state(state),
    .dispatch(dispatch),
    .dispatch_retry(dispatch_retry),
    .wdog_expired(wdog_expired),
    .settled(settled)
);
