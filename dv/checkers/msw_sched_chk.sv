module msw_sched_chk
  import msw_pkg::*;
  import msw_sched_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input host_cfg_t                   cfg,
    input logic                        desc_ready,
    input logic                        dispatch,
    input logic                        head_retry,
    input logic        [NUM_CORES-1:0] start,
    input logic        [NUM_CORES-1:0] abort,
    input logic        [NUM_CORES-1:0] band_valid,
    input band_off_t   [NUM_CORES-1:0] band_lo,
    input zdrop_sum_t  [NUM_CORES-1:0] band_sum,
    input logic        [NUM_CORES-1:0] evt_hit,
    input core_evt_t   [NUM_CORES-1:0] evt,
    input logic        [NUM_CORES-1:0] isolated,
    input logic        [NUM_CORES-1:0] core_busy,
    input logic        [NUM_CORES-1:0] owned,
    input slot_t       [NUM_CORES-1:0] owner,
    input logic        [NUM_CORES-1:0] held,
    input job_ctx_t    [NUM_CORES-1:0] ctx,
    input logic                        fetch_valid,
    input logic                        fetch_ready,
    input logic        [        255:0] fetch_payload,
    input logic                        flush_valid,
    input logic                        flush_ready,
    input logic        [         21:0] flush_payload,
    input logic                        stop_valid,
    input slot_t                       stop_slot,
    input logic                        stop_done,
    input logic                        cpl_valid,
    input logic                        cpl_ready,
    input cpl_t                        cpl,
    input core_mask_t                  link_down,
    input core_mask_t                  link_dead,
    input slot_state_e [NUM_CORES-1:0] slot_state,
    input logic        [NUM_CORES-1:0] slot_dispatch,
    input logic        [NUM_CORES-1:0] slot_error,
    input logic        [NUM_CORES-1:0] slot_poisoned,
    input logic        [NUM_CORES-1:0] cpl_request,
    input cpl_t        [NUM_CORES-1:0] slot_cpl,
    input logic        [NUM_CORES-1:0] slot_zdrop,
    input logic        [NUM_CORES-1:0] cpl_grant,
    input logic        [NUM_CORES-1:0] cores_idle,
    input core_mask_t                  open_slots,
    input logic                        run_valid,
    input slot_t                       run_slot,
    input epoch_t                      run_epoch,
    input pass_t                       run_pass,
    input logic                        run_last,
    input pass_t       [NUM_CORES-1:0] pass_last,
    input epoch_t      [NUM_CORES-1:0] slot_epoch,
    input logic        [NUM_CORES-1:0] abort_cores
);

  msw_handshake_chk #(
      .WIDTH(256)
  ) u_fetch_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fetch_valid),
      .ready  (fetch_ready),
      .payload(fetch_payload)
  );

  msw_handshake_chk #(
      .WIDTH(22)
  ) u_flush_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (flush_valid),
      .ready  (flush_ready),
      .payload(flush_payload)
  );

  msw_handshake_chk #(
      .WIDTH($bits(cpl_t))
  ) u_cpl_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cpl_valid),
      .ready  (cpl_ready),
      .payload(cpl)
  );

  no_descriptor_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !desc_ready)
  else $error("%m: descriptor accepted in reset");

  // drain holds back first-time jobs only
  drain_blocks_new :
  assert property (@(posedge clk) disable iff (!rst_n) (dispatch && !head_retry) |-> !cfg.drain
      && cfg.enable)
  else $error("%m: first-time dispatch while draining or disabled");

  stop_held :
  assert property (@(posedge clk) disable iff (!rst_n) (stop_valid && !stop_done) |=> stop_valid
      && $stable(
      stop_slot
  ))
  else $error("%m: stop request dropped before done");

  phase_left_to_dma :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> !cpl.phase
      && (cpl.reserved_flags == '0))
  else $error("%m: completion entry with phase or reserved bits set");

  drop_only_kept :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> (cpl.dropped
      || (cpl.drop_row == '0)) && (!cpl.dropped || (cpl.status inside {
      STATUS_OK, STATUS_TB_OVERFLOW, STATUS_CIGAR_OVERFLOW})))
  else $error("%m: drop row without the dropped flag, or dropped with status %0d", cpl.status);

  // the DMA learns only passes that exist, of the running job of the slot
  run_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid |-> (32'(run_slot) < NUM_CORES)
      && slot_zdrop[run_slot] && (run_epoch == slot_epoch[run_slot])
      && (run_pass <= pass_last[run_slot]) && (run_last || (run_pass != pass_last[run_slot])))
  else $error("%m: run message for slot %0d outside its job", run_slot);

  failure_carries_no_result :
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_valid && (cpl.status inside {
      STATUS_INVALID, STATUS_NO_CORES, STATUS_ABORTED, STATUS_WATCHDOG, STATUS_MEM_ERROR,
      STATUS_DMA_SLVERR, STATUS_DMA_DECERR, STATUS_LINK_ERROR}))
      |-> (cpl.score == '0) && (cpl.cigar_words == '0) && (cpl.query_end == '0)
      && (cpl.target_end == '0))
  else $error("%m: failed job reports a result");

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_core
    start_to_free_core :
    assert property (@(posedge clk) disable iff (!rst_n) start[core] |-> !isolated[core] && !$past(
        core_busy[core]
    ) && owned[core])
    else $error("%m: start to core %0d while isolated, busy or unowned", core);

    group_position :
    assert property (@(posedge clk) disable iff (!rst_n) start[core] |-> (ctx[core].slot
        == ctx[core].first_core) && (32'(ctx[core].first_core) + 32'(ctx[core].group_pos) == core)
        && (32'(ctx[core].group_pos) < (1 << ctx[core].group_log2))
        && (32'(ctx[core].first_core) + (1 << ctx[core].group_log2) <= NUM_CORES))
    else $error("%m: core %0d started outside its group", core);

    // the held-core release looks up the slot of the core's owner
    owner_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) (owned[core] || held[core])
        |-> 32'(owner[core]) < NUM_CORES)
    else $error("%m: core %0d owned by slot %0d outside the build", core, owner[core]);

    // a dispatch starts its group's cores in the next cycle
    held_core_kept :
    assert property (@(posedge clk) disable iff (!rst_n) held[core] |=> !start[core])
    else $error("%m: held core %0d dispatched", core);

    // pair k joins core k to the next core, so a group holding both spans it
    dispatch_avoids_broken_pair :
    assert property (@(posedge clk) disable iff (!rst_n) start[core] && start[(core+1)%NUM_CORES]
        |-> !$past(
        link_down[core] || link_dead[core], 2
    ))
    else $error("%m: run dispatched across down or dead pair %0d", core);

    // a decision belongs to the run that made it
    logic stopped;

    always_ff @(posedge clk) begin
      if (!rst_n || start[core]) stopped <= 1'b0;
      else if (abort[core]) stopped <= 1'b1;
    end

    band_in_run :
    assert property (@(posedge clk) disable iff (!rst_n) band_valid[core] |-> owned[core]
        && !start[core] && !abort[core] && !stopped)
    else $error("%m: offset relayed to core %0d outside its run", core);

    // the relay merges a group's decisions, so only one core of the group may send them
    band_from_last_core :
    assert property (@(posedge clk) disable iff (!rst_n) evt_hit[core]
        && (evt[core].kind == CORE_EVT_BAND) |-> (32'(ctx[core].group_pos) + 1
        == (1 << ctx[core].group_log2)))
    else $error("%m: band decision from core %0d, which is not its group's last", core);

    // a bench's core model may leave the summary unknown, which every core then holds alike
    if (core < NUM_CORES - 1) begin : gen_band_group
      band_to_whole_group :
      assert property (@(posedge clk) disable iff (!rst_n) owned[core] && owned[core+1]
          && (owner[core] == owner[core+1]) |-> (band_valid[core] == band_valid[core+1])
          && (!band_valid[core] || ((band_lo[core] == band_lo[core+1])
          && (band_sum[core] === band_sum[core+1]))))
      else $error("%m: offset relayed to part of the group at core %0d", core);
    end

    isolation_between_jobs :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        isolated[core]
    ) && $past(
        rst_n
    ) |-> !$past(
        core_busy[core]
    ))
    else $error("%m: isolation of core %0d changed while it was busy", core);
  end

  // Each summary relayed to the first core of a job with Z above 0 gives the DMA one run message
  // within a cycle per slot, with pass p+2, or p+1 and the last flag once dropped, at most P-1.
  // A newer relay of the slot replaces one not yet sent, and a failure or a new job drops it.
  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_run
    logic             job_zdrop;
    pass_t            job_pass_last;
    logic             relayed;
    pass_t            expect_pass;
    logic             expect_last;
    int               waited;
    logic  [PASS_W:0] reach;

    assign reach = (PASS_W + 1)'(band_sum[slot].pass) + (band_sum[slot].dropped ? 1 : 2);

    always_ff @(posedge clk) begin
      if (start[slot]) begin
        job_zdrop <= (ctx[slot].zdrop != '0);
        job_pass_last <= ctx[slot].passes - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || slot_dispatch[slot] || abort_cores[slot]) begin
        relayed <= 1'b0;
      end else if (band_valid[slot] && owned[slot] && (owner[slot] == slot_t'(slot)) && job_zdrop)
      begin
        relayed <= 1'b1;
        waited <= 0;
        expect_pass <= (reach >= (PASS_W + 1)'(job_pass_last)) ? job_pass_last : PASS_W'(reach);
        expect_last <= band_sum[slot].dropped || (reach >= (PASS_W + 1)'(job_pass_last));
      end else if (run_valid && (run_slot == slot_t'(slot))) begin
        relayed <= 1'b0;
      end else if (relayed) begin
        waited <= waited + 1;
      end
    end

    run_after_relay :
    assert property (@(posedge clk) disable iff (!rst_n) run_valid && (run_slot == slot_t'(slot))
        |-> relayed && (run_pass == expect_pass) && (run_last == expect_last))
    else
      $error(
          "%m: run message of slot %0d with pass %0d last %0d, expected %0d %0d",
          slot,
          run_pass,
          run_last,
          expect_pass,
          expect_last
      );

    run_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) relayed |-> waited <= NUM_CORES + 2)
    else $error("%m: relayed summary of slot %0d sent to the DMA late or never", slot);
  end

  // a run that failed on a link completes with its failure unless a retry runs
  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_link_slot
    logic watched;
    logic link_failed;

    assign watched = slot_state[slot] inside {
        SLOT_RUN, SLOT_WALK, SLOT_FLUSH, SLOT_FLUSHED, SLOT_SETTLE};

    always_ff @(posedge clk) begin
      if (!rst_n || slot_dispatch[slot]) link_failed <= 1'b0;
      else if (watched && slot_error[slot] && !slot_poisoned[slot]) link_failed <= 1'b1;
    end

    // no late beat or spill write of a job reaches the next job of its slot
    every_commit_settled :
    assert property (@(posedge clk) disable iff (!rst_n) cpl_grant[slot]
        && (slot_state[slot] == SLOT_COMPLETE) && (slot_cpl[slot].status inside {
        STATUS_OK, STATUS_TB_OVERFLOW, STATUS_CIGAR_OVERFLOW, STATUS_UNREACHED})
        |-> cores_idle[slot] && !open_slots[slot])
    else $error("%m: slot %0d commits a job before its transfers are in", slot);

    link_failure_never_good :
    assert property (@(posedge clk) disable iff (!rst_n) cpl_request[slot] && link_failed
        |-> !(slot_cpl[slot].status inside {STATUS_OK, STATUS_TB_OVERFLOW, STATUS_CIGAR_OVERFLOW}))
    else $error("%m: slot %0d completes as good after a link failure", slot);
  end

endmodule

bind msw_sched msw_sched_chk #(
    .NUM_CORES(NUM_CORES)
) u_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .desc_ready(desc.ready),
    .dispatch(dispatch),
    .head_retry(head.retry),
    .start(core_start),
    .abort(core_abort),
    .band_valid(band_valid_q),
    .band_lo(band_lo_q),
    .band_sum(band_sum_q),
    .evt_hit(evt_hit),
    .evt(evt_q),
    .isolated(isolated),
    .core_busy(core_busy),
    .owned(owned),
    .owner(owner),
    .held(core_held),
    .ctx(core_ctx),
    .fetch_valid(dma.fetch_valid),
    .fetch_ready(dma.fetch_ready),
    .fetch_payload(256'({
      dma.fetch_slot,
      dma.fetch_epoch,
      dma.fetch_group_log2,
      dma.fetch_query_addr[31:0],
      dma.fetch_query_len,
      dma.fetch_target_addr[31:0],
      dma.fetch_target_len,
      dma.fetch_cigar_addr,
      dma.fetch_cigar_cap,
      dma.fetch_score_only
    })),
    .flush_valid(dma.flush_valid),
    .flush_ready(dma.flush_ready),
    .flush_payload({dma.flush_slot, dma.flush_epoch, dma.flush_words}),
    .stop_valid(dma.stop_valid),
    .stop_slot(dma.stop_slot),
    .stop_done(dma.stop_done),
    .cpl_valid(dma.cpl_valid),
    .cpl_ready(dma.cpl_ready),
    .cpl(dma.cpl),
    .link_down(link_down),
    .link_dead(link_dead),
    .slot_state(slot_state),
    .slot_dispatch(slot_dispatch),
    .slot_error(slot_error),
    .slot_poisoned(poisoned_down),
    .cpl_request(cpl_request),
    .slot_cpl(slot_cpl),
    .slot_zdrop(slot_zdrop),
    .cpl_grant(cpl_grant),
    .cores_idle(cores_idle),
    .open_slots(slot_open),
    .run_valid(dma.run_valid),
    .run_slot(dma.run_slot),
    .run_epoch(dma.run_epoch),
    .run_pass(dma.run_pass),
    .run_last(dma.run_last),
    .pass_last(slot_pass_last),
    .slot_epoch(slot_epoch),
    .abort_cores(abort_cores)
);
