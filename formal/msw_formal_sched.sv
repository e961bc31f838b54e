module msw_formal_sched
  import msw_pkg::*;
  import msw_sched_pkg::*;
#(
    parameter int NUM_CORES = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input host_cfg_t                  cfg,
    input logic                       desc_valid,
    input desc_t                      desc,
    input logic       [         15:0] desc_index,
    input logic                       fetch_ready,
    input logic                       fail_valid,
    input slot_t                      fail_slot,
    input epoch_t                     fail_epoch,
    input logic       [          1:0] fail_resp,
    input logic                       flush_ready,
    input logic                       flushed_valid,
    input slot_t                      flushed_slot,
    input epoch_t                     flushed_epoch,
    input logic       [          1:0] flushed_resp,
    input logic       [         63:0] flushed_first,
    input logic                       stop_done,
    input logic                       cpl_ready,
    input logic       [NUM_CORES-1:0] evt_valid,
    input core_evt_t  [NUM_CORES-1:0] evt,
    input logic       [NUM_CORES-1:0] busy,
    input core_mask_t                 isolate_request,
    input core_mask_t                 link_down,
    input core_mask_t                 link_dead
);

  msw_desc_if desc_bus ();
  msw_dma_job_if dma ();
  msw_job_if job[NUM_CORES] ();

  sched_sts_t sts;
  logic       slot_clear_valid;
  slot_t      slot_clear;
  ras_evt_t   ras;

  assign desc_bus.valid = desc_valid;
  assign desc_bus.desc = desc;
  assign desc_bus.index = desc_index;
  assign dma.fetch_ready = fetch_ready;
  assign dma.fail_valid = fail_valid;
  assign dma.fail_slot = fail_slot;
  assign dma.fail_epoch = fail_epoch;
  assign dma.fail_resp = fail_resp;
  assign dma.flush_ready = flush_ready;
  assign dma.flushed_valid = flushed_valid;
  assign dma.flushed_slot = flushed_slot;
  assign dma.flushed_epoch = flushed_epoch;
  assign dma.flushed_resp = flushed_resp;
  assign dma.flushed_first = flushed_first;
  assign dma.stop_done = stop_done;
  assign dma.cpl_ready = cpl_ready;

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_job
    assign job[core].evt_valid = evt_valid[core];
    assign job[core].evt = evt[core];
    assign job[core].busy = busy[core];
  end

  msw_sched #(
      .NUM_CORES(NUM_CORES)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .sts             (sts),
      .desc            (desc_bus),
      .dma             (dma),
      .job             (job),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear      (slot_clear),
      .isolate_request (isolate_request),
      .link_down       (link_down),
      .link_dead       (link_dead),
      .ras             (ras)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // scheduler state
  logic                           dispatch;
  logic                           head_retry;
  slot_t                          retry_slot;
  core_id_t                       alloc_first;
  logic      [NUM_CORES-1:0]      alloc_group;
  logic      [NUM_CORES-1:0]      owned;
  slot_t     [NUM_CORES-1:0]      owner;
  logic      [NUM_CORES-1:0]      slot_live;
  logic      [NUM_CORES-1:0]      start;
  logic      [NUM_CORES-1:0]      abort;
  logic      [NUM_CORES-1:0]      band_valid;
  band_off_t [NUM_CORES-1:0]      band_lo;
  logic      [NUM_CORES-1:0]      stopped;
  logic      [NUM_CORES-1:0][2:0] group_log2;
  slot_t     [NUM_CORES-1:0]      ctx_slot;

  assign dispatch    = u_sched.dispatch;
  assign head_retry  = u_sched.u_dispatch.head_retry;
  assign retry_slot  = u_sched.u_dispatch.retry_slot;
  assign alloc_first = u_sched.u_dispatch.alloc_first;
  assign alloc_group = u_sched.u_dispatch.alloc_group;
  assign owned       = u_sched.owned;
  assign owner       = u_sched.owner;
  assign slot_live   = ~u_sched.slot_free;

  // the pair masks the scheduler allocates by, one cycle after its inputs
  logic [NUM_CORES-1:0] pair_break;

  always_ff @(posedge clk) begin
    if (!rst_n) pair_break <= '0;
    else pair_break <= link_down[NUM_CORES-1:0] | link_dead[NUM_CORES-1:0];
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_ctx
    assign start[core] = job[core].start;
    assign abort[core] = job[core].abort;
    assign band_valid[core] = job[core].band_valid;
    assign band_lo[core] = job[core].band_lo;
    assign group_log2[core] = job[core].ctx.group_log2;
    assign ctx_slot[core] = job[core].ctx.slot;
  end

  // a dispatch takes a free slot and free cores, or those of the job it retries
  dispatch_to_free_slot :
  assert property (@(posedge clk) !rst_n || !dispatch || !slot_live[alloc_first]
      || (head_retry && (alloc_first == retry_slot)));

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_core
    dispatch_to_free_core :
    assert property (@(posedge clk) !rst_n || !dispatch || !alloc_group[core] || !owned[core]
        || (head_retry && (owner[core] == retry_slot)));

    owner_is_live :
    assert property (@(posedge clk) !rst_n || !owned[core] || slot_live[owner[core]]);

    owner_matches_context :
    assert property (@(posedge clk) !rst_n || !owned[core] || ((ctx_slot[core] == owner[core])
        && (group_log2[core] == group_log2[owner[core]])
        && ((32'(core) - 32'(owner[core])) < (32'd1 << group_log2[core]))));

    dispatch_to_idle_core :
    assert property (@(posedge clk) !rst_n || !dispatch || !alloc_group[core]
        || (!u_sched.core_busy[core] && !u_sched.isolated[core]));

    start_to_owned_core :
    assert property (@(posedge clk) !rst_n || !start[core] || owned[core]);

    // pair k joins core k to the next core, so a group holding both spans it
    dispatch_avoids_broken_pair :
    assert property (@(posedge clk) !rst_n || !dispatch || !alloc_group[core]
        || !alloc_group[(core+1)%NUM_CORES] || !pair_break[core]);

    abort_to_owned_core :
    assert property (@(posedge clk) !rst_n || !abort[core] || owned[core]);

    // band decisions reach only the run that made them
    always_ff @(posedge clk) begin
      if (!rst_n || start[core]) stopped[core] <= 1'b0;
      else if (abort[core]) stopped[core] <= 1'b1;
    end

    band_in_run :
    assert property (@(posedge clk) !rst_n || !band_valid[core] || (owned[core] && !start[core]
        && !abort[core] && !stopped[core]));

    if (core < NUM_CORES - 1) begin : gen_band_group
      band_to_whole_group :
      assert property (@(posedge clk) !rst_n || !owned[core] || !owned[core+1]
          || (owner[core] != owner[core+1]) || ((band_valid[core] == band_valid[core+1])
          && (!band_valid[core] || (band_lo[core] == band_lo[core+1]))));
    end
  end

  // the DMA learns passes only of a job with Z above 0
  run_of_zdrop_job :
  assert property (@(posedge clk) !rst_n || !dma.run_valid
      || (u_sched.slot_zdrop[dma.run_slot]
      && (dma.run_epoch == u_sched.slot_epoch[dma.run_slot])));

  // every live slot holds its whole group, so no core is in two jobs
  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_slot
    slot_owns_first_core :
    assert property (@(posedge clk) !rst_n || !slot_live[slot] || (owned[slot]
        && (owner[slot] == slot_t'(slot))));

    for (genvar core = slot + 1; core < NUM_CORES; core++) begin : gen_member
      slot_owns_group :
      assert property (@(posedge clk) !rst_n || !slot_live[slot]
          || (core >= slot + (1 << group_log2[slot]))
          || (owned[core] && (owner[core] == slot_t'(slot))));
    end

    for (genvar other = slot + 1; other < NUM_CORES; other++) begin : gen_other
      groups_disjoint :
      assert property (@(posedge clk) !rst_n || !slot_live[slot] || !slot_live[other]
          || (slot + (1 << group_log2[slot]) <= other));
    end
  end

endmodule
