module msw_sched_cov (
    input logic clk,
    input logic rst_n,
    input logic drain,
    input logic retry_waiting
);

  cov_drain_retry: cover property (@(posedge clk) rst_n && drain && retry_waiting);

endmodule

// a retry waits inside the scheduler, so its flag is taken from there
bind msw_sched_dispatch msw_sched_cov u_sched_cov (
    .clk(clk),
    .rst_n(rst_n),
    .drain(cfg.drain),
    .retry_waiting(retry_waiting)
);
