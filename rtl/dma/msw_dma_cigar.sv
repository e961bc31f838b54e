module msw_dma_cigar
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input logic clk,
    input logic rst_n,

    // dispatched job
    input logic                           start_valid,
    input logic   [$clog2(NUM_CORES)-1:0] start_slot,
    input epoch_t                         start_epoch,
    input logic   [                  2:0] start_group_log2,
    input logic   [                 63:0] start_cigar_addr,
    input logic   [                 15:0] start_cigar_cap,

    input logic [NUM_CORES-1:0] halt,

    // staging ring state of the cores
    input  logic  [NUM_CORES-1:0]       core_member,
    input  slot_t [NUM_CORES-1:0]       core_slot,
    input  logic  [NUM_CORES-1:0][15:0] cigar_staged,
    output logic  [NUM_CORES-1:0][15:0] drained,

    // final word count
    input  logic                           flush_valid,
    output logic                           flush_ready,
    input  logic   [$clog2(NUM_CORES)-1:0] flush_slot,
    input  epoch_t                         flush_epoch,
    input  logic   [                 15:0] flush_words,

    output logic          flushed_valid,
    output slot_t         flushed_slot,
    output epoch_t        flushed_epoch,
    output logic   [ 1:0] flushed_resp,
    output logic   [63:0] flushed_first,

    msw_sbuf_rd_if.client sbuf_rd,

    // writes of one beat, or of two when write_pair is set
    output logic                           write_valid,
    input  logic                           write_ready,
    output logic   [                 63:0] write_addr,
    output logic   [       AXI_DATA_W-1:0] write_data,
    output logic   [     AXI_DATA_W/8-1:0] write_strb,
    output logic                           write_pair,
    output logic   [       AXI_DATA_W-1:0] write_next_data,
    output logic   [     AXI_DATA_W/8-1:0] write_next_strb,
    output logic   [$clog2(NUM_CORES)-1:0] write_slot,
    output epoch_t                         write_epoch,

    input logic                         resp_valid,
    input logic [$clog2(NUM_CORES)-1:0] resp_slot,
    input logic [                  1:0] resp_code,

    output logic [NUM_CORES-1:0] busy,

    output logic                           fail_valid,
    output logic   [$clog2(NUM_CORES)-1:0] fail_slot,
    output epoch_t                         fail_epoch,
    output logic   [                  1:0] fail_resp
);

  localparam int SLOTS = NUM_CORES;
  localparam int SLOT_INDEX_W = $clog2(NUM_CORES);
  localparam int SLOT_SHIFT = SBUF_ADDR_W - SLOT_INDEX_W;
  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;
  localparam int INFLIGHT_W = 5;
  localparam int INFLIGHT_LIMIT = 24;
  localparam int TAG_DEPTH = 8;
  localparam int RING_W = SBUF_ADDR_W;

  // slot state
  logic   [       SLOTS-1:0] active;
  logic   [       SLOTS-1:0] halted;
  epoch_t                    epoch            [SLOTS];
  logic   [            63:0] cigar_addr       [SLOTS];
  logic   [            15:0] cigar_cap        [SLOTS];
  logic   [            16:0] issued           [SLOTS];
  logic   [      RING_W-1:0] ring_word        [SLOTS];
  logic   [      RING_W-1:0] ring_words       [SLOTS];
  logic   [ BEAT_ADDR_W-1:0] upper_beat       [SLOTS];
  logic   [             2:0] top_lane         [SLOTS];
  logic   [       SLOTS-1:0] flush_known;
  logic   [            15:0] final_words      [SLOTS];
  logic   [  INFLIGHT_W-1:0] inflight         [SLOTS];
  logic   [             1:0] worst            [SLOTS];
  logic   [       SLOTS-1:0] answered;
  logic   [            15:0] drained_slot     [SLOTS];

  // registered dispatch, set up one cycle later
  logic                      setup_valid;
  logic   [SLOT_INDEX_W-1:0] setup_slot;
  epoch_t                    setup_epoch;
  logic   [             2:0] setup_group_log2;
  logic   [            63:0] setup_addr;
  logic   [            15:0] setup_cap;
  logic   [            16:0] setup_cap_less;
  logic   [            61:0] setup_last_word;

  always_ff @(posedge clk) begin
    if (!rst_n) setup_valid <= 1'b0;
    else setup_valid <= start_valid;
  end

  always_ff @(posedge clk) begin
    setup_slot <= start_slot;
    setup_epoch <= start_epoch;
    setup_group_log2 <= start_group_log2;
    setup_addr <= start_cigar_addr;
    setup_cap <= start_cigar_cap;
    // the capacity less one, signed, so the last word takes one adder after the register
    setup_cap_less <= {1'b0, start_cigar_cap} - 17'd1;
  end

  assign setup_last_word = setup_addr[63:2] + {{45{setup_cap_less[16]}}, setup_cap_less};

  // words ready to drain
  logic [   NUM_CORES-1:0] core_ahead;
  logic [       SLOTS-1:0] staged_word;
  logic [       SLOTS-1:0] drain_request;
  logic [       SLOTS-1:0] drain_open;
  logic [       SLOTS-1:0] drain_open_q;
  logic [       SLOTS-1:0] drain_hold;
  logic [       SLOTS-1:0] drain_grant;
  logic [SLOT_INDEX_W-1:0] drain_index;
  logic                    drain;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_ahead[c] = core_member[c]
          && (17'(cigar_staged[c]) >= issued[SLOT_INDEX_W'(core_slot[c])] + 17'd8);
    end
    for (int s = 0; s < SLOTS; s++) begin
      staged_word[s] = 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_ahead[c] && core_slot[c] == SLOT_W'(s)) staged_word[s] = 1'b1;
      end
      drain_open[s] = active[s] && !halted[s] && (inflight[s] < INFLIGHT_W'(INFLIGHT_LIMIT))
          && (flush_known[s] ? (issued[s] < 17'(final_words[s])) : staged_word[s]);
    end
  end

  // the decision is registered, and a slot that was just drained or set up sits out one
  // cycle so that the registered decision never sees its old issue count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_open_q <= '0;
      drain_hold   <= '0;
    end else begin
      drain_open_q <= drain_open;
      for (int s = 0; s < SLOTS; s++) begin
        drain_hold[s] <= (drain && drain_index == SLOT_INDEX_W'(s))
            || (setup_valid && setup_slot == SLOT_INDEX_W'(s));
      end
    end
  end

  assign drain_request = drain_open_q & ~drain_hold;

  msw_rr_arb #(
      .N(SLOTS)
  ) u_drain_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(drain_request),
      .advance(drain),
      .grant  (drain_grant)
  );

  always_comb begin
    drain_index = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (drain_grant[s]) drain_index |= SLOT_INDEX_W'(s);
    end
  end

  // staging word read
  logic        tag_ready;
  logic        read_pending;
  logic [16:0] word_base;
  logic [ 7:0] lane_valid;
  logic [16:0] read_limit;

  assign drain = (|drain_request) && (!read_pending || sbuf_rd.req_ready) && tag_ready;
  assign word_base = issued[drain_index];
  assign read_limit = flush_known[drain_index] ? 17'(final_words[drain_index]) : 17'h1FFFF;

  // words past the buffer end are read from the ring and dropped
  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      lane_valid[lane] = (word_base + 17'(lane) < 17'(cigar_cap[drain_index]))
          && (word_base + 17'(lane) < read_limit);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else if (drain) begin
      read_pending <= 1'b1;
    end else if (sbuf_rd.req_ready) begin
      read_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (drain) begin
      sbuf_rd.req_addr <= (sbuf_addr_t'(drain_index) << SLOT_SHIFT)
          + sbuf_addr_t'(REGION_CIGAR) + ring_word[drain_index];
    end
  end

  assign sbuf_rd.req_valid = read_pending;

  logic   [       SLOT_INDEX_W-1:0] tag_index;
  epoch_t                           tag_epoch;
  logic   [                    7:0] tag_lanes;
  logic   [        BEAT_ADDR_W-1:0] tag_beat;
  logic   [                    2:0] tag_top;
  logic   [                   15:0] tag_drained;
  logic   [                   15:0] drained_after;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             tag_valid;
  logic   [$clog2(TAG_DEPTH+1)-1:0] tag_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // drained counts never pass the 16-bit staged or final count
  assign drained_after = (word_base + 17'd8 < read_limit) ? 16'(word_base + 17'd8) : 16'(read_limit);

  msw_fifo #(
      .WIDTH(SLOT_INDEX_W + EPOCH_W + 8 + BEAT_ADDR_W + 3 + 16),
      .DEPTH(TAG_DEPTH)
  ) u_tag_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(drain),
      .in_ready(tag_ready),
      .in_data({
        drain_index,
        epoch[drain_index],
        lane_valid,
        upper_beat[drain_index],
        top_lane[drain_index],
        drained_after
      }),
      .out_valid(tag_valid),
      .out_ready(sbuf_rd.rsp_valid && sbuf_rd.rsp_ready),
      .out_data({tag_index, tag_epoch, tag_lanes, tag_beat, tag_top, tag_drained}),
      .level(tag_level)
  );

  // placement into the two host beats, highest word lowest in the buffer
  logic [AXI_DATA_W-1:0] upper_data;
  logic [AXI_DATA_W-1:0] lower_data;
  logic [          31:0] upper_strb;
  logic [          31:0] lower_strb;
  logic                  rsp_live;
  logic                  pair_ready;
  logic                  pair_joined;
  logic [           1:0] pair_writes;

  always_comb begin
    upper_data = '0;
    lower_data = '0;
    upper_strb = '0;
    lower_strb = '0;
    for (int lane = 0; lane < 8; lane++) begin
      logic [2:0] position;
      position = tag_top - 3'(lane);
      if (3'(lane) <= tag_top) begin
        upper_data[position*32+:32] = sbuf_rd.rsp_data[lane*32+:32];
        if (tag_lanes[lane]) upper_strb[position*4+:4] = 4'hF;
      end else begin
        lower_data[position*32+:32] = sbuf_rd.rsp_data[lane*32+:32];
        if (tag_lanes[lane]) lower_strb[position*4+:4] = 4'hF;
      end
    end
  end

  assign sbuf_rd.rsp_ready = pair_ready;
  assign rsp_live = sbuf_rd.rsp_valid && pair_ready && (tag_epoch == epoch[tag_index])
      && !halted[tag_index];
  // both beats go in one burst unless the upper beat starts a 4 KiB page
  assign pair_joined = (upper_strb != '0) && (lower_strb != '0) && (tag_beat[6:0] != '0);
  assign pair_writes = !rsp_live ? 2'd0
      : pair_joined ? 2'd1 : 2'(upper_strb != '0) + 2'(lower_strb != '0);

  // one beat pair at a time, as one burst or split into single writes
  logic                      pair_valid;
  logic                      pair_burst;
  logic   [             1:0] pair_left;
  logic   [  AXI_DATA_W-1:0] pair_upper_data;
  logic   [  AXI_DATA_W-1:0] pair_lower_data;
  logic   [            31:0] pair_upper_strb;
  logic   [            31:0] pair_lower_strb;
  logic   [ BEAT_ADDR_W-1:0] pair_beat;
  logic   [SLOT_INDEX_W-1:0] pair_index;
  epoch_t                    pair_epoch;
  logic                      pair_upper_sent;

  assign pair_ready = !pair_valid || (write_ready && pair_left == 2'd1);
  assign write_valid = pair_valid;
  assign write_slot = pair_index;
  assign write_epoch = pair_epoch;
  assign write_pair = pair_burst;
  assign write_next_data = pair_upper_data;
  assign write_next_strb = pair_upper_strb;
  assign write_addr = {
    (pair_burst || pair_upper_sent || pair_upper_strb == '0) ? pair_beat - 1'b1 : pair_beat, 5'd0
  };
  assign write_data = (pair_burst || pair_upper_sent || pair_upper_strb == '0) ? pair_lower_data
                                                                               : pair_upper_data;
  assign write_strb = (pair_burst || pair_upper_sent || pair_upper_strb == '0) ? pair_lower_strb
                                                                               : pair_upper_strb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
      pair_left <= '0;
      pair_upper_sent <= 1'b0;
    end else begin
      if (write_valid && write_ready) begin
        pair_left <= pair_left - 1'b1;
        pair_upper_sent <= 1'b1;
        if (pair_left == 2'd1) pair_valid <= 1'b0;
      end
      if (sbuf_rd.rsp_valid && pair_ready && pair_writes != '0) begin
        pair_valid <= 1'b1;
        pair_left <= pair_writes;
        pair_upper_sent <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sbuf_rd.rsp_valid && pair_ready) begin
      pair_upper_data <= upper_data;
      pair_lower_data <= lower_data;
      pair_upper_strb <= upper_strb;
      pair_lower_strb <= lower_strb;
      pair_beat <= tag_beat;
      pair_burst <= pair_joined;
      pair_index <= tag_index;
      pair_epoch <= tag_epoch;
    end
  end

  // completion of the job's writes
  logic [SLOTS-1:0] answer_request;
  logic [SLOT_INDEX_W-1:0] answer_index;
  logic answer;
  logic answer_valid;
  logic [SLOT_INDEX_W-1:0] answer_slot;
  logic [16:0] answer_offset;

  always_comb begin
    answer_index = '0;
    for (int s = 0; s < SLOTS; s++) begin
      answer_request[s] = active[s] && flush_known[s] && !answered[s] && !halted[s]
          && (issued[s] >= 17'(final_words[s])) && (inflight[s] == '0);
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (answer_request[s]) answer_index = SLOT_INDEX_W'(s);
    end
  end

  assign answer = |answer_request;
  assign flush_ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid  <= 1'b0;
      flushed_valid <= 1'b0;
    end else begin
      answer_valid  <= answer;
      flushed_valid <= answer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (answer) begin
      answer_slot <= answer_index;
      if (final_words[answer_index] == '0) answer_offset <= 17'(cigar_cap[answer_index]);
      else if (final_words[answer_index] > cigar_cap[answer_index]) answer_offset <= '0;
      else answer_offset <= 17'(cigar_cap[answer_index] - final_words[answer_index]);
    end
    if (answer_valid) begin
      flushed_slot  <= SLOT_W'(answer_slot);
      flushed_epoch <= epoch[answer_slot];
      flushed_resp  <= worst[answer_slot];
      flushed_first <= cigar_addr[answer_slot] + {45'd0, answer_offset, 2'd0};
    end
  end

  // slot state updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
      halted <= '0;
      flush_known <= '0;
      answered <= '0;
      fail_valid <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        inflight[s] <= '0;
        drained_slot[s] <= '0;
      end
    end else begin
      fail_valid <= 1'b0;
      halted <= halted | halt;

      if (drain) begin
        issued[drain_index] <= word_base + 17'd8;
        ring_word[drain_index] <= (ring_word[drain_index] + 1'b1 == ring_words[drain_index])
            ? '0 : ring_word[drain_index] + 1'b1;
        upper_beat[drain_index] <= upper_beat[drain_index] - 1'b1;
      end

      for (int s = 0; s < SLOTS; s++) begin
        inflight[s] <= inflight[s] + INFLIGHT_W'(drain && drain_index == SLOT_INDEX_W'(s))
            + INFLIGHT_W'(tag_index == SLOT_INDEX_W'(s) ? pair_writes : 2'd0)
            - INFLIGHT_W'(sbuf_rd.rsp_valid && pair_ready && tag_index == SLOT_INDEX_W'(s))
            - INFLIGHT_W'(resp_valid && resp_slot == SLOT_INDEX_W'(s));
      end

      if (rsp_live) drained_slot[tag_index] <= tag_drained;

      if (rsp_live && (sbuf_rd.rsp_poison & tag_lanes) != '0) begin
        if (worst[tag_index] == AXI_RESP_OKAY) begin
          fail_valid <= 1'b1;
          fail_slot <= tag_index;
          fail_epoch <= tag_epoch;
          fail_resp <= FAIL_POISONED;
          worst[tag_index] <= FAIL_POISONED;
        end
      end

      if (resp_valid && resp_code != AXI_RESP_OKAY) begin
        if (worst[resp_slot] == AXI_RESP_OKAY) begin
          fail_valid <= 1'b1;
          fail_slot  <= resp_slot;
          fail_epoch <= epoch[resp_slot];
          fail_resp  <= resp_code;
        end
        if (resp_code > worst[resp_slot]) worst[resp_slot] <= resp_code;
      end

      if (flush_valid && flush_epoch == epoch[flush_slot]) begin
        flush_known[flush_slot] <= 1'b1;
        final_words[flush_slot] <= flush_words;
      end
      if (answer) answered[answer_index] <= 1'b1;

      if (setup_valid) begin
        active[setup_slot] <= 1'b1;
        halted[setup_slot] <= 1'b0;
        flush_known[setup_slot] <= 1'b0;
        answered[setup_slot] <= 1'b0;
        epoch[setup_slot] <= setup_epoch;
        cigar_addr[setup_slot] <= setup_addr;
        cigar_cap[setup_slot] <= setup_cap;
        issued[setup_slot] <= '0;
        ring_word[setup_slot] <= '0;
        ring_words[setup_slot] <= RING_W'((1 << (SLOT_SHIFT + int'(setup_group_log2))) - REGION_CIGAR);
        upper_beat[setup_slot] <= setup_last_word[61:3];
        top_lane[setup_slot] <= setup_last_word[2:0];
        worst[setup_slot] <= AXI_RESP_OKAY;
        drained_slot[setup_slot] <= '0;
      end
    end
  end

  // drained count of each core's group
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      drained[c] = core_member[c] ? drained_slot[SLOT_INDEX_W'(core_slot[c])] : '0;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      busy[s] = (inflight[s] != '0) || (setup_valid && setup_slot == SLOT_INDEX_W'(s));
    end
  end

endmodule
