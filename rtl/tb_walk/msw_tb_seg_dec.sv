module msw_tb_seg_dec
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    parameter int STORE_LANES = 16,
    localparam int WORD_W = STORE_LANES * LANE_W,
    localparam int ROW_W = PES * PTR_W
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  job_ctx_t                        ctx,
    input  band_off_t [    OFFSET_RING-1:0] ring,
    input  logic                            seg_valid,
    output logic                            seg_ready,
    input  logic      [LANE_ADDR_MAX_W-1:0] seg_first_lane,
    input  logic      [  LANE_ADDR_MAX_W:0] seg_end_lane,
    input  step_t                           seg_first_step,
    input  logic      [                3:0] seg_steps,
    input  logic      [                3:0] seg_records,
    output logic                            word_req_valid,
    input  logic                            word_req_ready,
    output logic      [   STORE_ADDR_W-1:0] word_req_addr,
    input  logic                            word_rsp_valid,
    input  logic      [         WORD_W-1:0] word_rsp_data,
    input  logic      [    STORE_LANES-1:0] word_rsp_lane_error,
    output logic                            row_valid,
    output logic      [                3:0] row_index,
    output logic      [          ROW_W-1:0] row_data,
    output logic                            seg_done,
    output logic                            seg_poisoned
);

  localparam int RECORD_W = record_max_bits(PES);
  localparam int FLAGS_W = flags_width(PES);
  localparam int COUNT_W = $clog2(PES + 1);
  localparam int PE_W = $clog2(PES);
  localparam int LEN_W = $clog2(RECORD_W + 1);
  localparam int OFFSET_W = $clog2(WORD_W);
  localparam int LANE_SHIFT = $clog2(STORE_LANES);
  localparam int LANE_BITS_W = $clog2(LANE_W);
  // a record starts at most a record past the first word, as the window slides only by
  // the words before the record being parsed
  localparam int START_W = $clog2(WORD_W + RECORD_W);
  localparam int REACH_WORDS = (WORD_W - 1 + 2 * RECORD_W + WORD_W - 1) / WORD_W;
  localparam int REACH_LANES = REACH_WORDS * STORE_LANES;
  localparam int SLOTS = (REACH_WORDS + 2 > 4) ? REACH_WORDS + 2 : 4;
  localparam int SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int SLIDE_W = START_W - OFFSET_W;
  localparam int SUM_W = $clog2(WORD_W + 2 * RECORD_W);
  localparam int MASK_AT_W = $clog2(WORD_W + RECORD_W + KIND_W + FLAGS_W + 2 * PES);
  localparam int REL_W = STORE_ADDR_W + 1;
  localparam int POS_W = LANE_ADDR_MAX_W + 1 + LANE_BITS_W;
  localparam int TAG_W = 4 + 1;

  typedef enum logic [1:0] {
    PARSE_IDLE,
    PARSE_RUN,
    PARSE_FINISH
  } parse_state_e;

  logic                     seg_take;
  logic                     req_take;
  logic                     rsp_take;
  logic                     rsp_current;
  logic                     advance;
  logic                     finish_go;
  logic                     load;
  logic                     check_bad;
  logic                     accept_parity;
  logic [              1:0] bad;
  logic                     tail_valid;
  logic                     tail_bad;
  logic                     last_seen;

  // segment geometry
  logic                     empty;
  logic [ STORE_ADDR_W-1:0] first_word;
  logic [ STORE_ADDR_W-1:0] last_word;
  logic [LANE_ADDR_MAX_W:0] end_from_first;
  logic [        REL_W-1:0] seg_words;

  assign empty = seg_end_lane <= {1'b0, seg_first_lane};
  assign first_word = STORE_ADDR_W'(seg_first_lane >> LANE_SHIFT);
  assign last_word = STORE_ADDR_W'((seg_end_lane - 1'b1) >> LANE_SHIFT);
  assign end_from_first = seg_end_lane - ((LANE_ADDR_MAX_W + 1)'(first_word) << LANE_SHIFT);
  assign seg_words = empty ? '0 : REL_W'(last_word) - REL_W'(first_word) + 1'b1;

  // accepted segment waiting for the parse, while its words are already requested
  logic                                             next_valid;
  logic                                             next_parity;
  logic         [       REL_W-1:0]                  next_words;
  logic         [       POS_W-1:0]                  next_end;
  logic         [    OFFSET_W-1:0]                  next_offset;
  logic         [             3:0]                  next_steps;
  logic         [             3:0]                  next_records;

  // request side
  logic                                             req_busy;
  logic                                             req_parity;
  logic         [STORE_ADDR_W-1:0]                  req_addr;
  logic         [       REL_W-1:0]                  req_left;

  // parse side
  parse_state_e                                     parse_state;
  logic                                             parse_parity;
  logic         [       REL_W-1:0]                  words;
  logic         [       POS_W-1:0]                  end_bit;
  logic         [             3:0]                  steps;
  logic         [             3:0]                  records;
  logic         [             3:0]                  count;
  logic         [     START_W-1:0]                  offset;
  logic         [   MASK_AT_W-1:0]                  cells_at;
  logic         [   MASK_AT_W-1:0]                  mask_at;
  logic                                             mask_at_ok;
  logic                                             flags_field;
  logic         [     COUNT_W-1:0]                  miss_field;
  logic         [     FLAGS_W-1:0]                  group_flags;
  logic                                             carried;
  logic         [     FLAGS_W-1:0]                  carried_flags;
  logic         [       REL_W-1:0]                  window_word;
  logic         [SLOT_COUNT_W-1:0]                  held;
  logic         [SLOT_COUNT_W-1:0]                  held_own;
  logic         [       SLOTS-1:0][     WORD_W-1:0] slot;
  logic         [       SLOTS-1:0][STORE_LANES-1:0] slot_error;

  // active sets of the accepted segments' steps
  logic                                             active_busy;
  logic                                             active_valid;
  logic         [     COUNT_W-1:0]                  active_count;
  logic         [        PE_W-1:0]                  active_first_pe;
  logic                                             active_row_step;
  logic                                             following_valid;
  logic         [     COUNT_W-1:0]                  following_count;

  msw_tb_seg_active #(
      .PES(PES)
  ) u_active (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .ctx          (ctx),
      .ring         (ring),
      .start        (seg_take),
      .first_step   (seg_first_step),
      .steps        (seg_steps),
      .busy         (active_busy),
      .pop          (advance),
      .head_valid   (active_valid),
      .head_count   (active_count),
      .head_first_pe(active_first_pe),
      .head_row_step(active_row_step),
      .second_valid (following_valid),
      .second_count (following_count)
  );

  assign seg_ready = rst_n && !req_busy && !next_valid && !active_busy;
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
      next_parity <= !accept_parity;
      next_words <= seg_words;
      next_end    <= empty ? POS_W'({LANE_SHIFT'(seg_first_lane), LANE_BITS_W'(0)}) :
          POS_W'({end_from_first, LANE_BITS_W'(0)});
      next_offset <= OFFSET_W'({seg_first_lane, LANE_BITS_W'(0)});
      next_steps <= seg_steps;
      next_records <= seg_records;
    end
  end

  // word requests, only into room that no held or requested word takes
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    tag_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    tag_valid;
  logic                    rsp_parity;
  logic [SLOT_COUNT_W-1:0] inflight;
  logic                    req_abort;

  assign word_req_valid = req_busy && (held + inflight) < SLOT_COUNT_W'(SLOTS);
  assign word_req_addr = req_addr;
  assign req_take = word_req_valid && word_req_ready;

  // a segment whose records are done stops its own requests
  assign req_abort = parse_state == PARSE_FINISH && req_busy && req_parity == parse_parity &&
      (!word_req_valid || word_req_ready);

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
      req_parity <= !accept_parity;
      req_addr   <= first_word;
      req_left   <= seg_words;
    end else if (req_take) begin
      req_addr <= req_addr + 1'b1;
      req_left <= req_left - 1'b1;
    end
  end

  msw_fifo #(
      .WIDTH(1),
      .DEPTH(SLOTS)
  ) u_req_tags (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (req_take),
      .in_ready (tag_ready),
      .in_data  (req_parity),
      .out_valid(tag_valid),
      .out_ready(word_rsp_valid),
      .out_data (rsp_parity),
      .level    (inflight)
  );

  assign rsp_take = word_rsp_valid && tag_valid;
  assign rsp_current = rsp_take && parse_state != PARSE_IDLE && rsp_parity == parse_parity;

  // record window: words past the segment's last one read as present
  logic [       REACH_WORDS-1:0] present;
  logic [       REACH_WORDS-1:0] needed;
  logic                          window_ready;
  logic [REACH_WORDS*WORD_W-1:0] reach;
  logic [       REACH_LANES-1:0] reach_error;

  always_comb begin
    for (int x = 0; x < REACH_WORDS; x++) begin
      present[x] = (x < 32'(held_own)) || (32'(window_word) + x >= 32'(words));
      needed[x] = x * WORD_W < 32'(offset) + RECORD_W;
      reach[x*WORD_W+:WORD_W] = slot[x];
      reach_error[x*STORE_LANES+:STORE_LANES] = slot_error[x];
    end
  end

  assign window_ready = &(present | ~needed);
  assign advance = parse_state == PARSE_RUN && active_valid && mask_at_ok && window_ready;

  // the parse loop: offsets, the bits at them, record length, next offsets
  logic [RECORD_W-1:0] record;
  logic [     PES-1:0] miss_bits;
  logic [     PES-1:0] literal_bits;
  logic [     PES-1:0] miss_field_mask;
  logic [ COUNT_W-1:0] miss_count;
  logic [ COUNT_W-1:0] literal_count;
  logic [   LEN_W-1:0] length;

  assign record = RECORD_W'(reach >> offset);
  assign miss_bits = PES'(reach >> cells_at);
  assign literal_bits = PES'(reach >> mask_at);

  always_comb begin
    for (int pe = 0; pe < PES; pe++) miss_field_mask[pe] = pe < 32'(miss_field);
  end

  // cells of the flagged groups among the first ones of a record
  function automatic logic [COUNT_W-1:0] kept_cells(input logic [FLAGS_W-1:0] flags,
                                                    input logic [COUNT_W-1:0] cells);
    logic [COUNT_W-1:0] kept;
    kept = '0;
    for (int group = 0; group < FLAGS_W; group++) begin
      if (flags[group] && 32'(cells) > GROUP_CELLS * group) begin
        if (32'(cells) >= GROUP_CELLS * (group + 1)) kept += COUNT_W'(GROUP_CELLS);
        else kept += COUNT_W'(32'(cells) - GROUP_CELLS * group);
      end
    end
    return kept;
  endfunction

  // The window slides by the words before the record parsed in the cycle, so the slide
  // waits for no length. The next miss field starts after the next record's kind and group
  // flags, and its length comes from the flags that this record carries.
  logic [  SLIDE_W-1:0] slide;
  logic [ OFFSET_W-1:0] offset_low;
  logic [  START_W-1:0] offset_next;
  logic                 flags_next;
  logic [  FLAGS_W-1:0] carried_now;
  logic [  COUNT_W-1:0] field_next;
  logic [MASK_AT_W-1:0] cells_base;
  logic [MASK_AT_W-1:0] mask_base;
  logic [MASK_AT_W-1:0] cells_next;
  logic [MASK_AT_W-1:0] mask_next;

  assign slide = offset[START_W-1:OFFSET_W];
  assign offset_low = offset[OFFSET_W-1:0];
  assign flags_next = 5'(count) + 5'd2 < 5'(records);
  assign carried_now = record[KIND_W+:FLAGS_W];
  assign field_next = (active_count != '0) ? kept_cells(
      carried_now, following_count
  ) : following_count;
  assign cells_base = MASK_AT_W'(offset_low) + MASK_AT_W'(KIND_W) +
      (flags_next ? MASK_AT_W'(FLAGS_W) : '0);
  assign mask_base = cells_base + MASK_AT_W'(field_next);

  msw_tb_rec_parse #(
      .PES     (PES),
      .ORIGIN_W(START_W),
      .MASK_W  (MASK_AT_W)
  ) u_parse (
      .record         (record),
      .miss_bits      (miss_bits),
      .literal_bits   (literal_bits),
      .count          (active_count),
      .miss_field     (miss_field),
      .miss_field_mask(miss_field_mask),
      .flags_field    (flags_field),
      .origin         (START_W'(offset_low)),
      .cells_origin   (cells_base),
      .mask_origin    (mask_base),
      .origin_next    (offset_next),
      .cells_next     (cells_next),
      .mask_next      (mask_next),
      .miss_count     (miss_count),
      .literal_count  (literal_count),
      .length         (length)
  );

  // the segment's words leave the window when its records are done, once its last
  // response is in, so that no later response is taken for the next segment
  logic                    drained;
  logic                    last_advance;
  logic [SLOT_COUNT_W-1:0] shift;

  assign drained = !(req_busy && req_parity == parse_parity) &&
      !(tag_valid && rsp_parity == parse_parity);
  // the last record hands over to the next segment in the same cycle where it can
  assign last_advance = advance && count == steps - 1'b1;
  assign finish_go = (parse_state == PARSE_FINISH || last_advance) && drained && !tail_valid;
  assign load = next_valid && (parse_state == PARSE_IDLE || finish_go);

  // a record that runs past the segment's words slides only its own ones out
  always_comb begin
    shift = '0;
    if (advance) shift = (32'(slide) > 32'(held_own)) ? held_own : SLOT_COUNT_W'(slide);
    if (finish_go) shift = held_own;
  end

  // the response lands above the held words, then the window slides by whole words
  logic [       SLOTS-1:0][     WORD_W-1:0] merged;
  logic [       SLOTS-1:0][STORE_LANES-1:0] merged_error;
  logic [SLOT_COUNT_W-1:0]                  held_next;

  always_comb begin
    merged = slot;
    merged_error = slot_error;
    for (int x = 0; x < SLOTS; x++) begin
      if (rsp_take && held == SLOT_COUNT_W'(x)) begin
        merged[x] = word_rsp_data;
        merged_error[x] = word_rsp_lane_error;
      end
    end
  end

  assign held_next = held - shift + SLOT_COUNT_W'(rsp_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
      slot_error <= '0;
    end else begin
      for (int x = 0; x < SLOTS; x++) begin
        slot[x] <= '0;
        slot_error[x] <= '0;
        for (int step = 0; step <= SLOTS; step++) begin
          if (shift == SLOT_COUNT_W'(step) && x + step < SLOTS) begin
            slot[x] <= merged[x+step];
            slot_error[x] <= merged_error[x+step];
          end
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
      end else if (last_advance) begin
        parse_state <= PARSE_FINISH;
      end
    end
  end

  // a record whose active set was not there when the one before ended finds its
  // miss field and literal mask in a cycle of its own
  logic [MASK_AT_W-1:0] first_cells;
  logic [MASK_AT_W-1:0] fixed_cells;
  logic [  COUNT_W-1:0] fixed_field;

  assign first_cells = MASK_AT_W'(next_offset) + MASK_AT_W'(KIND_W) +
      ((next_records > 4'd1) ? MASK_AT_W'(FLAGS_W) : '0);
  assign fixed_cells = MASK_AT_W'(offset) + MASK_AT_W'(KIND_W) +
      (flags_field ? MASK_AT_W'(FLAGS_W) : '0);
  assign fixed_field = carried ? kept_cells(carried_flags, active_count) : active_count;

  always_ff @(posedge clk) begin
    if (load) begin
      parse_parity <= next_parity;
      words <= next_words;
      end_bit <= next_end;
      steps <= next_steps;
      records <= next_records;
      offset <= START_W'(next_offset);
      flags_field <= next_records > 4'd1;
      carried <= 1'b0;
      group_flags <= '1;
      cells_at <= first_cells;
      if (advance) begin
        miss_field <= following_count;
        mask_at <= first_cells + MASK_AT_W'(following_count);
        mask_at_ok <= following_valid;
      end else begin
        miss_field <= active_count;
        mask_at <= first_cells + MASK_AT_W'(active_count);
        mask_at_ok <= active_valid;
      end
      window_word <= '0;
      count <= '0;
    end else if (advance) begin
      window_word <= window_word + REL_W'(slide);
      offset <= offset_next;
      flags_field <= flags_next;
      carried <= active_count != '0;
      carried_flags <= carried_now;
      group_flags <= (active_count != '0) ? carried_now : '1;
      cells_at <= cells_next;
      miss_field <= field_next;
      mask_at <= mask_next;
      mask_at_ok <= following_valid;
      count <= count + 1'b1;
    end else if (!mask_at_ok && active_valid) begin
      cells_at <= fixed_cells;
      miss_field <= fixed_field;
      mask_at <= fixed_cells + MASK_AT_W'(fixed_field);
      mask_at_ok <= 1'b1;
    end
  end

  // parsed record
  logic                   parsed_valid;
  logic [   RECORD_W-1:0] parsed_record;
  logic [    COUNT_W-1:0] parsed_count;
  logic [       PE_W-1:0] parsed_first_pe;
  logic                   parsed_row_step;
  logic [    COUNT_W-1:0] parsed_miss_count;
  logic [    COUNT_W-1:0] parsed_literal_count;
  logic                   parsed_flags_field;
  logic [    COUNT_W-1:0] parsed_miss_field;
  logic [    FLAGS_W-1:0] parsed_group_flags;
  logic [      LEN_W-1:0] parsed_length;
  logic [    START_W-1:0] parsed_offset;
  logic [      POS_W-1:0] parsed_start;
  logic [REACH_LANES-1:0] parsed_error;
  logic [            3:0] parsed_index;
  logic                   parsed_last;
  logic                   parsed_parity;
  logic [      POS_W-1:0] parsed_limit;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) parsed_valid <= 1'b0;
    else parsed_valid <= advance;
    parsed_record        <= record;
    parsed_count         <= active_count;
    parsed_first_pe      <= active_first_pe;
    parsed_row_step      <= active_row_step;
    parsed_miss_count    <= miss_count;
    parsed_literal_count <= literal_count;
    parsed_flags_field   <= flags_field;
    parsed_miss_field    <= miss_field;
    parsed_group_flags   <= group_flags;
    parsed_length        <= length;
    parsed_offset        <= offset;
    parsed_start         <= (POS_W'(window_word) << OFFSET_W) | POS_W'(offset);
    parsed_error         <= reach_error;
    parsed_index         <= count;
    parsed_last          <= count == steps - 1'b1;
    parsed_parity        <= parse_parity;
    parsed_limit         <= end_bit;
  end

  // an uncorrectable lane that the record covers, or a record past the segment's end
  logic [      POS_W-1:0] parsed_end;
  logic [REACH_LANES-1:0] covered;
  logic [      SUM_W-1:0] window_end;

  assign parsed_end = parsed_start + POS_W'(parsed_length);
  assign window_end = SUM_W'(parsed_offset) + SUM_W'(parsed_length);

  always_comb begin
    for (int lane = 0; lane < REACH_LANES; lane++) begin
      covered[lane] = parsed_length != '0 && lane * LANE_W < 32'(window_end) &&
          (lane + 1) * LANE_W > 32'(parsed_offset);
    end
  end

  assign check_bad = parsed_valid && (parsed_end > parsed_limit || |(covered & parsed_error));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bad <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (check_bad && parsed_parity == 1'(parity)) bad[parity] <= 1'b1;
        // the last record of the segment before may still be checked as its parity is reused
        if (seg_take && !accept_parity == 1'(parity)) bad[parity] <= 1'b0;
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
      .clk          (clk),
      .rst_n        (rst_n && !clear),
      .in_valid     (parsed_valid),
      .in_tag       ({parsed_index, parsed_last}),
      .in_first     (parsed_index == '0),
      .record       (parsed_record),
      .count        (parsed_count),
      .first_pe     (parsed_first_pe),
      .row_step     (parsed_row_step),
      .miss_count   (parsed_miss_count),
      .literal_count(parsed_literal_count),
      .flags_field  (parsed_flags_field),
      .miss_field   (parsed_miss_field),
      .group_flags  (parsed_group_flags),
      .out_valid    (expand_valid),
      .out_tag      (expand_tag),
      .row          (row_data)
  );

  assign row_valid = expand_valid;
  assign row_index = expand_tag[TAG_W-1:1];
  assign row_last  = expand_valid && expand_tag[0];

  // a segment is done once its last row is out and its words have all returned
  assign seg_done  = tail_valid && (row_last || last_seen);
  // the check of a record parsed in the handover cycle comes a cycle after it
  logic tail_fresh;
  logic tail_parity;
  logic tail_late;

  assign tail_late = tail_fresh && check_bad && parsed_parity == tail_parity;
  assign seg_poisoned = seg_done && (tail_bad || tail_late);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tail_valid <= 1'b0;
      tail_fresh <= 1'b0;
      last_seen  <= 1'b0;
    end else begin
      tail_fresh <= finish_go;
      if (tail_late) tail_bad <= 1'b1;
      if (finish_go) begin
        tail_valid  <= 1'b1;
        tail_parity <= parse_parity;
        tail_bad    <= bad[parse_parity] || (check_bad && parsed_parity == parse_parity);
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
