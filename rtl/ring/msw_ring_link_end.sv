module msw_ring_link_end
  import msw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic replay_fail,
    input logic flit_good,
    input logic flit_rst,
    input logic flit_gen,
    input logic flit_seen,

    output logic down,
    output logic up,
    output logic gen,
    output logic seen,
    output logic answer,
    output logic down_open,

    // only the slot and epoch of a discarded flit are reported
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            tx_drain_valid,
    input  flit_hdr_t       tx_drain_hdr,
    output logic            tx_drain_go,
    input  logic      [1:0] rx_held_valid,
    input  flit_hdr_t       rx_head_hdr   [2],
    output logic      [1:0] rx_drain_pop,

    input logic      push_valid,
    input flit_hdr_t push_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic   report_valid,
    output slot_t  report_slot,
    output epoch_t report_epoch,
    input  logic   report_take,

    input  logic                                   run_start,
    input  slot_t                                  run_slot,
    input  epoch_t                                 run_epoch,
    output logic   [(1 << (SLOT_W + EPOCH_W))-1:0] blocked
);

  typedef struct packed {
    slot_t  slot;
    epoch_t epoch;
  } run_tag_t;

  logic      drained;
  logic      same_gen;
  logic      go_down;
  logic      restart;
  /* verilator lint_off UNUSEDSIGNAL */
  flit_hdr_t drain_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  run_tag_t  drain_tag;
  run_tag_t  push_tag;
  logic      push_new;
  logic      drain_new;
  logic      drain_go;
  logic      capture;
  run_tag_t  capture_tag;
  logic      last_valid;
  run_tag_t  last_tag;
  run_tag_t  report_tag;
  run_tag_t  start_tag;

  assign up = !down;
  assign drained = !tx_drain_valid && (rx_held_valid == '0);
  assign same_gen = (flit_gen == gen);

  // state changes on a good flit
  assign go_down = up && (replay_fail || (flit_good && flit_rst && !same_gen));
  assign restart = down && drained && flit_good && same_gen && (!flit_rst || flit_seen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down <= 1'b0;
      gen <= 1'b0;
      seen <= 1'b0;
      answer <= 1'b0;
    end else begin
      answer <= up && !go_down && flit_good && flit_rst && same_gen && !flit_seen;
      if (go_down) begin
        down <= 1'b1;
        gen  <= !gen;
        seen <= flit_good && flit_rst && !same_gen;
      end else if (restart) begin
        down <= 1'b0;
        seen <= 1'b0;
      end else if (down && flit_good && flit_rst && (same_gen || !flit_seen)) begin
        // a down end follows the fresh reset of a new handshake, but never a late
        // reset of the one just finished, which carries peer-seen
        gen  <= flit_gen;
        seen <= 1'b1;
      end
    end
  end

  // discards: replay buffer, then vc0, then vc1, one flit a cycle
  always_comb begin
    drain_hdr = rx_head_hdr[1];
    if (tx_drain_valid) drain_hdr = tx_drain_hdr;
    else if (rx_held_valid[0]) drain_hdr = rx_head_hdr[0];
  end

  assign drain_tag = '{slot: drain_hdr.slot, epoch: drain_hdr.epoch};
  assign push_tag = '{slot: push_hdr.slot, epoch: push_hdr.epoch};

  // a new slot and epoch waits for the report before any other new one is taken,
  // and the buffers go ahead of the pushes so that the discards always finish
  assign drain_new = down && !drained && !(last_valid && (drain_tag == last_tag));
  assign drain_go = down && !drained && (!drain_new || !report_valid);
  assign down_open = !report_valid && !drain_new;
  assign push_new = down && push_valid && !(last_valid && (push_tag == last_tag));

  assign tx_drain_go = drain_go && tx_drain_valid;
  assign rx_drain_pop[0] = drain_go && !tx_drain_valid && rx_held_valid[0];
  assign rx_drain_pop[1] = drain_go && !tx_drain_valid && !rx_held_valid[0] && rx_held_valid[1];

  assign capture = push_new || (drain_new && drain_go);
  assign capture_tag = push_new ? push_tag : drain_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
      last_valid   <= 1'b0;
    end else begin
      if (capture) report_valid <= 1'b1;
      else if (report_take) report_valid <= 1'b0;

      if (go_down) last_valid <= 1'b0;
      else if (capture) last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      last_tag   <= capture_tag;
      report_tag <= capture_tag;
    end
  end

  assign report_slot = report_tag.slot;
  assign report_epoch = report_tag.epoch;

  // A reported run stays blocked at the entry to the pair until a run with the same slot
  // and epoch starts at this core, because its flits can outlast the handshake while the
  // retry runs under the next epoch. A report in the cycle of such a start wins.
  assign start_tag = '{slot: run_slot, epoch: run_epoch};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked <= '0;
    end else begin
      if (run_start) blocked[start_tag] <= 1'b0;
      if (capture) blocked[capture_tag] <= 1'b1;
    end
  end

endmodule
