module msw_tb_fetch
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int STORE_LANES = 16,
    parameter int LOOKUPS = 6,
    parameter int WANTS = 2,
    localparam int WORD_W = STORE_LANES * LANE_W
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                clear,
    output logic                                                index_req_valid,
    input  logic                                                index_req_ready,
    output logic         [BLOCK_INDEX_W-1:0]                    index_req_addr,
    input  logic                                                index_rsp_valid,
    input  index_entry_t                                        index_rsp_data,
    input  logic                                                index_rsp_error,
    output logic                                                word_req_valid,
    input  logic                                                word_req_ready,
    output logic         [ STORE_ADDR_W-1:0]                    word_req_addr,
    input  logic                                                word_rsp_valid,
    input  logic         [       WORD_W-1:0]                    word_rsp_data,
    input  logic                                                word_rsp_error,
    input  logic         [  BLOCK_INDEX_W:0]                    blocks,
    input  logic         [LANE_ADDR_MAX_W:0]                    end_lane,
    input  logic         [        WANTS-1:0]                    want_valid,
    input  logic         [        WANTS-1:0][BLOCK_INDEX_W-1:0] want_block,
    input  logic         [      LOOKUPS-1:0]                    keep_valid,
    input  logic         [      LOOKUPS-1:0]                    keep_required,
    input  logic         [      LOOKUPS-1:0][BLOCK_INDEX_W-1:0] look_block,
    input  logic         [      LOOKUPS-1:0][ BLOCK_STEP_W-1:0] look_row,
    input  logic         [      LOOKUPS-1:0][  $clog2(PES)-1:0] look_pe,
    output logic         [      LOOKUPS-1:0]                    look_hit,
    output logic         [      LOOKUPS-1:0][        PTR_W-1:0] look_ptr,
    output logic                                                error,
    output logic         [        WANTS-1:0]                    want_ready
);

  localparam int BUFFERS = 4;
  localparam int BUFFER_W = $clog2(BUFFERS);
  localparam int PE_W = $clog2(PES);
  localparam int RECORD_NIBBLES = HEADER_NIBBLES + PES;
  localparam int NIBBLES_W = $clog2(RECORD_NIBBLES + 1);
  localparam int SPLIT_W = $clog2(PES + 1);
  localparam int COUNT_W = $clog2(PES + 1);
  localparam int WORD_NIBBLES = STORE_LANES * LANE_NIBBLES;
  localparam int WORD_NIB_W = $clog2(WORD_NIBBLES);
  localparam int LANE_SHIFT = $clog2(STORE_LANES);
  localparam int BLOCK_MAX_LANES = (BLOCK_STEPS * RECORD_NIBBLES + LANE_NIBBLES - 1) / LANE_NIBBLES + SEGMENTS;
  localparam int BUF_WORDS = (BLOCK_MAX_LANES + STORE_LANES - 1) / STORE_LANES + 1;
  localparam int BUF_WORD_W = $clog2(BUF_WORDS + 1);
  localparam int BUF_NIBBLES = BUF_WORDS * WORD_NIBBLES;
  localparam int POS_W = $clog2(BUF_NIBBLES + RECORD_NIBBLES + 1);
  localparam int WINDOW_NIBBLES = HEADER_NIBBLES + PES / 2;
  // a 64-PE record's length is too deep to chain two in a cycle at 360 MHz
  localparam int PAIR = (PES <= 32) ? 2 : 1;
  localparam int WIN_WORDS = (RECORD_NIBBLES + WINDOW_NIBBLES + WORD_NIBBLES - 1) / WORD_NIBBLES + 1;
  localparam int OFFSET_W = $clog2(WIN_WORDS * WORD_NIBBLES);
  localparam int SHIFT_MAX = (WORD_NIBBLES - 1 + PAIR * RECORD_NIBBLES) / WORD_NIBBLES;
  localparam int SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int REACH_WORDS = WIN_WORDS + SHIFT_MAX;

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_LOADING,
    BUF_PARSING,
    BUF_READY
  } buf_state_e;

  // buffers
  buf_state_e [      BUFFERS-1:0]                                   buf_state;
  logic       [      BUFFERS-1:0][BLOCK_INDEX_W-1:0]                buf_block;
  logic       [      BUFFERS-1:0][   BUF_WORD_W-1:0]                buf_words;
  logic       [      BUFFERS-1:0][    BUF_WORDS-1:0]                buf_arrived;
  logic       [      BUFFERS-1:0]                                   buf_poison;
  logic       [      BUFFERS-1:0][     SEGMENTS-1:0][    POS_W-1:0] buf_seg_start;
  logic       [      BUFFERS-1:0][    BUF_WORDS-1:0][   WORD_W-1:0] buf_data;
  logic       [      BUFFERS-1:0][  BLOCK_STEPS-1:0][      PES-1:0] row_miss;
  logic       [      BUFFERS-1:0][  BLOCK_STEPS-1:0][      PES-1:0] row_literal;
  logic       [      BUFFERS-1:0][  BLOCK_STEPS-1:0][  SPLIT_W-1:0] row_split;
  logic       [      BUFFERS-1:0][  BLOCK_STEPS-1:0][PALETTE_W-1:0] row_low;
  logic       [      BUFFERS-1:0][  BLOCK_STEPS-1:0][PALETTE_W-1:0] row_high;
  logic       [      BUFFERS-1:0][  BLOCK_STEPS-1:0][    POS_W-1:0] row_base;

  // block choice and victim
  logic                                                             start_fetch;
  logic       [BLOCK_INDEX_W-1:0]                                   start_block;
  logic       [     BUFFER_W-1:0]                                   start_buffer;

  function automatic logic resident(input logic [BLOCK_INDEX_W-1:0] block,
                                    input buf_state_e [BUFFERS-1:0] states,
                                    input logic [BUFFERS-1:0][BLOCK_INDEX_W-1:0] ids);
    for (int b = 0; b < BUFFERS; b++) begin
      if (states[b] != BUF_FREE && ids[b] == block) return 1'b1;
    end
    return 1'b0;
  endfunction

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_INDEX,
    READ_INDEX_NEXT,
    READ_INDEX_WAIT,
    READ_PLAN
  } read_state_e;

  read_state_e                                   read_state;
  logic         [BLOCK_INDEX_W-1:0]              read_block;
  logic         [     BUFFER_W-1:0]              read_buffer;
  logic         [              1:0]              index_pending;
  logic                                          index_second;
  index_entry_t                                  entry;
  logic         [LANE_ADDR_MAX_W:0]              entry_end;
  logic         [ STORE_ADDR_W-1:0]              first_word_q;

  logic         [        WANTS-1:0][BUFFERS-1:0] victim_ok;

  always_comb begin
    for (int w = 0; w < WANTS; w++) begin
      for (int b = 0; b < BUFFERS; b++) begin
        victim_ok[w][b] = (buf_state[b] == BUF_FREE) || (buf_state[b] == BUF_READY);
        for (int q = 0; q < LOOKUPS; q++) begin
          if (keep_valid[q] && look_block[q] == buf_block[b] && buf_state[b] != BUF_FREE &&
              (keep_required[q] || w != 0))
            victim_ok[w][b] = 1'b0;
        end
        for (int v = 0; v < w; v++) begin
          if (want_valid[v] && want_block[v] == buf_block[b] && buf_state[b] != BUF_FREE)
            victim_ok[w][b] = 1'b0;
        end
      end
    end
  end

  // the first wanted block that is missing, into a free buffer if there is one
  always_comb begin
    start_fetch  = 1'b0;
    start_block  = '0;
    start_buffer = '0;
    if (read_state == READ_IDLE) begin
      for (int w = WANTS - 1; w >= 0; w--) begin
        if (want_valid[w] && {1'b0, want_block[w]} < blocks && !resident(
                want_block[w], buf_state, buf_block
            ) && |victim_ok[w]) begin
          start_fetch = 1'b1;
          start_block = want_block[w];
          for (int b = BUFFERS - 1; b >= 0; b--) begin
            if (victim_ok[w][b] && buf_state[b] != BUF_FREE) start_buffer = BUFFER_W'(b);
          end
          for (int b = BUFFERS - 1; b >= 0; b--) begin
            if (victim_ok[w][b] && buf_state[b] == BUF_FREE) start_buffer = BUFFER_W'(b);
          end
        end
      end
    end
  end

  // reader: index entries, then the block's words
  logic                     next_read;
  logic [   BUF_WORD_W-1:0] pick_cursor;
  logic [              1:0] tag_valid;
  logic                     index_taken;
  logic                     word_taken;
  logic                     poison_used;
  logic [              1:0] index_tag;
  logic                     record_last;
  logic [     BUFFER_W-1:0] record_buffer;
  logic                     word_active;
  logic                     plan_done;
  logic [ STORE_ADDR_W-1:0] first_word;
  logic [LANE_ADDR_MAX_W:0] words_span;

  assign first_word = STORE_ADDR_W'(entry.seg0_lane >> LANE_SHIFT);
  assign words_span = ((entry_end - 1'b1) >> LANE_SHIFT) - (LANE_ADDR_MAX_W + 1)'(first_word) + 1'b1;
  assign plan_done = (read_state == READ_PLAN) && !word_active;

  // words of the planned block, while the index stage looks up the next block
  logic [        BUFFER_W-1:0]                 word_buffer;
  logic [      BUF_WORD_W-1:0]                 word_total;
  logic [      BUF_WORD_W-1:0]                 plan_words;
  logic [        SEGMENTS-1:0][BUF_WORD_W-1:0] plan_seg_word;
  logic [        SEGMENTS-1:0][BUF_WORD_W-1:0] cursor;
  logic [        SEGMENTS-1:0][BUF_WORD_W-1:0] cursor_last;
  logic [       BUF_WORDS-1:0]                 requested;
  logic [$clog2(SEGMENTS)-1:0]                 turn;
  logic [        SEGMENTS-1:0]                 cursor_live;
  logic                                        pick_valid;
  logic [$clog2(SEGMENTS)-1:0]                 pick;
  logic                                        pick_new;

  always_comb begin
    if (words_span > (LANE_ADDR_MAX_W + 1)'(BUF_WORDS)) plan_words = BUF_WORD_W'(BUF_WORDS);
    else if (words_span == '0) plan_words = BUF_WORD_W'(1);
    else plan_words = BUF_WORD_W'(words_span);
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      logic [LANE_ADDR_MAX_W:0] lane;
      lane = {1'b0, entry.seg0_lane};
      if (seg == 1) lane += (LANE_ADDR_MAX_W + 1)'(entry.seg1_offset);
      if (seg == 2) lane += (LANE_ADDR_MAX_W + 1)'(entry.seg2_offset);
      plan_seg_word[seg] = BUF_WORD_W'((lane >> LANE_SHIFT) - (LANE_ADDR_MAX_W + 1)'(first_word));
    end
  end

  // the segments' words are read in turn, so every parser starts early, and a cursor on a
  // word that another segment already asked for moves on without a request
  logic [SEGMENTS-1:0] cursor_fresh;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      logic seen;
      seen = 1'b0;
      for (int word = 0; word < BUF_WORDS; word++) begin
        if (cursor[seg] == BUF_WORD_W'(word)) seen = requested[word];
      end
      cursor_live[seg] = word_active && cursor[seg] <= cursor_last[seg] && cursor[seg] < word_total;
      cursor_fresh[seg] = cursor_live[seg] && !seen;
    end
    pick_valid = 1'b0;
    pick = '0;
    for (int n = SEGMENTS - 1; n >= 0; n--) begin
      logic [$clog2(SEGMENTS)-1:0] seg;
      seg = ($clog2(SEGMENTS))'((32'(turn) + n) % SEGMENTS);
      if (cursor_fresh[seg]) begin
        pick_valid = 1'b1;
        pick = seg;
      end
    end
    pick_cursor = '0;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      if (pick == ($clog2(SEGMENTS))'(seg)) pick_cursor = cursor[seg];
    end
    pick_new = pick_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      word_active <= 1'b0;
    end else if (plan_done) begin
      word_active <= 1'b1;
      word_buffer <= read_buffer;
      first_word_q <= first_word;
      word_total <= plan_words;
      requested <= '0;
      turn <= '0;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        cursor[seg] <= plan_seg_word[seg];
        cursor_last[seg] <= (seg == SEGMENTS - 1) ? plan_words - 1'b1 : plan_seg_word[seg+1];
      end
    end else if (word_active) begin
      if (cursor_live == '0) word_active <= 1'b0;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (cursor_live[seg] && !cursor_fresh[seg]) cursor[seg] <= cursor[seg] + 1'b1;
      end
      if (pick_new && word_req_ready) begin
        for (int seg = 0; seg < SEGMENTS; seg++) begin
          if (pick == ($clog2(SEGMENTS))'(seg)) cursor[seg] <= pick_cursor + 1'b1;
        end
        for (int word = 0; word < BUF_WORDS; word++) begin
          if (pick_cursor == BUF_WORD_W'(word)) requested[word] <= 1'b1;
        end
        turn <= (32'(pick) == SEGMENTS - 1) ? '0 : pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_state <= READ_IDLE;
      index_pending <= '0;
    end else begin
      index_pending <= index_pending + 2'(index_req_valid && index_req_ready) - 2'(index_taken);
      case (read_state)
        READ_IDLE: begin
          if (start_fetch) begin
            read_state  <= READ_INDEX;
            read_block  <= start_block;
            read_buffer <= start_buffer;
          end
        end
        READ_INDEX: begin
          if (index_req_ready) read_state <= READ_INDEX_NEXT;
        end
        READ_INDEX_NEXT: begin
          if (!next_read || index_req_ready) read_state <= READ_INDEX_WAIT;
        end
        READ_INDEX_WAIT: begin
          if (index_pending == 2'(index_taken)) read_state <= READ_PLAN;
        end
        READ_PLAN: begin
          if (!word_active) read_state <= READ_IDLE;
        end
        default: read_state <= READ_IDLE;
      endcase
    end
  end

  // responses to reads issued before a clear are dropped
  always_ff @(posedge clk) begin
    if (!rst_n || clear) index_tag <= '0;
    else index_tag <= {index_tag[0], index_req_valid && index_req_ready};
  end

  assign index_taken = index_rsp_valid && index_tag[1];
  assign word_taken  = word_rsp_valid && tag_valid[1];

  // the next block's entry is often known from the previous fetch, which saves its read
  logic                       cached_valid;
  logic [  BLOCK_INDEX_W-1:0] cached_block;
  logic [LANE_ADDR_MAX_W-1:0] cached_lane;

  assign next_read = ({1'b0, read_block} + 1'b1 < blocks) &&
      !(cached_valid && cached_block == read_block + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cached_valid <= 1'b0;
    end else if (index_taken && !index_second) begin
      cached_valid <= 1'b1;
      cached_block <= read_block;
      cached_lane  <= index_rsp_data.seg0_lane;
    end
  end

  // first response is the block's own entry, the second gives its end
  always_ff @(posedge clk) begin
    if (read_state == READ_INDEX) begin
      entry_end <= ({1'b0, read_block} + 1'b1 < blocks) ? {1'b0, cached_lane} : end_lane;
    end
    if (index_taken) begin
      if (!index_second) entry <= index_rsp_data;
      else entry_end <= {1'b0, index_rsp_data.seg0_lane};
      index_second <= 1'b1;
    end
    if (read_state == READ_IDLE && start_fetch) index_second <= 1'b0;
  end

  always_comb begin
    index_req_valid = 1'b0;
    index_req_addr  = read_block;
    if (read_state == READ_INDEX) index_req_valid = 1'b1;
    if (read_state == READ_INDEX_NEXT && next_read) begin
      index_req_valid = 1'b1;
      index_req_addr  = read_block + 1'b1;
    end
  end

  assign word_req_valid = pick_new;
  assign word_req_addr  = first_word_q + STORE_ADDR_W'(pick_cursor);

  // responses return two cycles after the request
  logic [1:0][  BUFFER_W-1:0] tag_buffer;
  logic [1:0][BUF_WORD_W-1:0] tag_word;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[0], word_req_valid && word_req_ready};
    end
    tag_buffer <= {tag_buffer[0], word_buffer};
    tag_word   <= {tag_word[0], pick_cursor};
  end

  // parsers, one per segment
  logic                                                      parse_active;
  logic [BUFFER_W-1:0]                                       parse_buffer;
  logic [SEGMENTS-1:0][     POS_W-1:0]                       parse_pos;
  logic [SEGMENTS-1:0][BLOCK_STEP_W:0]                       parse_count;
  logic [SEGMENTS-1:0][      PAIR-1:0]                       parse_step;
  logic [SEGMENTS-1:0]                                       parse_end;
  logic [SEGMENTS-1:0][     POS_W-1:0]                       parse_advance;
  logic [SEGMENTS-1:0][BLOCK_STEP_W:0]                       parse_taken;
  logic [SEGMENTS-1:0][      PAIR-1:0][WINDOW_NIBBLES*4-1:0] parse_window;
  logic [SEGMENTS-1:0][      PAIR-1:0][        OFFSET_W-1:0] parse_offset;
  logic [SEGMENTS-1:0][      PAIR-1:0][       NIBBLES_W-1:0] dec_length;
  logic [SEGMENTS-1:0][      PAIR-1:0]                       record_valid;
  logic [SEGMENTS-1:0][      PAIR-1:0][WINDOW_NIBBLES*4-1:0] record_window;
  logic [SEGMENTS-1:0][      PAIR-1:0][    BLOCK_STEP_W-1:0] record_row;
  logic [SEGMENTS-1:0][      PAIR-1:0][           POS_W-1:0] record_pos;
  logic [SEGMENTS-1:0][      PAIR-1:0][       NIBBLES_W-1:0] dec_offset;
  logic [SEGMENTS-1:0][      PAIR-1:0][             PES-1:0] dec_miss;
  logic [SEGMENTS-1:0][      PAIR-1:0][             PES-1:0] dec_literal;
  logic [SEGMENTS-1:0][      PAIR-1:0][         SPLIT_W-1:0] dec_split;
  logic [SEGMENTS-1:0][      PAIR-1:0][       PALETTE_W-1:0] dec_low;
  logic [SEGMENTS-1:0][      PAIR-1:0][       PALETTE_W-1:0] dec_high;
  logic                                                      parse_pick;
  logic [BUFFER_W-1:0]                                       parse_pick_buffer;

  function automatic int segment_first(input int seg);
    return (seg == 0) ? 0 : (seg == 1) ? SEG1_FIRST : SEG2_FIRST;
  endfunction

  function automatic int segment_steps(input int seg);
    return (seg == SEGMENTS - 1) ? BLOCK_STEPS - SEG2_FIRST :
        segment_first(seg + 1) - segment_first(seg);
  endfunction

  // two records a cycle, the second found from the first one's length
  for (genvar seg = 0; seg < SEGMENTS; seg++) begin : gen_parse
    logic [POS_W-WORD_NIB_W-1:0]             word_first;
    logic [WIN_WORDS*WORD_W-1:0]             words;
    logic [       WIN_WORDS-1:0]             words_ready;
    logic [            PAIR-1:0]             window_ready;
    logic [       WIN_WORDS-1:0]             window_ok;
    logic                                    window_fresh;
    logic [     REACH_WORDS-1:0][WORD_W-1:0] reach;
    logic [     REACH_WORDS-1:0]             reach_ok;
    logic [         SHIFT_W-1:0]             shift;

    assign word_first = parse_pos[seg][POS_W-1:WORD_NIB_W];

    // the words ahead of the window come from the buffer by registered index only, so the
    // parse loop through the record lengths ends in a small select
    always_comb begin
      for (int x = 0; x < REACH_WORDS; x++) begin
        reach[x] = '0;
        reach_ok[x] = 1'b1;
        if (32'(word_first) + x < BUF_WORDS) begin
          reach[x] = buf_data[parse_buffer][32'(word_first)+x];
          if (32'(word_first) + x < 32'(buf_words[parse_buffer]) &&
              !buf_arrived[parse_buffer][32'(word_first)+x])
            reach_ok[x] = 1'b0;
        end
      end
    end

    assign shift = SHIFT_W'((POS_W'(parse_pos[seg][WORD_NIB_W-1:0]) + parse_advance[seg]) >> WORD_NIB_W);

    always_ff @(posedge clk) begin
      for (int x = 0; x < WIN_WORDS; x++) begin
        for (int step = 0; step <= SHIFT_MAX; step++) begin
          if (shift == SHIFT_W'(step)) begin
            words[x*WORD_W+:WORD_W] <= reach[step+x];
            window_ok[x] <= reach_ok[step+x];
          end
        end
      end
      window_fresh <= !(parse_pick && !parse_active) && rst_n && !clear;
    end

    assign words_ready = window_fresh ? window_ok : '0;

    for (genvar r = 0; r < PAIR; r++) begin : gen_record
      if (r == 0) begin : gen_first
        assign parse_offset[seg][r] = OFFSET_W'(parse_pos[seg][WORD_NIB_W-1:0]);
      end else begin : gen_next
        assign parse_offset[seg][r] = parse_offset[seg][r-1] + OFFSET_W'(dec_length[seg][r-1]);
      end

      assign parse_window[seg][r] = (WINDOW_NIBBLES * 4)'(words >> (4 * parse_offset[seg][r]));

      always_comb begin
        window_ready[r] = 1'b1;
        for (int x = 0; x < WIN_WORDS; x++) begin
          if (32'(parse_offset[seg][r]) + WINDOW_NIBBLES > x * WORD_NIBBLES &&
              32'(parse_offset[seg][r]) < (x + 1) * WORD_NIBBLES && !words_ready[x])
            window_ready[r] = 1'b0;
        end
      end

      msw_tb_rec_len #(
          .PES(PES)
      ) u_len (
          .window(parse_window[seg][r]),
          .length(dec_length[seg][r])
      );

      // the fields are decoded a cycle after the record is found
      always_ff @(posedge clk) begin
        if (!rst_n || clear) record_valid[seg][r] <= 1'b0;
        else record_valid[seg][r] <= parse_step[seg][r];
        record_window[seg][r] <= parse_window[seg][r];
        record_row[seg][r] <= BLOCK_STEP_W'(segment_first(
            seg
        )) + BLOCK_STEP_W'(parse_count[seg]) + BLOCK_STEP_W'(r);
        record_pos[seg][r] <= {parse_pos[seg][POS_W-1:WORD_NIB_W], WORD_NIB_W'(0)} +
            POS_W'(parse_offset[seg][r]);
      end

      msw_tb_rec_dec #(
          .PES(PES)
      ) u_dec (
          .window        (record_window[seg][r]),
          .literal_offset(dec_offset[seg][r]),
          .miss          (dec_miss[seg][r]),
          .literal       (dec_literal[seg][r]),
          .split         (dec_split[seg][r]),
          .low_palette   (dec_low[seg][r]),
          .high_palette  (dec_high[seg][r])
      );
    end

    assign parse_end[seg] = (parse_count[seg] == (BLOCK_STEP_W + 1)'(segment_steps(seg)));
    assign parse_step[seg][0] = parse_active && !parse_end[seg] && window_ready[0];
    for (genvar r = 1; r < PAIR; r++) begin : gen_more
      assign parse_step[seg][r] = parse_step[seg][r-1] && window_ready[r] &&
          (32'(parse_count[seg]) + r < segment_steps(
          seg
      ));
    end

    // nibbles and records taken this cycle
    always_comb begin
      parse_advance[seg] = '0;
      parse_taken[seg]   = '0;
      for (int r = 0; r < PAIR; r++) begin
        if (parse_step[seg][r]) begin
          parse_advance[seg] = parse_advance[seg] + POS_W'(dec_length[seg][r]);
          parse_taken[seg]   = parse_taken[seg] + 1'b1;
        end
      end
    end
  end

  // blocks are decoded in the order they were planned
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         parse_queue_ready;
  logic [$clog2(BUFFERS+1)-1:0] parse_queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  msw_fifo #(
      .WIDTH(BUFFER_W),
      .DEPTH(BUFFERS)
  ) u_parse_queue (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (plan_done),
      .in_ready (parse_queue_ready),
      .in_data  (read_buffer),
      .out_valid(parse_pick),
      .out_ready(!parse_active),
      .out_data (parse_pick_buffer),
      .level    (parse_queue_level)
  );

  // buffer bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      buf_state <= {BUFFERS{BUF_FREE}};
      parse_active <= 1'b0;
      error <= 1'b0;
      buf_poison <= '0;
    end else begin
      if (index_taken && index_rsp_error) buf_poison[read_buffer] <= 1'b1;
      if (word_taken && word_rsp_error) buf_poison[tag_buffer[1]] <= 1'b1;
      if (poison_used) error <= 1'b1;

      if (read_state == READ_IDLE && start_fetch) begin
        buf_state[start_buffer]   <= BUF_LOADING;
        buf_block[start_buffer]   <= start_block;
        buf_arrived[start_buffer] <= '0;
        buf_poison[start_buffer]  <= 1'b0;
      end

      if (plan_done) begin
        buf_words[read_buffer] <= plan_words;
        for (int seg = 0; seg < SEGMENTS; seg++) begin
          logic [LANE_ADDR_MAX_W:0] lane;
          lane = {1'b0, entry.seg0_lane};
          if (seg == 1) lane += (LANE_ADDR_MAX_W + 1)'(entry.seg1_offset);
          if (seg == 2) lane += (LANE_ADDR_MAX_W + 1)'(entry.seg2_offset);
          buf_seg_start[read_buffer][seg] <=
              POS_W'((lane - ((LANE_ADDR_MAX_W + 1)'(first_word) << LANE_SHIFT)) << 3);
        end
      end

      if (tag_valid[1] && word_rsp_valid) begin
        buf_arrived[tag_buffer[1]][tag_word[1]] <= 1'b1;
      end

      if (!parse_active && parse_pick) begin
        parse_active <= 1'b1;
        parse_buffer <= parse_pick_buffer;
        buf_state[parse_pick_buffer] <= BUF_PARSING;
        for (int seg = 0; seg < SEGMENTS; seg++) begin
          parse_pos[seg]   <= buf_seg_start[parse_pick_buffer][seg];
          parse_count[seg] <= '0;
        end
      end

      if (parse_active) begin
        for (int seg = 0; seg < SEGMENTS; seg++) begin
          parse_pos[seg]   <= parse_pos[seg] + parse_advance[seg];
          parse_count[seg] <= parse_count[seg] + parse_taken[seg];
        end
        if (&parse_end) parse_active <= 1'b0;
      end

      if (record_last) begin
        buf_state[record_buffer] <= BUF_READY;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid[1] && word_rsp_valid) buf_data[tag_buffer[1]][tag_word[1]] <= word_rsp_data;
  end

  // decoded rows, the buffer is ready once its last rows are written

  always_ff @(posedge clk) begin
    if (!rst_n || clear) record_last <= 1'b0;
    else record_last <= parse_active && &parse_end;
    record_buffer <= parse_buffer;
  end

  always_ff @(posedge clk) begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      for (int r = 0; r < PAIR; r++) begin
        if (record_valid[seg][r]) begin
          row_miss[record_buffer][record_row[seg][r]] <= dec_miss[seg][r];
          row_literal[record_buffer][record_row[seg][r]] <= dec_literal[seg][r];
          row_split[record_buffer][record_row[seg][r]] <= dec_split[seg][r];
          row_low[record_buffer][record_row[seg][r]] <= dec_low[seg][r];
          row_high[record_buffer][record_row[seg][r]] <= dec_high[seg][r];
          row_base[record_buffer][record_row[seg][r]] <= record_pos[seg][r] + POS_W'(dec_offset[seg][r]);
        end
      end
    end
  end

  // an uncorrectable word or entry counts once a walk needs its block
  logic [LOOKUPS-1:0] look_poison;

  assign poison_used = |(look_poison & keep_valid);

  // wanted blocks already decoded
  always_comb begin
    for (int w = 0; w < WANTS; w++) begin
      want_ready[w] = 1'b0;
      for (int b = 0; b < BUFFERS; b++) begin
        if (buf_state[b] == BUF_READY && buf_block[b] == want_block[w]) want_ready[w] = 1'b1;
      end
    end
  end

  // ones of a mask as a balanced tree of adders
  function automatic logic [COUNT_W-1:0] count_ones(input logic [PES-1:0] bits);
    logic [COUNT_W-1:0] sums[PES];
    for (int n = 0; n < PES; n++) sums[n] = COUNT_W'(bits[n]);
    for (int width = PES / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) sums[n] = sums[2*n] + sums[2*n+1];
    end
    return sums[0];
  endfunction

  // lookups, each buffer answers and the one holding the block is taken
  for (genvar q = 0; q < LOOKUPS; q++) begin : gen_look
    logic [BUFFERS-1:0] buffer_hit;
    logic [BUFFERS-1:0][PTR_W-1:0] buffer_ptr;

    for (genvar b = 0; b < BUFFERS; b++) begin : gen_buffer
      logic [PES-1:0] miss;
      logic [PES-1:0] literal;
      logic [PALETTE_W-1:0] palette;
      logic [COUNT_W-1:0] rank;
      logic [POS_W-1:0] address;

      assign buffer_hit[b] = (buf_state[b] == BUF_READY) && (buf_block[b] == look_block[q]);
      assign miss = row_miss[b][look_row[q]];
      assign literal = row_literal[b][look_row[q]];
      assign palette = ({1'b0, look_pe[q]} < (PE_W + 1)'(row_split[b][look_row[q]])) ?
          row_low[b][look_row[q]] : row_high[b][look_row[q]];

      always_comb begin
        logic [PES-1:0] below;
        for (int pe = 0; pe < PES; pe++) below[pe] = literal[pe] && (PE_W'(pe) < look_pe[q]);
        rank = count_ones(below);
      end

      assign address = row_base[b][look_row[q]] + POS_W'(rank);

      always_comb begin
        buffer_ptr[b] = '0;
        if (!miss[look_pe[q]]) buffer_ptr[b] = PALETTE_PRIMARY[palette];
        else if (!literal[look_pe[q]]) buffer_ptr[b] = PALETTE_SECONDARY[palette];
        else if (32'(address[POS_W-1:WORD_NIB_W]) < BUF_WORDS)
          buffer_ptr[b] = buf_data[b][address[POS_W-1:WORD_NIB_W]][4*address[WORD_NIB_W-1:0]+:4];
      end
    end

    assign look_poison[q] = |(buffer_hit & buf_poison);

    always_comb begin
      look_hit[q] = |buffer_hit;
      look_ptr[q] = '0;
      for (int b = 0; b < BUFFERS; b++) begin
        if (buffer_hit[b]) look_ptr[q] = buffer_ptr[b];
      end
    end
  end

endmodule
