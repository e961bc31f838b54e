module msw_sched_dispatch
  import msw_pkg::*;
  import msw_sched_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_cfg_t                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // checked descriptors
    input  logic                        check_valid,
    output logic                        check_ready,
    input  job_rec_t                    check_rec,
    output logic                        head_complete,
    input  logic                        head_cpl_grant,
    // dispatch
    input  logic                        fetch_free,
    output logic                        dispatch,
    output dispatch_t                   head,
    // slots
    input  slot_state_e [NUM_CORES-1:0] slot_state,
    input  epoch_t      [NUM_CORES-1:0] slot_epoch,
    input  slot_info_t  [NUM_CORES-1:0] slot_info,
    input  logic        [NUM_CORES-1:0] abort_cores,
    input  logic        [NUM_CORES-1:0] cpl_grant,
    output logic        [NUM_CORES-1:0] slot_dispatch,
    output logic        [NUM_CORES-1:0] retry_taken,
    output logic        [NUM_CORES-1:0] retry_refused,
    output logic        [NUM_CORES-1:0] host_abort,
    output logic        [NUM_CORES-1:0] cores_idle,
    // cores
    // the request mask is sixteen wide, a smaller build reads only its own cores
    /* verilator lint_off UNUSEDSIGNAL */
    input  core_mask_t                  isolate_request,
    input  core_mask_t                  link_down,
    input  core_mask_t                  link_dead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_CORES-1:0] core_busy,
    input  logic        [NUM_CORES-1:0] core_held,
    output logic        [NUM_CORES-1:0] owned,
    output slot_t       [NUM_CORES-1:0] owner,
    output logic        [NUM_CORES-1:0] core_start,
    output logic        [NUM_CORES-1:0] core_abort,
    output job_ctx_t    [NUM_CORES-1:0] core_ctx,
    output logic        [NUM_CORES-1:0] isolated
);

  localparam int CORE_INDEX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int RECORD_DEPTH = 1 << CORE_INDEX_W;

  // head of dispatch, a pending retry first
  logic                            retry_any;
  logic                            retry_waiting;
  logic                            retry_held;
  slot_t                           retry_slot;
  slot_info_t                      retry_info;
  retry_rec_t                      retry_rec;
  retry_rec_t                      dispatch_rec;
  logic       [NUM_CORES-1:0]      retry_group;
  logic                            retry_load;
  slot_t                           retry_pick;
  logic       [NUM_CORES-1:0]      slot_retry;
  logic       [NUM_CORES-1:0]      retry_ready;
  logic                            first_allowed;
  logic                            head_valid;
  logic                            head_retry;
  job_rec_t                        head_rec;
  logic       [NUM_CORES-1:0]      target_isolated;
  logic       [NUM_CORES-1:0]      available;
  logic                            alloc_found;
  core_id_t                        alloc_first;
  logic       [NUM_CORES-1:0]      alloc_group;
  logic                            alloc_fits;
  epoch_t                          dispatch_epoch;
  job_ctx_t                        job_ctx_q;
  logic       [NUM_CORES-1:0][2:0] core_group_log2;
  core_id_t   [NUM_CORES-1:0]      core_group_pos;
  epoch_t     [NUM_CORES-1:0]      core_epoch;

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_slot_flags
    assign slot_retry[slot] = (slot_state[slot] == SLOT_RETRY);
  end

  // a pending retry is copied into its own register before it dispatches, and
  // the copy stays valid only while its slot waits and the host has not aborted it
  assign retry_ready = slot_retry & ~host_abort;
  assign retry_waiting = |slot_retry;
  assign retry_any = retry_held && retry_ready[CORE_INDEX_W'(retry_slot)];
  assign retry_load = !retry_any && (|retry_ready);

  always_comb begin
    retry_pick = '0;
    for (int slot = NUM_CORES - 1; slot >= 0; slot--) begin
      if (retry_ready[slot]) retry_pick = slot_t'(slot);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_held <= 1'b0;
      retry_slot <= '0;
    end else if (retry_load) begin
      retry_held <= 1'b1;
      retry_slot <= retry_pick;
    end else if (!retry_any || dispatch || !alloc_fits) begin
      retry_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (retry_load) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        retry_group[core] <= owned[core] && (owner[core] == retry_pick);
      end
    end
  end

  // job records for retries, one row per slot
  assign dispatch_rec.query_addr = head_rec.info.query_addr;
  assign dispatch_rec.target_addr = head_rec.info.target_addr;
  assign dispatch_rec.limit = head_rec.info.limit;
  assign dispatch_rec.ctx = head_rec.ctx;

  // no row is written while a retry reads, because a pending retry holds back
  // every first-time dispatch and owns the cores of its own slot
  msw_ram_1r1w #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH($bits(retry_rec_t))
  ) u_records (
      .clk  (clk),
      .we   (dispatch),
      .waddr(CORE_INDEX_W'(alloc_first)),
      .wdata(dispatch_rec),
      .re   (retry_load),
      .raddr(CORE_INDEX_W'(retry_pick)),
      .rdata(retry_rec)
  );

  assign retry_info = slot_info[CORE_INDEX_W'(retry_slot)];

  assign first_allowed = cfg.enable && !cfg.drain;
  assign head_retry = retry_any;
  assign head_valid = retry_any || (check_valid && first_allowed && !retry_waiting);

  always_comb begin
    head_rec = check_rec;
    if (retry_any) begin
      head_rec.invalid = 1'b0;
      head_rec.info.tag = retry_info.tag;
      head_rec.info.desc_index = retry_info.desc_index;
      head_rec.info.query_addr = retry_rec.query_addr;
      head_rec.info.target_addr = retry_rec.target_addr;
      head_rec.info.cigar_addr = retry_info.cigar_addr;
      head_rec.info.cigar_end = retry_info.cigar_end;
      head_rec.info.cigar_cap = retry_info.cigar_cap;
      head_rec.info.limit = retry_rec.limit;
      head_rec.ctx = retry_rec.ctx;
    end
  end

  assign target_isolated = isolate_request[NUM_CORES-1:0] | cfg.ras_isolate[NUM_CORES-1:0];
  // a core that still reports busy, or whose last group left DMA transfers open, is never
  // handed a new job, and a retry that only held cores could take is refused
  assign available = (~owned | (retry_any ? retry_group : '0)) & ~target_isolated & ~isolated
      & ~core_busy & ~core_held;

  // link pairs seen one cycle late; a run dispatched as its pair goes down fails
  // with a link error and is retried
  logic [NUM_CORES-1:0] pair_break;
  logic [NUM_CORES-1:0] pair_dead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_break <= '0;
      pair_dead  <= '0;
    end else begin
      pair_break <= link_down[NUM_CORES-1:0] | link_dead[NUM_CORES-1:0];
      pair_dead  <= link_dead[NUM_CORES-1:0];
    end
  end

  msw_sched_alloc #(
      .NUM_CORES(NUM_CORES)
  ) u_alloc (
      .available (available),
      .healthy   (~target_isolated & ~(retry_any ? core_held : '0)),
      .pair_up   (~pair_break),
      .pair_alive(~pair_dead),
      .group_log2(head_rec.ctx.group_log2),
      .found     (alloc_found),
      .first_core(alloc_first),
      .group_mask(alloc_group),
      .fits      (alloc_fits)
  );

  assign dispatch = head_valid && !head_rec.invalid && alloc_fits && alloc_found && fetch_free;
  assign head_complete = !retry_waiting && check_valid && first_allowed
      && (check_rec.invalid || !alloc_fits);
  assign check_ready = (!retry_any && first_allowed && dispatch) || head_cpl_grant;
  // epoch of the dispatched slot
  epoch_t first_epoch;
  always_comb begin
    first_epoch = '0;
    for (int slot = 0; slot < NUM_CORES; slot++) begin
      if (alloc_first == core_id_t'(slot)) first_epoch = slot_epoch[slot];
    end
  end
  assign dispatch_epoch = first_epoch + epoch_t'(head_retry);

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_slot_dispatch
    assign slot_dispatch[slot] = dispatch && (alloc_first == slot_t'(slot));
    assign retry_taken[slot]   = dispatch && head_retry && (retry_slot == slot_t'(slot));
    assign retry_refused[slot] = retry_any && !alloc_fits && (retry_slot == slot_t'(slot));
  end

  assign head.retry = head_retry;
  assign head.first_core = alloc_first;
  assign head.epoch = dispatch_epoch;
  assign head.info = head_rec.info;
  assign head.mode = head_rec.ctx.mode;
  assign head.score_only = head_rec.ctx.score_only;
  assign head.group_log2 = head_rec.ctx.group_log2;
  assign head.query_len = head_rec.ctx.query_len;
  assign head.target_len = head_rec.ctx.target_len;
  assign head.passes = head_rec.ctx.passes;
  assign head.zdrop = (head_rec.ctx.zdrop != '0);

  // core ownership and context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
      owner <= '0;
      core_start <= '0;
      core_group_log2 <= '0;
      core_group_pos <= '0;
      core_epoch <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (owned[core] && (cpl_grant[CORE_INDEX_W'(owner[core])] || retry_taken[CORE_INDEX_W'(owner[core])]))
          owned[core] <= 1'b0;
        if (dispatch && alloc_group[core]) begin
          owned[core] <= 1'b1;
          owner[core] <= alloc_first;
          core_group_log2[core] <= head_rec.ctx.group_log2;
          core_group_pos[core] <= core_id_t'(core) - alloc_first;
          core_epoch[core] <= dispatch_epoch;
        end
      end
      core_start <= dispatch ? alloc_group : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch) job_ctx_q <= head_rec.ctx;
  end

  // a core copies the shared job fields at its start, so only the fields that
  // differ between the cores of a group, and the slot, are kept per core
  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_ctx
    job_ctx_t ctx;

    always_comb begin
      ctx = job_ctx_q;
      ctx.group_log2 = core_group_log2[core];
      ctx.first_core = core_id_t'(owner[core]);
      ctx.group_pos = core_group_pos[core];
      ctx.slot = owner[core];
      ctx.epoch = core_epoch[core];
    end

    assign core_ctx[core] = ctx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_abort <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        core_abort[core] <= owned[core] && abort_cores[CORE_INDEX_W'(owner[core])];
      end
    end
  end

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_idle
    logic [NUM_CORES-1:0] member;

    for (genvar core = 0; core < NUM_CORES; core++) begin : gen_member
      assign member[core] = owned[core] && (owner[core] == slot_t'(slot));
    end

    assign cores_idle[slot] = !(|(member & core_busy));
  end

  // isolation follows its target only between jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      isolated <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if ((!owned[core] || slot_retry[CORE_INDEX_W'(owner[core])]) && !core_busy[core]) begin
          isolated[core] <= target_isolated[core];
        end
      end
    end
  end

  // host aborts, compared one cycle after the write
  logic        abort_tag_q;
  logic        abort_all_q;
  logic [31:0] abort_value_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_tag_q   <= 1'b0;
      abort_all_q   <= 1'b0;
      abort_value_q <= '0;
    end else begin
      abort_tag_q <= cfg.abort_tag_valid;
      abort_all_q <= cfg.abort_all;
      if (cfg.abort_tag_valid) abort_value_q <= cfg.abort_tag;
    end
  end

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_abort
    assign host_abort[slot] = abort_all_q || (abort_tag_q && (slot_info[slot].tag == abort_value_q));
  end

endmodule
