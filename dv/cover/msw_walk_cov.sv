module msw_walk_cov
  import msw_pkg::*;
  import msw_trace_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           start,
    input job_ctx_t                       ctx,
    input logic                           tx_valid,
    input logic                           tx_ready,
    input flit_hdr_t                      tx_hdr,
    input logic      [FLIT_PAYLOAD_W-1:0] tx_payload,
    input logic                           evt_valid,
    input core_evt_t                      evt,
    input logic                           close,
    input run_op_e                        first_op,
    input logic                           jumped,
    input run_op_e                        jump_op,
    input rel_step_t                      jump_shift,
    input logic                           place,
    input logic                           dropped,
    input logic                           end_clip
);

  job_ctx_t         job;
  handoff_payload_t handoff;
  logic             sent;
  logic             wrap;

  always_ff @(posedge clk) if (start) job <= ctx;

  assign handoff = handoff_payload_t'(tx_payload[$bits(handoff_payload_t)-1:0]);
  assign sent = rst_n && tx_valid && tx_ready && tx_hdr.ftype == FLIT_HANDOFF;

  // the group's first core hands the walk back to the last core of the previous pass
  assign wrap = job.group_pos == '0;

  cov_handoff_e_wrap :
  cover property (@(posedge clk) sent && wrap && handoff.state == WALK_E);
  cov_handoff_f_wrap :
  cover property (@(posedge clk) sent && wrap && handoff.state == WALK_F);

  // where the finished path starts
  logic walked;
  assign walked = rst_n && evt_valid && evt.kind == CORE_EVT_WALK_DONE && !evt.poisoned && !evt.link_error;

  cov_local_start_zero :
  cover property (@(posedge clk)
    walked && job.mode == MODE_LOCAL && evt.query_start != '0 && evt.target_start != '0);
  cov_local_start_column :
  cover property (@(posedge clk)
    walked && job.mode == MODE_LOCAL && evt.query_start != '0 && evt.target_start == '0);
  cov_semi_start_row :
  cover property (@(posedge clk)
    walked && job.mode == MODE_SEMI && evt.query_start == '0 && evt.target_start != '0);

  // the run still open when a global walk closes is the CIGAR's first
  cov_global_lead_insert :
  cover property (@(posedge clk) rst_n && close && job.mode == MODE_GLOBAL && first_op == RUN_I);
  cov_global_lead_delete :
  cover property (@(posedge clk) rst_n && close && job.mode == MODE_GLOBAL && first_op == RUN_D);


  // pass jumps of a one-core walk into a band shifted either way, on a diagonal and in a gap
  cov_jump_diag_right :
  cover property (@(posedge clk) rst_n && jumped && jump_op == RUN_M && jump_shift > 0);
  cov_jump_diag_left :
  cover property (@(posedge clk) rst_n && jumped && jump_op == RUN_M && jump_shift < 0);
  cov_jump_up_right :
  cover property (@(posedge clk) rst_n && jumped && jump_op == RUN_I && jump_shift > 0);
  cov_jump_up_left :
  cover property (@(posedge clk) rst_n && jumped && jump_op == RUN_I && jump_shift < 0);

  // Walks of jobs with Z above 0, dropped from B or kept. A dropped walk always has a trailing
  // clip, because the drop row lies below B and no later than row Nq-1.
  logic drop_start;
  logic kept_start;
  assign drop_start = rst_n && place && dropped;
  assign kept_start = rst_n && place && !dropped && job.zdrop != '0;

  cov_drop_local :
  cover property (@(posedge clk) drop_start && job.mode == MODE_LOCAL && end_clip);
  cov_drop_semi :
  cover property (@(posedge clk) drop_start && job.mode == MODE_SEMI && end_clip);
  cov_drop_global :
  cover property (@(posedge clk) drop_start && job.mode == MODE_GLOBAL && end_clip);
  cov_kept_local :
  cover property (@(posedge clk) kept_start && job.mode == MODE_LOCAL);
  cov_kept_semi :
  cover property (@(posedge clk) kept_start && job.mode == MODE_SEMI && !end_clip);
  cov_kept_global :
  cover property (@(posedge clk) kept_start && job.mode == MODE_GLOBAL && !end_clip);

endmodule

bind msw_tb_walk msw_walk_cov u_walk_cov (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .ctx(ctx),
    .tx_valid(ccw_tx.valid),
    .tx_ready(ccw_tx.ready),
    .tx_hdr(ccw_tx.hdr),
    .tx_payload(ccw_tx.payload),
    .evt_valid(evt_valid),
    .evt(evt),
    .close(stage_close),
    .first_op(stage_run_op),
    .jumped(path_wrapped),
    .jump_op(path_op),
    .jump_shift(u_offsets.pass_shift[0]),
    .place(phase == WALK_PLACE && !from_handoff),
    .dropped(dropped),
    .end_clip(end_clip != '0)
);
