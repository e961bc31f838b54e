module msw_pass_cov
  import msw_pkg::*;
#(
    parameter int PES = 64
) (
    input logic      clk,
    input logic      rst_n,
    input logic      start,
    input job_ctx_t  ctx,
    input logic      evt_valid,
    input core_evt_t evt,
    input logic      band_capped_stage,
    input logic      band_moved_stage,
    input logic      band_decided,
    input logic      band_hold,
    input band_off_t band_raw_move,
    input band_off_t band_move,
    input band_off_t band_unclipped,
    input band_off_t band_reach_lo,
    input band_off_t band_reach_hi,
    input band_off_t band_step,
    input logic      band_running,
    input logic      band_offset_ready,
    input logic      band_edge_ready,
    input logic      band_load_waiting,
    input logic      zdrop_on,
    input logic      zdrop_step_allowed,
    input logic      zdrop_dropped,
    input logic      zdrop_ended_early,
    input logic      zdrop_last_core
);

  job_ctx_t job;
  always_ff @(posedge clk) if (start) job <= ctx;

  // jobs as they start on the group's first core
  logic first_start;
  assign first_start = rst_n && start && ctx.group_pos == '0;

  cov_group_one :
  cover property (@(posedge clk) first_start && ctx.group_log2 == 3'd0);
  cov_group_two :
  cover property (@(posedge clk) first_start && ctx.group_log2 == 3'd1);
  cov_group_four :
  cover property (@(posedge clk) first_start && ctx.group_log2 == 3'd2);
  cov_group_eight :
  cover property (@(posedge clk) first_start && ctx.group_log2 == 3'd3);
  cov_group_sixteen :
  cover property (@(posedge clk) first_start && ctx.group_log2 == 3'd4);
  cov_mode_local :
  cover property (@(posedge clk) first_start && ctx.mode == MODE_LOCAL);
  cov_mode_global :
  cover property (@(posedge clk) first_start && ctx.mode == MODE_GLOBAL);
  cov_mode_semi :
  cover property (@(posedge clk) first_start && ctx.mode == MODE_SEMI);
  cov_job_traceback :
  cover property (@(posedge clk) first_start && !ctx.score_only);
  cov_job_score_only :
  cover property (@(posedge clk) first_start && ctx.score_only);

  // best cell of the result, rows and columns from zero
  logic        result;
  row_t        row;
  col_t        col;
  logic [31:0] offset;
  logic [31:0] pass_rows;

  assign result = rst_n && evt_valid && evt.kind == CORE_EVT_RESULT && evt.query_end != '0;
  assign row = row_t'({1'b0, evt.query_end}) - 1;
  assign col = col_t'({1'b0, evt.target_end}) - 1;
  assign offset = 32'(col - row - col_t'(job.band_lo));
  assign pass_rows = 32'(PES) << job.group_log2;

  cov_best_left_edge :
  cover property (@(posedge clk) result && offset == 0);
  cov_best_right_edge :
  cover property (@(posedge clk) result && offset == 32'(job.band_width) - 1);
  cov_best_spill_row :
  cover property (@(posedge clk)
    result && (32'(row) + 1) % pass_rows == 0 && 32'(row) + 1 < 32'(job.query_len));

  // adaptive band decisions and their stalls
  cov_band_held :
  cover property (@(posedge clk) rst_n && band_capped_stage && band_hold);
  cov_band_capped :
  cover property (@(posedge clk)
    rst_n && band_capped_stage && !band_hold &&
    (band_raw_move > band_step || band_raw_move < -band_step));
  cov_band_left :
  cover property (@(posedge clk) rst_n && band_moved_stage && band_move < 0);
  cov_band_right :
  cover property (@(posedge clk) rst_n && band_moved_stage && band_move > 0);
  cov_band_clip_low :
  cover property (@(posedge clk)
    rst_n && band_decided && job.mode != MODE_LOCAL && band_unclipped < band_reach_lo);
  cov_band_clip_high :
  cover property (@(posedge clk)
    rst_n && band_decided && job.mode != MODE_LOCAL && band_unclipped > band_reach_hi);
  cov_band_stall :
  cover property (@(posedge clk) rst_n && band_running && !band_offset_ready);
  cov_band_load_wait :
  cover property (@(posedge clk) rst_n && band_load_waiting);
  cov_band_edge_wait :
  cover property (@(posedge clk) rst_n && band_running && !band_edge_ready);

  // z-drop: a summary late enough that the step sequence waits for its relay, and drops
  cov_zdrop_late_summary :
  cover property (@(posedge clk)
    rst_n && zdrop_on && band_running && (!zdrop_step_allowed || !band_offset_ready));
  cov_zdrop_dropped :
  cover property (@(posedge clk) rst_n && zdrop_on && zdrop_dropped && zdrop_ended_early);
  cov_zdrop_dropped_last_pass :
  cover property (@(posedge clk) rst_n && zdrop_on && zdrop_dropped && !zdrop_ended_early);
  cov_zdrop_dropped_multicore :
  cover property (@(posedge clk)
    rst_n && zdrop_on && zdrop_dropped && zdrop_last_core && job.group_log2 != '0);

endmodule

bind msw_pass_ctrl msw_pass_cov #(
    .PES(PES)
) u_pass_cov (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .ctx(ctx),
    .evt_valid(evt_valid),
    .evt(evt),
    .band_capped_stage(u_band.capped_stage),
    .band_moved_stage(u_band.moved_stage),
    .band_decided(u_band.decided),
    .band_hold(u_band.row_hold),
    .band_raw_move(u_band.raw_move),
    .band_move(u_band.move),
    .band_unclipped(u_band.unclipped),
    .band_reach_lo(u_band.reach_lo),
    .band_reach_hi(u_band.reach_hi),
    .band_step(u_band.step_size),
    .band_running(state == JOB_RUN),
    .band_offset_ready(u_step.offset_ready),
    .band_edge_ready(u_step.edge_ready),
    .band_load_waiting(u_load.state == 2'd3 && !u_load.edge_skip && !u_load.next_known &&
                       u_load.pass + 1'b1 < u_load.passes),
    .zdrop_on(zdrop_on),
    .zdrop_step_allowed(u_step.step_allowed),
    .zdrop_dropped(dropped),
    .zdrop_ended_early(run_passes < job.passes),
    .zdrop_last_core(last_core)
);
