module msw_tb_seg_dec
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int STORE_LANES = 16,
    localparam int WORD_W = STORE_LANES * LANE_W,
    localparam int ROW_W = PES * PTR_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  job_ctx_t                       ctx,
    input  logic                           seg_valid,
    output logic                           seg_ready,
    input  logic     [LANE_ADDR_MAX_W-1:0] seg_first_lane,
    input  logic     [  LANE_ADDR_MAX_W:0] seg_end_lane,
    input  step_t                          seg_first_step,
    input  logic     [                3:0] seg_steps,
    output logic                           word_req_valid,
    input  logic                           word_req_ready,
    output logic     [   STORE_ADDR_W-1:0] word_req_addr,
    input  logic                           word_rsp_valid,
    input  logic     [         WORD_W-1:0] word_rsp_data,
    input  logic     [    STORE_LANES-1:0] word_rsp_lane_error,
    output logic                           row_valid,
    output logic     [                3:0] row_index,
    output logic     [          ROW_W-1:0] row_data,
    output logic                           seg_done,
    output logic                           seg_poisoned
);

  localparam int WORD_NIBBLES = STORE_LANES * LANE_NIBBLES;
  localparam int NIB_W = $clog2(WORD_NIBBLES);
  localparam int LANE_SHIFT = $clog2(STORE_LANES);
  localparam int RECORD_NIBBLES = HEADER_NIBBLES + PES;
  localparam int RECORD_W = RECORD_NIBBLES * 4;
  localparam int LEN_W = $clog2(RECORD_NIBBLES + 1);
  // words a record can touch from any offset inside the first one
  localparam int REACH_WORDS = (WORD_NIBBLES - 1 + RECORD_NIBBLES + WORD_NIBBLES - 1) / WORD_NIBBLES;
  localparam int SLOTS = (REACH_WORDS + 2 > 4) ? REACH_WORDS + 2 : 4;
  localparam int SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int SLIDE_W = $clog2(REACH_WORDS + 1);
  localparam int SUM_W = $clog2(WORD_NIBBLES + RECORD_NIBBLES);
  localparam int REL_W = STORE_ADDR_W + 1;
  localparam int POS_W = LANE_ADDR_MAX_W + 4;
  localparam int TAG_W = 4 + 1;
  localparam int REQ_TAG_W = 1 + STORE_LANES;

  typedef enum logic [1:0] {
    PARSE_IDLE,
    PARSE_RUN,
    PARSE_FINISH
  } parse_state_e;

  typedef struct packed {
    logic                   parity;
    logic [STORE_LANES-1:0] own_lanes;
  } req_tag_t;

  logic                     seg_take;
  logic                     req_take;
  logic                     rsp_take;
  logic                     rsp_current;
  logic                     advance;
  logic                     finish_go;
  logic                     load;
  logic                     check_bad;
  logic                     tail_valid;
  logic                     tail_bad;
  logic                     last_seen;
  logic                     accept_parity;
  logic [              1:0] bad;

  // segment geometry
  logic                     empty;
  logic [ STORE_ADDR_W-1:0] first_word;
  logic [ STORE_ADDR_W-1:0] last_word;
  logic [LANE_ADDR_MAX_W:0] end_from_first;
  logic [LANE_ADDR_MAX_W:0] last_base;
  logic [        REL_W-1:0] seg_words;

  assign empty = seg_end_lane <= {1'b0, seg_first_lane};
  assign first_word = STORE_ADDR_W'(seg_first_lane >> LANE_SHIFT);
  assign last_word = STORE_ADDR_W'((seg_end_lane - 1'b1) >> LANE_SHIFT);
  assign end_from_first = seg_end_lane - ((LANE_ADDR_MAX_W + 1)'(first_word) << LANE_SHIFT);
  assign last_base = (LANE_ADDR_MAX_W + 1)'(last_word) << LANE_SHIFT;
  assign seg_words = empty ? '0 : REL_W'(last_word) - REL_W'(first_word) + 1'b1;

  // accepted segment waiting for the parse, while its words are already requested
  logic                                        next_valid;
  logic                                        next_parity;
  logic         [       REL_W-1:0]             next_words;
  logic         [       POS_W-1:0]             next_end_nibble;
  logic         [       NIB_W-1:0]             next_offset;
  logic         [             3:0]             next_steps;

  // request side
  logic                                        req_busy;
  logic                                        req_parity;
  logic                                        req_first;
  logic         [STORE_ADDR_W-1:0]             req_addr;
  logic         [       REL_W-1:0]             req_left;
  logic         [  LANE_SHIFT-1:0]             req_first_low;
  logic         [    LANE_SHIFT:0]             req_end_low;

  // parse side
  parse_state_e                                parse_state;
  logic                                        parse_parity;
  logic         [       REL_W-1:0]             words;
  logic         [       POS_W-1:0]             end_nibble;
  logic         [             3:0]             steps;
  logic         [             3:0]             count;
  logic         [       NIB_W-1:0]             offset;
  logic         [       REL_W-1:0]             window_word;
  logic         [SLOT_COUNT_W-1:0]             held;
  logic         [SLOT_COUNT_W-1:0]             held_own;
  logic         [       SLOTS-1:0][WORD_W-1:0] slot;

  assign seg_ready = rst_n && !req_busy && !next_valid;
  assign seg_take  = seg_valid && seg_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      next_valid    <= 1'b0;
      accept_parity <= 1'b0;
    end else begin
      if (seg_take) begin
        next_valid    <= 1'b1;
        accept_parity <= !accept_parity;
      end else if (load) begin
        next_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_take) begin
      next_parity     <= !accept_parity;
      next_words      <= seg_words;
      next_end_nibble <= empty ? '0 : POS_W'({end_from_first, 3'b000});
      next_offset     <= NIB_W'({seg_first_lane, 3'b000});
      next_steps      <= seg_steps;
    end
  end

  // word requests, only into room that no held or requested word takes
  req_tag_t                    req_tag;
  req_tag_t                    rsp_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        tag_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        tag_valid;
  logic     [SLOT_COUNT_W-1:0] inflight;
  logic                        req_abort;

  assign word_req_valid = req_busy && (held + inflight) < SLOT_COUNT_W'(SLOTS);
  assign word_req_addr = req_addr;
  assign req_take = word_req_valid && word_req_ready;

  // a segment that ends its records early stops its own requests
  assign req_abort = parse_state == PARSE_FINISH && req_busy && req_parity == parse_parity &&
      (!word_req_valid || word_req_ready);

  always_comb begin
    req_tag.parity = req_parity;
    for (int lane = 0; lane < STORE_LANES; lane++) begin
      req_tag.own_lanes[lane] = 1'b1;
      if (req_first && lane < 32'(req_first_low)) req_tag.own_lanes[lane] = 1'b0;
      if (req_left == REL_W'(1) && lane >= 32'(req_end_low)) req_tag.own_lanes[lane] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      req_busy <= 1'b0;
    end else begin
      if (seg_take) req_busy <= !empty;
      else if (req_abort || (req_take && req_left == REL_W'(1))) req_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_take) begin
      req_parity    <= !accept_parity;
      req_first     <= 1'b1;
      req_addr      <= first_word;
      req_left      <= seg_words;
      req_first_low <= LANE_SHIFT'(seg_first_lane);
      req_end_low   <= (LANE_SHIFT + 1)'(seg_end_lane - last_base);
    end else if (req_take) begin
      req_first <= 1'b0;
      req_addr  <= req_addr + 1'b1;
      req_left  <= req_left - 1'b1;
    end
  end

  msw_fifo #(
      .WIDTH(REQ_TAG_W),
      .DEPTH(SLOTS)
  ) u_req_tags (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (req_take),
      .in_ready (tag_ready),
      .in_data  (req_tag),
      .out_valid(tag_valid),
      .out_ready(word_rsp_valid),
      .out_data (rsp_tag),
      .level    (inflight)
  );

  assign rsp_take = word_rsp_valid && tag_valid;
  assign rsp_current = rsp_take && parse_state != PARSE_IDLE && rsp_tag.parity == parse_parity;

  // record window: words past the segment's last one read as present
  logic [       REACH_WORDS-1:0] present;
  logic [       REACH_WORDS-1:0] needed;
  logic                          window_ready;
  logic [REACH_WORDS*WORD_W-1:0] reach;
  logic [          RECORD_W-1:0] record;
  logic [             LEN_W-1:0] length;
  logic [             SUM_W-1:0] sum;
  logic [           SLIDE_W-1:0] slide;
  logic [      SLOT_COUNT_W-1:0] shift;

  always_comb begin
    for (int x = 0; x < REACH_WORDS; x++) begin
      present[x] = (x < 32'(held_own)) || (32'(window_word) + x >= 32'(words));
      needed[x] = x * WORD_NIBBLES < 32'(offset) + RECORD_NIBBLES;
      reach[x*WORD_W+:WORD_W] = slot[x];
    end
  end

  assign window_ready = &(present | ~needed);
  assign advance = parse_state == PARSE_RUN && window_ready;

  // the parse loop: offset, shifted record, length, next offset
  assign record = RECORD_W'(reach >> {offset, 2'b00});

  msw_tb_rec_parse #(
      .PES(PES)
  ) u_parse (
      .record(record),
      .length(length)
  );

  assign sum   = SUM_W'(offset) + SUM_W'(length);
  assign slide = SLIDE_W'(sum >> NIB_W);

  // the segment's words leave the window when its records are done, once its last
  // response is in, so that no later response is taken for the next segment
  logic drained;

  assign drained = !(req_busy && req_parity == parse_parity) &&
      !(tag_valid && rsp_tag.parity == parse_parity);
  assign finish_go = parse_state == PARSE_FINISH && drained && !tail_valid;
  assign load = next_valid && (parse_state == PARSE_IDLE || finish_go);

  // a record that runs past the segment's words slides only its own ones out
  always_comb begin
    shift = '0;
    if (advance) shift = (32'(slide) > 32'(held_own)) ? held_own : SLOT_COUNT_W'(slide);
    if (finish_go) shift = held_own;
  end

  // the response lands above the held words, then the window slides by whole words
  logic [       SLOTS-1:0][WORD_W-1:0] merged;
  logic [SLOT_COUNT_W-1:0]             held_next;

  always_comb begin
    merged = slot;
    for (int x = 0; x < SLOTS; x++) begin
      if (rsp_take && held == SLOT_COUNT_W'(x)) merged[x] = word_rsp_data;
    end
  end

  assign held_next = held - shift + SLOT_COUNT_W'(rsp_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
    end else begin
      for (int x = 0; x < SLOTS; x++) begin
        slot[x] <= '0;
        for (int step = 0; step <= SLOTS; step++) begin
          if (shift == SLOT_COUNT_W'(step) && x + step < SLOTS) slot[x] <= merged[x+step];
        end
      end
    end
  end

  // parse control
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      parse_state <= PARSE_IDLE;
      held <= '0;
      held_own <= '0;
    end else begin
      held <= held_next;
      held_own <= held_own - shift + SLOT_COUNT_W'(rsp_current);
      if (load) begin
        parse_state <= PARSE_RUN;
        held_own <= held_next;
      end else if (finish_go) begin
        parse_state <= PARSE_IDLE;
      end else if (advance && count == steps - 1'b1) begin
        parse_state <= PARSE_FINISH;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      parse_parity <= next_parity;
      words <= next_words;
      end_nibble <= next_end_nibble;
      steps <= next_steps;
      offset <= next_offset;
      window_word <= '0;
      count <= '0;
    end else if (advance) begin
      window_word <= window_word + REL_W'(slide);
      offset <= NIB_W'(sum);
      count <= count + 1'b1;
    end
  end

  // parsed record, checked against the segment's lanes
  logic                parsed_valid;
  logic [RECORD_W-1:0] parsed_record;
  logic [   LEN_W-1:0] parsed_length;
  logic [   POS_W-1:0] parsed_start;
  logic [         3:0] parsed_index;
  logic                parsed_last;
  logic                parsed_parity;
  logic [   POS_W-1:0] parsed_end;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) parsed_valid <= 1'b0;
    else parsed_valid <= advance;
    parsed_record <= record;
    parsed_length <= length;
    parsed_start  <= (POS_W'(window_word) << NIB_W) | POS_W'(offset);
    parsed_index  <= count;
    parsed_last   <= count == steps - 1'b1;
    parsed_parity <= parse_parity;
  end

  // a record past the segment's end, or a last record that leaves whole lanes unused
  assign parsed_end = parsed_start + POS_W'(parsed_length);
  assign check_bad = parsed_valid && (parsed_end > end_nibble ||
      (parsed_last && parsed_end + POS_W'(LANE_NIBBLES) <= end_nibble));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bad <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (seg_take && !accept_parity == 1'(parity)) bad[parity] <= 1'b0;
        if (rsp_take && rsp_tag.parity == 1'(parity) && |(word_rsp_lane_error & rsp_tag.own_lanes))
          bad[parity] <= 1'b1;
        if (check_bad && parsed_parity == 1'(parity)) bad[parity] <= 1'b1;
      end
    end
  end

  // expansion into rows
  logic             expand_valid;
  logic [TAG_W-1:0] expand_tag;
  logic             row_last;

  msw_tb_rec_expand #(
      .PES  (PES),
      .TAG_W(TAG_W)
  ) u_expand (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (parsed_valid),
      .in_tag   ({parsed_index, parsed_last}),
      .record   (parsed_record),
      .out_valid(expand_valid),
      .out_tag  (expand_tag),
      .row      (row_data)
  );

  assign row_valid = expand_valid;
  assign row_index = expand_tag[TAG_W-1:1];
  assign row_last = expand_valid && expand_tag[0];

  // a segment is done once its last row is out and its last word has returned

  assign seg_done = tail_valid && (row_last || last_seen);
  assign seg_poisoned = seg_done && tail_bad;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tail_valid <= 1'b0;
      last_seen  <= 1'b0;
    end else begin
      if (finish_go) begin
        tail_valid <= 1'b1;
        tail_bad   <= bad[parse_parity] || (check_bad && parsed_parity == parse_parity);
      end
      if (seg_done) begin
        tail_valid <= 1'b0;
        last_seen  <= 1'b0;
      end else if (row_last) begin
        last_seen <= 1'b1;
      end
    end
  end

endmodule
