module msw_sched
  import msw_pkg::*;
  import msw_sched_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int PES_PER_CORE = 64
) (
    input  logic                clk,
    input  logic                rst_n,
    input  host_cfg_t           cfg,
    output sched_sts_t          sts,
           msw_desc_if.sink     desc,
           msw_dma_job_if.sched dma,
           msw_job_if.sched     job             [NUM_CORES],
    output logic                slot_clear_valid,
    output slot_t               slot_clear,
    input  core_mask_t          isolate_request,
    input  core_mask_t          link_down,
    input  core_mask_t          link_dead,
    output ras_evt_t            ras
);

  localparam int CPL_SOURCES = NUM_CORES + 1;
  localparam int CORE_INDEX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int HEAD_SOURCE = NUM_CORES;

  // descriptor checks
  logic     check_valid;
  logic     check_ready;
  job_rec_t check_rec;
  logic     check_busy;

  msw_sched_check #(
      .PES_PER_CORE(PES_PER_CORE)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (desc.valid),
      .in_ready    (desc.ready),
      .in_desc     (desc.desc),
      .in_index    (desc.index),
      .wdog_scale  (cfg.wdog_scale),
      .wdog_latency(cfg.wdog_latency),
      .out_valid   (check_valid),
      .out_ready   (check_ready),
      .out_rec     (check_rec),
      .busy        (check_busy)
  );

  // per-core signals
  logic       [NUM_CORES-1:0] busy_in;
  logic       [NUM_CORES-1:0] core_busy;
  logic       [NUM_CORES-1:0] evt_valid_in;
  core_evt_t  [NUM_CORES-1:0] evt_in;
  logic       [NUM_CORES-1:0] evt_valid_q;
  core_evt_t  [NUM_CORES-1:0] evt_q;
  logic       [NUM_CORES-1:0] core_start;
  logic       [NUM_CORES-1:0] core_abort;
  job_ctx_t   [NUM_CORES-1:0] core_ctx;
  logic       [NUM_CORES-1:0] owned;
  slot_t      [NUM_CORES-1:0] owner;
  logic       [NUM_CORES-1:0] isolated;
  logic       [NUM_CORES-1:0] core_held;
  logic       [NUM_CORES-1:0] band_valid_q;
  band_off_t  [NUM_CORES-1:0] band_lo_q;
  zdrop_sum_t [NUM_CORES-1:0] band_sum_q;

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_port
    assign busy_in[core] = job[core].busy;
    assign evt_valid_in[core] = job[core].evt_valid;
    assign evt_in[core] = job[core].evt;
    assign job[core].start = core_start[core];
    assign job[core].abort = core_abort[core];
    assign job[core].ctx = core_ctx[core];
    assign job[core].isolated = isolated[core];
    assign job[core].band_valid = band_valid_q[core];
    assign job[core].band_lo = band_lo_q[core];
    assign job[core].band_sum = band_sum_q[core];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_q <= '0;
      core_busy   <= '0;
    end else begin
      evt_valid_q <= evt_valid_in;
      core_busy   <= busy_in;
    end
  end

  always_ff @(posedge clk) begin
    evt_q <= evt_in;
  end

  // slot state
  slot_state_e [NUM_CORES-1:0]       slot_state;
  epoch_t      [NUM_CORES-1:0]       slot_epoch;
  slot_info_t  [NUM_CORES-1:0]       slot_info;
  logic        [NUM_CORES-1:0]       flush_request;
  logic        [NUM_CORES-1:0][15:0] flush_words;
  logic        [NUM_CORES-1:0]       stop_request;
  logic        [NUM_CORES-1:0]       abort_cores;
  logic        [NUM_CORES-1:0]       cpl_request;
  cpl_t        [NUM_CORES-1:0]       slot_cpl;
  logic        [NUM_CORES-1:0]       wdog_expired;
  logic        [NUM_CORES-1:0]       slot_dispatch;
  logic        [NUM_CORES-1:0]       retry_taken;
  logic        [NUM_CORES-1:0]       retry_refused;
  logic        [NUM_CORES-1:0]       flush_grant;
  logic        [NUM_CORES-1:0]       stop_grant;
  logic        [NUM_CORES-1:0]       stop_done;
  logic        [NUM_CORES-1:0]       cpl_grant;
  logic        [NUM_CORES-1:0]       host_abort;
  logic        [NUM_CORES-1:0]       cores_idle;
  logic        [NUM_CORES-1:0]       slot_free;
  logic        [NUM_CORES-1:0]       slot_settle;

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_slot_flags
    assign slot_free[slot] = (slot_state[slot] == SLOT_FREE);
    assign slot_settle[slot] = (slot_state[slot] == SLOT_SETTLE);
  end

  // head of dispatch, with retries, host aborts and the cores' ownership
  logic      fetch_valid_q;
  logic      fetch_free;
  logic      dispatch;
  dispatch_t head;
  logic      head_complete;
  logic      head_cpl_grant;

  assign fetch_free = !fetch_valid_q || dma.fetch_ready;

  msw_sched_dispatch #(
      .NUM_CORES(NUM_CORES)
  ) u_dispatch (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .check_valid    (check_valid),
      .check_ready    (check_ready),
      .check_rec      (check_rec),
      .head_complete  (head_complete),
      .head_cpl_grant (head_cpl_grant),
      .fetch_free     (fetch_free),
      .dispatch       (dispatch),
      .head           (head),
      .slot_state     (slot_state),
      .slot_epoch     (slot_epoch),
      .slot_info      (slot_info),
      .abort_cores    (abort_cores),
      .cpl_grant      (cpl_grant),
      .slot_dispatch  (slot_dispatch),
      .retry_taken    (retry_taken),
      .retry_refused  (retry_refused),
      .host_abort     (host_abort),
      .cores_idle     (cores_idle),
      .isolate_request(isolate_request),
      .link_down      (link_down),
      .link_dead      (link_dead),
      .core_busy      (core_busy),
      .core_held      (core_held),
      .owned          (owned),
      .owner          (owner),
      .core_start     (core_start),
      .core_abort     (core_abort),
      .core_ctx       (core_ctx),
      .isolated       (isolated)
  );

  // spill count restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_clear_valid <= 1'b0;
      slot_clear <= '0;
    end else begin
      slot_clear_valid <= dispatch;
      if (dispatch) slot_clear <= head.first_core;
    end
  end

  // sequence fetch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else if (dispatch) begin
      fetch_valid_q <= 1'b1;
    end else if (dma.fetch_ready) begin
      fetch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch) begin
      dma.fetch_slot <= head.first_core;
      dma.fetch_epoch <= head.epoch;
      dma.fetch_group_log2 <= head.group_log2;
      dma.fetch_query_addr <= head.info.query_addr;
      dma.fetch_query_len <= head.query_len;
      dma.fetch_target_addr <= head.info.target_addr;
      dma.fetch_target_len <= head.target_len;
      dma.fetch_cigar_addr <= head.info.cigar_addr;
      dma.fetch_cigar_cap <= head.info.cigar_cap;
      dma.fetch_score_only <= head.score_only;
      dma.fetch_zdrop <= head.zdrop;
    end
  end

  assign dma.fetch_valid = fetch_valid_q;

  // DMA reports
  logic          fail_valid_q;
  slot_t         fail_slot_q;
  epoch_t        fail_epoch_q;
  logic   [ 1:0] fail_resp_q;
  logic          flushed_valid_q;
  slot_t         flushed_slot_q;
  epoch_t        flushed_epoch_q;
  logic   [ 1:0] flushed_resp_q;
  logic   [63:0] flushed_first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_valid_q <= 1'b0;
      flushed_valid_q <= 1'b0;
    end else begin
      fail_valid_q <= dma.fail_valid;
      flushed_valid_q <= dma.flushed_valid;
    end
  end

  always_ff @(posedge clk) begin
    fail_slot_q <= dma.fail_slot;
    fail_epoch_q <= dma.fail_epoch;
    fail_resp_q <= dma.fail_resp;
    flushed_slot_q <= dma.flushed_slot;
    flushed_epoch_q <= dma.flushed_epoch;
    flushed_resp_q <= dma.flushed_resp;
    flushed_first_q <= dma.flushed_first;
  end

  // core events of the current epoch of their slot, each merged down its group
  // to the first core, whose index is the slot's
  logic       [NUM_CORES-1:0] evt_hit;
  logic       [NUM_CORES-1:0] result_down;
  logic       [NUM_CORES-1:0] walk_down;
  logic       [NUM_CORES-1:0] error_down;
  logic       [NUM_CORES-1:0] poisoned_down;
  logic       [NUM_CORES-1:0] band_down;
  core_evt_t  [NUM_CORES-1:0] result_evt_down;
  core_evt_t  [NUM_CORES-1:0] walk_evt_down;
  band_off_t  [NUM_CORES-1:0] band_lo_down;
  zdrop_sum_t [NUM_CORES-1:0] band_sum_down;

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_evt
    logic       result_hit;
    logic       walk_hit;
    logic       error_hit;
    logic       band_hit;
    core_evt_t  result_own;
    core_evt_t  walk_own;
    band_off_t  band_own;
    zdrop_sum_t sum_own;

    assign evt_hit[core] = evt_valid_q[core] && owned[core] && (evt_q[core].slot == owner[core])
        && (evt_q[core].epoch == slot_epoch[CORE_INDEX_W'(owner[core])]);
    assign result_hit = evt_hit[core] && (evt_q[core].kind == CORE_EVT_RESULT);
    assign walk_hit = evt_hit[core] && (evt_q[core].kind == CORE_EVT_WALK_DONE);
    assign error_hit = evt_hit[core] && (evt_q[core].kind == CORE_EVT_ERROR);
    assign band_hit = evt_hit[core] && (evt_q[core].kind == CORE_EVT_BAND);
    assign result_own = result_hit ? evt_q[core] : '0;
    assign walk_own = walk_hit ? evt_q[core] : '0;
    assign band_own = band_hit ? evt_q[core].band_lo : '0;
    assign sum_own = band_hit ? evt_q[core].summary : '0;

    if (core == NUM_CORES - 1) begin : gen_last
      assign result_down[core] = result_hit;
      assign walk_down[core] = walk_hit;
      assign error_down[core] = error_hit;
      assign poisoned_down[core] = error_hit && evt_q[core].poisoned;
      assign band_down[core] = band_hit;
      assign result_evt_down[core] = result_own;
      assign walk_evt_down[core] = walk_own;
      assign band_lo_down[core] = band_own;
      assign band_sum_down[core] = sum_own;
    end else begin : gen_chain
      logic group_link;

      // the next core is in the same group
      assign group_link = owned[core] && owned[core+1] && (owner[core+1] == owner[core]);
      assign result_down[core] = result_hit || (group_link && result_down[core+1]);
      assign walk_down[core] = walk_hit || (group_link && walk_down[core+1]);
      assign error_down[core] = error_hit || (group_link && error_down[core+1]);
      assign poisoned_down[core] = (error_hit && evt_q[core].poisoned)
          || (group_link && poisoned_down[core+1]);
      assign band_down[core] = band_hit || (group_link && band_down[core+1]);
      assign result_evt_down[core] = result_own | (group_link ? result_evt_down[core+1] : '0);
      assign walk_evt_down[core] = walk_own | (group_link ? walk_evt_down[core+1] : '0);
      assign band_lo_down[core] = band_own | (group_link ? band_lo_down[core+1] : '0);
      assign band_sum_down[core] = sum_own | (group_link ? band_sum_down[core+1] : '0);
    end
  end

  // slots
  logic       [NUM_CORES-1:0] slot_error;
  logic       [NUM_CORES-1:0] slot_band;
  logic       [NUM_CORES-1:0] settled;
  core_mask_t                 slot_open;

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_slot
    logic heads_group;
    logic fail_hit;
    logic flushed_hit;

    assign heads_group = owned[slot] && (owner[slot] == slot_t'(slot));
    assign slot_error[slot] = heads_group && error_down[slot];
    assign slot_band[slot] = heads_group && band_down[slot] && (slot_state[slot] == SLOT_RUN);

    assign fail_hit = fail_valid_q && (fail_slot_q == slot_t'(slot))
        && (fail_epoch_q == slot_epoch[slot]);
    assign flushed_hit = flushed_valid_q && (flushed_slot_q == slot_t'(slot))
        && (flushed_epoch_q == slot_epoch[slot]);

    msw_sched_slot u_slot (
        .clk                (clk),
        .rst_n              (rst_n),
        .dispatch           (slot_dispatch[slot]),
        .dispatch_retry     (head.retry),
        .dispatch_info      (head.info),
        .dispatch_mode      (head.mode),
        .dispatch_score_only(head.score_only),
        .dispatch_zdrop     (head.zdrop),
        .result_valid       (heads_group && result_down[slot]),
        .result_evt         (result_evt_down[slot]),
        .walk_valid         (heads_group && walk_down[slot]),
        .walk_evt           (walk_evt_down[slot]),
        .error_valid        (slot_error[slot]),
        .error_poisoned     (poisoned_down[slot]),
        .fail_valid         (fail_hit),
        .fail_resp          (fail_resp_q),
        .flushed_valid      (flushed_hit),
        .flushed_resp       (flushed_resp_q),
        .flushed_first      (flushed_first_q),
        .host_abort         (host_abort[slot]),
        .wdog_run           (dma.buffer_up),
        .flush_grant        (flush_grant[slot]),
        .stop_grant         (stop_grant[slot]),
        .stop_done          (stop_done[slot]),
        .cores_idle         (cores_idle[slot]),
        .settled            (settled[slot]),
        .retry_taken        (retry_taken[slot]),
        .retry_refused      (retry_refused[slot]),
        .cpl_grant          (cpl_grant[slot]),
        .state              (slot_state[slot]),
        .epoch              (slot_epoch[slot]),
        .info               (slot_info[slot]),
        .flush_request      (flush_request[slot]),
        .flush_words        (flush_words[slot]),
        .stop_request       (stop_request[slot]),
        .abort_cores        (abort_cores[slot]),
        .cpl_request        (cpl_request[slot]),
        .cpl                (slot_cpl[slot]),
        .wdog_expired       (wdog_expired[slot])
    );
  end

  // band decisions, one register per slot and one per core
  logic      [NUM_CORES-1:0] relay_valid;
  band_off_t [NUM_CORES-1:0] relay_lo;
  epoch_t    [NUM_CORES-1:0] relay_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) relay_valid <= '0;
    else relay_valid <= slot_band;
  end

  always_ff @(posedge clk) begin
    relay_lo <= band_lo_down;
    relay_epoch <= slot_epoch;
  end

  // a decision still in flight when its run fails is dropped, so the cores of a
  // retry see only the offsets of their own run and never one beside their abort
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_valid_q <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        band_valid_q[core] <= owned[core] && relay_valid[CORE_INDEX_W'(owner[core])]
            && (relay_epoch[CORE_INDEX_W'(owner[core])] == slot_epoch[CORE_INDEX_W'(owner[core])])
            && (slot_state[CORE_INDEX_W'(owner[core])] == SLOT_RUN)
            && !abort_cores[CORE_INDEX_W'(owner[core])];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      band_lo_q[core] <= relay_lo[CORE_INDEX_W'(owner[core])];
    end
  end

  // Each core keeps the summary that passes it on the event chain, which needs no register per
  // slot and no selection by owner because band events come from the group's last core. The
  // summary stays until the next band event, so it is still there beside band_valid.
  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_sum
    always_ff @(posedge clk) begin
      if (band_down[core]) band_sum_q[core] <= band_sum_down[core];
    end
  end

  // passes known to run, for the DMA
  logic  [NUM_CORES-1:0] slot_zdrop;
  pass_t [NUM_CORES-1:0] slot_pass_last;
  pass_t [NUM_CORES-1:0] relay_pass;
  logic  [NUM_CORES-1:0] relay_dropped;
  logic  [NUM_CORES-1:0] run_new;
  logic  [NUM_CORES-1:0] run_pending;
  pass_t [NUM_CORES-1:0] run_pass;
  logic  [NUM_CORES-1:0] run_last;
  logic  [NUM_CORES-1:0] run_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_zdrop <= '0;
    end else begin
      for (int slot = 0; slot < NUM_CORES; slot++) begin
        if (slot_dispatch[slot]) slot_zdrop[slot] <= head.zdrop;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_CORES; slot++) begin
      if (slot_dispatch[slot]) slot_pass_last[slot] <= head.passes - 1'b1;
    end
  end

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_relay_sum
    always_ff @(posedge clk) begin
      relay_pass[slot] <= band_sum_down[slot].pass;
      relay_dropped[slot] <= band_sum_down[slot].dropped;
    end
  end

  // the summary of pass p makes pass p+2 known to run, or pass p+1 the last one when the job
  // has dropped
  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_run
    logic [PASS_W:0] reach;
    logic            reach_end;

    assign run_new[slot] = relay_valid[slot] && slot_zdrop[slot]
        && (relay_epoch[slot] == slot_epoch[slot]) && (slot_state[slot] == SLOT_RUN)
        && !abort_cores[slot];
    assign reach = (PASS_W + 1)'(relay_pass[slot]) + (PASS_W + 1)'(relay_dropped[slot] ? 1 : 2);
    assign reach_end = reach >= (PASS_W + 1)'(slot_pass_last[slot]);

    always_ff @(posedge clk) begin
      if (run_new[slot]) begin
        run_pass[slot] <= reach_end ? slot_pass_last[slot] : PASS_W'(reach);
        run_last[slot] <= reach_end || relay_dropped[slot];
      end
    end
  end

  // A later summary of the slot replaces one still waiting, and a failure or a new job drops it.
  // The pick does not wait for the failure, whose abort path is long, so a message picked as its
  // slot fails is dropped at the output a cycle later instead.
  assign run_pick = run_pending & (~run_pending + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_pending <= '0;
    end else begin
      for (int slot = 0; slot < NUM_CORES; slot++) begin
        if (run_new[slot]) run_pending[slot] <= 1'b1;
        else if (run_pick[slot] || abort_cores[slot] || slot_dispatch[slot])
          run_pending[slot] <= 1'b0;
      end
    end
  end

  logic run_valid_q;
  logic run_stale_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
      run_stale_q <= 1'b0;
    end else begin
      run_valid_q <= |run_pick;
      run_stale_q <= |(run_pick & (abort_cores | slot_dispatch));
    end
  end

  assign dma.run_valid = run_valid_q && !run_stale_q;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_CORES; slot++) begin
      if (run_pick[slot]) begin
        dma.run_slot  <= slot_t'(slot);
        dma.run_epoch <= slot_epoch[slot];
        dma.run_pass  <= run_pass[slot];
        dma.run_last  <= run_last[slot];
      end
    end
  end

  // The wait at commit sees the slot's reads and cores a cycle late. The DMA halts the fetch a
  // cycle after settle_slots rises, and until then its open flag covers any burst still to
  // be requested, so settled never rises while a read of the slot can still be issued.
  always_ff @(posedge clk) begin
    if (!rst_n) settled <= '0;
    else settled <= cores_idle & ~slot_open[NUM_CORES-1:0];
  end

  // CIGAR flush requests
  logic                 flush_valid_q;
  logic                 flush_load;
  logic [NUM_CORES-1:0] flush_pick;

  msw_rr_arb #(
      .N(NUM_CORES)
  ) u_flush_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(flush_request),
      .advance(flush_load),
      .grant  (flush_pick)
  );

  assign flush_load  = (|flush_request) && (!flush_valid_q || dma.flush_ready);
  assign flush_grant = flush_load ? flush_pick : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) flush_valid_q <= 1'b0;
    else if (flush_load) flush_valid_q <= 1'b1;
    else if (dma.flush_ready) flush_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (flush_load) begin
      for (int slot = 0; slot < NUM_CORES; slot++) begin
        if (flush_pick[slot]) begin
          dma.flush_slot  <= slot_t'(slot);
          dma.flush_epoch <= slot_epoch[slot];
          dma.flush_words <= flush_words[slot];
        end
      end
    end
  end

  assign dma.flush_valid = flush_valid_q;

  // stops go out one at a time, and a slot whose fetch or flush request still
  // waits in its output register is held back because the DMA must never see a
  // request after the stop of its slot
  logic                  stop_valid_q;
  slot_t                 stop_slot_q;
  logic  [NUM_CORES-1:0] stop_ready;
  logic  [NUM_CORES-1:0] stop_pick;

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_stop
    assign stop_ready[slot] = stop_request[slot]
        && !(fetch_valid_q && (dma.fetch_slot == slot_t'(slot)))
        && !(flush_valid_q && (dma.flush_slot == slot_t'(slot)));
  end

  assign stop_pick  = stop_ready & (~stop_ready + 1'b1);
  assign stop_grant = stop_valid_q ? '0 : stop_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_valid_q <= 1'b0;
      stop_slot_q  <= '0;
    end else if (!stop_valid_q) begin
      if (|stop_pick) begin
        stop_valid_q <= 1'b1;
        for (int slot = 0; slot < NUM_CORES; slot++) begin
          if (stop_pick[slot]) stop_slot_q <= slot_t'(slot);
        end
      end
    end else if (dma.stop_done) begin
      stop_valid_q <= 1'b0;
    end
  end

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_stop_done
    assign stop_done[slot] = stop_valid_q && dma.stop_done && (stop_slot_q == slot_t'(slot));
  end

  // cores held while the transfers that their stop left open are out; a held
  // core is never dispatched, so its owner still names the stopped slot, and
  // flags past the build's slots read as closed
  assign slot_open = dma.open_slots & core_mask_t'((1 << NUM_CORES) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_held <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (stop_valid_q && dma.stop_done && dma.stop_open && owned[core]
            && (owner[core] == stop_slot_q)) begin
          core_held[core] <= 1'b1;
        end else if (!slot_open[owner[core]]) begin
          core_held[core] <= 1'b0;
        end
      end
    end
  end

  assign dma.stop_valid = stop_valid_q;
  assign dma.stop_slot  = stop_slot_q;
  assign dma.settle_slots = core_mask_t'(slot_settle);

  // completion entries
  logic                   cpl_valid_q;
  logic                   cpl_load;
  logic [CPL_SOURCES-1:0] cpl_sources;
  logic [CPL_SOURCES-1:0] cpl_pick;
  cpl_t                   head_cpl;
  cpl_t                   cpl_next;

  assign cpl_sources = {head_complete, cpl_request};

  msw_rr_arb #(
      .N(CPL_SOURCES)
  ) u_cpl_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(cpl_sources),
      .advance(cpl_load),
      .grant  (cpl_pick)
  );

  assign cpl_load = (|cpl_sources) && (!cpl_valid_q || dma.cpl_ready);
  assign cpl_grant = cpl_load ? cpl_pick[NUM_CORES-1:0] : '0;
  assign head_cpl_grant = cpl_load && cpl_pick[HEAD_SOURCE];

  always_comb begin
    head_cpl = '0;
    head_cpl.tag = check_rec.info.tag;
    head_cpl.status = check_rec.invalid ? STATUS_INVALID : STATUS_NO_CORES;
    head_cpl.score_only = check_rec.ctx.score_only;
    head_cpl.desc_index = check_rec.info.desc_index;
  end

  always_comb begin
    cpl_next = cpl_pick[HEAD_SOURCE] ? head_cpl : '0;
    for (int slot = 0; slot < NUM_CORES; slot++) begin
      if (cpl_pick[slot]) cpl_next = cpl_next | slot_cpl[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) cpl_valid_q <= 1'b0;
    else if (cpl_load) cpl_valid_q <= 1'b1;
    else if (dma.cpl_ready) cpl_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (cpl_load) dma.cpl <= cpl_next;
  end

  assign dma.cpl_valid = cpl_valid_q;

  // watchdog reports to the RAS log
  logic [NUM_CORES-1:0] wdog_pending;
  logic [NUM_CORES-1:0] wdog_pick;

  assign wdog_pick = wdog_pending & (~wdog_pending + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdog_pending <= '0;
      ras <= '0;
    end else begin
      wdog_pending <= (wdog_pending & ~wdog_pick) | wdog_expired;
      ras <= '0;
      for (int slot = 0; slot < NUM_CORES; slot++) begin
        if (wdog_pick[slot]) begin
          ras.valid  <= 1'b1;
          ras.kind   <= RAS_WATCHDOG;
          ras.source <= RAS_SRC_SCHED;
          ras.core   <= core_id_t'(slot);
          ras.info   <= slot_info[slot].tag[15:0];
        end
      end
    end
  end

  // status
  logic drained;
  logic drain_reported;

  assign drained = (&slot_free) && !cpl_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_reported <= 1'b0;
      sts <= '0;
    end else begin
      if (!cfg.drain) drain_reported <= 1'b0;
      else if (drained) drain_reported <= 1'b1;
      sts.idle <= drained && !check_busy && !desc.valid;
      sts.draining <= cfg.drain && !drained;
      sts.drain_done <= cfg.drain && drained && !drain_reported;
      sts.job_running <= !(&slot_free);
      sts.job_completed <= cpl_valid_q && dma.cpl_ready;
      sts.isolated <= core_mask_t'(isolated);
    end
  end

endmodule
