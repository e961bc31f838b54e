module msw_core_link_evt
  import msw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       start,
    input logic       abort,
    input slot_t      slot,
    input epoch_t     epoch,
    input link_fail_t link_fail,

    input  logic      wave_valid,
    input  core_evt_t wave_evt,
    output logic      out_valid,
    output core_evt_t out_evt
);

  logic      armed;
  logic      pending;
  slot_t     run_slot;
  epoch_t    run_epoch;
  logic      hit;
  core_evt_t link_evt;

  // the run's first discarded flit fails it, once
  assign hit = armed && link_fail.valid && (link_fail.slot == run_slot) &&
      (link_fail.epoch == run_epoch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed   <= 1'b0;
      pending <= 1'b0;
    end else begin
      if (start) armed <= 1'b1;
      else if (abort || hit) armed <= 1'b0;

      if (hit) pending <= 1'b1;
      else if (!wave_valid) pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      run_slot  <= slot;
      run_epoch <= epoch;
    end
  end

  always_comb begin
    link_evt = '0;
    link_evt.kind = CORE_EVT_ERROR;
    link_evt.slot = run_slot;
    link_evt.epoch = run_epoch;
    link_evt.link_error = 1'b1;
  end

  // the pass controller's events have no ready, so a link event waits for a free cycle
  assign out_valid = wave_valid || pending;
  assign out_evt   = wave_valid ? wave_evt : link_evt;

endmodule
