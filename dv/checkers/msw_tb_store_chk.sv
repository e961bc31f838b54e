module msw_tb_store_chk
  import msw_pkg::*;
#(
    parameter int PES = 64,
    parameter int ENABLE_LATENCY = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start,
    input logic                             clear,
    input logic                             zdrop,
    input logic                             ptr_valid,
    input step_t                            ptr_step,
    input logic                             enabled,
    input logic                             store_write,
    input logic                             word_read,
    input logic                             word_req_ready,
    input logic                             index_write,
    input logic                             index_read,
    input logic                             index_req_ready,
    input logic                             tb_overflow,
    input logic  [$clog2(TB_INDEX_DEPTH):0] blocks,
    input logic                             coded_valid,
    input logic  [                 PES-1:0] coded_mask,
    input logic                             active_valid,
    input logic  [                 PES-1:0] active_mask,
    input logic                             ptr_space,
    input logic                             rec_valid,
    input logic                             queue_ready,
    input logic                             lose,
    input qlen_t                            lost_row
);

  // last step taken in this job
  logic  stepping;
  step_t last_step;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      stepping <= 1'b0;
    end else if (ptr_valid && enabled) begin
      stepping  <= 1'b1;
      last_step <= ptr_step;
    end
  end

  steps_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ptr_valid && enabled && stepping && !start) |-> ptr_step == last_step + 1'b1)
  else $error("%m: pointer step %0d after %0d", ptr_step, last_step);

  reads_closed_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !word_req_ready && !index_req_ready)
  else $error("%m: walker read port open in reset");

  store_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_write && word_read))
  else $error("%m: store read and write in one cycle");

  index_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(index_write && index_read))
  else $error("%m: index read and write in one cycle");

  overflow_held :
  assert property (@(posedge clk) disable iff (!rst_n) (tb_overflow && !start) |=> tb_overflow || $past(
      start
  ))
  else $error("%m: overflow dropped inside a job");

  index_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(blocks) <= TB_INDEX_DEPTH)
  else $error("%m: %0d blocks indexed", blocks);

  // The records cover exactly the PEs that computed a cell. A dropped job ends after the pass
  // after its drop row, so in that pass's last steps the PEs that wrapped into the next pass count
  // as active and compute nothing. They lie below every PE that computes.
  logic [PES-1:0] idle_active;
  logic [PES-1:0] lowest_coded;

  assign idle_active  = active_mask & ~coded_mask;
  assign lowest_coded = coded_mask & (~coded_mask + 1'b1);

  active_set_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      coded_valid |-> active_valid && (coded_mask & ~active_mask) == '0 &&
      (idle_active == '0 || (zdrop && (coded_mask == '0 || idle_active < lowest_coded))))
  else
    $error(
        "%m: lane array mask %h, derived active set %h", $sampled(coded_mask), $sampled(active_mask)
    );

  // steps come only as granted, and no record finds the queue full unless a job start or
  // abort drops it
  steps_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (ptr_valid && enabled) |-> $past(
      ptr_space, ENABLE_LATENCY
  ))
  else $error("%m: pointer step %0d without space", ptr_step);

  // the encoder holds steps for a varying time, but never makes a record of its own
  logic [7:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) outstanding <= '0;
    else outstanding <= outstanding + 8'(coded_valid) - 8'(rec_valid);
  end

  record_of_step :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rec_valid |-> outstanding != '0)
  else $error("%m: record without a coded step");

  record_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_valid && !clear) |-> queue_ready)
  else $error("%m: record lost, queue full");

  // the lost row is set with the overflow and only falls after it
  lost_row_with_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !tb_overflow |-> lost_row == LOST_ROW_NONE)
  else $error("%m: lost row %0d without an overflow", lost_row);

  lost_row_falls :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> lost_row <= $past(lost_row))
  else $error("%m: lost row rose from %0d to %0d", $past(lost_row), lost_row);

  // the lost row's history of eight blocks reaches back to the block the packer loses
  logic [31:0] coded_steps;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) coded_steps <= '0;
    else if (coded_valid) coded_steps <= coded_steps + 1'b1;
  end

  lost_history :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      lose |-> coded_steps != '0 && (coded_steps - 1) / TB_BLOCK_STEPS - 32'(blocks) < 8)
  else $error("%m: block %0d lost %0d steps in", blocks, coded_steps);

endmodule

bind msw_tb_store msw_tb_store_chk #(
    .PES           (PES),
    .ENABLE_LATENCY(ENABLE_LATENCY)
) u_tb_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .clear          (clear),
    .zdrop          (job.zdrop != '0),
    .ptr_valid      (ptr.valid),
    .ptr_step       (ptr.step),
    .enabled        (enabled),
    .store_write    (store_write),
    .word_read      (word_read),
    .word_req_ready (word_req_ready),
    .index_write    (index_write),
    .index_read     (index_read),
    .index_req_ready(index_req_ready),
    .tb_overflow    (tb_overflow),
    .blocks         (info_blocks),
    .coded_valid    (valid_delay[ACTIVE_LATENCY-1]),
    .coded_mask     (mask_delay[ACTIVE_LATENCY-1]),
    .active_valid   (active_valid),
    .active_mask    (active_mask),
    .ptr_space      (ptr_space),
    .rec_valid      (rec_valid),
    .queue_ready    (queue_ready),
    .lose           (pack_lose),
    .lost_row       (lost_row)
);
