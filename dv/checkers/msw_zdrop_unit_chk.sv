module msw_zdrop_unit_chk
  import msw_pkg::*;
#(
    parameter int PES = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   running,
    input logic                   queue_push,
    input logic                   queue_ready,
    input pass_t                  entry_pass,
    input pass_t                  run_pass,
    input logic                   sum_push,
    input logic                   sum_ready,
    input logic                   sum_out_valid,
    input logic                   sum_out_ready,
    input zdrop_sum_t             sum_out,
    input logic        [     1:0] closes,
    input logic                   step_valid,
    input logic signed [STEP_W:0] step,
    input pass_t                  in_pass,
    input pass_t                  passes,
    input logic signed [STEP_W:0] in_end_next
);

  // queue and summary room
  no_row_lost :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready)
  else $error("%m: row best pushed into a full queue");

  rows_of_two_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> (entry_pass == run_pass || entry_pass == run_pass + 1'b1))
  else $error("%m: row of pass %0d queued while pass %0d is tested", entry_pass, run_pass);

  no_summary_lost :
  assert property (@(posedge clk) disable iff (!rst_n) sum_push |-> sum_ready)
  else $error("%m: summary arrived with both places taken");

  two_passes_open :
  assert property (@(posedge clk) disable iff (!rst_n) closes <= 2'd2)
  else $error("%m: %0d passes ended and not summarized", closes);

  one_end_a_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (running && step_valid && in_pass < passes) |-> step <= in_end_next)
  else $error("%m: step %0d passes two pass ends", step);

  // summary out
  sum_out_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !sum_out_valid)
  else $error("%m: summary offered in reset");

  sum_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sum_out_valid && !sum_out_ready) |=> (sum_out_valid && $stable(
      sum_out
  )))
  else $error("%m: summary changed before it was taken");

endmodule

bind msw_zdrop_unit msw_zdrop_unit_chk #(
    .PES(PES)
) u_zdrop_unit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .running      (running),
    .queue_push   (queue_push),
    .queue_ready  (queue_ready),
    .entry_pass   (entry_pass),
    .run_pass     (run_pass),
    .sum_push     (sum_push),
    .sum_ready    (sum_ready),
    .sum_out_valid(sum_out_valid),
    .sum_out_ready(sum_out_ready),
    .sum_out      (sum_out),
    .closes       (closes),
    .step_valid   (step_valid),
    .step         (step),
    .in_pass      (in_pass),
    .passes       (passes),
    .in_end_next  (in_end_next)
);
