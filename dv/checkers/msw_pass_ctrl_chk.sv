module msw_pass_ctrl_chk
  import msw_pkg::*;
#(
    parameter int PES = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start,
    input job_ctx_t                         ctx,
    input logic                             busy,
    input logic                             evt_valid,
    input logic                             tx_valid,
    input logic                             tx_ready,
    input flit_hdr_t                        tx_hdr,
    input logic        [FLIT_PAYLOAD_W-1:0] tx_payload,
    input logic                             rd_valid,
    input logic                             rd_ready,
    input sbuf_addr_t                       rd_addr,
    input logic                             wr_valid,
    input logic                             wr_ready,
    input sbuf_addr_t                       wr_addr,
    input sbuf_data_t                       wr_data,
    input sbuf_lanes_t                      wr_lanes,
    input logic                             ptr_valid,
    input step_t                            ptr_step,
    input logic                             advance,
    input logic                             pop,
    input logic        [               4:0] element_level,
    input logic signed [          STEP_W:0] executing_step,
    input logic signed [          STEP_W:0] step_end,
    input logic                             evt_band,
    input logic                             adaptive,
    input logic                             last_core,
    input logic                             announce,
    input pass_t                            announce_pass,
    input logic                             offset_in,
    input pass_t                            known,
    input pass_t                            issue_pass,
    input pass_t                            load_pass,
    input logic                             table_read,
    input logic                             zdrop_on,
    input logic                             dropped,
    input pass_t                            allowed,
    input pass_t                            run_passes,
    input logic                             relay,
    input zdrop_sum_t                       relay_sum,
    input logic                             step_issue,
    input pass_t                            step_pass,
    input logic                             load_request,
    input logic                             load_idle,
    input pass_t                            loading_pass,
    input logic signed [          STEP_W:0] step_limit,
    input logic                             sum_valid,
    input logic                             sum_ready,
    input zdrop_sum_t                       sum,
    input logic                             queue_push,
    input logic                             queue_ready,
    input logic                             sum_push,
    input logic                             sum_room
);

  // requests are checked from the second edge of a reset, the first one having cleared them
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  // requests out of the controller
  quiet_in_reset :
  assert property (@(posedge clk) (!rst_n && (reset_edges != 0)) |-> !(tx_valid || rd_valid || wr_valid))
  else $error("%m: request raised in reset (%b%b%b)", tx_valid, rd_valid, wr_valid);

  flit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_valid && !tx_ready) |=> (tx_valid && $stable(
      tx_hdr
  ) && $stable(
      tx_payload
  )))
  else $error("%m: flit changed before it was taken");

  read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid && !rd_ready) |=> (rd_valid && $stable(
      rd_addr
  )))
  else $error("%m: read request changed before it was taken");

  write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_ready) |=> (wr_valid && $stable(
      wr_addr
  ) && $stable(
      wr_data
  ) && $stable(
      wr_lanes
  )))
  else $error("%m: write request changed before it was taken");

  // schedule
  pop_from_element :
  assert property (@(posedge clk) disable iff (!rst_n) (advance && pop) |-> (element_level != 0))
  else $error("%m: PE 0 stepped without its input");

  no_step_past_end :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> (executing_step <= step_end))
  else $error("%m: step past the end of the job");

  event_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> busy)
  else $error("%m: event outside a job");

  // the schedule the scheduler hands over
  int group_rows;
  assign group_rows = PES << ctx.group_log2;

  period_covers_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> ((int'(ctx.period) >= int'(ctx.band_width)) &&
                 (int'(ctx.period) >= 2 * group_rows + 8)))
  else $error("%m: pass period %0d too short", ctx.period);

  passes_cover_query :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (int'(ctx.passes) == (int'(ctx.query_len) + group_rows - 1) / group_rows))
  else $error("%m: %0d passes for %0d rows", ctx.passes, ctx.query_len);

  // pointer words leave in step order
  logic  word_seen;
  step_t last_step;
  always_ff @(posedge clk) begin
    if (!rst_n || start) word_seen <= 1'b0;
    else if (ptr_valid) word_seen <= 1'b1;
    if (ptr_valid) last_step <= ptr_step;
  end

  steps_rise :
  assert property (@(posedge clk) disable iff (!rst_n) (ptr_valid && word_seen) |-> (ptr_step > last_step))
  else $error("%m: pointer word out of step order");

  // adaptive band
  band_event_from_decider :
  assert property (@(posedge clk) disable iff (!rst_n) evt_band |-> ((adaptive || zdrop_on) && last_core))
  else $error("%m: band event outside the last core of an adaptive job or one with Z above 0");

  pass_t next_announce;
  always_ff @(posedge clk) begin
    if (!rst_n || start) next_announce <= '0;
    else if (announce) next_announce <= announce_pass + 1'b1;
  end

  announced_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) announce |-> (announce_pass == next_announce))
  else $error("%m: pass %0d announced, %0d expected", announce_pass, next_announce);

  // the offset ring holds four passes, so an arriving offset never lands on one still in use
  offset_ring_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (offset_in && adaptive && busy) |-> ((known < issue_pass + pass_t'(4)) && (known < load_pass + pass_t'(4))))
  else $error("%m: offset of pass %0d overwrites one still read", known);

  table_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) table_read |-> !announce)
  else $error("%m: band table read during a write");

  // the pass load starts once a job
  logic load_idle_before;
  logic load_begun;
  always_ff @(posedge clk) begin
    load_idle_before <= load_idle;
    if (!rst_n || start) load_begun <= 1'b0;
    else if (load_idle_before && !load_idle) load_begun <= 1'b1;
  end

  load_once :
  assert property (@(posedge clk) disable iff (!rst_n) (load_begun && load_idle_before) |-> load_idle)
  else $error("%m: pass load started a second time in one job");

  // z-drop: relays in pass order, no pass before the relay two passes back, none after the last
  relay_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (relay && zdrop_on && busy) |-> (!dropped && (relay_sum.pass + pass_t'(2) == allowed)))
  else $error("%m: relay of pass %0d with %0d passes allowed", relay_sum.pass, allowed);

  no_step_before_relay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (zdrop_on && step_issue) |-> ((step_pass < allowed) && (step_pass < run_passes)))
  else $error("%m: step of pass %0d with %0d passes allowed", step_pass, allowed);

  no_load_before_relay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (zdrop_on && load_request) |-> ((loading_pass < allowed) && (loading_pass < run_passes)))
  else $error("%m: load of pass %0d with %0d passes allowed", loading_pass, allowed);

  no_step_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (zdrop_on && dropped && advance) |-> (executing_step <= step_limit))
  else $error("%m: step past the last pass of a dropped job");

  // drop unit summaries: held until taken, in pass order, and no row or summary lost
  summary_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sum_valid && !sum_ready) |=> (sum_valid && $stable(
      sum
  )))
  else $error("%m: summary changed before it was taken");

  pass_t next_sum;
  always_ff @(posedge clk) begin
    if (!rst_n || start) next_sum <= '0;
    else if (sum_valid && sum_ready) next_sum <= sum.pass + 1'b1;
  end

  summary_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sum_valid && sum_ready) |-> (sum.pass == next_sum))
  else $error("%m: summary of pass %0d, %0d expected", sum.pass, next_sum);

  no_row_into_full_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready)
  else $error("%m: row best pushed into the drop unit's full queue");

  no_summary_into_full_room :
  assert property (@(posedge clk) disable iff (!rst_n) sum_push |-> sum_room)
  else $error("%m: summary arrived with the drop unit's two places taken");

endmodule
