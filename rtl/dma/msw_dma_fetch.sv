module msw_dma_fetch
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int PES_PER_CORE = 64
) (
    input logic clk,
    input logic rst_n,

    // dispatched job
    input logic                           start_valid,
    input logic   [$clog2(NUM_CORES)-1:0] start_slot,
    input epoch_t                         start_epoch,
    input logic   [                  2:0] start_group_log2,
    input logic   [                 63:0] start_query_addr,
    input qlen_t                          start_query_len,
    input logic   [                 63:0] start_target_addr,
    input tlen_t                          start_target_len,
    input logic                           start_zdrop,

    // passes of a job with Z above 0 known to run
    input logic                           run_valid,
    input logic   [$clog2(NUM_CORES)-1:0] run_slot,
    input epoch_t                         run_epoch,
    input pass_t                          run_pass,
    input logic                           run_last,

    input logic [NUM_CORES-1:0] halt,

    // slices taken by the cores of each slot
    input logic  [NUM_CORES-1:0]       core_member,
    input slot_t [NUM_CORES-1:0]       core_slot,
    input logic  [NUM_CORES-1:0][15:0] query_taken,

    // burst requests
    output logic                               req_valid,
    input  logic                               req_ready,
    output logic   [                     63:0] req_addr,
    output logic   [                      7:0] req_len,
    output logic   [    $clog2(NUM_CORES)-1:0] req_slot,
    output logic                               req_query,
    output epoch_t                             req_epoch,
    output logic                               req_reuse,
    output logic   [AXI_READS_OUTSTANDING-1:0] ids_kept,
    output logic   [             AXI_ID_W-1:0] req_id,
    input  logic   [             AXI_ID_W-1:0] req_taken_id,

    // returning beats
    input  logic                           beat_valid,
    output logic                           beat_ready,
    input  logic   [       AXI_DATA_W-1:0] beat_data,
    input  logic   [                  1:0] beat_resp,
    input  logic                           beat_last,
    input  logic   [         AXI_ID_W-1:0] beat_id,
    input  logic   [$clog2(NUM_CORES)-1:0] beat_slot,
    input  logic                           beat_query,
    input  epoch_t                         beat_epoch,

    msw_sbuf_wr_if.client sbuf_wr,

    output logic [NUM_CORES-1:0]       target_ready,
    output logic [NUM_CORES-1:0][ 9:0] target_words,
    output logic [NUM_CORES-1:0][15:0] query_ready,
    output logic [NUM_CORES-1:0]       busy,

    output logic                           fail_valid,
    output logic   [$clog2(NUM_CORES)-1:0] fail_slot,
    output epoch_t                         fail_epoch,
    output logic   [                  1:0] fail_resp
);

  localparam int SLOTS = NUM_CORES;
  localparam int SLOT_INDEX_W = $clog2(NUM_CORES);
  localparam int STREAMS = 2 * SLOTS;
  localparam int STREAM_W = SLOT_INDEX_W + 1;
  localparam int SLOT_SHIFT = SBUF_ADDR_W - SLOT_INDEX_W;
  localparam int PES_LOG2 = $clog2(PES_PER_CORE);
  localparam int BEAT_BYTES_LOG2 = $clog2(AXI_DATA_W / 8);
  localparam int BEAT_ADDR_W = AXI_ADDR_W - BEAT_BYTES_LOG2;
  localparam int PAGE_BEATS = 4096 >> BEAT_BYTES_LOG2;
  localparam int BEATS_W = 11;
  localparam int WORDS_W = 10;
  localparam int PENDING_W = 5;
  localparam int ACK_DEPTH = 16;

  // slot state
  logic       [          SLOTS-1:0] active;
  logic       [          SLOTS-1:0] halted;
  epoch_t                           epoch           [  SLOTS];
  logic       [                2:0] group_log2      [  SLOTS];
  logic       [               15:0] next_slice      [  SLOTS];
  logic       [      PENDING_W-1:0] pending         [  SLOTS];

  // streams, the target (even) and query (odd) of each slot, each with one burst open at a time
  logic       [        STREAMS-1:0] starting;
  logic       [               63:0] next_addr       [STREAMS];
  logic       [               16:0] next_bases      [STREAMS];
  logic       [        STREAMS-1:0] stream_valid;
  logic       [                1:0] bursts_open     [STREAMS];
  logic       [       AXI_ID_W-1:0] stream_id       [STREAMS];
  logic       [        STREAMS-1:0] stream_id_valid;
  logic       [    BEAT_ADDR_W-1:0] stream_beat_addr[STREAMS];
  logic       [        BEATS_W-1:0] stream_beats    [STREAMS];
  logic       [        WORDS_W-1:0] stream_words    [STREAMS];
  sbuf_addr_t                       stream_word_addr[STREAMS];
  logic       [BEAT_BYTES_LOG2-1:0] stream_offset   [STREAMS];
  logic       [        STREAMS-1:0] stream_primed;
  logic       [        STREAMS-1:0] stream_urgent;
  logic       [        STREAMS-1:0] stream_resumed;

  // slices each slot may start now
  logic       [          SLOTS-1:0] slice_allowed;
  logic       [      NUM_CORES-1:0] core_behind;

  // Slice k holds the rows of pass k. A job with Z above 0 knows at first only that passes 0
  // and 1 run, so an error on a later slice is held until its pass is known to run, and once
  // the last pass is known the slices after it are neither requested nor written.
  logic       [          SLOTS-1:0] zdrop_job;
  logic       [          SLOTS-1:0] run_final;
  logic       [               16:0] run_known       [  SLOTS];
  logic       [          SLOTS-1:0] error_held;
  logic       [                1:0] error_code      [  SLOTS];
  logic       [          SLOTS-1:0] slice_over;
  logic       [          SLOTS-1:0] next_over;
  logic       [          SLOTS-1:0] query_cut;
  logic       [          SLOTS-1:0] query_stop;
  logic       [          SLOTS-1:0] query_unsure;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      query_cut[s] = zdrop_job[s] && ((run_final[s] && slice_over[s]) || error_held[s]);
      query_stop[s] = zdrop_job[s] && ((run_final[s] && next_over[s]) || error_held[s]);
      query_unsure[s] = zdrop_job[s] && !run_final[s] && slice_over[s];
    end
  end

  // registered, since a slot that starts a slice stays busy for more than a cycle
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      slice_allowed[s] <= 1'b1;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_behind[c] && core_slot[c] == SLOT_W'(s)) slice_allowed[s] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_behind[c] = core_member[c]
          && (17'(query_taken[c]) + 17'd1 < 17'(next_slice[SLOT_INDEX_W'(core_slot[c])]));
    end
  end

  // stream start, picked in one cycle and computed in the next
  logic [     STREAMS-1:0] start_request;
  logic [     STREAMS-1:0] start_grant;
  logic                    pick_valid;
  logic [    STREAM_W-1:0] pick_stream;
  logic [SLOT_INDEX_W-1:0] pick_slot;
  logic                    pick_query;
  logic [            63:0] pick_addr;
  logic [            16:0] pick_bases;
  logic [             2:0] pick_group_log2;
  logic                    pick_odd_slice;

  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      start_request[t] = active[t/2] && !halted[t/2] && !stream_valid[t] && !starting[t]
          && (next_bases[t] != '0) && (t % 2 == 0 || (slice_allowed[t/2] && !query_stop[t/2]))
          && !(start_valid && start_slot == SLOT_INDEX_W'(t / 2));
    end
  end

  msw_rr_arb #(
      .N(STREAMS)
  ) u_start_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(start_request),
      .advance(1'b1),
      .grant  (start_grant)
  );

  logic [STREAM_W-1:0] start_index;

  always_comb begin
    start_index = '0;
    for (int t = 0; t < STREAMS; t++) begin
      if (start_grant[t]) start_index |= STREAM_W'(t);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pick_valid <= 1'b0;
    else pick_valid <= |start_request;
  end

  always_ff @(posedge clk) begin
    pick_stream <= start_index;
    pick_addr <= next_addr[start_index];
    pick_bases <= next_bases[start_index];
    pick_group_log2 <= group_log2[start_index[STREAM_W-1:1]];
    pick_odd_slice <= next_slice[start_index[STREAM_W-1:1]][0];
  end

  assign pick_slot  = pick_stream[STREAM_W-1:1];
  assign pick_query = pick_stream[0];

  // stream extent
  logic       [       16:0] chunk_bases;
  logic       [       16:0] slice_bases;
  logic       [       15:0] chunk_bytes;
  logic       [BEATS_W-1:0] chunk_beats;
  logic       [WORDS_W-1:0] chunk_words;
  sbuf_addr_t               chunk_word_addr;
  logic       [       63:0] slice_bytes;

  assign slice_bases = 17'd1 << (PES_LOG2 + int'(pick_group_log2));
  assign slice_bytes = 64'(slice_bases >> 1);
  assign chunk_bases = (pick_query && pick_bases > slice_bases) ? slice_bases : pick_bases;
  assign chunk_bytes = 16'((chunk_bases + 1'b1) >> 1);
  assign chunk_beats = BEATS_W'((17'(pick_addr[BEAT_BYTES_LOG2-1:0]) + 17'(chunk_bytes) + 17'd31)
                                >> BEAT_BYTES_LOG2);
  assign chunk_words = WORDS_W'((chunk_bases + 17'd63) >> 6);
  assign chunk_word_addr = sbuf_addr_t'(pick_slot) << SLOT_SHIFT
      | (pick_query ? sbuf_addr_t'(REGION_QUERY + (pick_odd_slice ? REGION_QUERY_SLICE_WORDS : 0))
                    : sbuf_addr_t'(REGION_TARGET));

  // burst issue
  logic [ STREAMS-1:0] issue_waiting;
  logic [ STREAMS-1:0] issue_first;
  logic [ STREAMS-1:0] issue_second;
  logic [ STREAMS-1:0] issue_third;
  logic [ STREAMS-1:0] issue_request;
  logic [ STREAMS-1:0] issue_grant;
  logic [STREAM_W-1:0] issue_index;
  logic                issue;
  logic [ BEATS_W-1:0] page_room;
  logic [ BEATS_W-1:0] issue_beats;

  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      issue_waiting[t] = stream_valid[t] && (bursts_open[t] != 2'd2) && !halted[t/2]
          && (stream_beats[t] != '0) && !(t % 2 == 1 && query_cut[t/2]);
    end
  end

  // read ids are scarce and a core starts once its first slice and the first words of its
  // window have landed, so first slices go first, then the first burst of each window, then
  // the rest of a window split at a 4 KiB page, then later slices
  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      issue_first[t]  = issue_waiting[t] && stream_urgent[t] && (t % 2 == 1);
      issue_second[t] = issue_waiting[t] && stream_urgent[t] && !stream_resumed[t];
      issue_third[t]  = issue_waiting[t] && stream_urgent[t];
    end
  end
  assign issue_request = (issue_first != '0) ? issue_first
      : (issue_second != '0) ? issue_second
      : (issue_third != '0) ? issue_third : issue_waiting;

  msw_rr_arb #(
      .N(STREAMS)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(issue_request),
      .advance(issue),
      .grant  (issue_grant)
  );

  always_comb begin
    issue_index = '0;
    for (int t = 0; t < STREAMS; t++) begin
      if (issue_grant[t]) issue_index |= STREAM_W'(t);
    end
  end

  assign issue = (|issue_request) && !req_valid;
  assign page_room = BEATS_W'(PAGE_BEATS) - BEATS_W'(stream_beat_addr[issue_index][6:0]);
  assign issue_beats = (stream_beats[issue_index] < page_room) ? stream_beats[issue_index]
                                                                : page_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (issue) begin
      req_valid <= 1'b1;
    end else if (req_ready) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_addr  <= {stream_beat_addr[issue_index], BEAT_BYTES_LOG2'(0)};
      req_len   <= 8'(issue_beats - 1'b1);
      req_slot  <= issue_index[STREAM_W-1:1];
      req_query <= issue_index[0];
      req_epoch <= epoch[issue_index[STREAM_W-1:1]];
      req_reuse <= stream_id_valid[issue_index];
      req_id    <= stream_id[issue_index];
    end
  end

  // a stream's next burst goes out on the id of its open burst, so it returns behind it
  always_ff @(posedge clk) begin
    if (req_valid && req_ready) stream_id[{req_slot, req_query}] <= req_taken_id;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_id_valid <= '0;
    end else begin
      if (req_valid && req_ready) stream_id_valid[{req_slot, req_query}] <= 1'b1;
      if (pick_valid) stream_id_valid[pick_stream] <= 1'b0;
      if (start_valid) begin
        stream_id_valid[{start_slot, 1'b0}] <= 1'b0;
        stream_id_valid[{start_slot, 1'b1}] <= 1'b0;
      end
    end
  end

  // beat handling
  logic       [    STREAM_W-1:0] beat_index;
  logic                          beat_live;
  logic                          beat_cut;
  logic                          beat_hold;
  logic                          beat_error;
  logic                          beat_good;
  logic                          flush_pending;
  logic                          flush_drop;
  logic                          flush_push;
  logic       [    STREAM_W-1:0] flush_index;
  logic                          word_push;
  sbuf_addr_t                    word_addr;
  logic       [  AXI_DATA_W-1:0] word_data;
  logic                          word_last;
  logic       [    STREAM_W-1:0] word_index;
  logic       [SLOT_INDEX_W-1:0] word_slot;
  logic                          word_ready;
  logic                          tag_ready;
  logic                          stream_end;
  logic       [2*AXI_DATA_W-1:0] joined;

  assign beat_index = {beat_slot, beat_query};
  assign beat_live = beat_valid && beat_ready && (beat_epoch == epoch[beat_slot])
      && active[beat_slot] && !halted[beat_slot];
  assign beat_cut = beat_live && beat_query && query_cut[beat_slot];
  assign beat_hold = beat_live && beat_query && query_unsure[beat_slot]
      && (beat_resp != AXI_RESP_OKAY);
  assign beat_error = beat_live && (beat_resp != AXI_RESP_OKAY) && !beat_cut && !beat_hold;
  assign beat_good = beat_live && (beat_resp == AXI_RESP_OKAY) && !beat_cut;
  assign beat_ready = word_ready && tag_ready && !flush_pending;

  // the previous beat of each stream is kept by read id, and a stream keeps its id between its
  // bursts and until its last word is flushed, so sixteen beats cover every stream
  logic [AXI_DATA_W-1:0] beat_prev[AXI_READS_OUTSTANDING];
  logic [   STREAMS-1:0] keeps_id;

  always_ff @(posedge clk) begin
    if (beat_good) beat_prev[beat_id] <= beat_data;
  end

  always_comb begin
    ids_kept = '0;
    for (int t = 0; t < STREAMS; t++) begin
      keeps_id[t] = stream_id_valid[t] && !halted[t/2] && (bursts_open[t] == '0)
          && ((stream_valid[t] && stream_beats[t] != '0)
              || (flush_pending && flush_index == STREAM_W'(t)));
      if (keeps_id[t]) ids_kept[stream_id[t]] = 1'b1;
    end
  end

  // the last burst of a stream with data left over leaves one word to flush
  assign stream_end = beat_good && beat_last && (stream_beats[beat_index] == '0)
      && (bursts_open[beat_index] == 2'd1);

  // the flushed word waits for room, since the last beat can fill the write queue
  assign flush_drop = flush_pending && flush_index[0] && query_cut[flush_index[STREAM_W-1:1]];
  assign flush_push = flush_pending && !flush_drop && word_ready && tag_ready;

  always_comb begin
    word_index = flush_pending ? flush_index : beat_index;
    word_slot = word_index[STREAM_W-1:1];
    joined = flush_pending ? {AXI_DATA_W'(0), beat_prev[stream_id[flush_index]]}
                           : {beat_data, beat_prev[beat_id]};
    word_data = AXI_DATA_W'(joined >> {stream_offset[word_index], 3'd0});
    word_addr = stream_word_addr[word_index];
    word_push = flush_push
        || (beat_good && stream_primed[beat_index] && (stream_words[beat_index] != '0));
    word_last = (stream_words[word_index] == WORDS_W'(1));
  end

  // writes into the region and their acks
  logic   [           STREAM_W-1:0] ack_stream;
  logic   [       SLOT_INDEX_W-1:0] ack_index;
  epoch_t                           ack_epoch;
  logic                             ack_last;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             ack_valid;
  logic   [$clog2(ACK_DEPTH+1)-1:0] ack_level;
  logic   [          $clog2(3)-1:0] write_level;
  /* verilator lint_on UNUSEDSIGNAL */

  msw_fifo #(
      .WIDTH(SBUF_ADDR_W + SBUF_WORD_W),
      .DEPTH(2)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_push),
      .in_ready (word_ready),
      .in_data  ({word_addr, word_data}),
      .out_valid(sbuf_wr.req_valid),
      .out_ready(sbuf_wr.req_ready),
      .out_data ({sbuf_wr.req_addr, sbuf_wr.req_data}),
      .level    (write_level)
  );

  assign sbuf_wr.req_lanes = '1;
  assign sbuf_wr.req_spill = 1'b0;

  msw_fifo #(
      .WIDTH(STREAM_W + EPOCH_W + 1),
      .DEPTH(ACK_DEPTH)
  ) u_ack_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_push),
      .in_ready (tag_ready),
      .in_data  ({word_index, epoch[word_slot], word_last}),
      .out_valid(ack_valid),
      .out_ready(sbuf_wr.ack),
      .out_data ({ack_stream, ack_epoch, ack_last}),
      .level    (ack_level)
  );

  assign ack_index = ack_stream[STREAM_W-1:1];

  // The comparisons of the slice count with the passes known are kept in flops, formed from the
  // next values of both, because the burst issue and the beat handling read them at once. Like
  // the slice count they hold no value before the slot's first job, whose start sets zdrop_job.
  logic        run_hit;
  logic [15:0] slice_count_next[SLOTS];
  logic [16:0] known_next      [SLOTS];

  assign run_hit = run_valid && active[run_slot] && (epoch[run_slot] == run_epoch)
      && zdrop_job[run_slot];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slice_count_next[s] = next_slice[s]
          + 16'(pick_valid && pick_query && pick_slot == SLOT_INDEX_W'(s));
      known_next[s] = (run_hit && run_slot == SLOT_INDEX_W'(s)) ? 17'(run_pass) + 1'b1
                                                                 : run_known[s];
      if (start_valid && start_slot == SLOT_INDEX_W'(s)) begin
        slice_count_next[s] = '0;
        known_next[s] = 17'd2;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      slice_over[s] <= 17'(slice_count_next[s]) > known_next[s];
      next_over[s]  <= 17'(slice_count_next[s]) >= known_next[s];
    end
  end

  // held errors whose pass is known to run
  logic [       SLOTS-1:0] release_slot;
  logic [SLOT_INDEX_W-1:0] release_index;

  always_comb begin
    release_index = '0;
    for (int s = 0; s < SLOTS; s++) begin
      release_slot[s] = error_held[s] && !slice_over[s] && active[s] && !halted[s]
          && !(start_valid && start_slot == SLOT_INDEX_W'(s));
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (release_slot[s]) release_index = SLOT_INDEX_W'(s);
    end
  end

  // slot state updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
      halted <= '0;
      starting <= '0;
      stream_valid <= '0;
      for (int t = 0; t < STREAMS; t++) bursts_open[t] <= '0;
      flush_pending <= 1'b0;
      fail_valid <= 1'b0;
      target_ready <= '0;
      zdrop_job <= '0;
      run_final <= '0;
      error_held <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        pending[s] <= '0;
        query_ready[s] <= '0;
        target_words[s] <= '0;
        run_known[s] <= '0;
      end
    end else begin
      fail_valid <= 1'b0;
      halted <= halted | halt;

      // passes known to run
      if (run_hit) begin
        run_known[run_slot] <= 17'(run_pass) + 1'b1;
        run_final[run_slot] <= run_last;
      end

      // stream start
      if (|start_request) starting[start_index] <= 1'b1;
      if (pick_valid) begin
        starting[pick_stream] <= 1'b0;
        stream_valid[pick_stream] <= 1'b1;
        stream_primed[pick_stream] <= 1'b0;
        stream_urgent[pick_stream] <= !pick_query || (next_slice[pick_slot] == '0);
        stream_resumed[pick_stream] <= 1'b0;
        stream_beat_addr[pick_stream] <= pick_addr[AXI_ADDR_W-1:BEAT_BYTES_LOG2];
        stream_offset[pick_stream] <= pick_addr[BEAT_BYTES_LOG2-1:0];
        stream_beats[pick_stream] <= chunk_beats;
        stream_words[pick_stream] <= chunk_words;
        stream_word_addr[pick_stream] <= chunk_word_addr;
        next_addr[pick_stream] <= pick_addr + slice_bytes;
        next_bases[pick_stream] <= pick_bases - chunk_bases;
        if (pick_query) next_slice[pick_slot] <= next_slice[pick_slot] + 1'b1;
      end

      // burst issue
      for (int t = 0; t < STREAMS; t++) begin
        bursts_open[t] <= bursts_open[t] + 2'(issue && issue_index == STREAM_W'(t))
            - 2'(beat_valid && beat_ready && beat_last && beat_index == STREAM_W'(t)
                 && beat_epoch == epoch[beat_slot]);
      end
      if (issue) begin
        stream_resumed[issue_index] <= 1'b1;
        stream_beat_addr[issue_index] <= stream_beat_addr[issue_index] + BEAT_ADDR_W'(issue_beats);
        stream_beats[issue_index] <= stream_beats[issue_index] - issue_beats;
      end

      // beats
      if (beat_error) begin
        halted[beat_slot] <= 1'b1;
        fail_valid <= 1'b1;
        fail_slot <= beat_slot;
        fail_epoch <= beat_epoch;
        fail_resp <= beat_resp;
      end
      if (beat_hold && !error_held[beat_slot]) begin
        error_held[beat_slot] <= 1'b1;
        error_code[beat_slot] <= beat_resp;
      end
      if (beat_good) begin
        stream_primed[beat_index] <= 1'b1;
      end
      if (word_push) begin
        stream_words[word_index] <= stream_words[word_index] - 1'b1;
        stream_word_addr[word_index] <= stream_word_addr[word_index] + 1'b1;
      end
      if (flush_push || flush_drop) begin
        flush_pending <= 1'b0;
        stream_valid[flush_index] <= 1'b0;
      end else if (stream_end) begin
        if (stream_words[beat_index] > WORDS_W'(word_push)) begin
          flush_pending <= 1'b1;
          flush_index   <= beat_index;
        end else begin
          stream_valid[beat_index] <= 1'b0;
        end
      end

      // a cut query stream ends once its open bursts are in, with the rest of its slice unread
      for (int s = 0; s < SLOTS; s++) begin
        if (query_cut[s] && stream_valid[2*s+1] && (bursts_open[2*s+1] == '0)
            && !(flush_pending && flush_index == STREAM_W'(2 * s + 1))) begin
          stream_valid[2*s+1] <= 1'b0;
        end
      end

      // a held error fails the run once its pass is known to run, in a cycle free of other
      // failures, and goes once the job is known to end before it
      if (!beat_error && (release_slot != '0)) begin
        halted[release_index] <= 1'b1;
        error_held[release_index] <= 1'b0;
        fail_valid <= 1'b1;
        fail_slot <= release_index;
        fail_epoch <= epoch[release_index];
        fail_resp <= error_code[release_index];
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (error_held[s] && run_final[s] && slice_over[s]) error_held[s] <= 1'b0;
      end

      // acks
      for (int s = 0; s < SLOTS; s++) begin
        pending[s] <= pending[s] + PENDING_W'(word_push && word_slot == SLOT_INDEX_W'(s))
                                 - PENDING_W'(sbuf_wr.ack && ack_index == SLOT_INDEX_W'(s));
      end
      if (sbuf_wr.ack && ack_epoch == epoch[ack_index] && !halted[ack_index]) begin
        if (!ack_stream[0]) target_words[ack_index] <= target_words[ack_index] + 1'b1;
        if (ack_last) begin
          if (ack_stream[0]) query_ready[ack_index] <= query_ready[ack_index] + 1'b1;
          else target_ready[ack_index] <= 1'b1;
        end
      end

      // a new job resets its slot, and bursts of an earlier job in it no longer count
      if (start_valid) begin
        bursts_open[{start_slot, 1'b0}] <= '0;
        bursts_open[{start_slot, 1'b1}] <= '0;
        active[start_slot] <= 1'b1;
        halted[start_slot] <= 1'b0;
        stream_valid[{start_slot, 1'b0}] <= 1'b0;
        stream_valid[{start_slot, 1'b1}] <= 1'b0;
        target_ready[start_slot] <= 1'b0;
        target_words[start_slot] <= '0;
        query_ready[start_slot] <= '0;
        epoch[start_slot] <= start_epoch;
        group_log2[start_slot] <= start_group_log2;
        next_addr[{start_slot, 1'b0}] <= start_target_addr;
        next_bases[{start_slot, 1'b0}] <= 17'(start_target_len);
        next_addr[{start_slot, 1'b1}] <= start_query_addr;
        next_bases[{start_slot, 1'b1}] <= 17'(start_query_len);
        next_slice[start_slot] <= '0;
        zdrop_job[start_slot] <= start_zdrop;
        run_known[start_slot] <= 17'd2;
        run_final[start_slot] <= 1'b0;
        error_held[start_slot] <= 1'b0;
      end
    end
  end

  // A stream that can still request a burst keeps its slot busy. The scheduler sees the flags a
  // cycle late, and without this term it could take the slot as settled in the cycle in which
  // the slot's last burst is issued.
  logic [STREAMS-1:0] stream_left;

  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      stream_left[t] = active[t/2] && !halted[t/2] && !(t % 2 == 1 && query_cut[t/2])
          && (stream_valid[t] ? (stream_beats[t] != '0)
              : ((next_bases[t] != '0)
                 && (t % 2 == 0 || (slice_allowed[t/2] && !query_stop[t/2]))));
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      busy[s] = (bursts_open[2*s] != '0) || (bursts_open[2*s+1] != '0) || (pending[s] != '0)
          || (starting[2*s+:2] != '0) || (stream_left[2*s+:2] != '0)
          || (flush_pending && flush_index[STREAM_W-1:1] == SLOT_INDEX_W'(s));
    end
  end

endmodule
