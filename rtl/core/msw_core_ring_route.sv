module msw_core_ring_route
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic           start,
    input logic     [2:0] group_log2,
    input core_id_t       core_id,

    msw_flit_stream_if.sink   wave_tx,
    msw_flit_stream_if.source wave_rx,
    msw_flit_stream_if.sink   walk_tx,
    msw_flit_stream_if.source walk_rx,

    msw_flit_stream_if.source cw_tx,
    msw_flit_stream_if.source ccw_tx,
    msw_flit_stream_if.sink   cw_rx,
    msw_flit_stream_if.sink   ccw_rx
);

  logic whole_ring;
  logic walk_clockwise;
  logic cw_handoff;

  // a group smaller than the ring keeps its wrap handoff inside the group by
  // sending it clockwise, so it never crosses a link outside the group
  always_ff @(posedge clk) begin
    if (!rst_n) whole_ring <= 1'b0;
    else if (start) whole_ring <= ((32'd1 << group_log2) == 32'(NUM_CORES));
  end

  assign walk_clockwise = !whole_ring && (walk_tx.hdr.dest > core_id);

  // injection, rows and reductions ahead of a clockwise handoff
  assign cw_tx.valid = wave_tx.valid || (walk_tx.valid && walk_clockwise);
  assign cw_tx.hdr = wave_tx.valid ? wave_tx.hdr : walk_tx.hdr;
  assign cw_tx.payload = wave_tx.valid ? wave_tx.payload : walk_tx.payload;
  assign wave_tx.ready = cw_tx.ready;

  assign ccw_tx.valid = walk_tx.valid && !walk_clockwise;
  assign ccw_tx.hdr = walk_tx.hdr;
  assign ccw_tx.payload = walk_tx.payload;
  assign walk_tx.ready = walk_clockwise ? (cw_tx.ready && !wave_tx.valid) : ccw_tx.ready;

  // delivery, a clockwise handoff goes to the walker behind its own direction
  assign cw_handoff = (cw_rx.hdr.ftype == FLIT_HANDOFF);

  assign wave_rx.valid = cw_rx.valid && !cw_handoff;
  assign wave_rx.hdr = cw_rx.hdr;
  assign wave_rx.payload = cw_rx.payload;

  assign walk_rx.valid = ccw_rx.valid || (cw_rx.valid && cw_handoff);
  assign walk_rx.hdr = ccw_rx.valid ? ccw_rx.hdr : cw_rx.hdr;
  assign walk_rx.payload = ccw_rx.valid ? ccw_rx.payload : cw_rx.payload;
  assign ccw_rx.ready = walk_rx.ready;

  assign cw_rx.ready = cw_handoff ? (walk_rx.ready && !ccw_rx.valid) : wave_rx.ready;

endmodule
