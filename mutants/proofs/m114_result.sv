module m114_result
  import msw_pkg::*;
  import msw_wave_pkg::*;
(
    input logic                      clk,
    input logic                      clear,
    input logic                      start,
    input logic                      active,
    input logic                      drain,
    input logic                      reduce_start,
    input logic                      busy,
    input job_ctx_t                  job,
    input core_id_t                  core_id,
    input logic                      first_core,
    input logic                      last_core,
    input logic        [        4:0] rows_log2,
    input row_t                      core_row,
    input row_t                      band_lo,
    input logic                      adaptive,
    input pe_best_t                  best,
    input logic        [        3:0] best_index,
    input band_off_t                 best_lo,
    input logic                      poisoned,
    input logic                      tb_overflow,
    input qlen_t                     lost_row,
    input logic                      sum_valid,
    input zdrop_sum_t                sum,
    input pass_t                     rows_sent,
    input logic                      rx_valid,
    input flit_hdr_t                 rx_hdr,
    input logic [FLIT_PAYLOAD_W-1:0] rx_payload,
    input logic                      tx_ready,
    input logic                      ring_ready,
    input logic                      row_tx_valid,
    input row_flit_t                 row_tx_flit,
    input logic                      band_evt_pending,
    input band_off_t                 band_evt_lo
);

  // reset in the first cycle
  logic [1:0] cycle = '0;
  logic       rst_n;
  always_ff @(posedge clk) if (cycle != 2'd3) cycle <= cycle + 1'b1;
  assign rst_n = cycle != 2'd0;

  // the pass controller holds its copy of the job and its plan from one start to the next
  always @(posedge clk) begin
    if (cycle != 2'd0 && !start) begin
      assume (job == $past(job));
      assume (first_core == $past(first_core));
      assume (last_core == $past(last_core));
      assume (rows_log2 == $past(rows_log2));
    end
  end

  msw_pass_plan_if plan ();
  msw_flit_stream_if cw_rx ();
  msw_flit_stream_if cw_tx ();
  assign plan.first_core = first_core;
  assign plan.last_core = last_core;
  assign plan.rows_log2 = rows_log2;
  assign plan.core_row = core_row;
  assign plan.band_lo = band_lo;
  assign cw_rx.valid = rx_valid;
  assign cw_rx.hdr = rx_hdr;
  assign cw_rx.payload = rx_payload;
  assign cw_tx.ready = tx_ready;

`ifdef M114_MUTANT
  msw_pass_result_m114 #(
`else
  msw_pass_result #(
`endif
      .PES(16)
  ) u_result (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .start           (start),
      .active          (active),
      .drain           (drain),
      .reduce_start    (reduce_start),
      .busy            (busy),
      .job             (job),
      .core_id         (core_id),
      .plan            (plan),
      .adaptive        (adaptive),
      .best            (best),
      .best_index      (best_index),
      .best_lo         (best_lo),
      .poisoned        (poisoned),
      .tb_overflow     (tb_overflow),
      .lost_row        (lost_row),
      .sum_valid       (sum_valid),
      .sum_ready       (),
      .sum             (sum),
      .rows_sent       (rows_sent),
      .flit_sum_valid  (),
      .flit_sum        (),
      .cw_rx           (cw_rx),
      .cw_tx           (cw_tx),
      .ring_valid      (),
      .ring_ready      (ring_ready),
      .row_tx_valid    (row_tx_valid),
      .row_tx_ready    (),
      .row_tx_flit     (row_tx_flit),
      .band_evt_pending(band_evt_pending),
      .band_evt_lo     (band_evt_lo),
      .band_evt_taken  (),
      .evt_valid       (),
      .evt             (),
      .walk_start_valid(),
      .walk_start      (),
      .reduce_done     ()
  );

endmodule

module m114_chk
  import msw_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       zdrop_on,
    input logic       reduce_start,
    input logic       reduce_idle,
    input logic       result,
    input logic       sum_valid,
    input zdrop_sum_t sum,
    input logic       sum_done,
    input zdrop_sum_t end_sum
);

  // The drop unit changes its summary only with a new one, and offers none after the last,
  // and the pass controller starts a job only while the reduction is idle.
  logic past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;
  always @(posedge clk) begin
    if (past_valid && !sum_valid) assume (sum == $past(sum));
  end
  always @* begin
    if (sum_done) assume (!sum_valid);
    if (start) assume (reduce_idle && !reduce_start);
  end

  // the kept summary is the one still offered, and it is read only once kept
  always @* begin
    if (rst_n && sum_done) assert (end_sum == sum);
    if (rst_n && !reduce_idle && zdrop_on) assert (sum_done);
  end

`ifdef M114_REACH
  // a result of a job with Z above 0 from a kept summary
  always @* cover (rst_n && result && zdrop_on && sum_done && end_sum.dropped);
`endif

endmodule

`ifdef M114_MUTANT
bind msw_pass_result_m114 m114_chk u_m114 (
`else
bind msw_pass_result m114_chk u_m114 (
`endif
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .zdrop_on    (zdrop_on),
    .reduce_start(reduce_start),
    .reduce_idle (u_reduce.state == 3'd0 || u_reduce.state == 3'd5),
    .result      (u_reduce.state == 3'd4),
    .sum_valid   (sum_valid),
    .sum         (sum),
    .sum_done    (sum_done),
    .end_sum     (end_sum)
);
