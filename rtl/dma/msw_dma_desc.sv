module msw_dma_desc
  import msw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        enable,
    input logic [63:0] dq_base,
    input logic [ 4:0] dq_size_log2,
    input logic [15:0] dq_tail,
    input logic        dq_error_clear,

    // burst requests
    output logic        req_valid,
    input  logic        req_ready,
    output logic [63:0] req_addr,
    output logic [ 7:0] req_len,

    // returning beats, always taken
    input logic                  beat_valid,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic [           1:0] beat_resp,
    input logic                  beat_last,

    msw_desc_if.source desc,

    output logic [15:0] dq_head,
    output logic        dq_error,
    output logic [ 1:0] dq_error_resp,
    output logic [15:0] dq_error_index,
    output logic        error_event
);

  localparam int DEPTH = 16;
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int ENTRY_BYTES_LOG2 = $clog2(DESC_BYTES);

  logic                  enable_seen;
  logic                  enabled;
  logic [          63:0] ring_base;
  logic [          16:0] ring_size;
  logic [          15:0] ring_mask;
  logic [          15:0] tail_seen;
  logic [          15:0] tail;
  logic [          15:0] fetch_ptr;
  logic [          15:0] fetch_index;
  logic [          63:0] next_addr;
  logic                  in_flight;
  logic                  dropping;
  logic [   LEVEL_W-1:0] expected;
  logic [   LEVEL_W-1:0] level;
  logic                  half;
  logic [AXI_DATA_W-1:0] low_half;
  logic                  push;
  // read only by the bound checker, since the burst size keeps room for every beat
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // the configuration is registered before use, because its port paths lose their setup
  // margin to the hold buffers that layout puts on every input
  always_ff @(posedge clk) begin
    ring_base <= dq_base;
    ring_size <= 17'd1 << dq_size_log2;
    ring_mask <= 16'((17'd1 << dq_size_log2) - 1'b1);
  end

  // the enable and the tail wait a second cycle, so that a burst they start finds the next
  // address of the settings written with them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_seen <= 1'b0;
      enabled <= 1'b0;
    end else begin
      enable_seen <= enable;
      enabled <= enable_seen;
    end
  end

  always_ff @(posedge clk) begin
    tail_seen <= dq_tail;
    tail      <= tail_seen;
  end

  assign fetch_index = fetch_ptr & ring_mask;

  // burst size
  logic [LEVEL_W-1:0] space;
  logic [       15:0] available;
  logic [       16:0] to_ring_end;
  logic [        6:0] to_page_end;
  logic [        5:0] page_entry;
  logic [LEVEL_W-1:0] entries;

  assign space = LEVEL_W'(DEPTH) - level - expected;
  assign available = tail - fetch_ptr;
  assign to_ring_end = ring_size - 17'(fetch_index);
  assign page_entry = ring_base[11:6] + fetch_index[5:0];
  assign to_page_end = 7'd64 - 7'(page_entry);

  always_comb begin
    entries = space;
    if (available < 16'(entries)) entries = LEVEL_W'(available);
    if (to_ring_end < 17'(entries)) entries = LEVEL_W'(to_ring_end);
    if (to_page_end < 7'(entries)) entries = LEVEL_W'(to_page_end);
  end

  // request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      fetch_ptr <= '0;
      in_flight <= 1'b0;
      expected  <= '0;
    end else begin
      if (req_valid && req_ready) begin
        req_valid <= 1'b0;
        in_flight <= 1'b1;
        fetch_ptr <= fetch_ptr + ((16'(req_len) + 16'd1) >> 1);
      end else if (!req_valid && !in_flight && !dq_error && enabled && entries != '0) begin
        req_valid <= 1'b1;
        expected  <= entries;
      end

      if (beat_valid) begin
        if (push) expected <= expected - 1'b1;
        if (beat_last) begin
          in_flight <= 1'b0;
          expected  <= '0;
        end
        if (!dropping && beat_resp != AXI_RESP_OKAY) fetch_ptr <= dq_head;
      end
    end
  end

  // the next address trails the pointer by a cycle, which no burst sees, since the pointer
  // moves only while in_flight or dq_error holds the next burst back
  always_ff @(posedge clk) begin
    next_addr <= ring_base + 64'({fetch_index, ENTRY_BYTES_LOG2'(0)});
  end

  always_ff @(posedge clk) begin
    if (!req_valid) begin
      req_addr <= next_addr;
      req_len  <= 8'({entries, 1'b0}) - 8'd1;
    end
  end

  // beats, two per descriptor
  assign push = beat_valid && !dropping && (beat_resp == AXI_RESP_OKAY) && half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half <= 1'b0;
      dropping <= 1'b0;
      dq_head <= '0;
      dq_error <= 1'b0;
      dq_error_resp <= '0;
      dq_error_index <= '0;
      error_event <= 1'b0;
    end else begin
      error_event <= 1'b0;
      if (dq_error_clear) dq_error <= 1'b0;

      if (beat_valid) begin
        half <= beat_last ? 1'b0 : !half;
        if (beat_last) dropping <= 1'b0;
        else if (beat_resp != AXI_RESP_OKAY) dropping <= 1'b1;

        if (!dropping && beat_resp != AXI_RESP_OKAY) begin
          dq_error <= 1'b1;
          dq_error_resp <= beat_resp;
          dq_error_index <= dq_head & ring_mask;
          error_event <= 1'b1;
        end
        if (push) dq_head <= dq_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && !half) low_half <= beat_data;
  end

  msw_fifo #(
      .WIDTH(DESC_W + 16),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  ({dq_head & ring_mask, beat_data, low_half}),
      .out_valid(desc.valid),
      .out_ready(desc.ready),
      .out_data ({desc.index, desc.desc}),
      .level    (level)
  );

endmodule
