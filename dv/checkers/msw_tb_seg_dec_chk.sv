module msw_tb_seg_dec_chk
  import msw_trace_pkg::*;
#(
    parameter int SLOTS = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       seg_valid,
    input logic                       seg_ready,
    input logic [LANE_ADDR_MAX_W-1:0] seg_first_lane,
    input logic [  LANE_ADDR_MAX_W:0] seg_end_lane,
    input logic [                3:0] seg_steps,
    input logic                       word_req_valid,
    input logic                       word_req_ready,
    input logic [   STORE_ADDR_W-1:0] word_req_addr,
    input logic                       word_rsp_valid,
    input logic                       row_valid,
    input logic [                3:0] row_index,
    input logic                       seg_done,
    input logic                       seg_poisoned,
    input logic                       active_expected,
    input logic                       active_valid
);

  // segments accepted and not yet done, with their record counts
  logic [1:0] open_count;
  logic [2:0][3:0] open_steps;
  logic [3:0] rows_seen;
  logic [7:0] requests_out;
  logic seg_take;

  assign seg_take = seg_valid && seg_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open_count   <= '0;
      rows_seen    <= '0;
      requests_out <= '0;
    end else begin
      open_count <= open_count + 2'(seg_take) - 2'(seg_done);
      if (seg_done) open_steps[1:0] <= open_steps[2:1];
      if (seg_take) open_steps[open_count-2'(seg_done)] <= seg_steps;
      if (seg_done) rows_seen <= '0;
      else if (row_valid) rows_seen <= rows_seen + 1'b1;
      requests_out <= requests_out + 8'(word_req_valid && word_req_ready) - 8'(word_rsp_valid);
    end
  end

  // handshakes
  no_output_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !word_req_valid && !row_valid && !seg_done)
  else $error("%m: request, row or done in reset");

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seg_ready, word_req_valid, row_valid, seg_done}
  ))
  else $error("%m: handshake unknown");

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (word_req_valid && !word_req_ready && !clear) |=> word_req_valid && $stable(
      word_req_addr
  ))
  else $error("%m: word request dropped or changed before ready");

  segment_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seg_valid && !seg_ready && !clear) |=> seg_valid &&
      $stable(
      {seg_first_lane, seg_end_lane, seg_steps}
  ))
  else $error("%m: segment dropped or changed before ready");

  steps_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> seg_steps >= 4'd1 && seg_steps <= 4'(SEG1_FIRST))
  else $error("%m: segment of %0d records", seg_steps);

  // responses only to requests, never more in flight than the window holds
  responses_expected :
  assert property (@(posedge clk) disable iff (!rst_n || clear) word_rsp_valid |-> requests_out != '0)
  else $error("%m: response without a request");

  requests_fit :
  assert property (@(posedge clk) disable iff (!rst_n) requests_out <= 8'(SLOTS))
  else $error("%m: %0d words requested beyond the window", requests_out);

  // rows and done
  rows_in_segment :
  assert property (@(posedge clk) disable iff (!rst_n || clear) row_valid |-> open_count != '0)
  else $error("%m: row outside a segment");

  row_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear) row_valid |-> row_index == rows_seen)
  else $error("%m: row %0d after %0d rows", row_index, rows_seen);

  rows_counted :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      seg_done |-> 4'(rows_seen + 4'(row_valid)) == open_steps[0])
  else $error("%m: segment done after %0d rows of %0d", rows_seen + 4'(row_valid), open_steps[0]);

  done_once :
  assert property (@(posedge clk) disable iff (!rst_n || clear) seg_done |-> open_count != '0)
  else $error("%m: done without an open segment");

  three_open_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) open_count <= 2'd3 && !(open_count == 2'd3 && seg_take && !seg_done))
  else $error("%m: %0d segments open", open_count);

  // the active set of every issued step arrives exactly the module's latency later
  active_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) active_expected |-> active_valid)
  else $error("%m: active set missing at its latency");

  poison_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) seg_poisoned |-> seg_done)
  else $error("%m: poisoned without done");

endmodule

bind msw_tb_seg_dec msw_tb_seg_dec_chk #(
    .SLOTS(SLOTS)
) u_seg_dec_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .seg_valid      (seg_valid),
    .seg_ready      (seg_ready),
    .seg_first_lane (seg_first_lane),
    .seg_end_lane   (seg_end_lane),
    .seg_steps      (seg_steps),
    .word_req_valid (word_req_valid),
    .word_req_ready (word_req_ready),
    .word_req_addr  (word_req_addr),
    .word_rsp_valid (word_rsp_valid),
    .row_valid      (row_valid),
    .row_index      (row_index),
    .seg_done       (seg_done),
    .seg_poisoned   (seg_poisoned),
    .active_expected(u_active.due),
    .active_valid   (u_active.out_valid)
);
