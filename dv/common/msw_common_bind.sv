bind msw_fifo msw_fifo_chk #(
    .DEPTH  (DEPTH),
    .LEVEL_W($clog2(DEPTH + 1))
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .level    (level)
);
