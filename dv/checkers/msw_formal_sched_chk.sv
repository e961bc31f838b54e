module msw_formal_sched_chk
  import msw_pkg::*;
  import msw_sched_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        dispatch,
    input logic                        head_retry,
    input slot_t                       retry_slot,
    input core_id_t                    alloc_first,
    input logic        [NUM_CORES-1:0] alloc_group,
    input logic        [NUM_CORES-1:0] owned,
    input slot_t       [NUM_CORES-1:0] owner,
    input slot_state_e [NUM_CORES-1:0] slot_state,
    input logic        [NUM_CORES-1:0] core_busy,
    input logic        [NUM_CORES-1:0] isolated,
    input logic        [NUM_CORES-1:0] start,
    input logic        [NUM_CORES-1:0] abort,
    input job_ctx_t    [NUM_CORES-1:0] ctx,
    input logic        [NUM_CORES-1:0] pair_break
);

  logic [NUM_CORES-1:0] slot_live;

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_live
    assign slot_live[slot] = (slot_state[slot] != SLOT_FREE);
  end

  dispatch_to_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && dispatch |->
      !slot_live[alloc_first] || (head_retry && (alloc_first == retry_slot)))
  else $error("%m: dispatch to live slot %0d", alloc_first);

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_core
    dispatch_to_free_core :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && dispatch && alloc_group[core]
        |-> !owned[core] || (head_retry && (owner[core] == retry_slot)))
    else $error("%m: core %0d dispatched while slot %0d owns it", core, owner[core]);

    dispatch_to_idle_core :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && dispatch && alloc_group[core]
        |-> !core_busy[core] && !isolated[core])
    else $error("%m: core %0d dispatched while busy or isolated", core);

    owner_is_live :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && owned[core] |->
        slot_live[owner[core]])
    else $error("%m: core %0d owned by free slot %0d", core, owner[core]);

    owner_matches_context :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && owned[core] |->
        (ctx[core].slot == owner[core])
        && (ctx[core].group_log2 == ctx[owner[core]].group_log2)
        && ((32'(core) - 32'(owner[core])) < (32'd1 << ctx[core].group_log2)))
    else $error("%m: core %0d outside the group of slot %0d", core, owner[core]);

    start_to_owned_core :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && start[core] |-> owned[core])
    else $error("%m: start to unowned core %0d", core);

    dispatch_avoids_broken_pair :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && dispatch && alloc_group[core]
        && alloc_group[(core+1)%NUM_CORES] |-> !pair_break[core])
    else $error("%m: run dispatched across down or dead pair %0d", core);

    abort_to_owned_core :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && abort[core] |-> owned[core])
    else $error("%m: abort to unowned core %0d", core);
  end

  // every live slot holds its whole group, so no core is in two jobs
  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_slot
    slot_owns_first_core :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && slot_live[slot] |->
        owned[slot] && (owner[slot] == slot_t'(slot)))
    else $error("%m: live slot %0d does not own its first core", slot);

    for (genvar core = slot + 1; core < NUM_CORES; core++) begin : gen_member
      slot_owns_group :
      assert property (@(posedge clk) disable iff (!rst_n) rst_n && slot_live[slot]
          && (core < slot + (1 << ctx[slot].group_log2)) |->
          owned[core] && (owner[core] == slot_t'(slot)))
      else $error("%m: core %0d of live slot %0d owned elsewhere", core, slot);

      groups_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n) rst_n && slot_live[slot]
          && slot_live[core] |-> slot + (1 << ctx[slot].group_log2) <= core)
      else $error("%m: groups of slots %0d and %0d overlap", slot, core);
    end
  end

endmodule

bind msw_sched_dispatch msw_formal_sched_chk #(
    .NUM_CORES(NUM_CORES)
) u_formal_sched_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .dispatch   (dispatch),
    .head_retry (head_retry),
    .retry_slot (retry_slot),
    .alloc_first(alloc_first),
    .alloc_group(alloc_group),
    .owned      (owned),
    .owner      (owner),
    .slot_state (slot_state),
    .core_busy  (core_busy),
    .isolated   (isolated),
    .start      (core_start),
    .abort      (core_abort),
    .ctx        (core_ctx),
    .pair_break (pair_break)
);
